import numpy as np
import pytest

from swr_model import ddnp, ddnp_float as df, sova_float

TARGET = (1.0, 1.0, 0.4)


def ideal_samples(bits, sigma, rng, levels=None, ar=0.0, offset=0.0):
    """Target output from two history bits on, with AR(1) noise; levels override the NRZ symbols."""
    x = 2.0 * np.asarray(bits, float) - 1.0 if levels is None else np.asarray(levels, float)
    clean = x.copy()
    clean[1:] += TARGET[1] * x[:-1]
    clean[2:] += TARGET[2] * x[:-2]
    white = rng.normal(0.0, sigma, len(x))
    noise = np.zeros(len(x))
    for k in range(len(x)):
        noise[k] = white[k] + (ar * noise[k - 1] if k else 0.0)
    return clean + noise + offset


def sector(rng, data_bits, sigma, **options):
    history = np.array([0, 1, 1, 0])
    bits = np.concatenate([history, rng.integers(0, 2, data_bits + sova_float.TAIL_BITS)])
    y = ideal_samples(bits, sigma, rng, **options)
    start = int("".join(str(b) for b in history), 2)
    return bits[4:4 + data_bits], y[2:], start


FROZEN = df.Control(mean_en=False, pred_en=False, var_en=False, lts_en=False)


# TABLE


def test_frozen_neutral_reader_is_the_euclidean_sova():
    rng = np.random.default_rng(1)
    bits, y, start = sector(rng, 2048, 0.35)
    reader = df.DdnpReader(None, FROZEN, entries=df.Entries())
    hard, soft = reader.detect(y, len(bits), start, TARGET)
    want_hard, want_soft = sova_float.sova_sector(y, sova_float.DdnpTable.euclidean(TARGET), len(bits), start)
    assert np.array_equal(hard, want_hard)
    assert np.allclose(soft, want_soft)


def test_effective_means_match_the_fixed_table():
    rng = np.random.default_rng(2)
    for _ in range(20):
        est = [int(v) for v in rng.integers(-60, 60, 8)]
        g1, g2 = int(rng.integers(150, 280)), int(rng.integers(20, 120))
        entries = [ddnp.default_entry() for _ in range(32)]
        for entry in entries:
            entry.update(m0=int(rng.integers(-20, 20)), m1=int(rng.integers(-20, 20)), m2=int(rng.integers(-20, 20)))
        fixed = ddnp.Table(entries, g1, g2, est)
        residual = df.Entries.from_codes(entries).residual
        means = df.effective_means((1.0, g1 / 256, g2 / 256), np.array(est) / 256, residual)
        assert np.max(np.abs(means - fixed.means / 64.0)) <= 0.5 / 64 + 1e-9


# ADAPTATION


def test_predictors_and_variances_learn_coloured_noise():
    rng = np.random.default_rng(3)
    reader = df.DdnpReader(None, df.Control(mean_en=False, lts_en=False))
    for _ in range(6):
        bits, y, start = sector(rng, 40960, 0.25, ar=0.5)
        reader.detect(y, len(bits), start, TARGET)
    taps, ivar = reader.entries.taps, reader.entries.ivar
    assert abs(np.median(taps[0]) - 0.5) < 0.08, f"w1 median {np.median(taps[0]):.3f}"
    assert abs(np.median(taps[1])) < 0.08, f"w2 median {np.median(taps[1]):.3f}"
    assert abs(np.median(ivar) * 0.25**2 - 1.0) < 0.15, f"ivar median {np.median(ivar):.2f}"


def test_adaptation_beats_the_euclidean_metric_on_coloured_noise():
    rng = np.random.default_rng(4)
    reader = df.DdnpReader(None, df.Control(lts_en=False))
    for _ in range(4):
        bits, y, start = sector(rng, 40960, 0.32, ar=0.6)
        reader.detect(y, len(bits), start, TARGET)
    bits, y, start = sector(rng, 40960, 0.32, ar=0.6)
    hard, _ = reader.detect(y, len(bits), start, TARGET)
    plain, _ = sova_float.sova_sector(y, sova_float.DdnpTable.euclidean(TARGET), len(bits), start)
    adapted, euclidean = np.count_nonzero(hard != bits), np.count_nonzero(plain != bits)
    assert adapted < 0.5 * euclidean, f"{adapted} errors adapted, {euclidean} Euclidean"


def test_variance_votes_of_a_word_are_summed():
    bits = np.ones(16, np.int64)
    means = np.tile(np.array([[2.4], [2.4], [2.4]]), (1, df.PATTERNS))
    y = np.full(16, 2.4)
    usable = lambda k: k >= 4  # noqa: E731
    for var_shift, moved in ((0, 8), (16, 0)):
        entries = df.neutral_entries()
        lfsr = ddnp.Lfsr(1 << 16)
        control = df.Control(mean_en=False, pred_en=False, var_shift=var_shift)
        df.adapt_word(entries, means, bits, y, usable, 1, control, lfsr)
        assert entries.ivar[31] == pytest.approx(1.0 + 4 / 64 + moved / 64)
        assert np.all(np.delete(entries.ivar, 31) == 1.0 + 4 / 64)
        assert not entries.residual.any() and not entries.taps.any()


def test_variances_alone_settle_and_hold_the_means():
    rng = np.random.default_rng(9)
    reader = df.DdnpReader(None, df.Control(mean_en=False, pred_en=False, lts_en=False))
    for _ in range(5):
        bits, y, start = sector(rng, 40960, 0.3)
        reader.detect(y, len(bits), start, TARGET)
    ivar = reader.entries.ivar
    assert abs(np.median(ivar) * 0.3**2 - 1.0) < 0.04, f"ivar median {np.median(ivar):.2f}"
    assert np.max(np.abs(ivar * 0.3**2 - 1.0)) < 0.2, f"ivar {np.round(ivar, 2)}"
    assert not reader.entries.residual.any() and not reader.entries.taps.any()


def test_means_learn_an_offset():
    rng = np.random.default_rng(5)
    reader = df.DdnpReader(None, df.Control(pred_en=False, var_en=False, lts_en=False))
    for _ in range(2):
        bits, y, start = sector(rng, 40960, 0.2, offset=0.25)
        reader.detect(y, len(bits), start, TARGET)
    residual = reader.entries.residual
    assert np.all(np.abs(np.median(residual, axis=1) - 0.25) < 0.05), np.median(residual, axis=1)


def test_adaptation_gate_rate():
    rng = np.random.default_rng(6)
    counts = []
    for shift in (0, 2):
        reader = df.DdnpReader(None, df.Control(mean_shift=shift, pred_en=False, var_en=False, lts_en=False))
        bits, y, start = sector(rng, 8192, 0.2, offset=0.5)
        reader.detect(y, len(bits), start, TARGET)
        counts.append(np.sum(reader.entries.residual[0]) * 64)
    assert counts[0] == pytest.approx(4 * counts[1], rel=0.25)


# TRANSITION-SHIFT LOOP


def test_lts_loop_tracks_class_shifts():
    rng = np.random.default_rng(7)
    shifts = np.array([0.08, 0.0, -0.03, 0.05, -0.06, 0.02, 0.0, 0.1])
    reader = df.DdnpReader(None, df.Control(mean_en=False, pred_en=False, var_en=False))
    for _ in range(3):
        history = np.array([0, 1, 1, 0])
        bits = np.concatenate([history, rng.integers(0, 2, 40960 + sova_float.TAIL_BITS)])
        klass, sign = df.transitions(bits, 4, len(bits))
        klass, sign = np.concatenate([[-1] * 4, klass]), np.concatenate([[0.0] * 4, sign])
        moved = np.where(klass >= 0, sign * shifts[np.maximum(klass, 0)], 0.0)
        levels = 2.0 * bits - 1.0 - moved - np.append(moved[1:], 0.0)
        y = ideal_samples(bits, 0.15, rng, levels=levels)
        reader.detect(y[2:], 40960, int("0110", 2), TARGET)
    relative = shifts - 0.5 * (shifts[1] + shifts[5])
    assert np.max(np.abs(reader.est - relative)) < 0.02, np.round(reader.est - relative, 3)


# LLR QUALITY


def test_mutual_information_bounds():
    rng = np.random.default_rng(8)
    bits = rng.integers(0, 2, 20000)
    assert df.mutual_information(bits, np.where(bits == 1, 31, -31)) == pytest.approx(1.0, abs=1e-3)
    assert df.mutual_information(bits, rng.integers(-31, 32, len(bits))) < 0.01
    noisy = np.where(rng.random(len(bits)) < 0.1, 1 - bits, bits)
    assert df.mutual_information(bits, np.where(noisy == 1, 5, -5)) == pytest.approx(1 - 0.469, abs=0.01)


def test_error_rate_per_bin_counts_wrong_signs():
    bits = np.array([1, 1, 0, 0, 1, 0])
    llr = np.array([31, -20, 3, -2, 0, 9])
    table = df.error_rate_per_bin(bits, llr)
    assert table == [(0, 0, 1, 0), (1, 3, 2, 1), (4, 7, 0, 0), (8, 15, 1, 1), (16, 30, 1, 1), (31, 31, 1, 0)]


def test_quantize_follows_the_llr_grid():
    soft = np.array([0.0, 0.06, -0.07, 1.0, -100.0])
    assert list(df.quantize(soft, 0)) == [0, 0, -1, 16, -31]
    assert list(df.quantize(soft, 4)) == [0, 0, 0, 1, -31]
