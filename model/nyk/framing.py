from .code import INFO_COLS

INFO_BEAT_BITS = 64


def info_beats(lift):
    return INFO_COLS * lift // INFO_BEAT_BITS


class InfoFramer:
    """Cuts the accepted beats of s_info into information frames.

    Feed one accepted beat at a time, from reset. A frame that ends well is
    returned by push, and every framing error is kept with the index of the
    beat that counted it.
    """

    def __init__(self, lift):
        self.size = info_beats(lift)
        self.current = []
        self.discarding = False
        self.errors = []
        self.beats = 0

    def push(self, data, last, user=0):
        index = self.beats
        self.beats += 1
        error = False
        done = None

        # START MARK
        if user:
            if self.current:
                error = True
            self.current = []
            self.discarding = False

        # DISCARD UP TO TLAST
        if self.discarding:
            if last:
                self.discarding = False
            return None

        self.current.append(data)
        if last:
            if len(self.current) == self.size:
                done = self.current
            else:
                error = True
            self.current = []
        elif len(self.current) == self.size:
            error = True
            self.current = []
            self.discarding = True

        # A beat counts one framing error at most, even when a start mark
        # cuts one frame and its own tlast ends the next.
        if error:
            self.errors.append(index)
        return done


def frame_beats(beats, lift):
    """Frames and framing errors of a list of (data, last, user) beats.

    Returns the frames, each as (index of its last beat, words), and the
    indices of the beats that counted a framing error.
    """
    framer = InfoFramer(lift)
    frames = []
    for index, (data, last, user) in enumerate(beats):
        words = framer.push(data, last, user)
        if words is not None:
            frames.append((index, words))
    return frames, framer.errors
