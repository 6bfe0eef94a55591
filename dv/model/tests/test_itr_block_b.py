import math
import sys
from pathlib import Path

import numpy as np
import pytest

from swr_model import channel, flt, itr
from test_itr import bank, block_sums, sample_words

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tests" / "itr_unit"))
import itr_ref  # noqa: E402

STEPS = range(18, 37)
OFFSETS = (1000, -1000)


def step_ends(last):
    """Lowest and highest tau16 whose block B ends at word ``last``."""
    low = max(1 << 16, -(-(last + 1) * 2**19 // 152))
    high = min((1 << 17) - 1, -(-(last + 2) * 2**19 // 152) - 1)
    return low, high


def edge_taus(last):
    """tau30 at the bottom of the step's lowest tau16 bucket and the top of its highest."""
    low, high = step_ends(last)
    return (low << 14, (high << 14) + (1 << 14) - 1)


def preamble_words(tau30, ppm, seed, words):
    config = channel.ChannelConfig(snr_db=24.0, tau=tau30 / 2**30, ppm=ppm, jitter_rms=0.02)
    sector = channel.readback(config=config, rng=np.random.default_rng(seed), data_len=64)
    return np.clip(4 * sector.adc, -128, 127).astype(int)[:8 * words]


# PLACEMENT


@pytest.mark.parametrize("last", STEPS)
def test_words_at_the_step_edges(last):
    first = max(13, last - 9)
    for tau30 in edge_taus(last):
        plan = itr.block_b_words(tau30)
        assert (plan.first, plan.last) == (first, last)
        assert (plan.ratio_first, plan.ratio_last) == (last - 5, last - 2)
        assert plan.gain == itr.BLOCK_GAINS[last - 18]
        assert itr_ref.block_b_ends(tau30) == (first, last)
        block = flt.block_b_samples(tau30 / 2**30)
        assert block == (8 * first, 8 * last + 8)
        assert flt.ratio_samples(block) == (8 * (last - 5), 8 * (last - 1))

    # one LSB of tau30 below the step still ends a word earlier
    below = edge_taus(last)[0] - 1
    if last > 18:
        assert itr.block_b_words(below).last == last - 1
        assert itr_ref.block_b_ends(below)[1] == last - 1
    else:
        assert below < 1 << 30


def test_steps_cover_the_range_of_tau():
    assert step_ends(18)[0] == 1 << 16 and step_ends(36)[1] == (1 << 17) - 1
    assert step_ends(19)[0] == 68986
    for last in STEPS[1:]:
        assert step_ends(last)[0] == step_ends(last - 1)[1] + 1


def test_ratio_words_and_block_start_leave_time_for_the_weights():
    for last in STEPS:
        plan = itr.block_b_words(edge_taus(last)[0])
        assert 13 <= plan.first <= plan.ratio_first and plan.ratio_last == plan.last - 2
        assert plan.last - plan.first + 1 <= 10


def test_gain_table_against_its_formula():
    assert len(itr.BLOCK_GAINS) == 19 and itr_ref.KB == list(itr.BLOCK_GAINS)
    for index, gain in enumerate(itr.BLOCK_GAINS):
        last = 18 + index
        first = max(13, last - 9)
        length = last - first + 1
        span = 4 * (first + last) - 24
        assert gain == itr.rha(2**24 * (2 / math.pi) * (24 / (8 * length)) / span)
        assert 0 < gain < 1 << 16
    assert itr.BLOCK_GAINS[0] == itr.rha(2**24 * (2 / math.pi) * (24 / 48) / 100)


def test_gains_fit_their_widths_at_every_tau():
    for tau16 in range(1 << 16, 1 << 17):
        gain = itr.block_b_words(tau16 << 14).gain
        tt = (tau16 * tau16) >> 16
        te = 160 * tt - ((55 * tau16) >> 1)
        assert (tt * gain) >> 20 < 1 << 14 and (te * gain) >> 26 < 1 << 15


def test_tau_below_the_first_step_keeps_words_13_to_18():
    for tau16 in range(1 << 16, 68986):
        plan = itr.block_b_words(tau16 << 14)
        assert (plan.first, plan.last, plan.ratio_first, plan.ratio_last) == (13, 18, 13, 16)
        assert plan.gain == 53404
    assert itr.block_b_words(68986 << 14).last == 19


@pytest.mark.parametrize("tau30", [round(1.001 * 2**30), (68985 << 14) + (1 << 14) - 1])
def test_sums_below_the_first_step_are_over_words_13_to_18(tau30):
    x = preamble_words(tau30, -1000, 3, 28)
    model = itr.Itr([bank(tau=tau30 / 2**30, acq=(3, 0))] * 3)
    model.run(sample_words(x))
    _, sums = block_sums(x, tau30, 13, 18, 13, 16)
    (load,) = model.acq
    assert [load["sf"], load["ss"], load["sr"]] == sums


@pytest.mark.parametrize("tau", [1.2, 1.45, 1.99])
def test_sums_over_the_placed_words(tau):
    tau30 = round(tau * 2**30)
    plan = itr.block_b_words(tau30)
    x = preamble_words(tau30, 1000, 4, plan.last + 8)
    model = itr.Itr([bank(tau=tau, acq=(3, 0))] * 3)
    model.run(sample_words(x))
    result, sums = block_sums(x, tau30, plan.first, plan.last, plan.ratio_first, plan.ratio_last)
    (load,) = model.acq
    assert load["block_b"] == plan and [load["sf"], load["ss"], load["sr"]] == sums
    assert load["fest"] == (-itr.ratio_reciprocal(sums[2]) * sums[0]) >> 5
    assert result["gain_f"] == (((tau30 >> 14) ** 2 >> 16) * plan.gain) >> 20


# LOAD DEADLINE


@pytest.mark.parametrize("last", STEPS)
@pytest.mark.parametrize("ppm", OFFSETS)
def test_load_deadline_at_the_step_edges(last, ppm):
    """Block B's last word enters at least three cycles before the load, at both ends of the step."""
    for end, tau30 in enumerate(edge_taus(last)):
        x = preamble_words(tau30, ppm, 100 + last + end, last + 8)
        model = itr.Itr([bank(tau=tau30 / 2**30, acq=(3, 0))] * 3)
        model.run(sample_words(x))
        (load,) = model.acq
        assert load["block_b"].last == last
        assert model.load_cycle >= load["last_cycle"] + 3, f"tau30 {tau30}: load in cycle {model.load_cycle}"
        assert 153 <= model.load_first_bit <= 160
        assert model.loaded_freq is not None

        reference = itr_ref.Itr(tau30, acq_kp=3)
        for row in x.reshape(-1, 8):
            reference.push(row)
        assert reference.loaded and reference.load_cycle >= reference.block_b_cycle + 3


# FLOATING POINT


# Above tau 1.0 block A's 24 samples are not whole periods of the 2T tone, so a
# noiseless preamble leaves a drift bias of up to about 330 ppm (at tau 1.45).
@pytest.mark.parametrize("tau", [1.1, 1.2, 1.45, 1.7, 1.99])
@pytest.mark.parametrize("ppm", OFFSETS)
def test_float_feed_forward_on_a_clean_preamble(tau, ppm):
    for phase in (0.1, 0.45, 0.8):
        config = channel.ChannelConfig(noise=False, quantize=False, jitter_rms=0.0, tau=tau, ppm=ppm, phase=phase)
        sector = channel.readback(config=config, rng=np.random.default_rng(7), data_len=64)
        _, _, drift, shift = flt.feed_forward(sector.adc / config.adc_peak, tau)
        assert drift == pytest.approx(tau - sector.tau_true, abs=4e-4 * tau)
        corrected = 160 * tau - shift
        assert np.min(np.abs(sector.bit_time - corrected)) < 0.03 * tau


def test_float_gain_step_after_the_ratio_words_is_not_removed():
    tau = 1.2
    config = channel.ChannelConfig(noise=False, quantize=False, jitter_rms=0.0, tau=tau, ppm=1000.0, phase=0.6)
    sector = channel.readback(config=config, rng=np.random.default_rng(8), data_len=64)
    x = sector.adc / config.adc_peak
    start, stop = flt.block_b_samples(tau)
    flat = flt.feed_forward(x, tau)
    before, after = x.copy(), x.copy()
    before[start:] *= 1.2
    after[stop - 16:] *= 1.2
    assert flt.feed_forward(before, tau)[2] == pytest.approx(flat[2], abs=2e-6)
    assert abs(flt.feed_forward(after, tau)[2] - flat[2]) > 5e-6


def noiseless_bias(tau, block_a=(16, 40), block_b=None):
    """Mean phase error at bit 160 of the floating-point feed-forward over noiseless preambles, in T."""
    errors = []
    for phase in np.linspace(0.0, 1.0, 24, endpoint=False):
        for ppm in OFFSETS:
            config = channel.ChannelConfig(noise=False, quantize=False, jitter_rms=0.0, tau=tau, ppm=ppm, phase=phase)
            sector = channel.readback(config=config, rng=np.random.default_rng(7), data_len=64)
            _, _, _, shift = flt.feed_forward(sector.adc / config.adc_peak, tau, block_a, block_b)
            bit = (160 * tau - shift - sector.bit_time[0]) / sector.tau_true
            errors.append(bit - np.round(bit))
    return float(np.mean(errors))


def test_float_bias_at_tau_1_1_comes_from_part_half_periods():
    """Block A's 24 samples and block B's 56 are not whole half periods of the 2T tone (2 tau samples) at
    tau 1.1, so the tone's image leaks into both correlations. Blocks of 22 and 55 samples remove the bias."""
    assert noiseless_bias(1.1) < -0.009
    assert abs(noiseless_bias(1.1, (16, 38), (104, 159))) < 0.002
    assert abs(noiseless_bias(1.2)) < 0.002
