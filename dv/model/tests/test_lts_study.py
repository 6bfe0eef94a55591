import dataclasses
import sys
from pathlib import Path

import numpy as np
import pytest

from swr_model import channel, flt
from swr_model.lts_measure import tracking_error

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

import lts_study  # noqa: E402


@pytest.fixture(scope="module")
def calibration():
    return lts_study.settings()


def test_central_difference_reads_shifts_large_and_the_kernel_does_not(calibration):
    central, _ = lts_study.estimator_gain(calibration, 0.15, 0, sectors=1, bits=20000)
    kernel, _ = lts_study.estimator_gain(calibration, 0.15, 0, calibration.lts_kernel_delta, sectors=1, bits=20000)
    assert central > 1.03
    assert abs(kernel - 1.0) < 0.025


def test_calibrated_kernel_is_the_equalized_response(calibration):
    offsets, response = flt.shift_response(channel.ChannelConfig(snr_db=lts_study.SNR_DB), calibration)
    g = calibration.target
    kernel = np.array([1.0, 1.0 + g[1], g[1] + g[2], g[2]]) + np.array(calibration.lts_kernel_delta)
    assert np.allclose(kernel, response[(offsets >= -1) & (offsets <= 2)])
    # what lies outside bits i-1 to i+2 is small
    outside = response[(offsets < -2) | (offsets > 3)]
    assert np.max(np.abs(outside)) < 0.1


def test_design_tracks_a_run1_class_with_every_loop_on_and_drift():
    """Two 20,000-bit sectors with amplitude and baseline drifting at the stated rates."""
    config = lts_study.settings(**lts_study.DESIGN)
    shifts = (0.15, 0, 0, 0, 0, 0, 0, 0)
    drift = dict(amplitude_drift=0.05 / 40000, offset_drift=0.05 / 40000)
    history, state, syncs, fronts = lts_study.track(shifts, 305, config, sectors=2, bits=20000, **drift)
    error = tracking_error(history[-1], shifts)
    assert np.max(np.abs(error)) < 0.03
    gain_error, base_error = fronts[-1]
    assert gain_error < 0.02
    assert base_error < 0.02
    assert state.gain != config.gain and state.baseline != config.baseline


def test_sync_mark_sliced_on_its_own_bits_survives_a_run1_shift():
    config = lts_study.settings(**lts_study.DESIGN)
    rng = np.random.default_rng(8)
    tentative, known = [], []
    for _ in range(24):
        channel_config = channel.ChannelConfig(snr_db=lts_study.SNR_DB, class_shift=(0.15,) + (0.0,) * 7,
                                               phase=float(rng.uniform()))
        sector = channel.readback(None, channel_config, rng, data_len=64)
        result = flt.FloatChain(dataclasses.replace(config, lts_en=False)).run(sector)
        tentative.append(lts_study.sync_errors(result, sector))
        known.append(lts_study.sync_errors(result, sector, known=True))
    assert max(known) <= 2
    assert max(tentative) >= max(known)


def test_floored_lms_step_makes_the_run4_classes_read_late():
    """Two 20,000-bit sectors of the low-jitter channel with no shift, the drift four times a floored step's."""
    options = dict(lts_study.LOW_JITTER, tau=1.3)
    config = lts_study.settings(channel.ChannelConfig(**options), **lts_study.DESIGN)
    late = []
    for drift in (0.0, 4 * lts_study.FLOORED_LMS_DRIFT / (1024 * config.gain)):
        history, *_ = lts_study.track((0.0,) * 8, 315, dataclasses.replace(config, lms_drift=drift), sectors=2,
                                      bits=20000, **options)
        late.append(history[-1][[3, 7]])
    assert np.all(np.abs(late[0]) < 0.01)
    assert np.all(late[1] - late[0] > 0.015)


def test_detected_sector_changes_only_its_data_bits():
    rng = np.random.default_rng(9)
    sector = channel.readback(None, channel.ChannelConfig(snr_db=lts_study.SNR_DB), rng, data_len=2000)
    hard = 1 - sector.data_bits
    changed = lts_study.detected(sector, hard)
    assert np.array_equal(changed.bits[sector.data], hard)
    assert np.array_equal(changed.bits[:sector.data.start], sector.bits[:sector.data.start])
    assert np.array_equal(changed.classes, channel.transition_classes(changed.bits))
    assert np.array_equal(sector.bits[sector.data], 1 - hard)


def test_seed_part_floored_step_reads_the_run4_classes_late():
    """One seed, one case, two 40,000-bit sectors, the loop on the written bits and on the detector's decisions."""
    rows = lts_study.seed_variants()
    rows["floored, detector decisions"] = (lts_study.DESIGN, True, True)
    table = lts_study.run_seeds(rows, seeds=(401,), cases=("single_rise_run1",), sectors=2)
    unbiased = table["LMS step unbiased", "single_rise_run1"][0]
    floored = table["LMS step floored", "single_rise_run1"][0]
    detector = table["floored, detector decisions", "single_rise_run1"][0]
    assert np.all(floored[:, [3, 7]] - unbiased[:, [3, 7]] > 0.015)
    assert np.max(np.abs(floored - detector)) < 0.008
