import math

import numpy as np
import pytest

from swr_model import chain, channel, ddnp, fixed, mon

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
    assert result.cycle == 101 + mon.LIVE_DELAY


def test_sector_without_data_lanes_stores_nothing_and_reads_zero():
    feedback = [fb(3, [0] * 8, 1, sos=1, empty=1), fb(3, [5] * 8, 2, preamble=1), fb(3, [0] * 8, 3, close=1, empty=1),
                fb(4, [0] * 8, 5, sos=1, empty=1), fb(4, [2] * 8, 6), fb(4, [0] * 8, 7, close=1, empty=1)]
    decisions = [dec(3, [0] * 8, 50, bits=0, sos=1, close=1, empty=1), dec(4, [9] * 8, 60, sos=1), close(4, 61)]
    model = mon.Monitor(banks(signal_db=385))
    first, second = model.run(feedback, decisions)
    assert (first.seq, first.sse, first.errors, first.snr, first.bits, first.mse_lost) == (3, 0, 0, 0, 0, 0)
    assert (second.seq, second.sse, second.errors, second.bits) == (4, 32, 8, 8)
    assert [kind for _, kind, _ in model.events] == ["write", "miss", "take"]


# STORE AND CAPTURE


def sector_streams(seq, err, start, end, capture, no_window=False, **flags):
    """One sector with data lanes from the equalizer's start to its close, and the detector's close."""
    feedback = [fb(seq, [0] * 8, start, sos=1, empty=1), fb(seq, err, start + 1), fb(seq, err, start + 2),
                fb(seq, [0] * 8, end, close=1, empty=1)]
    if no_window:
        return feedback, [dec(seq, [0] * 8, capture, bits=0, sos=1, close=1, empty=1, **flags)]
    return feedback, [dec(seq, [9] * 8, capture - 3, sos=1, **flags), close(seq, capture)]


def streams_of(sectors):
    """The streams of several sectors, with bank_load on the first decision word."""
    feedback, decisions = [], []
    for sector in sectors:
        words, closes = sector_streams(*sector)
        feedback += words
        decisions += closes
    decisions[0]["ctl"]["bank_load"] = 1
    return feedback, decisions


@pytest.mark.parametrize("lead", [-300, 0, 1, 5, 6, 7, 8, 95])
def test_sums_are_kept_exactly_when_the_decision_close_is_7_or_more_cycles_behind(lead):
    end = 100
    feedback, decisions = streams_of([(9, [3] * 8, 20, end, end + lead)])
    model = mon.Monitor(banks(signal_db=385))
    result, = model.run(feedback, decisions)
    if lead >= mon.WRITE_DELAY:
        assert (result.sse, result.errors, result.snr) == (144, 16, mon.snr_estimate(385, 16, 144))
        assert [kind for _, kind, _ in model.events] == ["write", "take"]
    else:
        assert (result.sse, result.errors, result.snr) == (0, 0, 0)
        assert [kind for _, kind, _ in model.events] == ["miss", "discard"]
    assert result.mse_lost == 0 and model.store == [] and model.lost_until is None


def test_capture_and_write_in_one_cycle():
    """The capture of sector 4 and the write of sector 5 share cycle 157: the capture takes 4's sums and the
    write of 5 is kept. Then 6's write meets the capture of 6 and is discarded."""
    feedback, decisions = streams_of([(4, [1] * 8, 0, 10, 156), (5, [2] * 8, 20, 150, 300),
                                      (6, [3] * 8, 310, 320, 326)])
    model = mon.Monitor(banks())
    results = model.run(feedback, decisions)
    assert [(r.seq, r.sse, r.errors) for r in results] == [(4, 16, 16), (5, 64, 16), (6, 0, 0)]
    assert model.events == [(17, "write", 4), (157, "take", 4), (157, "write", 5), (301, "take", 5),
                            (327, "miss", 6), (327, "discard", 6)]


@pytest.mark.parametrize("first", [0, 254, 255])
def test_sums_at_or_behind_the_latest_capture_are_discarded_and_not_dropped(first):
    """Sector 1 of each group is captured long before its write, and the sequence numbers wrap in the group."""
    seqs = [(first + k) % mon.SEQ_COUNT for k in range(4)]
    timing = [(0, 3, 203, False), (10, 265, 205, True), (270, 273, 473, False), (280, 283, 483, False)]
    sectors = [(seq, [index + 1] * 8, *times) for index, (seq, times) in enumerate(zip(seqs, timing))]
    feedback, decisions = streams_of(sectors)
    model = mon.Monitor(banks(signal_db=385))
    results = model.run(feedback, decisions)
    assert [r.seq for r in results] == seqs
    assert [(r.sse, r.errors) for r in results] == [(16, 16), (0, 0), (144, 16), (256, 16)]
    assert results[1].snr == 0
    assert [r.snr for r in results[2:]] == [mon.snr_estimate(385, 16, 144), mon.snr_estimate(385, 16, 256)]
    assert [r.mse_lost for r in results] == [0, 0, 0, 0]
    assert (272, "discard", seqs[1]) in model.events
    assert model.store == [] and model.lost_until is None


@pytest.mark.parametrize("capture, kept", [(40, False), (106, False), (107, True)])
def test_first_sector_after_reset(capture, kept):
    """Sector 0 is written in cycle 107. Nothing has been captured before, so only its own capture can discard it."""
    feedback, decisions = streams_of([(0, [5] * 8, 0, 100, capture), (1, [2] * 8, 110, 113, 313)])
    model = mon.Monitor(banks())
    results = model.run(feedback, decisions)
    first = (0, 400, 16, 0) if kept else (0, 0, 0, 0)
    assert [(r.seq, r.sse, r.errors, r.mse_lost) for r in results] == [first, (1, 64, 16, 0)]
    assert model.store == []


def test_a_later_run_goes_on_from_the_store_and_the_latest_capture():
    feedback, decisions = streams_of([(7, [1] * 8, 0, 10, 40), (8, [3] * 8, 20, 30, 60)])
    model = mon.Monitor(banks())
    assert model.run(feedback[:4], []) == [] and model.store[0][0] == 7
    results = model.run(feedback[4:], decisions)
    assert [(r.seq, r.sse, r.errors) for r in results] == [(7, 16, 16), (8, 144, 16)]
    late, _ = sector_streams(8, [4] * 8, 0, 10, 5)
    model.run(late, [])
    assert model.events[-1] == (17, "discard", 8) and model.store == []


# FULL STORE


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


def full_store(extra_write, extra_seq=16):
    """Sectors 0 to 15 written into the store, sector 0 captured in cycle 401, and one more write."""
    sectors = [(seq, [1] * 8, 10 * seq, 10 * seq + 5, 400 + 20 * seq) for seq in range(16)]
    sectors.append((extra_seq, [2] * 8, extra_write - 20, extra_write - mon.WRITE_DELAY, 800))
    return streams_of(sectors)


def test_a_write_finds_the_store_full_by_its_count_at_the_start_of_the_cycle():
    model = mon.Monitor(banks())
    results = model.run(*full_store(401))
    assert (401, "take", 0) in model.events and (401, "drop", 16) in model.events
    assert [r.errors for r in results] == [16] * 16 + [0]
    assert [r.mse_lost for r in results] == [0] * 16 + [1]
    assert model.lost_until is None


def test_a_write_one_cycle_after_the_capture_finds_room():
    model = mon.Monitor(banks())
    results = model.run(*full_store(402))
    assert (402, "write", 16) in model.events
    assert [r.errors for r in results] == [16] * 17
    assert [r.mse_lost for r in results] == [0] * 17


def test_mse_lost_starts_the_cycle_after_the_drop_and_ends_with_the_dropped_sector():
    """Sectors 1 to 16 fill the store. Sector 0 has no data lanes and is captured in the cycle of sector 18's
    dropped write, sector 17 has no data lanes either, and sector 19 closes after the lost state."""
    sectors = [(seq, [1] * 8, 10 * seq, 10 * seq + 5, 400 + 20 * seq) for seq in range(1, 17)]
    sectors.append((18, [2] * 8, 200, 300 - mon.WRITE_DELAY, 800))
    feedback, decisions = streams_of(sectors)
    decisions += [dec(0, [0] * 8, 299, bits=0, sos=1, close=1, empty=1),
                  dec(17, [0] * 8, 780, bits=0, sos=1, close=1, empty=1),
                  dec(19, [0] * 8, 900, bits=0, sos=1, close=1, empty=1)]
    model = mon.Monitor(banks())
    results = model.run(feedback, decisions)
    assert (300, "miss", 0) in model.events and (300, "drop", 18) in model.events
    assert [r.seq for r in results] == list(range(20))
    assert [r.errors for r in results] == [0] + [16] * 16 + [0, 0, 0]
    assert [r.mse_lost for r in results] == [0] * 17 + [1, 1, 0]


# CHAIN TIMING


def chain_bank(data_words):
    bank = fixed.BANK.zero()
    bank["fe"].update(gain_init=1024, gain_shift=6, base_shift=4)
    bank["itr"].update(tau=int(round(1.001 * 2**30)), sync_pattern=channel.DEFAULT_SYNC,
                       sync_len=channel.DEFAULT_SYNC_LEN, sync_window=64)
    bank["eq"]["fir"] = [0, 0, 0, 256, 0, 0, 0, 0, 0, 0]
    bank["eq"]["tgt"] = [256 & 0x3FF, 77]
    bank["det"].update(data_words=data_words, llr_shift=1)
    bank["ddnp"]["table_bits"] = ddnp.pack_entries([ddnp.default_entry() for _ in range(32)])
    bank["mon"].update(margin_thresh=6, signal_db=385)
    return bank


def chain_rows(seed, bits, start, lead=3, gap=400):
    """A noiseless sector of ``bits`` data bits with read gate high over all its words."""
    config = channel.ChannelConfig(noise=False, jitter_rms=0.0, phase=0.3)
    readback = channel.readback(None, config, np.random.default_rng(seed), data_len=bits)
    idle = dict(valid=0, adc=[0] * 8, rg=0, sg=0)
    rows = [dict(idle) for _ in range(lead)]
    for index, word in enumerate(readback.words):
        rows.append(dict(valid=1, adc=[int(v) for v in word], rg=1, sg=0))
        if index == 0:
            rows[-1]["sector"] = start
    return rows + [dict(idle) for _ in range(gap)]


def close_cycles(result):
    """Cycle of each sector's close word on eq_loop_fb and on det_dec_word."""
    fed = {word["ctl"]["seq"]: cycle for cycle, word in result.feedback if word["ctl"].get("close")}
    decided = {word["ctl"]["seq"]: word["cycle"] for word in result.decisions if word["ctl"].get("close")}
    return fed, decided


def sector_sums(feedback, seq):
    """SSE and ERRORS over one sector's data lanes, from the chapter's rule for a data lane."""
    sse = errors = 0
    ended = False
    for _, word in sorted(feedback, key=lambda item: item[0]):
        ctl = word["ctl"]
        if not ctl["valid"] or ctl["seq"] != seq:
            continue
        counted = not (ctl["empty"] or ctl["servo"] or ctl["preamble"] or ended)
        for lane in range(8):
            if counted and not ctl["erase"] >> lane & 1 and (not ctl["dend"] or lane <= ctl["lane"]):
                sse += int(word["err"][lane]) ** 2
                errors += 1
        ended = ended or bool(ctl["dend"])
    return sse, errors


def expected_by_rule(result, seq, fed, decided):
    """Kept sums when the decision close is at least 7 cycles behind the feedback close, zero otherwise."""
    sse, errors = sector_sums(result.feedback, seq)
    if decided[seq] >= fed[seq] + mon.WRITE_DELAY:
        return sse, errors, mon.snr_estimate(385, errors, sse)
    return 0, 0, 0


def lone_short_sector(data_words, seed, bits, seq):
    """One sector with no active bank whose close passes the detector alone: its sums are discarded."""
    banks = [chain_bank(data_words)] * 3
    result = chain.run(banks, chain_rows(seed, bits, chain.sector_start(seq, 0, 1, bank_miss=1)))
    fed, decided = close_cycles(result)
    assert sector_sums(result.feedback, seq)[1] > 0
    assert decided[seq] == fed[seq] + 1
    model = mon.Monitor(banks)
    found, = model.run(result.feedback, result.decisions)
    assert (found.sse, found.errors, found.snr) == expected_by_rule(result, seq, fed, decided) == (0, 0, 0)
    assert found.mse_lost == 0 and model.store == []
    return model, found


def test_lone_data_length_0_sector_with_no_active_bank_reports_zero_sums():
    model, _ = lone_short_sector(0, 2300, 256, 0)
    assert model.lost_until is None
    assert [kind for _, kind, _ in model.events] == ["miss", "discard"]


def test_data_length_0_sector_one_cycle_behind_a_64_word_sector_keeps_its_sums():
    """Both sectors have no active bank. The block rewrites bank 0 between their loads, so here each sector
    takes its data length from a bank of its own."""
    banks = [chain_bank(64), chain_bank(0), chain_bank(0)]
    rows = (chain_rows(2301, 512, chain.sector_start(1, 0, 1, bank_miss=1), gap=1)
            + chain_rows(2302, 256, chain.sector_start(2, 1, 1, bank_miss=1), lead=0))
    result = chain.run(banks, rows)
    fed, decided = close_cycles(result)
    assert sector_sums(result.feedback, 2)[1] > 0
    assert decided[2] >= fed[2] + mon.WRITE_DELAY
    model = mon.Monitor(banks)
    ahead, behind = model.run(result.feedback, result.decisions)
    assert (ahead.sse, ahead.errors, ahead.snr) == expected_by_rule(result, 1, fed, decided)
    assert (behind.sse, behind.errors, behind.snr) == expected_by_rule(result, 2, fed, decided)
    assert behind.errors > 0 and behind.mse_lost == 0 and model.store == []


def test_data_length_1_with_read_gate_high_past_its_window_reports_zero_sums():
    _, found = lone_short_sector(1, 2303, 4096, 3)
    assert found.bits > 0


def test_legal_sector_keeps_its_sums():
    banks = [chain_bank(64)] * 3
    result = chain.run(banks, chain_rows(2304, 512, chain.sector_start(4, 0, 1)))
    fed, decided = close_cycles(result)
    assert decided[4] > fed[4] + 90
    model = mon.Monitor(banks)
    found, = model.run(result.feedback, result.decisions)
    sse, errors = sector_sums(result.feedback, 4)
    assert errors > 0 and (found.sse, found.errors) == (sse, errors)
    assert found.snr == mon.snr_estimate(385, errors, sse) and found.mse_lost == 0
    assert [kind for _, kind, _ in model.events] == ["write", "take"]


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
