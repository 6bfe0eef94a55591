"""Synthetic HAMR read channel.

The readback signal is a sum of erf steps, one per written transition, so an
isolated transition swings from -1 to +1 with a Gaussian derivative whose full
width at half maximum is PW50.

SNR is defined once for every test as ``20 log10(A / sigma)``, where A = 1 is the
peak amplitude of the isolated transition response (the settled level of a long
run, before asymmetry and ADC scaling) and sigma is the standard deviation of
the white Gaussian noise added to every ADC sample. In the ideal-target mode, A
is the amplitude of one NRZ symbol (+1 or -1) before the target.
"""

from dataclasses import dataclass, field

import numpy as np
from scipy.special import erf

from . import fixed

PREAMBLE_BITS = 192
PREAMBLE_PATTERN = (1, 1, 0, 0)
SAMPLES_PER_WORD = 8
ADC_WIDTH = 6
DEFAULT_SYNC = 0xE35A  # sent from bit 15 down to bit 0
DEFAULT_SYNC_LEN = 16
_ERF_SCALE = 2.0 * np.sqrt(np.log(2.0))

# The floating-point chain with Euclidean metrics reads the default channel at a
# BER of about 1e-3 here. flt.snr_for_ber(low=16, high=24, steps=8) crosses at
# 20.859 dB, so this point reads slightly more and is the stricter one.
OPERATING_SNR_DB = 20.83


# BITS AND CLASSES


def sync_bits(pattern=DEFAULT_SYNC, length=DEFAULT_SYNC_LEN):
    """Sync-mark bits in the order written, last bit from bit 0 of the pattern."""
    return np.array([(pattern >> (length - 1 - i)) & 1 for i in range(length)], dtype=np.int8)


def preamble_bits(count=PREAMBLE_BITS, pattern=PREAMBLE_PATTERN):
    return np.resize(np.array(pattern, dtype=np.int8), count)


def transition_classes(bits, history=()):
    """Class of the transition into each bit, or -1 where the bit repeats.

    Class = 4 * polarity + min(run, 4) - 1, where polarity is 0 for a rising
    transition (0 to 1) and 1 for a falling one, and run is the length of the run
    of equal bits that ends just before the transition. ``history`` holds the
    bits written before ``bits`` so that the first runs are known.
    """
    history = np.asarray(history, dtype=np.int8)
    stream = np.concatenate([history, np.asarray(bits, dtype=np.int8)])
    classes = np.full(len(stream), -1, dtype=np.int64)
    run = 1
    for k in range(1, len(stream)):
        if stream[k] != stream[k - 1]:
            polarity = 0 if stream[k] else 1
            classes[k] = 4 * polarity + min(run, 4) - 1
            run = 1
        else:
            run += 1
    classes[0] = -1
    return classes[len(history):]


# CHANNEL SETTINGS


@dataclass
class ChannelConfig:
    pw50: float = 2.0                # transition response width, in T
    jitter_rms: float = 0.08         # position jitter per transition, in T
    class_shift: tuple = (0.0,) * 8  # per transition class, in T, positive is late
    snr_db: float = 20.0
    tau: float = 1.001               # nominal T / Ts
    ppm: float = 0.0                 # bit rate above nominal, in ppm
    phase: float = None              # first bit centre in Ts, random when None
    asymmetry: float = 0.0           # x + asymmetry * x^2
    offset: float = 0.0              # baseline offset, in units of A
    amplitude_drift: float = 0.0     # relative amplitude change per bit, from the first bit on
    offset_drift: float = 0.0        # baseline change per bit, in units of A
    adc_peak: float = 20.0           # ADC codes for A
    adc_width: int = ADC_WIDTH
    sync_pattern: int = DEFAULT_SYNC
    sync_len: int = DEFAULT_SYNC_LEN
    preamble_len: int = PREAMBLE_BITS
    postamble_len: int = 64
    lead_samples: int = 0            # samples before the first preamble bit centre
    noise: bool = True
    quantize: bool = True


@dataclass
class Readback:
    adc: np.ndarray          # ADC codes, a multiple of 8 long
    bits: np.ndarray         # every written bit, preamble first
    bit_time: np.ndarray     # centre of each bit, in Ts from the first sample
    ideal: np.ndarray        # noiseless signal at each bit centre, in units of A
    analog: np.ndarray       # signal before the ADC, in units of A
    classes: np.ndarray      # transition class into each bit, -1 for none
    preamble: slice
    sync: slice
    data: slice
    postamble: slice
    tau_true: float
    sigma: float
    config: ChannelConfig = field(repr=False)

    @property
    def words(self):
        return self.adc.reshape(-1, SAMPLES_PER_WORD)

    @property
    def data_bits(self):
        return self.bits[self.data]

    def phase_of(self, bit_index):
        """Fractional sample position of a bit centre, in [0, 1)."""
        time = self.bit_time[bit_index]
        return time - np.floor(time)

    def bit_at(self, time):
        """Index of the bit whose centre is nearest to a time in Ts, as a float."""
        return (np.asarray(time) - self.bit_time[0]) / self.tau_true


# WAVEFORM


def step(t, pw50):
    return erf(_ERF_SCALE * np.asarray(t) / pw50)


def _waveform(times, nrz, edges, pw50_ts):
    """Signal at ``times`` for NRZ symbols with transitions at ``edges``.

    ``edges[k]`` is the transition into symbol k. Symbol 0 has no edge of its own
    and stands for every earlier bit, so it should be a history bit.
    """
    reach = int(np.ceil(3.0 * pw50_ts / np.median(np.diff(edges)))) + 2
    index = np.searchsorted(edges, times, side="right") - 1
    index = np.clip(index, 0, len(edges) - 1)
    offsets = np.arange(-reach + 1, reach + 1)
    nearby = np.clip(index[:, None] + offsets[None, :], 1, len(edges) - 1)
    unique = np.ones_like(nearby, dtype=bool)
    unique[:, 1:] = nearby[:, 1:] != nearby[:, :-1]

    # settled level before the window, then each edge in it
    first = np.clip(index - reach, 0, len(nrz) - 1)
    level = nrz[first].astype(np.float64)
    swing = 0.5 * (nrz[nearby] - nrz[nearby - 1]) * unique
    live = nearby > first[:, None]
    response = 1.0 + step(times[:, None] - edges[nearby], pw50_ts)
    return level + np.sum(swing * response * live, axis=1)


def write_sector(data_bits, config):
    """Preamble, sync mark, data and postamble, in the order written."""
    return np.concatenate(
        [
            preamble_bits(config.preamble_len),
            sync_bits(config.sync_pattern, config.sync_len),
            np.asarray(data_bits, dtype=np.int8),
            preamble_bits(config.postamble_len),
        ]
    )


def readback(data_bits=None, config=None, rng=None, data_len=4096, bits=None):
    """Sample one sector at the ADC.

    ``bits`` overrides the sector layout with a plain bit sequence, whose
    preamble, sync and postamble slices are then empty.
    """
    config = config or ChannelConfig()
    rng = rng if rng is not None else np.random.default_rng(0)
    if bits is None:
        if data_bits is None:
            data_bits = rng.integers(0, 2, data_len, dtype=np.int8)
        bits = write_sector(data_bits, config)
        sync_start = config.preamble_len
        data_start = sync_start + config.sync_len
        data_end = data_start + len(data_bits)
        layout = (
            slice(0, sync_start),
            slice(sync_start, data_start),
            slice(data_start, data_end),
            slice(data_end, len(bits)),
        )
    else:
        bits = np.asarray(bits, dtype=np.int8)
        layout = (slice(0, 0), slice(0, 0), slice(0, len(bits)), slice(len(bits), len(bits)))

    tau_true = config.tau / (1.0 + config.ppm * 1e-6)
    phase = config.phase
    if phase is None:
        phase = rng.uniform(0.0, 1.0)
    first_centre = config.lead_samples + phase

    # history bits continue the preamble backwards so the stream starts settled
    history_len = int(np.ceil(4 * config.pw50)) + 4
    period = len(PREAMBLE_PATTERN)
    pattern = np.array(PREAMBLE_PATTERN, dtype=np.int8)
    history = pattern[(np.arange(history_len) - history_len) % period]
    stream = np.concatenate([history, bits])
    nrz = 2.0 * stream - 1.0
    classes = transition_classes(stream)

    # transition times with per-class shift and jitter, in T from the first bit
    centre_in_t = np.arange(len(stream)) - history_len
    edges_t = centre_in_t - 0.5
    shift = np.where(classes >= 0, np.asarray(config.class_shift, dtype=np.float64)[classes], 0.0)
    jitter = rng.normal(0.0, config.jitter_rms, len(stream)) if config.jitter_rms else 0.0
    edges_t = edges_t + (shift + jitter) * (classes >= 0)
    edges_t[0] = edges_t[1] - 1.0

    to_ts = lambda t: first_centre + t * tau_true  # noqa: E731
    edges = to_ts(edges_t)
    bit_time = to_ts(centre_in_t[history_len:].astype(np.float64))

    # sample grid covers the last bit with two words of look-ahead
    last = bit_time[-1] + 3.0 * config.pw50 * tau_true
    count = int(np.ceil((last + 1) / SAMPLES_PER_WORD) + 2) * SAMPLES_PER_WORD
    times = np.arange(count, dtype=np.float64)
    pw50_ts = config.pw50 * tau_true
    clean = _waveform(times, nrz, edges, pw50_ts)
    ideal = _waveform(bit_time, nrz, edges, pw50_ts)

    # asymmetry, offset and noise, then the ADC
    elapsed = (times - first_centre) / tau_true
    clean = clean * (1.0 + config.amplitude_drift * elapsed)
    analog = clean + config.asymmetry * clean**2 + config.offset + config.offset_drift * elapsed
    sigma = 10.0 ** (-config.snr_db / 20.0)
    if config.noise:
        analog = analog + rng.normal(0.0, sigma, count)
    if config.quantize:
        adc = fixed.sat(np.floor(analog * config.adc_peak + 0.5).astype(np.int64), config.adc_width)
    else:
        adc = analog * config.adc_peak

    return Readback(
        adc=adc,
        bits=bits,
        bit_time=bit_time,
        ideal=ideal,
        analog=analog,
        classes=classes[history_len:],
        preamble=layout[0],
        sync=layout[1],
        data=layout[2],
        postamble=layout[3],
        tau_true=tau_true,
        sigma=sigma,
        config=config,
    )


# IDEAL TARGET


def ideal_target(bits, target=(1.0, 0.0, 0.0), snr_db=20.0, rng=None, history=(0, 0), frac_bits=None, width=None):
    """Target applied to NRZ symbols plus white noise, on the bit grid.

    With ``frac_bits`` and ``width`` the result is rounded half up and saturated to
    that signed format, otherwise it is returned as floats.
    """
    rng = rng if rng is not None else np.random.default_rng(0)
    stream = np.concatenate([np.asarray(history, dtype=np.int8), np.asarray(bits, dtype=np.int8)])
    nrz = 2.0 * stream - 1.0
    clean = np.convolve(nrz, np.asarray(target, dtype=np.float64))[: len(stream)][len(history):]
    noisy = clean + rng.normal(0.0, 10.0 ** (-snr_db / 20.0), len(clean))
    if frac_bits is None:
        return noisy
    return fixed.quantize(noisy, frac_bits, width)


def adc_words(adc):
    """ADC codes as adc_data integers, one per word."""
    adc = np.asarray(adc).reshape(-1, SAMPLES_PER_WORD)
    return [fixed.pack_adc(row) for row in adc]
