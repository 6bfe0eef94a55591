import numpy as np
import pytest
from scipy import signal

from swr_model import eq, fixed


def eq_bank(taps):
    bank = fixed.BANK.zero()
    bank["eq"]["fir"] = [int(t) & 0x3FF for t in taps]
    return bank


def ctl(**fields):
    value = fixed.CTL.zero()
    value.update(valid=1)
    value.update(fields)
    return value


# FIR


@pytest.mark.parametrize("seed", range(5))
def test_fir_matches_lfilter(seed):
    rng = np.random.default_rng(seed)
    taps = rng.integers(-512, 512, eq.TAPS)
    if seed == 0:
        taps[:] = [-512, 511, -512, 511, -512, 511, -512, 511, -512, 511]
    samples = rng.integers(-128, 128, 8 * 64)
    words = [(index, ctl(sos=1, bank_load=1) if index == 0 else ctl(), list(row))
             for index, row in enumerate(samples.reshape(-1, 8))]
    out = eq.Equalizer([eq_bank(taps)] * 3).run(words)
    y = np.concatenate([word.y for word in out])

    # tap 0 takes the sample three positions ahead of the lane
    filtered = signal.lfilter(taps.astype(np.float64), [1.0], samples.astype(np.float64))
    expected = np.clip(np.floor(filtered[3:3 + len(y)] / 256.0 + 0.5), -128, 127)
    assert len(y) == len(samples) - 8
    assert np.array_equal(y, expected)


def test_fir_history_clears_on_sector_start():
    rng = np.random.default_rng(9)
    taps = rng.integers(-512, 512, eq.TAPS)
    first, second = rng.integers(-128, 128, (2, 8 * 8))
    words = [(index, ctl(sos=1, bank_load=1) if index == 0 else ctl(), list(row))
             for index, row in enumerate(first.reshape(-1, 8))]
    words += [(100 + index, ctl(sos=1) if index == 0 else ctl(), list(row))
              for index, row in enumerate(second.reshape(-1, 8))]
    out = eq.Equalizer([eq_bank(taps)] * 3).run(words)
    y = np.concatenate([word.y for word in out[8:]])
    filtered = signal.lfilter(taps.astype(np.float64), [1.0], second.astype(np.float64))
    expected = np.clip(np.floor(filtered[3:3 + len(y)] / 256.0 + 0.5), -128, 127)
    assert np.array_equal(y, expected)


# INTERPOLATOR TABLE


def scipy_prototype():
    """Kaiser-windowed sinc taps [phase, tap] from scipy's window on a 1/128-sample grid.

    Every tap offset i - 2 - (p + 0.5)/64 is an odd multiple of 1/128 inside
    (-3, 3), so a symmetric Kaiser window of 769 points over [-3, 3] holds each
    window value exactly at one of its points.
    """
    from swr_model import itr

    window = signal.windows.kaiser(769, beta=3.0, sym=True)
    taps = np.zeros((64, 6))
    for phase in range(64):
        for tap in range(6):
            grid = 128 * (tap - 2) - (2 * phase + 1)
            offset = grid / 128.0
            taps[phase, tap] = np.sinc(offset) * window[grid + 384]
    return taps / taps.sum(axis=1, keepdims=True)


def test_interpolator_table_matches_scipy_window():
    from swr_model import itr

    reference = scipy_prototype()
    codes = np.where(reference >= 0, np.floor(1024 * reference + 0.5), -np.floor(-1024 * reference + 0.5))
    largest = np.argmax(reference, axis=1)
    codes[np.arange(64), largest] += 1024 - codes.sum(axis=1)
    assert np.array_equal(codes.astype(np.int64), itr.TABLE)

    # within the spec's quantization of 2^-10, the row fix-up included
    assert np.max(np.abs(itr.TABLE / 1024.0 - reference)) < 3 / 1024


def test_interpolator_table_delays_a_tone():
    """Each phase row delays a tone by its own fraction, to within the six-tap prototype's error."""
    from swr_model import itr

    n = np.arange(-2, 4)
    for frequency, limit in ((0.05, 0.01), (0.1, 0.03), (0.25, 0.015)):
        for phase in range(64):
            mu = (phase + 0.5) / 64
            response = np.sum(itr.TABLE[phase] / 1024.0 * np.exp(2j * np.pi * frequency * n))
            assert abs(response - np.exp(2j * np.pi * frequency * mu)) < limit
