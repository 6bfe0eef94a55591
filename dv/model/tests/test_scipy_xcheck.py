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
