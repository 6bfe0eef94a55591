import numpy as np

from swr_model import fe, fixed
from swr_model.fixed import floor_shift


def bank(**fields):
    value = fixed.BANK.zero()
    value["fe"].update(gain_init=1024, base_shift=2, gain_shift=3)
    value["fe"].update(fields)
    return value


def sector(seq=1, bank_index=0, bank_load=1, snap_en=1, bank_miss=0):
    return dict(start=1, bank=bank_index, bank_load=bank_load, bank_miss=bank_miss, seq=seq, snap_en=snap_en)


def fb_word(seq, err, ahat=0xFF, **ctl):
    control = fixed.CTL.zero()
    control.update(valid=1, preamble=1, seq=seq)
    control.update(ctl)
    return {"ctl": control, "ahat": ahat, "y": [0] * 8, "err": list(err)}


def test_unity_gain_is_a_shift_to_quarter_lsb():
    for sample in range(-32, 32):
        assert fe.correct_sample(sample, 0, 1024, 0) == fixed.sat(4 * sample, 8)


def test_datapath_against_real_arithmetic():
    rng = np.random.default_rng(1)
    for _ in range(3000):
        sample = int(rng.integers(-32, 32))
        baseline = int(rng.integers(-2048, 2048))
        gain = int(rng.integers(0, 4096))
        alpha = int(rng.integers(-128, 128))
        d = fe.restore(sample, baseline)
        real = (gain / 1024) * (d / 4 + (alpha / 4096) * (d / 4) ** 2) * 4
        code = fe.correct_word([sample], baseline, gain, alpha)[0]
        if -128 < real < 127:
            assert abs(code - real) <= 1.01 + abs(alpha) / 4096 * (d / 4) ** 2 * 4 * 2 / 1024
        assert -128 <= code <= 127


def test_restore_rounds_half_up_and_saturates():
    assert fe.restore(0, 8) == 0       # -8/16 rounds up to 0
    assert fe.restore(0, 9) == -1
    assert fe.restore(31, -2048) == 127
    assert fe.restore(-32, 2047) == -128


def run(model, steps):
    """Words of the front end by cycle, for a list of per-cycle input dicts."""
    words = {}
    for cycle, step in enumerate(steps):
        word = model.cycle(
            cycle,
            step.get("valid", 1),
            step.get("adc", [1] * 8),
            step.get("rg", 1),
            step.get("sg", 0),
            step.get("sector"),
        )
        if word is not None:
            words[cycle] = word
    return words


def test_sector_words():
    model = fe.FrontEnd([bank(), bank(), bank()])
    steps = [dict(rg=0), dict(sector=sector(seq=7, bank_index=1, bank_miss=1)), dict(), dict(valid=0),
             dict(sg=1, valid=0), dict(sg=1), dict(sg=0, valid=0), dict(rg=0, valid=0), dict(rg=0), dict()]
    words = run(model, steps)
    assert sorted(words) == [1, 2, 4, 5, 6, 7]
    first = words[1][0]
    assert first["sos"] and first["bank_load"] and first["bank"] == 1 and first["seq"] == 7
    assert first["status"]["bank_miss"] == 1
    assert not words[2][0]["sos"] and not words[2][0]["bank_load"]
    assert words[4][0]["empty"] and words[4][0]["servo"]
    assert words[5][0]["servo"] and not words[5][0]["empty"]
    assert words[6][0]["empty"] and not words[6][0]["servo"]
    assert words[7][0]["abort"] and words[7][0]["empty"]
    assert words[4][1] == [0] * 8
    assert words[2][1] == [4] * 8


def test_loop_update_timing():
    model = fe.FrontEnd([bank(base_en=1, gain_en=1)] * 3)
    model.cycle(0, 1, [0] * 8, 1, 0, sector(seq=3))
    model.feedback(1, fb_word(3, [10] * 8, ahat=0xFF))
    before = model.cycle(2, 1, [4] * 8, 1, 0)
    after = model.cycle(3, 1, [4] * 8, 1, 0)
    assert before[1] == [16] * 8
    # baseline += (80 << 8) >> 2, gain -= (80 << 8) >> 3
    assert model.acc_b == (80 << 8) >> 2
    assert model.acc_g == (1024 << 12) - ((80 << 8) >> 3)
    assert after[1] == fe.correct_word([4] * 8, model.baseline, model.gain, 0)


def test_loop_filters():
    model = fe.FrontEnd([bank(base_en=1, gain_en=1)] * 3)
    model.cycle(0, 1, [0] * 8, 1, 0, sector(seq=3))
    for cycle, word in enumerate(
        [fb_word(2, [10] * 8), fb_word(3, [10] * 8, empty=1), fb_word(3, [10] * 8, servo=1),
         fb_word(3, [10] * 8, erase=4), fb_word(3, [10] * 8, valid=0),
         fb_word(3, [10] * 8, preamble=0)], start=1):
        model.feedback(cycle, word)
    for cycle in range(1, 10):
        model.cycle(cycle, 1, [0] * 8, 1, 0)
    assert model.acc_b == 0 and model.acc_g == 1024 << 12


def test_load_wins_and_snapshot():
    model = fe.FrontEnd([bank(base_en=1, base_init=5), bank(base_en=1, base_init=-7)] + [bank()])
    model.cycle(0, 1, [0] * 8, 1, 0, sector(seq=1, bank_index=0))
    model.feedback(3, fb_word(1, [2] * 8, close=1, snap_en=1))
    model.cycle(4, 1, [0] * 8, 0, 0)
    model.cycle(5, 1, [0] * 8, 1, 0, sector(seq=2, bank_index=1))
    model.cycle(6, 1, [0] * 8, 1, 0)
    # the update at the load's edge is lost and the snapshot reports sector 1's state
    assert model.acc_b == -7 << 8
    assert model.snapshots == [
        {"cycle": 6, "seq": 1, "bank": 0, "base": ((5 << 8) + ((16 << 8) >> 2)) >> 8, "gain": 1024}
    ]


def test_quiet_lanes():
    assert fe.quiet_lanes([0, 0, 0], [0] * 8, 1) == [1] * 8
    assert fe.quiet_lanes([0, 0, 0], [0] * 8, 0) == [1] * 6 + [0, 0]
    assert fe.quiet_lanes([1, 0, 0], [0] * 8, 0) == [0] + [1] * 5 + [0, 0]
    # a transition into lane 4 silences lanes 2 to 5, lanes 0, 1 only see the history
    assert fe.quiet_lanes([1, 1, 1], [1, 1, 1, 1, 0, 0, 0, 0], 0) == [1, 1, 0, 0, 0, 0, 0, 0]
    assert fe.quiet_lanes([1, 1, 1], [1, 1, 1, 1, 1, 1, 0, 0], 0) == [1, 1, 1, 1, 0, 0, 0, 0]


def test_data_word_counts_quiet_lanes_with_data_shifts():
    model = fe.FrontEnd([bank(base_en=1, gain_en=1, base_shift_data=3, gain_shift_data=5)] * 3)
    model.cycle(0, 1, [0] * 8, 1, 0, sector(seq=3))
    err = [3, -7, 11, 5, -2, 9, 40, -40]
    # history of ones, lanes 0 to 3 quiet, a transition into lane 6
    model.feedback(1, fb_word(3, [0] * 8, ahat=0xFF, preamble=0))
    model.feedback(2, fb_word(3, err, ahat=0b00111111, preamble=0))
    for cycle in range(1, 8):
        model.cycle(cycle, 1, [0] * 8, 1, 0)
    base_first, base_second = 0, floor_shift(sum(err[:4]) << 8, 3)
    gain_second = floor_shift(sum(err[:4]) << 12, 5)
    assert model.acc_b == base_first + base_second
    assert model.acc_g == (1024 << 12) - gain_second


def test_zero_data_shift_holds_in_the_data_only():
    model = fe.FrontEnd([bank(base_en=1, gain_en=1, base_shift_data=0, gain_shift_data=4)] * 3)
    model.cycle(0, 1, [0] * 8, 1, 0, sector(seq=3))
    model.feedback(1, fb_word(3, [6] * 8, ahat=0, preamble=0))
    for cycle in range(1, 6):
        model.cycle(cycle, 1, [0] * 8, 1, 0)
    # six quiet lanes of zeros: SE = 36 held, SA = -36 taken
    assert model.acc_b == 0
    assert model.acc_g == (1024 << 12) + floor_shift(36 << 12, 4)
    model.feedback(6, fb_word(3, [6] * 8, ahat=0))
    for cycle in range(6, 10):
        model.cycle(cycle, 1, [0] * 8, 1, 0)
    assert model.acc_b == (48 << 8) >> 2


def test_history_skips_empty_words_and_keeps_servo_words():
    model = fe.FrontEnd([bank(base_en=1, base_shift_data=1)] * 3)
    model.cycle(0, 1, [0] * 8, 1, 0, sector(seq=3))
    model.feedback(1, fb_word(3, [0] * 8, ahat=0x1F, preamble=0, servo=1))
    model.feedback(2, fb_word(3, [0] * 8, ahat=0xFF, preamble=0, empty=1))
    model.feedback(3, fb_word(3, [4] * 8, ahat=0, preamble=0))
    for cycle in range(1, 8):
        model.cycle(cycle, 1, [0] * 8, 1, 0)
    # the servo word ends in zeros, so every one of lanes 0 to 5 is quiet
    assert model.acc_b == floor_shift(24 << 8, 1)


def test_snapshot_after_two_later_starts_holds_the_first_following_start():
    """Sector 1's close returns after sectors 2 and 3 have started: its entry is the state at sector 2's start."""
    banks = [bank(base_en=1, gain_en=1, base_init=5, gain_init=1000), bank(base_en=1, base_init=-7, gain_init=1100),
             bank(base_en=1, base_init=9, gain_init=1200)]
    model = fe.FrontEnd(banks)
    model.cycle(0, 1, [0] * 8, 1, 0, sector(seq=1, bank_index=0))
    model.feedback(2, fb_word(1, [3] * 8))
    for cycle in range(1, 6):
        model.cycle(cycle, 1, [0] * 8, 1, 0)
    model.cycle(6, 0, [0] * 8, 0, 0)
    base_at_close = ((5 << 8) + ((24 << 8) >> 2)) >> 8
    gain_at_close = model.gain
    model.cycle(7, 1, [0] * 8, 1, 0, sector(seq=2, bank_index=1))
    model.feedback(8, fb_word(2, [4] * 8))
    for cycle in range(8, 12):
        model.cycle(cycle, 1, [0] * 8, 1, 0)
    model.cycle(12, 0, [0] * 8, 0, 0)
    model.cycle(13, 1, [0] * 8, 1, 0, sector(seq=3, bank_index=2))
    model.feedback(14, fb_word(1, [0] * 8, close=1, snap_en=1, preamble=0))
    for cycle in range(14, 20):
        model.cycle(cycle, 1, [0] * 8, 1, 0)
    assert model.snapshots == [{"cycle": 17, "seq": 1, "bank": 0, "base": base_at_close, "gain": gain_at_close}]


def test_snapshot_when_the_next_start_comes_after_the_return():
    model = fe.FrontEnd([bank(base_en=1, base_init=5), bank(base_en=1, base_init=-7), bank()])
    model.cycle(0, 1, [0] * 8, 1, 0, sector(seq=1, bank_index=0))
    model.feedback(3, fb_word(1, [2] * 8, close=1, snap_en=1))
    for cycle in range(1, 6):
        model.cycle(cycle, 1, [0] * 8, 1, 0)
    model.cycle(6, 1, [0] * 8, 1, 0, sector(seq=2, bank_index=1))
    assert model.snapshots == [{"cycle": 6, "seq": 1, "bank": 0, "base": ((5 << 8) + (16 << 6)) >> 8, "gain": 1024}]
