import math

import numpy as np
import pytest

from swr_model import fixed, mon

CHAPTER_POSITION = [0, 48, 96, 144, 193, 241, 289, 337, 385, 433, 482, 530, 578, 626, 674, 722, 771, 819, 867, 915,
                    963, 1011, 1060, 1108, 1156, 1204, 1252, 1300, 1349, 1397, 1445, 1493]
CHAPTER_FRACTION = [1, 3, 5, 7, 9, 11, 13, 15, 16, 18, 20, 21, 23, 24, 26, 27, 29, 30, 32, 33, 34, 36, 37, 38, 40, 41,
                    42, 43, 44, 45, 47, 48]


def banks(**fields):
    """Only the mon block of a bank is read, so the banks are given as that block alone."""
    table = [{"mon": {"margin_thresh": 0, "signal_db": 0}} for _ in range(3)]
    for bank in table:
        bank["mon"].update(fields)
    return table


def fb(seq, err, cycle, **flags):
    ctl = fixed.CTL.zero()
    ctl.update(valid=1, seq=seq)
    ctl.update(flags)
    return cycle, {"ctl": ctl, "err": list(err), "ahat": 0, "y": [0] * 8}


def dec(seq, rel, cycle, bits=0xFF, bank=0, **flags):
    ctl = fixed.CTL.zero()
    ctl.update(valid=1, seq=seq, bank=bank)
    ctl.update(flags)
    return {"cycle": cycle, "ctl": ctl, "rel": list(rel), "rel_bits": bits, "hard": [0] * 8, "llr": [0] * 8}


def close(seq, cycle, bank=0, **flags):
    return dec(seq, [0] * 8, cycle, bits=0, bank=bank, close=1, empty=1, **flags)


# LOG TABLE


def test_log_tables_match_the_chapter():
    assert mon.POSITION == CHAPTER_POSITION
    assert mon.FRACTION == CHAPTER_FRACTION


def test_log_is_within_1_7_units_of_160_log10():
    rng = np.random.default_rng(3)
    values = list(range(1, 5000)) + [int(v) for v in rng.integers(1, 2**32, 20000)] + [2**32 - 1, 2**31, 2**31 - 1]
    worst = max(abs(mon.log160(v) - 160 * math.log10(v)) for v in values)
    assert worst <= 1.7


def test_log_point_of_small_values_and_zero():
    assert mon.log_point(0) == mon.log_point(1) == (0, 0)
    assert mon.log_point(3) == (1, 16)
    assert mon.log_point(63) == (5, 31)
    assert mon.log_point(64) == (6, 0)
    assert mon.log_point(0xFFFFFFFF) == (31, 31)
    assert mon.log160(1) == 1


def test_snr_of_a_unit_target_at_known_error_power():
    # e of 4 (a quarter target unit) on every lane is 12.04 dB below a unit signal
    errors, sse = 40000, 40000 * 16
    snr = mon.snr_estimate(385, errors, sse)
    assert abs(snr / 16 - 10 * math.log10(256 / 16)) <= 0.22
    assert mon.snr_estimate(385, 0, 0) == 0
    assert mon.snr_estimate(385, 100, 0) == 385 + mon.log160(100) - 1


def test_snr_wraps_to_16_bits():
    assert mon.wrap_snr(0x8000) == -32768
    assert mon.snr_estimate(0, 1, 2**31) == mon.log160(1) - mon.log160(2**31)


def test_bins():
    expected = [0, 1, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5, 5] + [6] * 15 + [7]
    assert [mon.bin_of(r) for r in range(32)] == expected


# ERROR SUMS


def test_error_sums_skip_preamble_erased_and_lanes_past_the_data_end():
    feedback = [
        fb(1, [9] * 8, 10, sos=1, empty=1),
        fb(1, [5] * 8, 11, preamble=1),
        fb(1, [1, 2, 3, 4, 5, 6, 7, 8], 12, erase=0b00000101),
        fb(1, [2] * 8, 13, servo=1),
        fb(1, [3] * 8, 14, dend=1, lane=2),
        fb(1, [7] * 8, 15),
        fb(1, [0] * 8, 16, close=1, empty=1),
    ]
    decisions = [dec(1, [4] * 8, 100, sos=1), close(1, 101)]
    result, = mon.Monitor(banks()).run(feedback, decisions)
    sse = 2**2 + 4**2 + 5**2 + 6**2 + 7**2 + 8**2 + 3 * 3**2
    assert (result.sse, result.errors) == (sse, 9)
    assert result.cycle == 101 + mon.CAPTURE_DELAY


def test_sector_without_data_lanes_stores_nothing_and_reads_zero():
    feedback = [fb(3, [0] * 8, 1, sos=1, empty=1), fb(3, [5] * 8, 2, preamble=1), fb(3, [0] * 8, 3, close=1, empty=1),
                fb(4, [0] * 8, 5, sos=1, empty=1), fb(4, [2] * 8, 6), fb(4, [0] * 8, 7, close=1, empty=1)]
    decisions = [dec(3, [0] * 8, 50, bits=0, sos=1, close=1, empty=1), dec(4, [9] * 8, 60, sos=1), close(4, 61)]
    first, second = mon.Monitor(banks(signal_db=385)).run(feedback, decisions)
    assert (first.seq, first.sse, first.errors, first.snr, first.bits, first.mse_lost) == (3, 0, 0, 0, 0, 0)
    assert (second.seq, second.sse, second.errors, second.bits) == (4, 32, 8, 8)


def test_store_full_drops_sums_and_reports_mse_lost_until_that_close():
    feedback = []
    for seq in range(18):
        feedback += [fb(seq, [0] * 8, 10 * seq, sos=1, empty=1), fb(seq, [1] * 8, 10 * seq + 1),
                     fb(seq, [0] * 8, 10 * seq + 2, close=1, empty=1)]
    decisions = []
    for seq in range(18):
        decisions += [dec(seq, [1] * 8, 1000 + 10 * seq, sos=1), close(seq, 1000 + 10 * seq + 1)]
    results = mon.Monitor(banks()).run(feedback, decisions)
    assert [r.errors for r in results] == [8] * 16 + [0, 0]
    assert [r.mse_lost for r in results] == [0] * 16 + [1, 1]


def sector_streams(seq, err, start, end, capture, no_window=False, **flags):
    """One sector with data lanes from the equalizer's start to its close, and the detector's close."""
    feedback = [fb(seq, [0] * 8, start, sos=1, empty=1), fb(seq, err, start + 1), fb(seq, err, start + 2),
                fb(seq, [0] * 8, end, close=1, empty=1)]
    if no_window:
        return feedback, [dec(seq, [0] * 8, capture, bits=0, sos=1, close=1, empty=1, **flags)]
    return feedback, [dec(seq, [9] * 8, capture - 3, sos=1, **flags), close(seq, capture)]


@pytest.mark.parametrize("first", [0, 254, 255])
def test_sums_after_a_data_length_0_capture_are_discarded_and_not_dropped(first):
    seqs = [(first + k) % mon.SEQ_COUNT for k in range(4)]
    feedback, decisions = [], []
    # the second sector has no window, so its close passes the detector right behind the first's
    timing = [(0, 3, 203, False), (10, 265, 205, True), (270, 273, 473, False), (280, 283, 483, False)]
    for index, (seq, (start, end, capture, no_window)) in enumerate(zip(seqs, timing)):
        words, closes = sector_streams(seq, [index + 1] * 8, start, end, capture, no_window, bank_load=index == 0)
        feedback += words
        decisions += closes
    model = mon.Monitor(banks(signal_db=385))
    results = model.run(feedback, decisions)
    assert [r.seq for r in results] == seqs
    assert [(r.sse, r.errors) for r in results] == [(16, 16), (0, 0), (144, 16), (256, 16)]
    assert results[1].snr == 0
    assert [r.snr for r in results[2:]] == [mon.snr_estimate(385, 16, 144), mon.snr_estimate(385, 16, 256)]
    assert [r.mse_lost for r in results] == [0, 0, 0, 0]
    assert model.store == [] and model.lost_until is None


def test_first_sector_after_reset_with_data_length_0():
    first, first_closes = sector_streams(0, [5] * 8, 0, 100, 40, no_window=True)
    second, second_closes = sector_streams(1, [2] * 8, 110, 113, 313)
    results = mon.Monitor(banks()).run(first + second, first_closes + second_closes)
    assert [(r.seq, r.sse, r.errors, r.mse_lost) for r in results] == [(0, 0, 0, 0), (1, 64, 16, 0)]


def test_sequence_compare_takes_the_nearer_way_round_the_wrap():
    assert mon.at_or_behind(7, 7) and mon.at_or_behind(6, 7) and mon.at_or_behind(255, 0)
    assert mon.at_or_behind(0, 127) and not mon.at_or_behind(0, 128)
    assert not mon.at_or_behind(8, 7) and not mon.at_or_behind(0, 255)


# HISTOGRAM


def test_histogram_margin_and_erased_bits():
    decisions = [
        dec(7, [0, 1, 2, 3, 4, 8, 12, 16], 20, sos=1, bank_load=1, bank=2),
        dec(7, [30, 31, 5, 5, 5, 5, 5, 5], 21, bits=0b00111111, erase=0b00000100),
        close(7, 22, bank=2),
    ]
    table = banks()
    table[2]["mon"].update(margin_thresh=5, signal_db=400)
    result, = mon.Monitor(table).run([], decisions)
    assert result.bins == [1, 1, 2, 4, 1, 1, 2, 1]
    assert (result.bits, result.low, result.thresh, result.bank, result.seq) == (13, 5, 5, 2, 7)
    assert result.registers()["MON_HIST3"] == 2 | 1 << 16
    assert result.registers()["MON_MARGIN"] == 5 | 5 << 16


def test_sos_clears_counts_and_bank_load_takes_effect_on_its_own_word():
    table = banks(margin_thresh=3)
    table[1]["mon"].update(margin_thresh=20)
    decisions = [dec(1, [1] * 8, 5, sos=1, bank_load=1), dec(1, [2] * 8, 6), close(1, 7),
                 dec(2, [10] * 8, 9, sos=1, bank_load=1, bank=1), close(2, 10, bank=1),
                 dec(3, [10] * 8, 12, sos=1, bank=0), close(3, 13)]
    results = mon.Monitor(table).run([], decisions)
    assert [(r.bits, r.low, r.thresh) for r in results] == [(16, 16, 3), (8, 8, 20), (8, 8, 20)]


def test_registers_of_a_set():
    result = mon.ResultSet(seq=9, bank=2, valid=1, mse_lost=1, sse=0x12345678, errors=300, snr=-5, bits=4000,
                           low=17, thresh=6, bins=list(range(1, 9)))
    words = result.registers()
    assert words["MON_SEQ"] == 9 | 2 << 8 | 1 << 16 | 1 << 17
    assert words["MON_COUNT"] == 300 | 4000 << 16
    assert words["MON_SNR"] == 0xFFFB
    assert [words[f"MON_HIST{k}"] for k in range(4)] == [1 | 2 << 16, 3 | 4 << 16, 5 | 6 << 16, 7 | 8 << 16]
