import numpy as np

from swr_model import eq, fixed


def bank(fir=None, tgt=(128, 0), lts=None, kernel=None, **fields):
    value = fixed.BANK.zero()
    taps = fir if fir is not None else [0, 0, 0, 256, 0, 0, 0, 0, 0, 0]
    value["eq"].update(fir=[t & 0x3FF for t in taps], tgt=[tgt[0] & 0x3FF, tgt[1] & 0x3FF])
    value["eq"].update(fields)
    if lts is not None:
        value["lts"]["est"] = [e & 0xFF for e in lts]
    if kernel is not None:
        value["lts"]["kernel"] = [k & 0x3F for k in kernel]
    return value


def ctl(**fields):
    value = fixed.CTL.zero()
    value.update(valid=1)
    value.update(fields)
    return value


def stream(sample_words, first=0, bank_index=0, gap=1, **first_fields):
    words = []
    for index, samples in enumerate(sample_words):
        fields = dict(sos=1, bank_load=1, bank=bank_index, **first_fields) if index == 0 else dict(bank=bank_index)
        words.append((first + gap * index, ctl(**fields), list(samples)))
    return words


def test_tgt_field_order():
    value = bank(tgt=(100, -20))
    # g1 sits in the lower field, which is element 0
    word = fixed.PKG["swr_eq_par_t"].pack(value["eq"])
    low = fixed.PKG["swr_eq_par_t"].field_range("tgt")[1]
    assert eq.signed_field(word >> low, 10) == 100
    assert eq.signed_field(word >> (low + 10), 10) == -20


def test_schedule():
    words = [(0, ctl(sos=1)), (1, ctl()), (3, ctl(empty=1)), (4, ctl()), (5, ctl(close=1)), (9, ctl(sos=1))]
    schedule = eq.hold_schedule(words)
    assert schedule == [(1, True), (3, False), (4, False), (5, True), (6, False), None]


def test_fir_against_convolution():
    rng = np.random.default_rng(2)
    taps = rng.integers(-512, 512, 10)
    samples = rng.integers(-128, 128, 8 * 40)
    model = eq.Equalizer([bank(fir=list(taps))] * 3)
    out = model.run(stream(samples.reshape(-1, 8)))
    y = np.concatenate([word.y for word in out])
    full = np.convolve(samples, taps)  # full[k + 3] = sum F_j z[k + 3 - j]
    expected = np.clip((full[3:3 + len(y)] + 128) >> 8, -128, 127)
    assert np.array_equal(y, expected)


def ideal_words(bits, g1, g2, history_bits=(0, 0)):
    stream_bits = np.concatenate([history_bits, bits])
    s = 2 * stream_bits - 1
    y = (256 * s[2:] + g1 * s[1:-1] + g2 * s[:-2] + 8) >> 4
    return y


def test_noiseless_target_is_decided_without_error():
    rng = np.random.default_rng(3)
    bits = rng.integers(0, 2, 8 * 50)
    g1, g2 = 140, 40
    y = ideal_words(bits, g1, g2)
    # tap 3 at 256 passes z as y, so z carries the target samples directly
    model = eq.Equalizer([bank(tgt=(g1, g2))] * 3)
    out = model.run(stream(y.reshape(-1, 8)))
    decided = np.concatenate([[(word.ahat >> n) & 1 for n in range(8)] for word in out])
    errors = np.concatenate([word.err for word in out if word.release is not None])
    assert np.array_equal(decided, bits[: len(decided)])
    assert len(errors) > 300
    assert not np.any(errors)


def test_classes_follow_the_lts_numbering():
    bits = [0, 0, 0, 0, 0, 1]
    assert eq.transition_class(bits, 5) == (1, 3)
    assert eq.transition_class([1, 1, 0, 0, 1, 0], 5) == (-1, 4)
    assert eq.transition_class([1, 0, 0, 1, 1, 0], 5) == (-1, 5)
    assert eq.transition_class([1, 1, 1, 0, 0, 1], 5) == (1, 1)
    assert eq.transition_class([0, 0, 0, 0, 0, 0], 5) == (0, None)


def test_lts_correction_on_a_late_rising_transition():
    bits = np.array([0] * 8 + [1] * 8 + [0] * 8 + [1] * 8 + [1] * 16)
    y = ideal_words(bits, 0, 0)
    estimates = [0] * 8
    estimates[3] = 64  # rising after four or more zeros, a quarter bit late
    model = eq.Equalizer([bank(tgt=(0, 0), lts=estimates)] * 3)
    out = model.run(stream(y.reshape(-1, 8)))
    errors = np.concatenate([word.err for word in out])
    # both levels next to the transition drop by 64/256, which is 4 in y units
    assert list(np.flatnonzero(errors)) == [7, 8, 23, 24]
    assert list(errors[[7, 8, 23, 24]]) == [4, 4, 4, 4]


def test_lms_update_lands_ten_cycles_after_emit():
    rng = np.random.default_rng(4)
    samples = rng.integers(-60, 60, (30, 8))
    model = eq.Equalizer([bank(lms_en=1, lms_shift=4)] * 3)
    out = model.run(stream(samples))
    first_change = next(i for i, word in enumerate(out) if word.fir != out[1].fir)
    assert out[0].release == out[0].emit + 5
    assert out[first_change].emit == out[0].release + 7
    assert all(word.fir[3] == 256 and word.fir[4] == 0 for word in out)


def test_no_adaptation_on_preamble_servo_or_other_sector():
    rng = np.random.default_rng(5)
    words = stream(rng.integers(-60, 60, (30, 8)))
    words = [(c, dict(w, preamble=1), s) for c, w, s in words]
    model = eq.Equalizer([bank(lms_en=1, lms_shift=4, tgt_en=1, tgt_shift=2)] * 3)
    out = model.run(words)
    assert out[-1].fir == out[1].fir
    assert model.target(0) == [128, 0] and not model.tgt_updates


def test_target_adapts_toward_the_data():
    rng = np.random.default_rng(6)
    bits = rng.integers(0, 2, 8 * 400)
    y = ideal_words(bits, 160, 48)
    model = eq.Equalizer([bank(tgt=(128, 0), tgt_en=1, tgt_shift=0)] * 3)
    out = model.run(stream(y.reshape(-1, 8)))
    # one target LSB per 2^14 bits of unit error, so 3,200 bits close about 18% of the gap
    g1, g2 = model.target(0)
    assert 131 <= g1 <= 136
    assert 5 <= g2 <= 12
    assert model.tgt_updates and model.tgt_updates[0]["bank"] == 0


def test_snapshot_holds_the_values_in_force():
    words = stream([[1] * 8] * 4) + [(10, ctl(close=1, snap_en=1, seq=0), [0] * 8)]
    model = eq.Equalizer([bank()] * 3)
    model.run(words)
    assert model.snapshots == [
        {"cycle": 12, "seq": 0, "bank": 0, "fir": [0, 0, 0, 256, 0, 0, 0, 0, 0, 0], "tgt": [128, 0]}
    ]


def test_kernel_correction_on_a_late_rising_transition():
    bits = np.array([0] * 8 + [1] * 8 + [0] * 8 + [1] * 8 + [1] * 16)
    y = ideal_words(bits, 0, 0)
    estimates = [0] * 8
    estimates[3] = 64
    kernel = (16, 31, -16, 16)
    model = eq.Equalizer([bank(tgt=(0, 0), lts=estimates, kernel=kernel)] * 3)
    out = model.run(stream(y.reshape(-1, 8)))
    errors = np.concatenate([word.err for word in out])
    # 4 k[n] E over 4096 adds 1, 2 (1.94), -1 and 1 to the errors of bits i-1 to i+2
    assert list(np.flatnonzero(errors)) == [7, 8, 9, 10, 23, 24, 25, 26]
    assert list(errors[[7, 8, 9, 10]]) == [5, 6, -1, 1]
    assert list(errors[[23, 24, 25, 26]]) == [5, 6, -1, 1]


def test_kernel_terms_cross_the_word_edge():
    """A falling transition into lane 6 reaches lane 0 of the next word through k[3] only."""
    bits = np.array([1] * 8 + [1] * 6 + [0] * 2 + [0] * 32)
    y = ideal_words(bits, 0, 0, history_bits=(1, 1))
    estimates = [0] * 8
    estimates[7] = -32   # falling after four or more ones, early
    model = eq.Equalizer([bank(tgt=(0, 0), lts=estimates, kernel=(0, 0, 0, 31))] * 3)
    out = model.run(stream(y.reshape(-1, 8)))
    errors = np.concatenate([word.err for word in out])
    # E = s D = +32 at bit 14; levels of bits 13 and 14 move by -32/256 (2 in y units), K of bit 16 is 31 * 32
    assert errors[13] == 2 and errors[14] == 2
    assert errors[16] == eq.round_shift(4 * 31 * 32, 12)
    assert not errors[[15, 17]].any()
