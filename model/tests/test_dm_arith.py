import itertools
import math
import os
import random
import re

from dm import arith

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BLOCKS = (16, 32, 64, 128)


def _outputs(block, weight):
    for ones in itertools.combinations(range(block), weight):
        bits = [0] * block
        for i in ones:
            bits[i] = 1
        yield bits


def _corner_inputs(block, weight, rng, count):
    """Random inputs, both ends of the range and the inputs of the fewest and most doublings."""
    k = arith.size(block, weight)
    inputs = {0, (1 << k) - 1}
    inputs.update(rng.getrandbits(k) for _ in range(count))
    inputs.update(arith.extreme_inputs(block, weight))
    return sorted(inputs)


# BIJECTION

def test_dm_bijection_exhaustive_n16():
    block = 16
    for weight in range(1, block // 2 + 1):
        k = arith.size(block, weight)
        seen = set()
        for x in range(1 << k):
            y = arith.match(x, k, weight, block)
            assert len(y) == block and sum(y) == weight, (weight, x)
            assert arith.dematch(y, weight, block) == (x, False), (weight, x)
            seen.add(tuple(y))
        assert len(seen) == 1 << k, weight


def test_dm_round_trip_n128_random_and_corners():
    block = 128
    rng = random.Random(128)
    for weight in range(1, block // 2 + 1):
        k = arith.size(block, weight)
        least, most = arith.shift_bounds(block, weight)
        shifts = []
        outputs = set()
        for x in _corner_inputs(block, weight, rng, 60):
            y = arith.match(x, k, weight, block)
            assert sum(y) == weight, (weight, x)
            assert arith.dematch(y, weight, block) == (x, False), (weight, x)
            low, s, r_end, _ = arith.walk(y, weight, block)
            assert least <= s <= most, (weight, x, s)
            assert 12 + s - k >= 11 and low < 1 << (14 + k), (weight, x)
            shifts.append(s)
            outputs.add(tuple(y))
        assert len(outputs) == len(shifts), weight
        fewest, most_input = arith.extreme_inputs(block, weight)
        fewest_shifts = arith.shift_count(arith.match(fewest, k, weight, block), weight, block)
        most_shifts = arith.shift_count(arith.match(most_input, k, weight, block), weight, block)
        assert fewest_shifts == min(shifts) and most_shifts == max(shifts), weight


def test_dm_extreme_inputs_exhaustive_n16():
    block = 16
    for weight in range(1, block // 2 + 1):
        k = arith.size(block, weight)
        shifts = [arith.shift_count(arith.match(x, k, weight, block), weight, block) for x in range(1 << k)]
        fewest, most = arith.extreme_inputs(block, weight)
        assert shifts[fewest] == min(shifts) and shifts[most] == max(shifts), weight


def test_dm_intermediate_sizes_round_trip():
    rng = random.Random(7)
    for block in (32, 64):
        for weight in range(1, block // 2 + 1):
            k = arith.size(block, weight)
            for x in _corner_inputs(block, weight, rng, 40):
                y = arith.match(x, k, weight, block)
                assert sum(y) == weight
                assert arith.dematch(y, weight, block) == (x, False), (block, weight, x)


# INPUT SIZE

def test_dm_injectivity_bound_every_output_n16():
    block = 16
    for weight in range(1, block // 2 + 1):
        k = arith.size(block, weight)
        tight = False
        for y in _outputs(block, weight):
            _, s, r_end, error = arith.walk(y, weight, block)
            assert not error
            assert r_end * (1 << k) <= 1 << (12 + s), (weight, y)
            tight |= r_end * (1 << (k + 1)) > 1 << (12 + s)
        # k + 1 must break the bound on some output, or k was not the largest.
        assert tight, weight


def test_dm_injectivity_bound_sampled_outputs():
    rng = random.Random(3)
    for block in BLOCKS:
        for weight in range(1, block // 2 + 1):
            k = arith.size(block, weight)
            shortest, longest = arith.extreme_outputs(block, weight)
            samples = [shortest, longest]
            for _ in range(200):
                ones = rng.sample(range(block), weight)
                samples.append([1 if i in ones else 0 for i in range(block)])
            for y in samples:
                _, s, r_end, _ = arith.walk(y, weight, block)
                assert r_end * (1 << k) <= 1 << (12 + s), (block, weight)
            _, s, r_end, _ = arith.walk(shortest, weight, block)
            assert r_end * (1 << (k + 1)) > 1 << (12 + s), (block, weight)


def test_dm_size_near_entropy():
    for block in BLOCKS:
        for weight in range(1, block // 2 + 1):
            bound = math.floor(math.log2(math.comb(block, weight))) - 2
            assert arith.size(block, weight) >= bound, (block, weight)
            assert arith.size(block, weight) <= math.log2(math.comb(block, weight)), (block, weight)


def test_dm_shift_count_range():
    for block in BLOCKS:
        for weight in range(1, block // 2 + 1):
            k = arith.size(block, weight)
            least, most = arith.shift_bounds(block, weight)
            assert k - 1 <= least <= most <= k + 2, (block, weight, least, most)


def _generated_sizes():
    text = open(os.path.join(ROOT, "rtl", "nyk_dm_size_table.v")).read()
    tables = {}
    parts = re.split(r"LIFT == (\d+)\) begin", text)[1:]
    for lift, body in zip(parts[0::2], parts[1::2]):
        pairs = re.findall(r"7'd(\d+): size = 7'd(\d+);", body)
        tables[int(lift) // 2] = {int(w): int(k) for w, k in pairs}
    return tables


def test_dm_size_matches_generated_table():
    tables = _generated_sizes()
    assert sorted(tables) == list(BLOCKS)
    for block in BLOCKS:
        assert sorted(tables[block]) == list(range(1, block // 2 + 1)), block
        for weight, k in tables[block].items():
            assert arith.size(block, weight) == k, (block, weight)


def test_dm_size_matches_specification():
    text = open(os.path.join(ROOT, "doc", "dm_interface.rst")).read()
    text = " ".join(text.split())
    listed = re.search(r"At N = 128, k\(W\) for W = 1\.\.64 is ([\d ]+)\.", text).group(1).split()
    assert [arith.size(128, w) for w in range(1, 65)] == [int(v) for v in listed]
    listed = re.search(r"At N = 16, for W = 1\.\.8, it is ([\d ]+)\.", text).group(1).split()
    assert [arith.size(16, w) for w in range(1, 9)] == [int(v) for v in listed]


def test_dm_inverse_matches_generated_table():
    text = open(os.path.join(ROOT, "rtl", "nyk_dm_inverse_table.v")).read()
    pairs = {int(n): int(v) for n, v in re.findall(r"8'd(\d+): inverse = 14'd(\d+);", text)}
    assert sorted(pairs) == list(range(2, 129))
    for n, value in pairs.items():
        assert arith.inverse(n) == value == round((1 << 14) / n), n
        assert all((n - w) * value < 1 << 14 for w in range(1, n)), n


# WEIGHT ERRORS

def test_dm_wrong_weight_exhaustive_n16():
    block = 16
    for weight in range(1, block // 2 + 1):
        for wrong in (weight - 1, weight + 1):
            for y in _outputs(block, wrong):
                assert arith.dematch(y, weight, block)[1], (weight, y)


def test_dm_wrong_weight_n128():
    block = 128
    rng = random.Random(11)
    for weight in range(1, block // 2 + 1):
        k = arith.size(block, weight)
        for _ in range(20):
            y = arith.match(rng.getrandbits(k), k, weight, block)
            ones = [i for i, b in enumerate(y) if b]
            zeros = [i for i, b in enumerate(y) if not b]
            extra = list(y)
            extra[rng.choice(zeros)] = 1
            short = list(y)
            short[rng.choice(ones)] = 0
            assert arith.dematch(extra, weight, block)[1], weight
            assert arith.dematch(short, weight, block)[1], weight
            # A composition that differs between the ends is caught too.
            for other in (weight - 1, weight + 1):
                if 1 <= other <= block // 2:
                    assert arith.dematch(y, other, block)[1], (weight, other)


# ROUND-UP

def test_dm_top_bits_of_low_are_wrong_for_most_inputs():
    rng = random.Random(5)
    for block in (16, 128):
        for weight in range(1, block // 2 + 1):
            k = arith.size(block, weight)
            wrong = 0
            trials = 100
            for _ in range(trials):
                x = rng.getrandbits(k)
                y = arith.match(x, k, weight, block)
                low, s, _, _ = arith.walk(y, weight, block)
                truncated = (low >> (12 + s - k)) % (1 << k)
                assert arith.dematch(y, weight, block)[0] == x
                wrong += truncated != x
            assert wrong > trials // 2, (block, weight, wrong)
