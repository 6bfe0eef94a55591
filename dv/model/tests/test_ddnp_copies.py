from swr_model import ddnp
from swr_model.fixed import BANK

TARGET = (154, 38)


def bank_of(entries, **control):
    bank = BANK.zero()
    bank["ddnp"]["table_bits"] = ddnp.pack_entries(entries)
    bank["ddnp"]["ctl"].update(control)
    bank["eq"]["tgt"] = [TARGET[0], TARGET[1]]
    return bank


def ones_samples():
    table = ddnp.Table([ddnp.default_entry() for _ in range(32)], *TARGET, [0] * 8)
    return [int(round(table.means[0, 31] / 4))] * 8


def data(bank, sos=0):
    return {"ctl": {"valid": 1, "bank": bank, "sos": sos}, "hard": 0xFF, "llr": [9] * 8, "y": ones_samples()}


def close(bank, seq, snap_en=1):
    return {"ctl": {"valid": 1, "empty": 1, "close": 1, "bank": bank, "seq": seq, "snap_en": snap_en},
            "hard": 0, "llr": [0] * 8, "y": [0] * 8}


def loaded(banks, cycle=0, bank=0):
    copies = ddnp.Copies(banks)
    copies.ctl(cycle, {"valid": 1, "bank_load": 1, "bank": bank})
    return copies


def test_snapshot_holds_only_the_closing_sector():
    banks = [bank_of([ddnp.default_entry() for _ in range(32)], var_en=1) for _ in range(3)]
    copies = loaded(banks)
    for cycle in range(40, 42):
        copies.decision(cycle, data(0, sos=cycle == 40))
    copies.decision(42, close(0, seq=3))
    copies.decision(43, data(0, sos=1))            # next sector's word 0 in the cycle after the close
    copies.finish()
    (seq, bank, entries), = copies.snaps
    assert (seq, bank) == (3, 0) and copies.snap_headers == [(50, 3, 0)]
    # words 0 and 1 of the closed sector: 4 and 8 votes of pattern 31 from ivar_fine 68
    assert entries[31]["ivar"] == 10
    assert copies.entries[0][31]["ivar"] == 10 and copies.fractions[0][31] == 4


def test_load_drops_the_steps_in_flight():
    banks = [bank_of([ddnp.default_entry() for _ in range(32)], var_en=1) for _ in range(3)]
    copies = loaded(banks)
    load = 60
    for cycle in range(load - 8, load + 2):
        copies.decision(cycle, data(0, sos=cycle == load - 8))
    copies.ctl(load, {"valid": 1, "bank_load": 1, "bank": 0})
    copies.finish()
    # words in load-6 .. load are dropped, and the one word after the load steps the loaded copy
    assert copies.dropped == 7
    assert copies.entries[0][31]["ivar"] == 9 and copies.fractions[0][31] == 4


def test_fraction_change_queues_no_build():
    banks = [bank_of([ddnp.default_entry() for _ in range(32)], var_en=1) for _ in range(3)]
    copies = loaded(banks)
    words = [dict(data(0, sos=n == 0), llr=[0, 9, 9, 0, 9, 9, 9, 9]) for n in range(16)]
    for number, word in enumerate(words):
        copies.decision(40 + number, word)
    copies.finish()
    # two votes a word: ivar steps every fourth word, which marks the copy
    assert len(copies.versions[0]) == 2

    copies = loaded(banks)
    copies.decision(40, dict(data(0, sos=1), llr=[0, 9, 9, 0, 9, 9, 9, 9]))
    copies.decision(41, close(0, seq=1, snap_en=0))
    copies.finish()
    assert copies.fractions[0][31] == 6 and copies.entries[0][31]["ivar"] == 8
    assert len(copies.versions[0]) == 1, "a fraction-only change queued a build"


def test_requests_see_a_build_twelve_cycles_after_its_start():
    banks = [bank_of([ddnp.default_entry() for _ in range(32)]) for _ in range(3)]
    copies = loaded(banks, cycle=10)
    copies.finish()
    (first, table), = copies.versions[0]
    assert first == 11 + ddnp.BUILD_VISIBLE == 23
    assert copies.table_at(0, 22) is None and copies.table_at(0, 23) is table


def test_a_swap_under_way_delays_a_load_by_three_cycles_at_most():
    banks = [bank_of([ddnp.default_entry() for _ in range(32)]) for _ in range(3)]
    for offset, bank0_first, bank1_first in ((11, 12 + 17 + 12, 12 + 12), (12, 12, 16 + 12)):
        copies = loaded(banks)                          # the build of bank 0 starts in cycle 1
        copies.ctl(1 + offset, {"valid": 1, "bank_load": 1, "bank": 1})
        copies.finish()
        assert [first for first, _ in copies.versions[0]] == [1 + bank0_first], offset
        assert [first for first, _ in copies.versions[1]] == [1 + bank1_first], offset
