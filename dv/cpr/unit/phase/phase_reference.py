"""Cycle reference of the unwrap, the corrections and the frequency loop."""

PHASE_MOD = 1 << 16
FREQ_BITS = 22
FREQ_MAX = (1 << (FREQ_BITS - 1)) - 1
FREQ_MIN = -(1 << (FREQ_BITS - 1))
INTERVAL = 64
HALF_QUADRANT = 8

# Cycles after the beat is on s_sym
STAGE_ESTIMATE = 27
STAGE_LOOP_READ = 28
STAGE_OLD_WORD = 30

FIELDS = ["rst", "valid", "estimate_x", "estimate_y", "correction_valid", "correction_x",
          "correction_y", "loop_enable", "loop_gain", "frequency_write", "frequency_write_data"]


def wrap16(value):
    return ((value + 0x8000) & 0xFFFF) - 0x8000


def unwrap(phase, estimate):
    jump = estimate - (phase & 0xF)
    count = phase >> 4
    if jump > HALF_QUADRANT:
        count -= 1
    elif jump < -HALF_QUADRANT:
        count += 1
    return ((count << 4) | estimate) % PHASE_MOD


def signed22(value):
    value &= (1 << FREQ_BITS) - 1
    return value - (1 << FREQ_BITS) if value >> (FREQ_BITS - 1) else value


def run(stimulus):
    """Outputs held in every cycle, and the cycles in which an interval closes.

    stimulus is a list of dicts with the FIELDS, one per cycle. The estimate
    of beat c is held in cycle c + 27, so cycle k here carries the beat
    c = k - 27.
    """
    held = []
    closes = []
    started = False
    phase = [0, 0]
    reference = [0, 0]
    count = 0
    quadrant = [0, 0]
    frequency = 0
    pending = {}  # cycle of f' -> (E, cycle whose LOOP and G apply)
    for cycle, inputs in enumerate(stimulus):
        held.append((phase[0], phase[1], quadrant[0], quadrant[1], frequency))
        if inputs["rst"]:
            started = False
            phase = [0, 0]
            reference = [0, 0]
            count = 0
            quadrant = [0, 0]
            frequency = 0
            pending = {}
            continue

        # Frequency word held from the next cycle
        next_frequency = frequency
        if cycle in pending:
            error, read_cycle = pending.pop(cycle)
            settings = stimulus[read_cycle]
            if settings["loop_enable"]:
                step = (error << 8) >> settings["loop_gain"]
                next_frequency = min(max(frequency - step, FREQ_MIN), FREQ_MAX)
        if inputs["frequency_write"]:
            next_frequency = signed22(inputs["frequency_write_data"])
        frequency = next_frequency

        if inputs["correction_valid"]:
            quadrant[0] = (quadrant[0] + inputs["correction_x"]) % 4
            quadrant[1] = (quadrant[1] + inputs["correction_y"]) % 4

        if inputs["valid"]:
            estimates = (inputs["estimate_x"], inputs["estimate_y"])
            if not started:
                started = True
                phase = list(estimates)
                reference = list(phase)
                count = 0
            else:
                phase = [unwrap(phase[i], estimates[i]) for i in range(2)]
                count += 1
                if count == INTERVAL:
                    count = 0
                    error = sum(wrap16(phase[i] - reference[i]) for i in range(2))
                    reference = list(phase)
                    beat = cycle - STAGE_ESTIMATE
                    pending[beat + STAGE_OLD_WORD] = (error, beat + STAGE_LOOP_READ)
                    closes.append(cycle)
    return held, closes
