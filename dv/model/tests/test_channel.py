import numpy as np
import pytest

from swr_model import channel


def pulse_sum(nrz, offsets, pw50):
    """Bit response superposition, independent of the channel's step sum."""
    total = np.zeros(len(offsets))
    for j, symbol in enumerate(nrz):
        distance = offsets - j
        total += symbol * 0.5 * (channel.step(distance + 0.5, pw50) - channel.step(distance - 0.5, pw50))
    return total


def quiet(**overrides):
    settings = dict(noise=False, jitter_rms=0.0, phase=0.0, tau=1.0, quantize=False)
    settings.update(overrides)
    return channel.ChannelConfig(**settings)


def test_sync_bits_order():
    assert list(channel.sync_bits(0b1000, 4)) == [1, 0, 0, 0]
    assert list(channel.sync_bits(0x1, 3)) == [0, 0, 1]


def test_transition_classes():
    bits = [0, 1, 1, 0, 0, 0, 1, 1, 1, 1, 1, 0]
    classes = channel.transition_classes(bits, history=[0, 0, 0])
    # 0->1 after run 4+, 1->0 after run 2, 0->1 after run 3, 1->0 after run 5
    assert list(classes) == [-1, 3, -1, 5, -1, -1, 2, -1, -1, -1, -1, 7]


def test_sector_layout():
    config = channel.ChannelConfig(sync_len=12, sync_pattern=0xABC, postamble_len=40)
    data = np.random.default_rng(3).integers(0, 2, 256)
    result = channel.readback(data, config, np.random.default_rng(4))
    assert len(result.bits) == 192 + 12 + 256 + 40
    assert list(result.bits[:8]) == [1, 1, 0, 0, 1, 1, 0, 0]
    assert list(result.bits[result.sync]) == list(channel.sync_bits(0xABC, 12))
    assert np.array_equal(result.data_bits, data)
    assert len(result.adc) % 8 == 0
    assert result.adc.min() >= -32 and result.adc.max() <= 31
    assert result.adc.dtype.kind == "i"
    assert result.bit_time[-1] + 16 < len(result.adc)


def test_noiseless_matches_pulse_response():
    rng = np.random.default_rng(5)
    bits = rng.integers(0, 2, 300)
    result = channel.readback(bits=bits, config=quiet(), rng=rng)
    history = [1, 1, 0, 0] * 4
    nrz = 2.0 * np.concatenate([history, bits]) - 1.0
    expected = pulse_sum(nrz, np.arange(300) + len(history), 2.0)
    # the pulse sum has no bits after the end and a shorter history
    inner = slice(12, 288)
    assert np.allclose(result.ideal[inner], expected[inner], atol=1e-9)
    assert np.allclose(result.analog[inner], expected[inner], atol=1e-9)


def test_long_run_settles_at_peak_amplitude():
    bits = [0] * 20 + [1] * 20
    result = channel.readback(bits=bits, config=quiet())
    assert result.ideal[10] == pytest.approx(-1.0, abs=1e-9)
    assert result.ideal[35] == pytest.approx(1.0, abs=1e-9)


def test_isolated_transition_moves_with_class_shift():
    bits = [0] * 24 + [1] * 24
    shift = [0.0] * 8
    shift[3] = 0.15  # rising after a run of 4+
    result = channel.readback(bits=bits, config=quiet(class_shift=tuple(shift)))
    for k, distance in ((24, 0.5 - 0.15), (23, -0.5 - 0.15), (25, 1.5 - 0.15)):
        assert result.ideal[k] == pytest.approx(float(channel.step(distance, 2.0)), abs=1e-9)


def test_frequency_offset_and_phase():
    config = quiet(tau=1.001, ppm=1000.0, phase=0.3, lead_samples=5)
    result = channel.readback(bits=np.zeros(1000, dtype=int), config=config)
    assert result.tau_true == pytest.approx(1.001 / 1.001)
    assert np.allclose(np.diff(result.bit_time), result.tau_true)
    assert result.bit_time[0] == pytest.approx(5.3)
    assert result.phase_of(0) == pytest.approx(0.3)
    assert result.bit_at(result.bit_time[77]) == pytest.approx(77.0)


def test_noise_level_follows_snr():
    rng = np.random.default_rng(6)
    bits = rng.integers(0, 2, 40000)
    clean = channel.readback(bits=bits, config=quiet(jitter_rms=0.0), rng=np.random.default_rng(7))
    noisy = channel.readback(bits=bits, config=quiet(noise=True, snr_db=14.0), rng=np.random.default_rng(7))
    sigma = np.std(noisy.analog - clean.analog)
    assert sigma == pytest.approx(10 ** (-14 / 20), rel=0.02)


def test_jitter_moves_transitions():
    rng = np.random.default_rng(8)
    bits = np.tile([0] * 12 + [1] * 12, 400)
    result = channel.readback(bits=bits, config=quiet(jitter_rms=0.05), rng=rng)
    # first bit after each rising edge reads erf at 0.5 T minus the jitter
    index = np.arange(len(bits))[1:][np.diff(bits) > 0] + 1
    inverse = np.array([inverse_step(v, 2.0) for v in result.ideal[index]])
    assert np.std(0.5 - inverse) == pytest.approx(0.05, rel=0.1)


def inverse_step(value, pw50):
    low, high = -3.0, 3.0
    for _ in range(60):
        middle = 0.5 * (low + high)
        if channel.step(middle, pw50) < value:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def test_asymmetry_offset_and_adc():
    bits = [0] * 20 + [1] * 20
    config = quiet(asymmetry=0.1, offset=0.05, quantize=True, adc_peak=20.0)
    result = channel.readback(bits=bits, config=config)
    assert result.adc[10] == round(20 * (-1 + 0.1 + 0.05))
    assert result.adc[35] == round(20 * (1 + 0.1 + 0.05))
    loud = channel.readback(bits=bits, config=quiet(quantize=True, adc_peak=40.0))
    assert loud.adc.max() == 31 and loud.adc.min() == -32


def test_ideal_target():
    rng = np.random.default_rng(9)
    bits = rng.integers(0, 2, 500)
    target = (1.0, 0.8, 0.2)
    clean = channel.ideal_target(bits, target, snr_db=200.0, history=(1, 0))
    nrz = 2.0 * np.concatenate([[1, 0], bits]) - 1.0
    expected = nrz[2:] + 0.8 * nrz[1:-1] + 0.2 * nrz[:-2]
    assert np.allclose(clean, expected, atol=1e-6)
    codes = channel.ideal_target(bits, target, snr_db=200.0, history=(1, 0), frac_bits=4, width=8)
    assert np.array_equal(codes, np.clip(np.floor(expected * 16 + 0.5), -128, 127))


def test_adc_words():
    words = channel.adc_words([1, -1, 0, 0, 0, 0, 0, 31] * 2)
    assert len(words) == 2
    assert words[0] & 0x3F == 1
    assert (words[0] >> 6) & 0x3F == 0x3F
    assert words[0] >> 42 == 31
