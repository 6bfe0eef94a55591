import random

import numpy as np
import pytest

from swr_model import fixed


def test_wrap_and_saturate():
    assert fixed.wrap(31, 6) == 31
    assert fixed.wrap(32, 6) == -32
    assert fixed.wrap(-33, 6) == 31
    assert fixed.sat(40, 6) == 31
    assert fixed.sat(-40, 6) == -32
    assert fixed.satu(-1, 4) == 0
    assert fixed.satu(99, 4) == 15
    values = np.arange(-300, 300)
    assert np.array_equal(fixed.sat(values, 8), np.clip(values, -128, 127))
    assert np.array_equal(fixed.wrap(values, 8), ((values + 128) % 256) - 128)


def test_round_half_up():
    assert fixed.round_shift(5, 1) == 3
    assert fixed.round_shift(-5, 1) == -2
    assert fixed.round_shift(-6, 2) == -1
    assert fixed.round_shift(-7, 2) == -2
    assert fixed.floor_shift(-5, 1) == -3
    values = np.arange(-1000, 1000)
    expected = np.floor(values / 8 + 0.5).astype(np.int64)
    assert np.array_equal(fixed.round_shift(values, 3), expected)
    assert all(fixed.round_shift(int(v), 3) == e for v, e in zip(values, expected))


def test_quantize():
    assert fixed.quantize(0.5, 2, 8) == 2
    assert fixed.quantize(-0.125, 2, 8) == 0
    assert fixed.quantize(100.0, 2, 8) == 127
    assert list(fixed.quantize([-1.0, 0.3], 4, 8)) == [-16, 5]


def test_lanes_round_trip():
    rng = random.Random(1)
    samples = [rng.randint(-32, 31) for _ in range(8)]
    word = fixed.pack_adc(samples)
    assert word < 1 << 48
    assert fixed.unpack_lanes(word, 6, 8) == samples
    assert (word & 0x3F) == samples[0] & 0x3F


# Word counts written beside each parameter block in the package
@pytest.mark.parametrize(
    "name,words",
    [
        ("swr_id_par_t", 1),
        ("swr_fe_par_t", 2),
        ("swr_itr_par_t", 4),
        ("swr_eq_par_t", 5),
        ("swr_det_par_t", 1),
        ("swr_ddnp_entry_t", 2),
        ("swr_ddnp_ctl_par_t", 1),
        ("swr_ddnp_par_t", 65),
        ("swr_lts_par_t", 3),
        ("swr_tad_par_t", 1),
        ("swr_mon_par_t", 1),
    ],
)
def test_bank_block_sizes(name, words):
    assert fixed.PKG[name].width == 32 * words


def test_stream_widths():
    lanes = fixed.P["SWR_LANES"]
    assert fixed.X_WORD.width == fixed.CTL.width + lanes * fixed.P["SWR_X_W"]
    assert fixed.BANK.width == 32 * fixed.P["SWR_BANK_WORDS"]
    assert fixed.BANKS.width == 3 * fixed.BANK.width
    assert fixed.CTL.field_range("valid") == (0, 0)
    assert fixed.CTL.field_range("empty") == (1, 1)


def test_struct_round_trip():
    rng = random.Random(2)
    for kind in (fixed.CTL, fixed.FB_WORD, fixed.DEC_WORD, fixed.BANK, fixed.BM_REQ):
        for _ in range(20):
            word = rng.getrandbits(kind.width)
            assert kind.pack(kind.unpack(word)) == word


def test_struct_fields():
    word = fixed.CTL.pack(valid=1, empty=1, bank=2, status={"no_sync": 1})
    assert word & 1
    assert (word >> 1) & 1
    fields = fixed.CTL.unpack(word)
    assert fields["bank"] == 2
    assert fields["status"]["no_sync"] == 1
    assert fields["sos"] == 0
    with pytest.raises(KeyError):
        fixed.CTL.pack(bogus=1)


def test_signed_fields_and_arrays():
    itr_fields = fixed.PKG["swr_fe_par_t"]
    word = itr_fields.pack(asym_alpha=-3, base_init=-100, gain_init=0x800)
    fields = itr_fields.unpack(word)
    assert fields["asym_alpha"] == -3
    assert fields["base_init"] == -100
    assert fields["gain_init"] == 0x800

    taps = [1, -2, 3, -4, 5, -6, 7, -8, 9, -10]
    eq_par = fixed.PKG["swr_eq_par_t"]
    word = eq_par.pack(fir=taps)
    assert word & 0x3FF == 1
    assert eq_par.unpack(word)["fir"] == [t & 0x3FF for t in taps]

    y_word = fixed.Y_WORD.pack(ctl={"valid": 1}, smp=[-1, 2, 0, 0, 0, 0, 0, 0])
    assert y_word & 0xFF == 0xFF
    assert fixed.Y_WORD.unpack(y_word)["smp"][1] == 2


def test_bank_words():
    bank = fixed.BANK.zero()
    bank["id"]["id"]["head"] = 5
    bank["det"]["data_words"] = 512
    words = fixed.bank_words(bank)
    assert len(words) == fixed.P["SWR_BANK_WORDS"]
    assert words[0] == 5
    assert fixed.bank_from_words(words)["det"]["data_words"] == 512
