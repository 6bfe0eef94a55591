import itertools

import numpy as np
import pytest

from swr_model import sova_float as sf

TARGET = (1.0, 0.6, 0.15)


def channel(bits, sigma, rng, history=(0, 1, 1, 0)):
    """Ideal target output plus white noise, with y[0] and y[1] from the history bits."""
    sequence = np.concatenate([history, bits]).astype(float)
    x = 2.0 * sequence - 1.0
    y = x[2:] + TARGET[1] * x[1:-1] + TARGET[2] * x[:-2]
    return y + sigma * rng.standard_normal(len(y))


def state_of(history):
    return int("".join(str(b) for b in history), 2)


# INDEPENDENT REFERENCES


def brute_force(bm2, start_state):
    """Max-log LLR and ML sequence by listing every path."""
    count = bm2.shape[0]
    per_bit = np.full((count, 2), np.inf)
    best_path, best_metric = None, np.inf
    for path in itertools.product((0, 1), repeat=count):
        state = start_state
        metric = 0.0
        for k, bit in enumerate(path):
            pattern = (state << 1) | bit
            metric += bm2[k, pattern]
            state = pattern & 15
        for k, bit in enumerate(path):
            per_bit[k, bit] = min(per_bit[k, bit], metric)
        if metric < best_metric:
            best_metric, best_path = metric, path
    return np.array(best_path), per_bit[:, 0] - per_bit[:, 1]


def max_log_bcjr(bm2, start_state):
    """Radix-2 forward-backward in the max-log domain, free end state."""
    count = bm2.shape[0]
    alpha = np.full((count + 1, 16), np.inf)
    alpha[0, start_state] = 0.0
    for k in range(count):
        for pattern in range(32):
            new = alpha[k, pattern >> 1] + bm2[k, pattern]
            alpha[k + 1, pattern & 15] = min(alpha[k + 1, pattern & 15], new)
    beta = np.zeros((count + 1, 16))
    for k in range(count - 1, -1, -1):
        beta[k] = np.inf
        for pattern in range(32):
            beta[k, pattern >> 1] = min(beta[k, pattern >> 1], bm2[k, pattern] + beta[k + 1, pattern & 15])
    llr = np.zeros(count)
    for k in range(count):
        best = [np.inf, np.inf]
        for pattern in range(32):
            total = alpha[k, pattern >> 1] + bm2[k, pattern] + beta[k + 1, pattern & 15]
            best[pattern & 1] = min(best[pattern & 1], total)
        llr[k] = best[0] - best[1]
    return llr


# TESTS


def test_trellis_tables():
    for target in range(16):
        for index in range(4):
            before = sf.PRED[target, index]
            assert before >> 2 == index
            b0, b1 = (target >> 1) & 1, target & 1
            assert ((before & 3) << 2) | (b0 << 1) | b1 == target
            assert sf.PATTERN_FIRST[target, index] == ((before << 1) | b0) & 31
            assert sf.PATTERN_SECOND[target, index] == (((before << 1 | b0) & 15) << 1 | b1)


def test_bcjr_matches_brute_force():
    rng = np.random.default_rng(11)
    table = sf.DdnpTable.euclidean(TARGET)
    for _ in range(5):
        bits = rng.integers(0, 2, 10)
        y = channel(bits, 0.7, rng)
        bm2 = table.branch_metrics(y)
        _, llr = brute_force(bm2, state_of((0, 1, 1, 0)))
        assert np.allclose(max_log_bcjr(bm2, state_of((0, 1, 1, 0))), llr)


@pytest.mark.parametrize("seed", range(6))
def test_sova_against_max_log(seed):
    rng = np.random.default_rng(100 + seed)
    table = sf.DdnpTable.euclidean(TARGET)
    bits = rng.integers(0, 2, 14)
    y = channel(bits, 0.8, rng)
    bm2 = table.branch_metrics(y)
    start = state_of((0, 1, 1, 0))
    ml_path, llr = brute_force(bm2, start)
    hard, soft = sf.sova_block(bm2, start, mode="two")
    usable = len(hard)
    assert np.array_equal(hard, ml_path[:usable])
    assert np.all(soft >= np.abs(llr[:usable]) - 1e-9)


def test_two_losers_never_worse_than_one():
    rng = np.random.default_rng(7)
    table = sf.DdnpTable.euclidean(TARGET)
    start = state_of((0, 1, 1, 0))
    exact_two = exact_one = total = 0
    for _ in range(40):
        bits = rng.integers(0, 2, 200)
        y = channel(bits, 0.75, rng)
        bm2 = table.branch_metrics(y)
        llr = np.abs(max_log_bcjr(bm2, start))[:-4]
        _, two = sf.sova_block(bm2, start, mode="two")
        _, one = sf.sova_block(bm2, start, mode="single")
        assert np.all(two <= one + 1e-9)
        assert np.all(two >= llr - 1e-9)
        exact_two += np.sum(np.isclose(two, llr))
        exact_one += np.sum(np.isclose(one, llr))
        total += len(llr)
    # One loser leaves about half the bits above max-log, two losers about an eighth
    assert exact_two / total > 0.8
    assert exact_one / total < 0.6


def test_noiseless_sector_windowed():
    rng = np.random.default_rng(3)
    table = sf.DdnpTable.euclidean(TARGET)
    history = (0, 1, 1, 0)
    for data_bits in (128, 1000, 4096):
        bits = rng.integers(0, 2, data_bits + 32)
        y = channel(bits, 0.0, rng, history)
        hard, soft = sf.sova_sector(y, table, data_bits, state_of(history))
        assert np.array_equal(hard, bits[:data_bits])
        assert np.all(np.abs(soft) > 0)


def test_windowed_matches_block_decisions_at_high_snr():
    rng = np.random.default_rng(5)
    table = sf.DdnpTable.euclidean(TARGET)
    history = (1, 0, 0, 1)
    bits = rng.integers(0, 2, 1024 + 32)
    y = channel(bits, 0.35, rng, history)
    hard, _ = sf.sova_sector(y, table, 1024, state_of(history))
    block_hard, _ = sf.sova_block(table.branch_metrics(y), state_of(history))
    assert np.sum(hard != block_hard[:1024]) <= 2


def test_closed_sector_pads_with_zero_information():
    rng = np.random.default_rng(9)
    table = sf.DdnpTable.euclidean(TARGET)
    history = (0, 0, 1, 1)
    bits = rng.integers(0, 2, 640 + 32)
    y = channel(bits, 0.0, rng, history)
    arrived = 300
    hard, soft = sf.sova_sector(y[: arrived + 2], table, 640, state_of(history))
    assert np.array_equal(hard[: arrived - 8], bits[: arrived - 8])
    assert np.all(soft[arrived:] == 0)
