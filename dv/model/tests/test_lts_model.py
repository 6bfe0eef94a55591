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


def kernel_samples(bits, shifts, target, kernel):
    """shifted_samples() with the kernel correction of the true shifts added."""
    g1, g2 = target
    bits = [int(b) for b in bits]
    moved = np.zeros(len(bits) + 3)
    for i in range(1, len(bits)):
        found = lts.transition_class(bits, i)
        if found is not None:
            moved[i] = found[1] * shifts[found[0]]
    level = 256.0 * (2 * np.array(bits) - 1) - moved[:len(bits)] - moved[1:len(bits) + 1]
    x = 256 * level
    x[1:] += g1 * level[:-1]
    x[2:] += g2 * level[:-2]
    k0, k1, k2, k3 = kernel
    correction = k0 * moved[1:len(bits) + 1] + k1 * moved[:len(bits)]
    correction[1:] += k2 * moved[:len(bits) - 1]
    correction[2:] += k3 * moved[:len(bits) - 2]
    return quantize((x - 4 * correction) / 65536.0, 4, 8)


def test_kernel_taps_and_table():
    assert lts.kernel_taps(208, 48, (0, 0, 0, 0)) == [256, 464, 256, 48]
    assert lts.kernel_taps(208, 48, (-3, 5, -32, 31)) == [244, 484, 128, 172]
    table = lts.kernel_table((-3, 5, -32, 31), [10, -1, 0, 0, 0, 0, 0, 127])
    assert table[0][0] == -120 and table[1][1] == -20 and table[2][7] == -16256 and table[3][7] == 15748


def test_expected_error_kernel_term():
    bits = [0, 0, 0, 0, 0, 1, 1, 1, 1, 1]
    est = [0, 0, 0, 64, 0, 0, 0, 0]    # the rising transition into bit 5 is class 3
    samples = [0] * len(bits)
    plain = [lts.expected_error(bits, samples, i, est, 0, 0) for i in range(3, 9)]
    kernel = [lts.expected_error(bits, samples, i, est, 0, 0, kernel=(16, -8, 4, -2)) for i in range(3, 9)]
    # X of bits 4 to 7 drops by 4 k[n] E (4096, -2048, 1024, -512), and the rounding offset of 512 makes the last -1
    assert [k - p for k, p in zip(kernel, plain)] == [0, 4, -2, 1, -1, 0]


def test_kernel_matches_samples_with_the_same_kernel():
    rng = np.random.default_rng(4)
    injected = [12, 0, -9, 7, -6, 0, 14, 4]
    kernel = (-4, 6, 10, -5)
    bank = make_bank(64, target=TARGET)
    bank["lts"].update(en=1, shift=8, kernel=[k & 0x3F for k in kernel])
    model = lts.LtsModel([bank] * 3)
    cycle = 1000
    for seq in range(3):
        bits = rng.integers(0, 2, 8192)
        cycle = feed(model, bits, kernel_samples(bits, injected, TARGET, kernel), cycle, seq, seq == 0)
    final = model.updates[-1].est
    for klass in range(8):
        assert abs(final[klass] - injected[klass]) <= 3, (final, injected)


def test_step_shift_clamp():
    assert [lts.clamp_shift(v) for v in (0, 8, 10, 11, 12, 15)] == [11, 11, 11, 11, 12, 15]
    old = 0x1234_5678 & ~0xF | 12
    assert lts.shift_word_write(old, 0x0000_001A, 0x1) == (old & ~0xFF) | 0x1B
    assert lts.shift_word_write(old, 0x0000_001B, 0x1) == (old & ~0xFF) | 0x1B
    assert lts.shift_word_write(old, 0x0000_001F, 0x1) == (old & ~0xFF) | 0x1F
    assert lts.shift_word_write(old, 0x0000_0008, 0xF) == 0x0000_000B
    assert lts.shift_word_write(old, 0xABCD_EF00, 0xE) == 0xABCD_EF00 | (old & 0xFF)
    assert lts.shift_word_write(0, 0xFFFF_FFF0, 0xF) == 0xFFFF_FFFB
    # the register clamps, the loop itself takes any SHIFT it is given
    bank = make_bank(64, target=TARGET)
    bank["lts"].update(en=1, shift=3)
    model = lts.LtsModel([bank] * 3)
    rng = np.random.default_rng(5)
    bits = rng.integers(0, 2, 512)
    feed(model, bits, shifted_samples(bits, [20, 0, 0, 0, 0, 0, 0, 0], TARGET), 1000, 0, True)
    assert model.state.shift == 3
