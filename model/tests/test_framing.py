from nyk.framing import frame_beats, info_beats

SIZE = 12  # beats of an information frame at Z = 32


def beats_of(spec):
    """Beats from a compact list: each item is (count, last on its final beat, user on its first)."""
    beats = []
    for count, last, user in spec:
        for k in range(count):
            beats.append((len(beats), int(last and k == count - 1), int(user and k == 0)))
    return beats


def frames_and_errors(spec, lift=32):
    frames, errors = frame_beats(beats_of(spec), lift)
    return [words for _, words in frames], errors


def test_frame_size():
    assert info_beats(32) == 12
    assert info_beats(256) == 96


def test_tlast_alone():
    frames, errors = frames_and_errors([(SIZE, True, False)] * 3)
    assert [f[0] for f in frames] == [0, 12, 24]
    assert errors == []


def test_early_and_missing_tlast():
    # 5 beats ending early, then a frame of 12 without tlast and a
    # discard up to and including the tlast of the frame after it
    frames, errors = frames_and_errors([(5, True, False), (SIZE, False, False),
                                        (SIZE, True, False), (SIZE, True, False)])
    assert [f[0] for f in frames] == [29]
    assert errors == [4, 16]


def test_mark_on_first_beats():
    frames, errors = frames_and_errors([(SIZE, True, True)] * 3)
    assert len(frames) == 3 and errors == []


def test_mark_cuts_frame():
    # The source stops after 7 beats and begins again with a marked beat.
    frames, errors = frames_and_errors([(SIZE, True, False), (7, False, False),
                                        (SIZE, True, True), (SIZE, True, False)])
    assert [f[0] for f in frames] == [0, 19, 31]
    assert errors == [19]


def test_mark_every_cut():
    for cut in (1, 47, 94, 95):
        frames, errors = frames_and_errors([(96, True, False), (cut, False, False),
                                            (96, True, True), (96, True, False)], lift=256)
        assert [f[0] for f in frames] == [0, 96 + cut, 192 + cut], cut
        assert errors == [96 + cut], cut


def test_cut_without_mark_loses_next_frame():
    frames, errors = frames_and_errors([(7, False, False), (SIZE, True, False),
                                        (SIZE, True, False)])
    assert [f[0] for f in frames] == [19]
    assert errors == [11]


def test_mark_in_mid_frame():
    # The mark cuts the frame at beat 4 and the rest ends early at its tlast.
    beats = beats_of([(SIZE, True, False), (SIZE, True, False), (SIZE, True, False)])
    beats[16] = (16, 0, 1)
    frames, errors = frame_beats(beats, 32)
    assert [f[1][0] for f in frames] == [0, 24]
    assert errors == [16, 23]


def test_mark_with_tlast():
    # One beat with both: it cuts the frame in progress and ends a frame of
    # one beat, and counts a single framing error.
    beats = beats_of([(SIZE, True, False), (SIZE, True, False)])
    beats[5] = (5, 1, 1)
    frames, errors = frame_beats(beats, 32)
    assert [f[1][0] for f in frames] == [12]
    assert errors == [5, 11]


def test_mark_with_tlast_on_first_beat():
    beats = beats_of([(SIZE, True, False), (SIZE, True, False)])
    beats[0] = (0, 1, 1)
    frames, errors = frame_beats(beats, 32)
    assert [f[1][0] for f in frames] == [12]
    assert errors == [0, 11]


def test_mark_ends_discard():
    # 12 beats without tlast start a discard, and the mark at beat 15 ends it
    # without another framing error.
    beats = beats_of([(SIZE, False, False), (SIZE, True, False), (SIZE, True, False)])
    beats[15] = (15, 0, 1)
    frames, errors = frame_beats(beats, 32)
    assert [f[1][0] for f in frames] == [24]
    assert errors == [11, 23]
    beats = beats_of([(SIZE, False, False), (3, False, False), (SIZE, True, True)])
    frames, errors = frame_beats(beats, 32)
    assert [f[1][0] for f in frames] == [15]
    assert errors == [11]


def test_mark_on_tlast_of_discard():
    # The mark ends the discard and starts a frame that its own tlast ends
    # after one beat, which is one framing error.
    beats = beats_of([(SIZE, False, False), (4, True, False), (SIZE, True, False)])
    beats[15] = (15, 1, 1)
    frames, errors = frame_beats(beats, 32)
    assert [f[1][0] for f in frames] == [16]
    assert errors == [11, 15]


def test_marks_back_to_back():
    beats = [(k, 0, 1) for k in range(4)] + beats_of([(SIZE, True, True)])
    beats = [(k, last, user) for k, (_, last, user) in enumerate(beats)]
    frames, errors = frame_beats(beats, 32)
    assert [f[1][0] for f in frames] == [4]
    assert errors == [1, 2, 3, 4]
