import numpy as np

from swr_model import lts
from swr_model.det_stream import make_bank
from swr_model.fixed import quantize

TARGET = (208, 48)  # (1, 0.8125, 0.1875), so unshifted samples are exact codes


def shifted_samples(bits, shifts, target):
    """Target output on NRZ levels moved by the class shifts (1/256 T)."""
    g1, g2 = target
    bits = [int(b) for b in bits]
    moved = np.zeros(len(bits) + 1)
    for i in range(1, len(bits)):
        found = lts.transition_class(bits, i)
        if found is not None:
            moved[i] = found[1] * shifts[found[0]]
    level = 256.0 * (2 * np.array(bits) - 1) - moved[:-1] - moved[1:]
    x = 256 * level
    x[1:] += g1 * level[:-1]
    x[2:] += g2 * level[:-2]
    return quantize(x / 65536.0, 4, 8)


def feed(model, bits, samples, start_cycle, seq, bank_load, gap=9):
    cycle = start_cycle
    words = len(bits) // 8
    for number in range(words):
        ctl = {"valid": 1, "bank": 0, "seq": seq, "sos": int(number == 0), "bank_load": int(bank_load and number == 0)}
        if bank_load and number == 0:
            model.ctl(cycle - 100, ctl)
        model.decision(cycle, {"ctl": ctl, "hard": [int(b) for b in bits[8 * number:8 * number + 8]],
                               "llr": [5] * 8, "y": [int(v) for v in samples[8 * number:8 * number + 8]]})
        cycle += 1 + (gap if (number + 1) % 16 == 0 else 0)
    model.decision(cycle, {"ctl": {"valid": 1, "empty": 1, "close": 1, "bank": 0, "seq": seq, "snap_en": 1},
                           "hard": [0] * 8, "llr": [0] * 8, "y": [0] * 8})
    return cycle + gap


def test_class_table():
    bits = [0, 0, 0, 0, 0, 1, 1, 0, 1, 1, 1, 0]
    assert lts.transition_class(bits, 5) == (3, 1)
    assert lts.transition_class(bits, 7) == (5, -1)
    assert lts.transition_class(bits, 8) == (0, 1)
    assert lts.transition_class(bits, 11) == (6, -1)
    assert lts.transition_class(bits, 6) is None


def test_no_shift_no_motion():
    rng = np.random.default_rng(1)
    bank = make_bank(64, target=TARGET)
    bank["lts"]["en"] = 1
    bank["lts"]["shift"] = 8
    model = lts.LtsModel([bank] * 3)
    bits = rng.integers(0, 2, 2048)
    feed(model, bits, shifted_samples(bits, [0] * 8, TARGET), 1000, 0, True)
    assert model.updates
    assert model.updates[-1].est == [0] * 8


def test_tracks_injected_shifts():
    rng = np.random.default_rng(2)
    injected = [10, 0, -8, 6, -5, 0, 12, 3]
    bank = make_bank(64, target=TARGET)
    bank["lts"]["en"] = 1
    bank["lts"]["shift"] = 7
    model = lts.LtsModel([bank] * 3)
    cycle = 1000
    for seq in range(3):
        bits = rng.integers(0, 2, 8192)
        cycle = feed(model, bits, shifted_samples(bits, injected, TARGET), cycle, seq, seq == 0)
    final = model.updates[-1].est
    assert final[1] + final[5] in (-1, 0, 1)
    for klass in range(8):
        assert abs(final[klass] - injected[klass]) <= 3, (final, injected)
    assert model.snaps[-1][2] == final
