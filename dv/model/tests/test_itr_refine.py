import math
import sys
from pathlib import Path

import numpy as np
import pytest

from swr_model import channel, flt, itr
from test_itr import bank, ctl, sample_words

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tests" / "itr_unit"))
import itr_ref  # noqa: E402

TAUS = (1.0, 1.2, 1.45, 1.99)
OFFSETS = (1000, -1000)
WORDS = 64


def tau30_of(tau):
    return int(round(tau * 2**30))


def ppm(value, tau30):
    """A step in 2^-30 sample per bit as ppm of the nominal bit period."""
    return value / tau30 * 1e6


def preamble(tau, offset, seed, noisy, words=WORDS, length=channel.PREAMBLE_BITS):
    """Front-end samples of a sector's start, ADC codes times four.

    They are noiseless and unquantized, or on the default channel at the operating SNR.
    """
    if noisy:
        config = channel.ChannelConfig(snr_db=channel.OPERATING_SNR_DB, tau=tau, ppm=offset, preamble_len=length)
    else:
        config = channel.ChannelConfig(tau=tau, ppm=offset, noise=False, quantize=False, jitter_rms=0.0,
                                       preamble_len=length)
    sector = channel.readback(config=config, rng=np.random.default_rng(seed), data_len=64)
    x = np.clip(np.floor(4 * sector.adc + 0.5), -128, 127).astype(int)[:8 * words]
    return sector, x


def line_fit(x, tau30, last):
    """Step change that matches a least-squares line through the unwrapped word phases, in 2^-30 sample per bit."""
    tau = tau30 / 2**30
    c = flt.word_correlations(np.asarray(x, dtype=np.float64), tau, itr.REFINE_FIRST_WORD, last)
    slope = np.polyfit(np.arange(len(c)), np.unwrap(np.angle(c)), 1)[0]
    return -slope * tau**2 / (4 * math.pi) * 2**30


def refined(x, tau30, acq=(3, 0), words=None):
    model = itr.Itr([bank(tau=tau30 / 2**30, acq=acq)] * 3)
    model.run(words or sample_words(x))
    return model


def traced(model):
    """Records D and freq after every edge."""
    trace = {}
    original = model._edge

    def edge(cycle):
        original(cycle)
        trace[cycle] = (model.D, model.freq)

    model._edge = edge
    return trace


# WINDOW AND TABLE


def test_window_end_over_tau():
    seen = set()
    for tau30 in list(range(1 << 30, 1 << 31, 1 << 19)) + [(1 << 31) - 1]:
        last = itr.refinement_last_word(tau30)
        tau = tau30 / 2**30
        seen.add(last)
        assert 8 * last + 7 < 184 * tau, f"tau {tau}: word {last} reaches preamble bit 184"
        assert 8 * (last + 2) > 184 * tau, f"tau {tau}: a whole word more fits"
        assert last - 1 in itr.MOMENT_GAIN
    assert min(seen) == 22 and max(seen) == 44
    assert seen == set(range(22, 45))


def test_moment_gain_table():
    gains = [itr.MOMENT_GAIN[n] for n in range(21, 44)]
    assert all(0 < g < 1 << 17 for g in gains)
    assert all(a > b for a, b in zip(gains, gains[1:]))


def test_moment_gain_matches_the_generated_table():
    sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "rtl" / "gen"))
    import swr_itr_kn

    assert swr_itr_kn.table() == itr.MOMENT_GAIN


@pytest.mark.parametrize("words", [21, 30, 43])
@pytest.mark.parametrize("turn", [-0.015, -0.004, 0.0, 0.006, 0.012])
def test_estimate_of_a_turning_tone(words, turn):
    """Word correlations that turn by ``turn`` radians a word give f2 = -turn tau^2 / (4 pi).

    The estimate must match a floating-point first moment within the reciprocal table's error.
    """
    tau30 = tau30_of(1.3)
    phase = 0.7
    c = [130000 * np.exp(1j * (phase + turn * v)) for v in range(words)]
    parts = [(int(round(v.real)), int(round(v.imag))) for v in c]
    total, running = [0, 0], [0, 0]
    for part in parts:
        total = [t + p for t, p in zip(total, part)]
        running = [r + t for r, t in zip(running, total)]
    moment = [(words + 1) * t - 2 * r for t, r in zip(total, running)]
    result = itr.refinement_estimate(total, moment, words, tau30)
    expected = -turn * (tau30 / 2**30) ** 2 / (4 * math.pi) * 2**30
    product = complex(*moment) * complex(*total).conjugate()
    slope = 6 * product.imag / ((words * words - 1) * abs(complex(*total)) ** 2)
    first_moment = -slope * (tau30 / 2**30) ** 2 / (4 * math.pi) * 2**30
    assert result["ok"]
    assert abs(result["estimate"] - first_moment) <= 0.02 * abs(first_moment) + 2**30 * 5e-6
    assert result["estimate"] == pytest.approx(expected, abs=0.03 * abs(expected) + 2**30 * 1e-5)


def test_estimate_needs_a_window_sum_of_two_to_the_fourteen():
    assert not itr.refinement_estimate([(1 << 14) - 1, -(1 << 14) + 1], [5000, 5000], 21, 1 << 30)["ok"]
    assert itr.refinement_estimate([-(1 << 14), 0], [5000, 5000], 21, 1 << 30)["ok"]


def test_estimate_at_the_largest_window_sum():
    """S at the s24 limit in both parts and C at its s28 limit stay in s17, s20, s38 and u34."""
    total = [-(1 << 23), -(1 << 23)]
    for moment in ([(1 << 27) - 1, -(1 << 27)], [0, 0]):
        result = itr.refinement_estimate(total, moment, 43, tau30_of(1.99))
        assert all(-(1 << 16) <= v < 1 << 16 for v in result["s"])
        assert all(-(1 << 19) <= v < 1 << 19 for v in result["c"])
        assert -(1 << 37) <= result["q"] < 1 << 37 and result["magnitude"] < 1 << 34
        assert -(1 << 25) <= result["p"] < 1 << 25


# ESTIMATE AGAINST A LINE FIT


@pytest.mark.parametrize("tau", TAUS)
@pytest.mark.parametrize("offset", OFFSETS)
def test_noiseless_preamble_against_a_line_fit(tau, offset):
    tau30 = tau30_of(tau)
    for seed in range(6):
        sector, x = preamble(tau, offset, seed, noisy=False)
        model = refined(x, tau30)
        refinement = model.refinements[-1]
        assert refinement["state"] == "landed"
        fit = line_fit(x, tau30, refinement["words"] + 1)
        truth = (sector.tau_true - tau30 / 2**30) * 2**30
        estimate = refinement["estimate"]
        assert refinement["f2"] == itr.fsat(estimate, tau30)
        assert abs(ppm(estimate - fit, tau30)) < 40, f"seed {seed}: {ppm(estimate - fit, tau30):.1f} ppm from the fit"
        assert abs(ppm(estimate - truth, tau30)) < 120, f"seed {seed}: {ppm(estimate - truth, tau30):.1f} ppm off"


@pytest.mark.parametrize("tau", TAUS)
@pytest.mark.parametrize("offset", OFFSETS)
def test_noisy_preamble_against_a_line_fit(tau, offset):
    """Default channel at the operating SNR: the fixed-point estimate errs about as much as the line fit."""
    tau30 = tau30_of(tau)
    apart, fixed_error, fit_error = [], [], []
    for seed in range(100, 124):
        sector, x = preamble(tau, offset, seed, noisy=True)
        refinement = refined(x, tau30).refinements[-1]
        fit = line_fit(x, tau30, refinement["words"] + 1)
        truth = (sector.tau_true - tau30 / 2**30) * 2**30
        apart.append(ppm(refinement["estimate"] - fit, tau30))
        fixed_error.append(ppm(refinement["estimate"] - truth, tau30))
        fit_error.append(ppm(fit - truth, tau30))
    rms = [float(np.sqrt(np.mean(np.square(v)))) for v in (apart, fixed_error, fit_error)]
    assert rms[0] < 80, f"RMS {rms[0]:.0f} ppm from the fit"
    assert rms[1] < 1.15 * rms[2] and rms[1] < 350, f"RMS error {rms[1]:.0f} ppm, the fit's {rms[2]:.0f} ppm"


# LANDING


@pytest.mark.parametrize("tau,offset", [(1.0, -1000), (1.2, 1000), (1.45, -1000), (1.99, 1000)])
def test_landing_edge_and_terms(tau, offset):
    """dF and the D term land at the end of c_U + 13, with B the bit count at the end of c_U + 12."""
    tau30 = tau30_of(tau)
    _, x = preamble(tau, offset, 5, noisy=True)
    model = itr.Itr([bank(tau=tau, acq=(3, 0))] * 3)
    trace = traced(model)
    model.run(sample_words(x))
    refinement = model.refinements[-1]
    last = itr.refinement_last_word(tau30)
    assert refinement["state"] == "landed" and refinement["word_cycle"] == last
    edge = last + itr.REFINE_LANDING
    assert refinement["edge"] == edge
    bits = sum(1 for instant in model.instants if instant.decision <= edge - 1)
    assert refinement["first_bit"] == bits

    assert refinement["f1"] == model.loaded_freq == itr.fsat(model.acq[0]["fest"], tau30)
    delta = refinement["f2"] - refinement["f1"]
    assert refinement["delta"] == delta
    assert refinement["step"] == itr.sat((delta * max(bits - 168, 0)) >> 6, 27)
    assert trace[edge][1] - trace[edge - 1][1] == delta
    assert all(trace[c][1] == trace[edge][1] for c in range(edge, max(trace)))
    preamble_step = sum(-((u["error"] << 14) >> 3) for u in model.updates if u["edge"] == edge)
    assert trace[edge][0] == itr.sat(preamble_step + refinement["step"], 27)


# SKIP RULES


def erased_words(x, erased):
    words = sample_words(x)
    for index in erased:
        cycle, control, samples = words[index]
        words[index] = (cycle, dict(control, erase=0x10), samples)
    return words


@pytest.mark.parametrize("word,load,state", [
    (15, False, "skipped"),     # block B, words 13 to 21 at tau 1.2
    (21, False, "skipped"),
    (22, True, "skipped"),      # window only
    ("U", True, "skipped"),
    ("U+1", True, "landed"),
])
def test_erasure(word, load, state):
    tau30 = tau30_of(1.2)
    last = itr.refinement_last_word(tau30)
    index = {"U": last, "U+1": last + 1}.get(word, word)
    _, x = preamble(1.2, 1000, 7, noisy=True)
    model = refined(x, tau30, words=erased_words(x, [index]))
    assert (model.loaded_freq is not None) == load
    assert model.refinements[-1]["state"] == state


def test_skipped_without_the_load():
    _, x = preamble(1.2, -1000, 8, noisy=True)
    model = refined(x, tau30_of(1.2), acq=(0, 0))
    assert model.refinements[-1]["state"] == "skipped" and model.freq == 0


def test_skipped_when_the_window_sum_is_small():
    """The pattern turns by half a cycle in word 12 at tau 1.0.

    The halves of the window then cancel, while block A still passes the load's amplitude check.
    """
    tau30 = 1 << 30
    n = np.arange(8 * WORDS)
    sign = np.where(n < 96, 1, -1) * (n // 8 != 12)
    x = np.round(60 * sign * np.cos(2 * np.pi * (n / 4 - 0.125) + 0.4)).astype(int)
    model = refined(x, tau30)
    refinement = model.refinements[-1]
    assert model.acq[0]["m2"] >= itr.MIN_M2 and model.loaded_freq is not None
    assert refinement["m"] < itr.REFINE_MIN_M and refinement["state"] == "skipped"


# ZERO-PHASE START AND CLOSE


def gated(x, gate_from, gate_words):
    """The samples with a servo gate from word ``gate_from`` on for ``gate_words`` words, and the words after it."""
    rows = x.reshape(-1, 8)
    words = [(i, ctl(sos=int(i == 0), bank_load=int(i == 0)), list(map(int, row)))
             for i, row in enumerate(rows[:gate_from])]
    words += [(gate_from + i, ctl(servo=1), [0] * 8) for i in range(gate_words)]
    after = rows[gate_from:gate_from + WORDS]
    words += [(gate_from + gate_words + i, ctl(), list(map(int, row))) for i, row in enumerate(after)]
    return words, np.concatenate(after)


@pytest.mark.parametrize("gate_from,gate_words", [(20, 3), (22, 1), (24, 3), (24, 14)])
def test_servo_gate_in_the_preamble(gate_from, gate_words):
    """Before word U (22 at tau 1.0) no refinement starts. After it the one in flight is dropped by the
    zero-phase start, or lands during the gate and is cleared. The new epoch matches a sector that starts there."""
    tau30 = 1 << 30
    _, x = preamble(1.0, -1000, 9, noisy=True, words=gate_from + WORDS, length=3 * channel.PREAMBLE_BITS)
    words, after = gated(x, gate_from, gate_words)
    model = refined(x, tau30, words=words)
    fresh = refined(after, tau30)
    states = [r["state"] for r in model.refinements]
    if gate_from <= 22:
        assert states == ["landed"]
    elif gate_words < 10:
        assert states == ["dropped", "landed"]
    else:
        assert states == ["landed", "landed"]
    assert model.freq == fresh.freq and model.D == fresh.D
    start = [index for index, instant in enumerate(model.instants) if instant.acq_bit == 0][-1]
    assert [i.z for i in model.instants[start:]] == [i.z for i in fresh.instants]


@pytest.mark.parametrize("delay", range(0, 15))
def test_close_before_the_landing(delay):
    """Read gate falls ``delay`` cycles after word U. The refinement lands as any update in flight, so the
    snapshot holds dF once the landing edge is before the close word's cycle. At a delay of 6 that depends
    on whether the flush forms one word or two."""
    tau30 = tau30_of(1.2)
    last = itr.refinement_last_word(tau30)
    _, x = preamble(1.2, 1000, 10, noisy=True)
    rows = x.reshape(-1, 8)
    stop = last + delay
    words = [(i, ctl(sos=int(i == 0), bank_load=int(i == 0), snap_en=1), list(map(int, row)))
             for i, row in enumerate(rows[:stop])]
    words.append((stop, ctl(abort=1, empty=1, snap_en=1), [0] * 8))
    model = refined(x, tau30, words=words)
    close = next(w for w in model.output if w["ctl"]["close"])
    (snapshot,) = model.snapshots
    if delay == 0:
        assert model.refinements == []
        assert snapshot["freq"] == model.loaded_freq
        return
    refinement = model.refinements[-1]
    assert refinement["state"] == "landed"
    landed = refinement["edge"] <= close["cycle"] - 1
    assert snapshot["freq"] == model.loaded_freq + (refinement["delta"] if landed else 0)
    if delay != 6:
        assert landed == (delay > 6)


# UNIT REFERENCE


@pytest.mark.parametrize("tau", TAUS)
def test_unit_reference_agrees(tau):
    """The unit testbench's reference gives the chain model's samples and integrator through the landing."""
    tau30 = tau30_of(tau)
    for offset in OFFSETS:
        _, x = preamble(tau, offset, 11, noisy=True)
        model = refined(x, tau30, acq=(2, 8))
        reference = itr_ref.Itr(tau30, acq_kp=2, acq_ki=8)
        for row in x.reshape(-1, 8):
            reference.push(row)
        reference.wait(20)
        refinement = model.refinements[-1]
        assert refinement["state"] == "landed" and reference.refinement["step"] == refinement["step"]
        assert [i.z for i in model.instants] == reference.z[:len(model.instants)]
        assert model.freq == reference.freq
