import math

import numpy as np
import pytest

from swr_model import ddnp, det, sova_float
from swr_model import det_stream as ds

TARGET = (154, 38)  # g1 = 0.60, g2 = 0.15


def run_model(banks, plans, rng, **options):
    model = det.DetModel(banks)
    for cycle, (word, sync) in enumerate(ds.schedule(plans, rng, **options)):
        model.step(cycle, word, sync)
    return model.finish()


def data_of(out, seq):
    words = [o for o in out if o["ctl"]["seq"] == seq and not o["ctl"]["close"]]
    hard = np.concatenate([o["hard"] for o in words]) if words else np.zeros(0, int)
    llr = np.concatenate([o["llr"] for o in words]) if words else np.zeros(0, int)
    return words, hard, llr


def bits_delivered(plan):
    start = plan.preamble_bits + ds.SYNC_LENGTH
    return 8 * sum(1 for ctl, _ in plan.words if not ctl.get("empty")) - start


# TABLE CONSTRUCTION


def test_log_variance():
    assert ddnp.log_variance(8) == 55
    # Only three bits below the leading one are used, so lvar is up to 16 ln(9/8) high
    for ivar in range(1, 256):
        error = ddnp.log_variance(ivar) - 16 * math.log(256 / ivar)
        assert -0.5 <= error <= 16 * math.log(9 / 8) + 0.5


def older_run_class(bits_oldest_first, position):
    """Class of the transition into bits[position] by the rule of the LTS chapter."""
    level = bits_oldest_first[position - 1]
    run = 0
    for index in range(position - 1, max(position - 5, -1), -1):
        if bits_oldest_first[index] != level:
            break
        run += 1
    polarity = 0 if bits_oldest_first[position] else 1
    return 4 * polarity + min(run, 4) - 1


@pytest.mark.parametrize("pattern", range(32))
def test_shift_weights_average_the_hidden_classes(pattern):
    est = [3, -7, 11, -13, 17, -19, 23, -29]
    pattern_oldest_first = [(pattern >> age) & 1 for age in range(4, -1, -1)]
    terms = ddnp.shift_terms(pattern, est)
    for q in range(4):
        position = 4 - q  # index of bit k-q in the oldest-first list
        if pattern_oldest_first[position] == pattern_oldest_first[position - 1]:
            assert terms[q] == 0
            continue
        total = 0
        for older in range(16):
            extended = [(older >> i) & 1 for i in range(3, -1, -1)] + pattern_oldest_first
            total += est[older_run_class(extended, position + 4)]
        sign = 1 if pattern_oldest_first[position] else -1
        assert terms[q] * 16 == sign * 8 * total


def test_spec_example_pattern():
    est = [0, 0, 40, 24, 0, 0, 0, 0]
    assert ddnp.shift_terms(0b00011, est)[1] == 4 * 40 + 4 * 24


def test_ideal_means_and_euclidean_metric():
    table = ddnp.Table([ddnp.default_entry() for _ in range(32)], *TARGET, [0] * 8)
    g1, g2 = TARGET[0] / 256, TARGET[1] / 256
    for pattern in range(32):
        a = [2 * ((pattern >> age) & 1) - 1 for age in range(5)]
        for j in range(3):
            ideal = a[j] + g1 * a[j + 1] + g2 * a[j + 2]
            assert abs(table.means[j, pattern] - 64 * ideal) <= 0.5
    rng = np.random.default_rng(2)
    y = rng.integers(-128, 128, (200, 3))
    metric = table.bm2(y[:, 0], y[:, 1], y[:, 2])
    mean = table.means[0] / 64.0
    error = np.clip(y[:, :1] / 16.0 - mean[None, :], -127 / 16, 127 / 16)
    expected = np.minimum(1023, 16 * (error ** 2) + 55)
    assert np.all(np.abs(metric - expected) <= 1.0 + np.abs(error))


def test_predictor_metric_against_float():
    rng = np.random.default_rng(4)
    entries = ds.random_entries(rng)
    est = [int(v) for v in rng.integers(-30, 31, 8)]
    table = ddnp.Table(entries, *TARGET, est)
    y = rng.integers(-40, 41, (300, 3))
    metric = table.bm2(y[:, 0], y[:, 1], y[:, 2])
    w1 = np.array([e["w1"] for e in entries]) / 128
    w2 = np.array([e["w2"] for e in entries]) / 128
    means = table.means / 64.0
    error = (y[:, :1] / 16 - means[0]) - w1 * (y[:, 1:2] / 16 - means[1]) - w2 * (y[:, 2:] / 16 - means[2])
    error = np.clip(error, -127 / 16, 127 / 16)
    ivar = np.array([e["ivar"] for e in entries]) / 8
    lvar = np.array([e["lvar"] for e in entries])
    expected = np.minimum(1023, 16 * error ** 2 * ivar + lvar)
    # e is rounded to 1/16 and c to 1/64, which moves the metric by up to 1.25 ivar |e|
    assert np.all(np.abs(metric - expected) <= 1.5 + 1.25 * ivar * np.abs(error))


def test_radix4_set_is_sum_of_radix2():
    rng = np.random.default_rng(8)
    table = ddnp.Table(ds.random_entries(rng), *TARGET, [0] * 8)
    y = [int(v) for v in rng.integers(-60, 61, 4)]
    for zero_info in range(4):
        metrics = table.bm4(y, zero_info)
        for index in range(64):
            first = 0 if zero_info & 1 else table.bm2(y[2], y[1], y[0])[index >> 1]
            second = 0 if zero_info & 2 else table.bm2(y[3], y[2], y[1])[index & 31]
            assert metrics[index] == first + second
        assert metrics.max() <= 2046


# DETECTOR


def test_noiseless_sector_decodes_error_free():
    rng = np.random.default_rng(1)
    banks = [ds.make_bank(48, 0, TARGET)] * 3
    plan = ds.build_sector(ds.SectorPlan(48, bank=0, seq=5, bank_load=1, target=TARGET), rng)
    out, closes, _, _ = run_model(banks, [plan], rng)
    words, hard, llr = data_of(out, 5)
    start = plan.preamble_bits + ds.SYNC_LENGTH
    assert len(words) == 48
    assert np.array_equal(hard, plan.bits[start:start + 384])
    assert np.all(np.abs(llr) > 0)
    assert out[-1]["ctl"]["close"] == 1 and out[-1]["ctl"]["sos"] == 0
    assert closes == [{"cycle": out[-1]["cycle"], "valid": 1, "bank": 0, "seq": 5}]


@pytest.mark.parametrize("shift,sigma,words", [(0, 0.3, 40), (2, 0.5, 37), (4, 0.6, 64), (1, 0.45, 16)])
def test_detector_matches_float_sova(shift, sigma, words):
    rng = np.random.default_rng(20 + shift)
    entries = ds.random_entries(rng, 0.5)
    bank = ds.make_bank(words, shift, TARGET, entries=entries)
    plan = ds.build_sector(ds.SectorPlan(words, bank=1, seq=9, bank_load=1, target=TARGET, sigma=sigma), rng)
    out, _, _, _ = run_model([bank] * 3, [plan], rng)
    _, hard, llr = data_of(out, 9)

    # independent reference: the float SOVA on the same integer radix-2 metrics
    table = ddnp.Table.from_bank(bank)
    start = plan.preamble_bits + ds.SYNC_LENGTH
    delivered = bits_delivered(plan)
    y = plan.y[start - 2:start + delivered].astype(np.int64)
    bm2 = table.bm2(y[2:], y[1:-1], y[:-2]).astype(float)
    state = int(bank["itr"]["sync_pattern"]) & 15
    ref_hard, ref_soft = sova_float.sova_windows(bm2, 8 * words, state)
    expected = np.minimum(31, np.floor(np.abs(ref_soft) / 2 ** shift)).astype(int)
    assert np.array_equal(hard, ref_hard)
    assert np.array_equal(np.abs(llr), expected)
    assert np.array_equal(llr > 0, (hard == 1) & (expected > 0))


def test_abort_and_no_sync_sectors():
    rng = np.random.default_rng(6)
    banks = [ds.make_bank(64, 0, TARGET)] * 3
    plans = [
        ds.build_sector(ds.SectorPlan(64, seq=1, bank_load=1, target=TARGET, abort_after=300), rng),
        ds.build_sector(ds.SectorPlan(64, seq=2, target=TARGET, no_sync=True), rng),
        ds.build_sector(ds.SectorPlan(64, seq=3, target=TARGET, abort_after=130), rng),
    ]
    out, closes, _, schedule = run_model(banks, plans, rng)
    words, hard, _ = data_of(out, 1)
    start = plans[0].preamble_bits + ds.SYNC_LENGTH
    delivered = bits_delivered(plans[0])
    assert len(words) == math.ceil(delivered / 8)
    assert np.array_equal(hard[:296], plans[0].bits[start:start + 296])
    no_sync = [o for o in out if o["ctl"]["seq"] == 2]
    assert len(no_sync) == 1 and no_sync[0]["ctl"]["sos"] == 1 and no_sync[0]["ctl"]["close"] == 1
    assert [c["seq"] for c in closes] == [1, 2, 3]
    assert [w.number for w in schedule if w.sector == 2] == [0, 1]


def test_latency_at_full_rate():
    rng = np.random.default_rng(12)
    banks = [ds.make_bank(80, 0, TARGET)] * 3
    plan = ds.build_sector(ds.SectorPlan(80, seq=1, bank_load=1, target=TARGET), rng)
    model = det.DetModel(banks)
    cycles = ds.schedule([plan], rng)
    first = None
    input_cycle = {}
    start = plan.preamble_bits + ds.SYNC_LENGTH
    for cycle, (word, sync) in enumerate(cycles):
        model.step(cycle, word, sync)
        if word is not None and not word["ctl"].get("empty"):
            first = cycle if first is None else first
            input_cycle[cycle - first] = cycle
    out, _, _, schedule = model.finish()
    for window in schedule[1:]:
        bit = 128 * window.number + start
        latency = window.word_cycles[0] - input_cycle[bit // 8]
        assert 279 <= latency <= 283


def test_fixed_point_loss_against_float_sova():
    # 9.1 dB puts the float SOVA near a BER of 1e-3 on this target
    rng = np.random.default_rng(31)
    sigma = 10 ** (-9.1 / 20)
    words = 5120
    bank = ds.make_bank(words, 1, TARGET)
    float_table = sova_float.DdnpTable.euclidean((1.0, TARGET[0] / 256, TARGET[1] / 256))
    errors = {"fixed": 0, "float": 0}
    total = 0
    for seq in range(5):
        plan = ds.SectorPlan(words, seq=seq, bank_load=1, target=TARGET)
        head = list(np.resize(ds.PREAMBLE, plan.preamble_bits)) + ds.sync_bits()
        data = rng.integers(0, 2, 8 * words + plan.postamble_bits)
        plan.bits = np.array(head + list(data), np.int64)
        x = 2.0 * plan.bits - 1.0
        y = x.copy()
        y[1:] += TARGET[0] / 256 * x[:-1]
        y[2:] += TARGET[1] / 256 * x[:-2]
        y += sigma * rng.standard_normal(len(y))
        plan.y = ds.quantize(y, ds.Y_FRACTION, ds.Y_WIDTH)
        ds.build_sector(plan, rng)
        out, _, _, _ = run_model([bank] * 3, [plan], rng)
        _, hard, _ = data_of(out, seq)
        start = len(head)
        float_hard, _ = sova_float.sova_sector(y[start - 2:], float_table, 8 * words, ds.SYNC_PATTERN & 15)
        errors["fixed"] += int(np.sum(hard != plan.bits[start:start + 8 * words]))
        errors["float"] += int(np.sum(float_hard != plan.bits[start:start + 8 * words]))
        total += 8 * words
    assert 3e-4 < errors["float"] / total < 3e-3
    assert errors["fixed"] <= 1.3 * errors["float"], errors


def test_close_after_its_last_window_has_left_the_merge_passes_alone():
    """The sector's words go on for 300 words past its tail, so its window has left the merge when the close
    reaches the detector."""
    rng = np.random.default_rng(14)
    banks = [ds.make_bank(2, 0, TARGET)] * 3
    plan = ds.build_sector(ds.SectorPlan(2, seq=1, bank_load=1, target=TARGET), rng)
    last, samples = plan.words[-1]
    plain = {name: last[name] for name in ("valid", "bank", "seq", "snap_en", "status")}
    plan.words[-1] = (dict(last, close=0), samples)
    plan.words += [(dict(plain), [0] * 8) for _ in range(299)] + [(dict(plain, close=1), [0] * 8)]
    cycles = ds.schedule([plan], rng, gap=(20, 20))
    arrival = next(cycle for cycle, (word, _) in enumerate(cycles) if word is not None and word["ctl"].get("close"))
    model = det.DetModel(banks)
    for cycle, (word, sync) in enumerate(cycles):
        model.step(cycle, word, sync)
    out, closes, _, _ = model.finish()
    words, _, _ = data_of(out, 1)
    assert len(words) == 2 and words[-1]["cycle"] < arrival
    assert [close["cycle"] for close in closes] == [arrival + det.CLOSE_ALONE_DELAY]
