import numpy as np
import pytest

from swr_model import channel, flt


def test_interpolator_bank_rows_sum_to_one():
    bank = flt.interp_bank()
    assert bank.shape == (64, 6)
    assert np.allclose(bank.sum(axis=1), 1.0)
    assert bank[0, 2] > 0.99


@pytest.mark.parametrize("eps", [-0.4, -0.1, 0.0, 0.2, 0.45])
def test_preamble_phase(eps):
    k = np.arange(8, 48)
    z = np.cos(np.pi * (k + eps - 0.5) / 2)
    assert flt.preamble_phase(z, 8) == pytest.approx(eps, abs=1e-9)


def test_train_equalizer_is_monic_and_fits():
    config = channel.ChannelConfig(snr_db=30.0)
    sector = channel.readback(config=config, rng=np.random.default_rng(3), data_len=6000)
    fir, target, mse = flt.train_equalizer(flt.ideal_samples(sector), sector.bits)
    assert target[0] == 1.0
    assert 0.5 < target[1] < 2.0
    assert mse < 0.05


def test_chain_locks_and_reads_at_maximum_offset():
    config = channel.ChannelConfig(snr_db=22.0, ppm=1000.0)
    settings = flt.calibrate(config)
    sector = channel.readback(config=config, rng=np.random.default_rng(4), data_len=8000)
    result = flt.FloatChain(settings).run(sector)
    _, _, errors, slips = flt.detect(result, sector)
    late = result.phase_error[result.label > 2000]
    assert slips == 0
    assert errors < 20
    assert np.sqrt(np.mean(late**2)) < 0.06


def test_acquisition_error_is_small_at_high_snr():
    errors = flt.acquisition_error(35.0, 1000.0, trials=8)
    assert np.sqrt(np.mean(errors**2)) < 0.03
