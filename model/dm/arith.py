import functools

import numpy as np

RANGE_BITS = 12
RATIO_BITS = 14
FULL = 1 << RANGE_BITS
HALF = FULL >> 1


def inverse(n):
    return ((1 << (RATIO_BITS + 1)) + n) // (2 * n)


def split(n, w, r):
    if w == 0:
        return r
    if w == n:
        return 0
    return (r * (n - w) * inverse(n)) >> RATIO_BITS


def _doublings(r):
    return RANGE_BITS - r.bit_length()


# SIZE BY DYNAMIC PROGRAM

# A path's cost is the pair (s, R_end). Because R_end lies in [2048, 4095], a
# path with more doublings always has the larger 2^s / R_end, so the pairs
# order as s first and then -R_end. The key s * 4096 + 4095 - R_end keeps that
# order as plain integers.
_BIT_LENGTH = np.array([v.bit_length() for v in range(FULL)], dtype=np.int64)


def _step_keys(n, w, ranges, zero_keys, one_keys):
    """Least key over both branches from (n, w, R) for every R in ranges."""
    best = np.full(ranges.shape, np.iinfo(np.int64).max, dtype=np.int64)
    most = np.full(ranges.shape, -1, dtype=np.int64)
    if w == 0:
        branches = [(ranges, zero_keys)]
    elif w == n:
        branches = [(ranges, one_keys)]
    else:
        low = (ranges * (n - w) * inverse(n)) >> RATIO_BITS
        assert np.all(low >= 1) and np.all(low <= ranges - 1)
        branches = [(low, zero_keys), (ranges - low, one_keys)]
    for left, keys in branches:
        shift = RANGE_BITS - _BIT_LENGTH[left]
        index = (left << shift) - HALF
        key = keys[0][index] + shift * FULL
        top = keys[1][index] + shift
        best = np.minimum(best, key)
        most = np.maximum(most, top)
    return best, most


@functools.lru_cache(maxsize=None)
def _tables(block):
    """k(W), least and most shift count over every path, for W = 0..N/2."""
    ranges = np.arange(HALF, FULL, dtype=np.int64)
    top_weight = block // 2
    layer = {0: (FULL - 1 - ranges, np.zeros_like(ranges))}
    for n in range(1, block):
        following = {}
        for w in range(0, min(n, top_weight) + 1):
            zero = layer.get(w)
            one = layer.get(w - 1)
            following[w] = _step_keys(n, w, ranges, zero, one)
        layer = following
    start = np.array([FULL], dtype=np.int64)
    sizes, least, most = [0], [0], [0]
    for weight in range(1, top_weight + 1):
        key, top = _step_keys(block, weight, start, layer.get(weight), layer.get(weight - 1))
        shifts, r_end = divmod(int(key[0]), FULL)
        r_end = FULL - 1 - r_end
        # Largest k with r_end * 2^k <= 2^(12 + s).
        k = shifts + (1 if r_end == HALF else 0)
        sizes.append(k)
        least.append(shifts)
        most.append(int(top[0]))
    return tuple(sizes), tuple(least), tuple(most)


def _weight_layers(block, weight):
    """Least key and most doublings to the end, per (n, w) reachable at this weight."""
    ranges = np.arange(HALF, FULL, dtype=np.int64)
    layers = [{0: (FULL - 1 - ranges, np.zeros_like(ranges))}]
    for n in range(1, block):
        layer = {}
        for w in range(max(0, weight - block + n), min(n, weight) + 1):
            layer[w] = _step_keys(n, w, ranges, layers[-1].get(w), layers[-1].get(w - 1))
        layers.append(layer)
    return layers


@functools.lru_cache(maxsize=None)
def extreme_inputs(block, weight):
    """Inputs whose blocks take the fewest and the most doublings of every input.

    A depth-first search over the matcher's paths keeps only prefixes whose
    interval still holds an input, and drops a prefix once the dynamic
    program's bound to the end cannot beat the best block found.
    """
    k = size(block, weight)
    layers = _weight_layers(block, weight)
    found = []
    for longest in (False, True):
        best = [None, None]

        def remaining(n, w, r):
            # Doublings still to come from the state with n positions left.
            if n == 0:
                return 0
            key, top = layers[n][w]
            index = r - HALF
            return int(top[index]) if longest else int(key[index]) // FULL

        def visit(n, w, r, low, shifts):
            scale = RANGE_BITS + shifts
            first = -(-(low << k) >> scale)
            last = -(-((low + r) << k) >> scale) - 1
            if first > last:
                return
            if n == 0:
                if best[0] is None or (shifts > best[0] if longest else shifts < best[0]):
                    best[0], best[1] = shifts, first
                return
            if best[0] is not None:
                reach = shifts + remaining(n, w, r)
                if (reach <= best[0]) if longest else (reach >= best[0]):
                    return
            t0 = split(n, w, r)
            children = []
            for bit in (0, 1):
                if (bit == 0 and w == n) or (bit == 1 and w == 0):
                    continue
                left = r - t0 if bit else t0
                shift = _doublings(left)
                child_low = (low + (t0 if bit else 0)) << shift
                children.append((n - 1, w - bit, left << shift, child_low, shifts + shift))
            children.sort(key=lambda c: remaining(c[0], c[1], c[2]) + c[4], reverse=longest)
            for child in children:
                visit(*child)

        visit(block, weight, FULL, 0, 0)
        found.append(best[1])
    return found[0], found[1]


@functools.lru_cache(maxsize=None)
def extreme_outputs(block, weight):
    """Outputs of the fewest and of the most doublings, found by backtracking.

    The first has the least 2^s / R_end of every output, which sets k(W). Either
    may lie outside the matcher's image.
    """
    layers = _weight_layers(block, weight)
    paths = []
    for choose in (0, 1):
        n, w, r = block, weight, FULL
        out = []
        while n > 0:
            options = []
            t0 = split(n, w, r)
            for bit in (0, 1):
                if (bit == 0 and w == n) or (bit == 1 and w == 0):
                    continue
                left = r - t0 if bit else t0
                shift = _doublings(left)
                key, top = layers[n - 1][w - bit]
                index = (left << shift) - HALF
                value = (int(key[index]) + shift * FULL) if choose == 0 else -(int(top[index]) + shift)
                options.append((value, bit, left << shift))
            _, bit, r = min(options)
            out.append(bit)
            w -= bit
            n -= 1
        paths.append(tuple(out))
    return paths[0], paths[1]


def size(block, weight):
    if not 0 <= weight <= block // 2:
        raise ValueError(f"W = {weight} outside 0..{block // 2}")
    if weight == 0:
        return 0
    return _tables(block)[0][weight]


def shift_bounds(block, weight):
    """Least and most shift count over every output of the composition."""
    _, least, most = _tables(block)
    return least[weight], most[weight]


# MATCHER

def match(x, k, weight, block):
    if not 0 <= x < (1 << k):
        raise ValueError("input wider than k")
    stream = x << RANGE_BITS
    bits_read = RANGE_BITS
    window = stream >> k
    n, w, r = block, weight, FULL
    out = []
    for _ in range(block):
        low = split(n, w, r)
        if window < low:
            out.append(0)
            r = low
        else:
            out.append(1)
            window -= low
            r -= low
            w -= 1
        n -= 1
        while r < HALF:
            r <<= 1
            bits_read += 1
            window = (window << 1) | _input_bit(stream, k, bits_read)
    return out


def _input_bit(stream, k, position):
    # Bit number position - 1 of x, first bit first, zero past the end.
    if position > k:
        return 0
    return (stream >> (k + RANGE_BITS - position)) & 1


# DEMATCHER

def walk(bits, weight, block):
    """Recursion of the dematcher: (low, s, R_end, weight_error)."""
    if len(bits) != block:
        raise ValueError(f"a block has {block} bits")
    n, w, r = block, weight, FULL
    low = shifts = 0
    error = False
    for received in bits:
        if w == 0:
            bit = 0
        elif w == n:
            bit = 1
        else:
            bit = int(received)
        if (w == 0 or w == n) and bit != int(received):
            error = True
        t0 = split(n, w, r)
        if bit:
            low += t0
            r -= t0
            w -= 1
        else:
            r = t0
        n -= 1
        while r < HALF:
            r <<= 1
            low <<= 1
            shifts += 1
    return low, shifts, r, error


def shift_count(bits, weight, block):
    return walk(bits, weight, block)[1]


def dematch(bits, weight, block):
    k = size(block, weight)
    low, shifts, _, error = walk(bits, weight, block)
    m = RANGE_BITS + shifts - k
    x = ((low + (1 << m) - 1) >> m) % (1 << k)
    return x, error
