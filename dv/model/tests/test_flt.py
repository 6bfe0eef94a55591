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


@pytest.mark.parametrize("ppm,phase", [(1000.0, 0.3), (-1000.0, 0.8), (0.0, 0.55)])
def test_feed_forward_on_a_clean_preamble(ppm, phase):
    config = channel.ChannelConfig(noise=False, quantize=False, jitter_rms=0.0, ppm=ppm, phase=phase)
    sector = channel.readback(config=config, rng=np.random.default_rng(7), data_len=64)
    q, theta, drift, shift = flt.feed_forward(sector.adc / config.adc_peak, config.tau)
    assert abs(theta) <= 0.5
    assert drift == pytest.approx(config.tau - sector.tau_true, abs=1e-4)
    corrected = 160 * config.tau - shift
    assert np.min(np.abs(sector.bit_time - corrected)) < 0.02


@pytest.mark.parametrize("ppm,gain", [(1000.0, 0.8), (-1000.0, 0.8), (1000.0, 1.2), (-1000.0, 1.2)])
def test_feed_forward_ignores_a_gain_step_between_the_blocks(ppm, gain):
    config = channel.ChannelConfig(noise=False, quantize=False, jitter_rms=0.0, ppm=ppm, phase=0.4)
    sector = channel.readback(config=config, rng=np.random.default_rng(8), data_len=64)
    x = sector.adc / config.adc_peak
    flat = flt.feed_forward(x, config.tau)
    stepped = x.copy()
    stepped[80:] *= gain
    q, theta, drift, shift = flt.feed_forward(stepped, config.tau)
    assert (q, theta) == (flat[0], pytest.approx(flat[1]))
    assert drift == pytest.approx(flat[2], abs=2e-6)
    assert shift == pytest.approx(flat[3], abs=1e-3)
    assert drift == pytest.approx(config.tau - sector.tau_true, abs=1e-4)


def test_feed_forward_ratio_is_clipped():
    config = channel.ChannelConfig(noise=False, quantize=False, jitter_rms=0.0, ppm=500.0, phase=0.2)
    sector = channel.readback(config=config, rng=np.random.default_rng(9), data_len=64)
    x = sector.adc / config.adc_peak
    flat = flt.feed_forward(x, config.tau)
    loud = x.copy()
    loud[80:] *= 4.0
    _, _, drift, _ = flt.feed_forward(loud, config.tau)
    assert drift == pytest.approx(2.0 * flat[2], rel=0.02)


def test_acquisition_error_is_small_at_high_snr():
    errors = flt.acquisition_error(35.0, 1000.0, trials=8)
    assert np.sqrt(np.mean(errors**2)) < 0.03


def test_acquisition_meets_the_target_at_the_accuracy_snr():
    errors = flt.acquisition_error(channel.OPERATING_SNR_DB, 1000.0, trials=60)
    assert np.sqrt(np.mean(errors**2)) < 0.05


def test_lts_estimator_on_ideal_timing():
    """Per-class shifts read back through the calibrated FIR at the true bit centres."""
    calibration = flt.calibrate(channel.ChannelConfig(snr_db=30.0))
    shifts = np.array([0.0, 0.0, 0.0, 0.1, -0.08, 0.0, 0.0, 0.0])
    config = channel.ChannelConfig(snr_db=30.0, class_shift=tuple(shifts), phase=0.0, jitter_rms=0.0)
    rng = np.random.default_rng(3)
    estimates = np.zeros(8)
    for _ in range(2):
        sector = channel.readback(config=config, rng=rng, data_len=20000)
        z = flt.ideal_samples(sector)
        y = np.convolve(z, calibration.fir)[3:3 + len(z)]
        levels = 2.0 * sector.bits - 1.0
        estimates = flt.lts_sector(y, levels, sector.data.start, sector.data.stop, calibration.target, estimates)
    assert np.max(np.abs(estimates - shifts)) < 0.02
    assert estimates[1] + estimates[5] == pytest.approx(0.0, abs=1e-12)


@pytest.mark.parametrize("tau", [1.001, 1.45, 1.99])
@pytest.mark.parametrize("ppm", [1000.0, -1000.0])
def test_refined_frequency_on_a_clean_preamble(tau, ppm):
    config = channel.ChannelConfig(noise=False, quantize=False, jitter_rms=0.0, ppm=ppm, tau=tau, phase=0.3)
    sector = channel.readback(config=config, rng=np.random.default_rng(7), data_len=64)
    estimate = flt.refined_frequency(sector.adc / config.adc_peak, tau)
    assert estimate == pytest.approx(sector.tau_true - tau, abs=30e-6 * tau)


@pytest.mark.parametrize("ppm", [1000.0, -1000.0])
def test_chain_lands_the_refinement(ppm):
    """At the first block of instants from word U + 12 on, the instants move by the D term, and two blocks
    later the step changes by the refinement's frequency change."""
    tau = 1.45
    config = channel.ChannelConfig(noise=False, quantize=False, jitter_rms=0.0, ppm=ppm, tau=tau, phase=0.3)
    sector = channel.readback(config=config, rng=np.random.default_rng(7), data_len=64)
    result = flt.FloatChain(flt.FltConfig(tau=tau, lms_en=False, tgt_en=False)).run(sector)
    events = result.events
    low, high = max(1.0, tau - 2.0**-7), tau + 2.0**-7
    delta = min(max(tau + events["refined_estimate"], low), high) - min(max(tau - events["freq_estimate"], low), high)
    assert abs(delta) > 1e-4
    land = flt.LANES * (flt.refine_last_word(tau) + flt.FltConfig().refine_land_words)
    first = int(np.ceil(np.searchsorted(result.instants, land) / flt.LANES)) * flt.LANES
    assert events["refine_bit"] == np.searchsorted(result.instants, land - flt.LANES)
    spacing = np.diff(result.instants)
    assert spacing[first - 1] - spacing[first - 2] == pytest.approx(delta * (events["refine_bit"] - 168), abs=1e-9)
    assert spacing[first + 2 * flt.LANES] - spacing[first - 2] == pytest.approx(delta, abs=1e-9)
