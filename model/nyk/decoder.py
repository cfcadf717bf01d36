from dataclasses import dataclass

import numpy as np

from .code import INFO_COLS

LLR_MAX = 15
POST_MAX = 127
MAG_MAX = 31
FLOAT_FACTOR = 0.75


@dataclass
class DecodeResult:
    bits: np.ndarray
    info: np.ndarray
    iterations: object
    uncorrectable: object
    corrected: object
    checked: object


def scale(magnitude):
    """Normalization by 0.75 with rounding, as the datapath does it."""
    return (3 * magnitude + 2) >> 2


def _row_plan(ct, e):
    """Per active row: flat gather indices (d, Z) and hardware edge indices."""
    z = ct.lift
    lanes = np.arange(z)
    plan = []
    for r in ct.active_rows(e):
        edges = ct.hw_edges(r)
        flat = np.array([c * z + (lanes + s) % z for _, c, s in edges], dtype=np.intp)
        plan.append((r, flat))
    return plan


def _as_batch(llr, n):
    llr = np.asarray(llr)
    single = llr.ndim == 1
    llr = llr.reshape(1, -1) if single else llr
    if llr.shape[-1] != n:
        raise ValueError(f"need {n} LLRs a frame, got {llr.shape[-1]}")
    return llr, single


def _finish(ct, e, posterior, channel_hard, iterations, single):
    z = ct.lift
    hard = (posterior <= 0).astype(np.uint8)
    uncorrectable = ct.syndrome(hard, e).any(axis=-1)
    corrected = (hard != channel_hard).sum(axis=-1)
    checked = np.full(hard.shape[0], ct.n_columns(e) * z)
    info = hard[:, :INFO_COLS * z]
    if single:
        return DecodeResult(hard[0], info[0], int(iterations[0]), bool(uncorrectable[0]),
                            int(corrected[0]), int(checked[0]))
    return DecodeResult(hard, info, iterations, uncorrectable, corrected, checked)


def _update_row(read, old):
    """Messages and posteriors that one row writes, from the posteriors it read."""
    q = np.clip(read - old, -POST_MAX, POST_MAX)
    m = np.minimum(np.abs(q), MAG_MAX)
    idx = np.argmin(m, axis=1)
    min1 = np.take_along_axis(m, idx[:, None, :], axis=1)[:, 0, :]
    edge = np.arange(m.shape[1])[None, :, None]
    at_idx = edge == idx[:, None, :]
    min2 = np.where(at_idx, MAG_MAX + 1, m).min(axis=1)
    negative = q < 0
    parity = np.bitwise_xor.reduce(negative, axis=1)
    magnitude = np.where(at_idx, scale(min2)[:, None, :], scale(min1)[:, None, :])
    new = np.where(negative ^ parity[:, None, :], -magnitude, magnitude).astype(np.int16)
    written = np.clip(q + new, -POST_MAX, POST_MAX).astype(np.int16)
    return new, written


def _reference_hard(reference, channel, n):
    """Hard decisions that the count of corrected bits compares against.

    They are the channel LLRs' own, or those of reference, the LLRs without
    the prior of a shaped frame.
    """
    if reference is None:
        return (channel <= 0).astype(np.uint8)
    reference, _ = _as_batch(reference, n)
    return (reference <= 0).astype(np.uint8)


def decode_fixed(ct, llr, e, early_stop=True, max_iterations=8, reference=None):
    """Bit-exact fixed-point decoder. llr: (28+e)Z descrambled LLRs, or a batch of them.

    reference, when given, holds the LLRs without the prior of a shaped
    frame, against which corrected bits are counted.
    """
    n = ct.n_columns(e) * ct.lift
    llr, single = _as_batch(llr, n)
    channel = np.clip(llr.astype(np.int16), -LLR_MAX, LLR_MAX)
    channel_hard = _reference_hard(reference, channel, n)
    frames = channel.shape[0]
    plan = _row_plan(ct, e)

    posterior = channel.copy()
    messages = [np.zeros((frames, flat.shape[0], ct.lift), dtype=np.int16) for _, flat in plan]
    iterations = np.full(frames, max_iterations, dtype=np.int64)
    active = np.arange(frames)

    for iteration in range(1, max_iterations + 1):
        post = posterior[active]
        clean = np.ones(active.size, dtype=bool)
        for (_, flat), message in zip(plan, messages):
            read = post[:, flat]
            new, written = _update_row(read, message[active])
            post[:, flat] = written
            message[active] = new

            if early_stop:
                hard_written = written <= 0
                satisfied = ~np.bitwise_xor.reduce(hard_written, axis=1).any(axis=-1)
                steady = ~(hard_written != (read <= 0)).any(axis=(1, 2))
                nonzero = ~(written == 0).any(axis=(1, 2))
                clean &= satisfied & steady & nonzero
        posterior[active] = post
        if early_stop:
            iterations[active[clean]] = iteration
            active = active[~clean]
            if active.size == 0:
                break

    return _finish(ct, e, posterior, channel_hard, iterations, single)


def decode_prefixes(ct, llr, e, max_iterations=8, reference=None):
    """State of one frame after every whole row of the schedule, early stop ignored.

    Yields (rows, result) in schedule order, rows being the whole rows of the
    iteration in progress and result a DecodeResult whose iterations are the
    complete iterations. The first item is the state before any row, and the
    last row of an iteration is reported with that iteration complete and
    rows 0. These are the outcomes of a frame stopped at its deadline.
    """
    n = ct.n_columns(e) * ct.lift
    llr, single = _as_batch(llr, n)
    if not single:
        raise ValueError("decode_prefixes takes one frame")
    channel = np.clip(llr.astype(np.int16), -LLR_MAX, LLR_MAX)
    channel_hard = _reference_hard(reference, channel, n)
    plan = _row_plan(ct, e)

    posterior = channel.copy()
    messages = [np.zeros((1, flat.shape[0], ct.lift), dtype=np.int16) for _, flat in plan]
    yield 0, _finish(ct, e, posterior, channel_hard, [0], True)

    for iteration in range(1, max_iterations + 1):
        for rows, ((_, flat), message) in enumerate(zip(plan, messages), start=1):
            new, written = _update_row(posterior[:, flat], message)
            posterior[:, flat] = written
            message[:] = new
            if rows == len(plan):
                yield 0, _finish(ct, e, posterior, channel_hard, [iteration], True)
            else:
                yield rows, _finish(ct, e, posterior, channel_hard, [iteration - 1], True)


def decode_float(ct, llr, e, max_iterations=8):
    """Floating-point layered normalized min-sum (factor 0.75) on the same schedule.

    The decoder stops a frame after the first iteration whose hard decisions have a
    zero syndrome.
    """
    n = ct.n_columns(e) * ct.lift
    llr, single = _as_batch(llr, n)
    channel = llr.astype(np.float64)
    frames = channel.shape[0]
    plan = _row_plan(ct, e)

    posterior = channel.copy()
    messages = [np.zeros((frames, flat.shape[0], ct.lift)) for _, flat in plan]
    iterations = np.full(frames, max_iterations, dtype=np.int64)
    active = np.arange(frames)

    for iteration in range(1, max_iterations + 1):
        post = posterior[active]
        for (_, flat), message in zip(plan, messages):
            q = post[:, flat] - message[active]
            m = np.abs(q)
            idx = np.argmin(m, axis=1)
            min1 = np.take_along_axis(m, idx[:, None, :], axis=1)[:, 0, :]
            at_idx = np.arange(m.shape[1])[None, :, None] == idx[:, None, :]
            min2 = np.where(at_idx, np.inf, m).min(axis=1)
            negative = q < 0
            parity = np.bitwise_xor.reduce(negative, axis=1)
            magnitude = FLOAT_FACTOR * np.where(at_idx, min2[:, None, :], min1[:, None, :])
            new = np.where(negative ^ parity[:, None, :], -magnitude, magnitude)
            post[:, flat] = q + new
            message[active] = new
        posterior[active] = post
        done = ~ct.syndrome((post <= 0).astype(np.uint8), e).any(axis=-1)
        iterations[active[done]] = iteration
        active = active[~done]
        if active.size == 0:
            break

    return _finish(ct, e, posterior, (channel <= 0).astype(np.uint8), iterations, single)
