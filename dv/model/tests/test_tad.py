import numpy as np

from swr_model import tad


def banks(**fields):
    """Only the tad block of a bank is read, so the banks are given as that block alone."""
    table = [{"tad": {name: 0 for name in tad.TadParams.__dataclass_fields__}} for _ in range(3)]
    table[0]["tad"].update(fields)
    return table


def start(seq=0, bank=0, bank_load=1):
    return dict(start=1, bank=bank, bank_load=bank_load, bank_miss=0, seq=seq, snap_en=0)


def rows_of(words, seq=0, bubbles=(), servo=(), lead=2, gap=3, bank_load=1):
    """A sector of ADC words with read gate high, after ``lead`` idle cycles."""
    rows = [dict(valid=0, adc=[0] * 8, rg=0, sg=0) for _ in range(lead)]
    for index, word in enumerate(words):
        if index in bubbles:
            rows.append(dict(valid=0, adc=[0] * 8, rg=1, sg=0))
        rows.append(dict(valid=1, adc=[int(a) for a in word], rg=1, sg=int(index in servo)))
    rows[lead]["sector"] = start(seq, bank_load=bank_load)
    rows += [dict(valid=0, adc=[0] * 8, rg=0, sg=0) for _ in range(gap)]
    return rows


def signal(count, amplitude=12, seed=0):
    rng = np.random.default_rng(seed)
    levels = np.where(rng.integers(0, 2, (count, 8)) == 1, amplitude, -amplitude)
    return levels + rng.integers(-2, 3, (count, 8))


def flagged(rows, erase):
    """Indices of the words given to ``rows_of`` whose row carries the erase mask."""
    numbers = []
    word = 0
    for row, mask in zip(rows, erase):
        if row["valid"] and row["rg"]:
            if mask:
                assert mask == 0xFF
                numbers.append(word)
            word += 1
    return numbers


# FIGURES


def test_word_figures():
    assert tad.word_figures([31, -32, 30, -31, 0, 1, 2, 3], 0) == (2, 4, 32)
    assert tad.word_figures([31, -32, 30, -31, 0, 1, 2, 3], 1) == (4, 4, 32)
    assert tad.word_figures([5] * 8, 7) == (0, 40, 5)
    assert tad.word_figures([24, -25, 0, 0, 0, 0, 0, 0], 7) == (2, -1, 25)


def test_all_detectors_off_after_reset_and_with_zero_fields():
    words = signal(60)
    words[20:45] = 31
    rows = rows_of(words)
    assert not any(tad.Tad(banks()).run(rows))
    model = tad.Tad(banks())
    model.run(rows)
    assert model.reports() == [{"valid": 1, "seq": 0, "ta": 0, "md": 0, "words": 0}]


# THERMAL ASPERITY


def test_saturation_run_of_200_samples():
    words = signal(80, seed=1)
    flat = words.reshape(-1)
    flat[203:403] = 31
    words = flat.reshape(-1, 8)
    rows = rows_of(words)
    model = tad.Tad(banks(sat_count=8, ext_before=2, ext_after=3))
    erase = model.run(rows)

    # words 25 and 50 hold 5 and 3 saturated samples, so the pair count reaches 8 on words 26 to 50
    assert flagged(rows, erase) == list(range(24, 54))
    assert model.reports() == [{"valid": 1, "seq": 0, "ta": 1, "md": 0, "words": 30}]
    assert model.event_cycles() == [2 + 26 + tad.EVENT_DELAY]


def test_saturation_threshold_and_margin():
    words = signal(20, seed=2)
    words[10, :3] = 29
    words[11, :2] = -30
    rows = rows_of(words)
    assert not any(tad.Tad(banks(sat_count=5, sat_margin=1)).run(rows))
    erase = tad.Tad(banks(sat_count=5, sat_margin=2)).run(rows)
    assert flagged(rows, erase) == [11]
    erase = tad.Tad(banks(sat_count=3, sat_margin=2)).run(rows)
    assert flagged(rows, erase) == [10, 11]


def test_baseline_jump_holds_the_level_until_it_returns():
    words = np.tile(np.array([10, -10] * 4), (40, 1))
    words[15:25] += 6
    rows = rows_of(words)
    model = tad.Tad(banks(jump_thresh=5, level_shift=2))
    erase = model.run(rows)

    # words 15 and 25 (T = 48) stay below 80, word 15 moves B to 12 codes, and the hits hold it there
    assert flagged(rows, erase) == list(range(16, 25))
    assert model.reports()[0]["ta"] == 1
    for test in model.sectors[0].words[16:25]:
        assert test.baseline == 12 << 7


def test_first_word_is_tested_for_saturation_only():
    words = signal(10, seed=3)
    words[0] = 31
    rows = rows_of(words)
    model = tad.Tad(banks(sat_count=8, jump_thresh=1, md_frac=7))
    erase = model.run(rows)
    assert 0 in flagged(rows, erase)
    first = model.sectors[0].words[0]
    assert first.sat and not first.jump and not first.low
    assert first.baseline == (2 * 248) << 7 and first.envelope == 31 << 7


# MEDIA DEFECT


def test_defect_needs_md_len_low_words():
    words = signal(60, amplitude=16, seed=4)
    words[20:32] = np.sign(words[20:32]) * 4
    rows = rows_of(words)
    model = tad.Tad(banks(md_frac=4, md_len=5, level_shift=3))
    erase = model.run(rows)

    # the envelope settles at 16 to 18 before the defect, and 4 is below half of it
    assert flagged(rows, erase) == list(range(24, 32))
    tests = model.sectors[0].words
    assert [t.run for t in tests[19:33]] == [0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 0]
    assert model.reports()[0]["md"] == 1 and model.reports()[0]["ta"] == 0


def test_run_length_saturates_and_md_len_zero_acts_as_one():
    words = signal(40, amplitude=16, seed=5)
    words[5:30] = 1
    rows = rows_of(words)
    model = tad.Tad(banks(md_frac=4, md_len=0))
    erase = model.run(rows)
    assert flagged(rows, erase) == list(range(5, 30))
    assert max(t.run for t in model.sectors[0].words) == tad.RUN_MAX


# SPAN


def test_extension_before_counts_cycles_and_a_bubble_shortens_it():
    words = signal(30, seed=6)
    words[20, 4:] = 31
    words[21, :4] = 31
    params = dict(sat_count=8, ext_before=3, ext_after=0)
    rows = rows_of(words)
    assert flagged(rows, tad.Tad(banks(**params)).run(rows)) == [19, 20, 21]
    rows = rows_of(words, bubbles=(21,))
    assert flagged(rows, tad.Tad(banks(**params)).run(rows)) == [20, 21]


def test_extension_after_counts_sector_words_across_servo_words():
    words = signal(30, seed=7)
    words[10, 4:] = -32
    words[11, :4] = -32
    rows = rows_of(words, servo=(13, 14))
    erase = tad.Tad(banks(sat_count=8, ext_after=4)).run(rows)

    # words 13 and 14 come with servo gate high and are skipped, so four sector words end at word 17
    assert flagged(rows, erase) == [11, 12, 15, 16, 17]


def test_span_never_crosses_a_sector_start():
    first = signal(20, seed=8)
    first[19] = 31
    second = signal(20, seed=9)
    second[0] = 0
    second[1] = 31
    rows = rows_of(first, seq=4, gap=1) + rows_of(second, seq=5, lead=0, bank_load=0)
    model = tad.Tad(banks(sat_count=8, ext_before=2, ext_after=5))
    model.run(rows)
    reports = model.reports()
    assert [r["seq"] for r in reports] == [4, 5]
    assert [(r["ta"], r["words"]) for r in reports] == [(1, 3), (1, 8)]


def test_parameters_load_only_with_bank_load():
    words = signal(20, seed=10)
    words[5] = 31
    table = banks(sat_count=8)
    table[1]["tad"].update(sat_count=8, ext_after=2)
    rows = rows_of(words, seq=1) + rows_of(words, seq=2, bank_load=0)
    rows[2]["sector"]["bank"] = 1
    rows[len(rows) // 2 + 2]["sector"]["bank"] = 0
    model = tad.Tad(table)
    model.run(rows)
    assert [r["words"] for r in model.reports()] == [4, 4]


def test_bank_tag_three_reads_bank_zero():
    words = signal(20, seed=11)
    words[5] = 31
    rows = rows_of(words)
    rows[2]["sector"]["bank"] = 3
    model = tad.Tad(banks(sat_count=8))
    model.run(rows)
    assert model.reports()[0]["ta"] == 1


def test_words_outside_a_sector_are_never_flagged():
    rows = [dict(valid=1, adc=[31] * 8, rg=0, sg=0) for _ in range(5)]
    rows += rows_of(signal(10, seed=12))
    rows += [dict(valid=1, adc=[31] * 8, rg=0, sg=0) for _ in range(5)]
    erase = tad.Tad(banks(sat_count=1, ext_after=100)).run(rows)
    assert not any(erase)


def test_short_term_envelope_spreads_a_drop_and_the_envelope_rises_fast():
    words = np.tile(np.array([16, -16] * 4), (60, 1))
    words[20:40] = np.tile(np.array([4, -4] * 4), (20, 1))
    rows = rows_of(words)
    model = tad.Tad(banks(md_frac=4, md_len=1, md_shift=2, level_shift=6))
    erase = model.run(rows)
    tests = model.sectors[0].words

    # A falls by a quarter of the gap a word, L by a sixty-fourth while the words stay clean
    assert [t.short for t in tests[20:25]] == [1664, 1376, 1160, 998, 876]
    assert [t.envelope for t in tests[20:24]] == [2024, 2000, 1976, 1953]
    assert flagged(rows, erase) == list(range(24, 41))
    assert tests[41].envelope == 1953 + 23


def test_envelope_starts_at_the_first_word_and_rises_at_md_shift():
    words = np.tile(np.array([8, -8] * 4), (12, 1))
    words[2:] *= 2
    rows = rows_of(words)
    model = tad.Tad(banks(md_frac=1, md_shift=1, level_shift=7))
    model.run(rows)
    tests = model.sectors[0].words
    assert [t.envelope for t in tests[:5]] == [1024, 1024, 1536, 1792, 1920]


# RECORD STORE


def short_sectors(flags, first_seq=0):
    """Sectors of four words, the second of them saturated where ``flags`` is set, each after one idle cycle."""
    rows = []
    for index, flag in enumerate(flags):
        words = signal(4, seed=20 + index)
        if flag:
            words[1] = 31
        rows += rows_of(words, seq=first_seq + index, lead=1 if index else 2, gap=0, bank_load=int(index == 0))
    return rows + [dict(valid=0, adc=[0] * 8, rg=0, sg=0)]


def test_store_drops_the_ninth_flagged_sector():
    flags = [1] * 6 + [0] + [1] * 3
    model = tad.Tad(banks(sat_count=8))
    model.run(short_sectors(flags))
    last_end = model.sectors[-1].end_cycle
    dones = [(last_end + 100 + index, index) for index in range(10)]
    records = model.records(dones)

    # six flagged, one clean and two flagged fill the store, so the tenth sector is dropped
    assert [(r["ta"], r["words"], r["lost"]) for r in records[:6]] == [(1, 2, 0)] * 6
    assert records[6] == dict(valid=1, seq=6, ta=0, md=0, words=0, lost=1)
    assert [(r["ta"], r["words"], r["lost"]) for r in records[7:9]] == [(1, 2, 0)] * 2
    assert records[9] == dict(valid=1, seq=9, ta=0, md=0, words=0, lost=1)


def test_store_takes_records_again_after_the_dropped_done():
    model = tad.Tad(banks(sat_count=8))
    idle = [dict(valid=0, adc=[0] * 8, rg=0, sg=0) for _ in range(40)]
    model.run(short_sectors([1] * 9) + idle + short_sectors([0, 1], first_seq=9))
    ends = [sector.end_cycle for sector in model.sectors]

    # the dones of the first nine come before the last two sectors end
    dones = [(ends[8] + 10 + index, index) for index in range(9)]
    assert dones[-1][0] < ends[9] + tad.COMPLETE_DELAY
    dones += [(ends[10] + 50, 9), (ends[10] + 60, 10)]
    records = model.records(dones)
    assert records[8]["lost"] and not records[7]["lost"]
    assert records[9] == dict(valid=1, seq=9, ta=0, md=0, words=0, lost=0)
    assert records[10] == dict(valid=1, seq=10, ta=1, md=0, words=2, lost=0)


def test_done_before_read_gate_falls_takes_running_counts():
    words = signal(40, seed=13)
    words[5] = 31
    words[30] = 31
    rows = rows_of(words)
    model = tad.Tad(banks(sat_count=8))
    model.run(rows)
    sector = model.sectors[0]
    cut = sector.words[20].cycle + tad.SHOW_DELAY
    assert model.records([(cut, 0)]) == [dict(valid=1, seq=0, ta=1, md=0, words=2, lost=0)]
    assert model.records([(sector.words[30].cycle + tad.SHOW_DELAY, 0)])[0]["ta"] == 2
    assert model.records([(sector.end_cycle + 20, 0)]) == [dict(model.reports()[0], lost=0)]
