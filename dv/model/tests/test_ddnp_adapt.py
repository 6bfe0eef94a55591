import numpy as np
import pytest

from swr_model import ddnp
from swr_model.fixed import quantize

TARGET = (154, 38)


def control(mean=0, pred=0, var=0, mean_shift=0, var_shift=0):
    return {"rsvd": 0, "mean_en": mean, "pred_en": pred, "var_en": var,
            "mean_shift": mean_shift, "var_shift": var_shift}


def words_of(bits, noise, bias=None):
    """Data words of ideal target samples plus noise, with every LLR nonzero."""
    x = 2.0 * bits - 1.0
    y = x.copy()
    y[1:] += TARGET[0] / 256 * x[:-1]
    y[2:] += TARGET[1] / 256 * x[:-2]
    if bias is not None:
        y += bias
    codes = quantize(y + noise, 4, 8)
    for number in range(len(bits) // 8):
        part = slice(8 * number, 8 * number + 8)
        yield list(bits[part]), [9] * 8, [int(v) for v in codes[part]]


def run(adapter, bits, noise, bias=None, rebuild_every=16):
    table = ddnp.Table(adapter.entries, *TARGET, [0] * 8)
    for number, (hard, llr, y) in enumerate(words_of(bits, noise, bias)):
        adapter.word(hard, llr, y, table.means)
        if (number + 1) % rebuild_every == 0:
            table = ddnp.Table(adapter.entries, *TARGET, [0] * 8)
    return adapter


def test_lfsr_sequence():
    lfsr = ddnp.Lfsr()
    states = set()
    for _ in range(5000):
        states.add(lfsr.state)
        lfsr.step()
    assert len(states) == 5000 and 0 not in states


def test_inverse_variance_settles_at_one_over_variance():
    rng = np.random.default_rng(1)
    sigma = 0.5
    bits = rng.integers(0, 2, 400000)
    adapter = ddnp.Adapter([ddnp.default_entry() for _ in range(32)], control(var=1), ddnp.Lfsr())
    run(adapter, bits, sigma * rng.standard_normal(len(bits)))
    ivar = np.array([e["ivar"] for e in adapter.entries])
    # a one-LSB sign step leaves each entry wandering around the settled value
    assert abs(np.median(ivar) / 8.0 * sigma ** 2 - 1.0) < 0.1, ivar
    assert np.all(np.abs(ivar / 8.0 * sigma ** 2 - 1.0) < 0.7), ivar
    for entry in adapter.entries:
        assert entry["lvar"] == ddnp.log_variance(entry["ivar"])


def test_residual_mean_follows_a_bias():
    rng = np.random.default_rng(2)
    bits = rng.integers(0, 2, 200000)
    adapter = ddnp.Adapter([ddnp.default_entry() for _ in range(32)], control(mean=1), ddnp.Lfsr())
    run(adapter, bits, 0.2 * rng.standard_normal(len(bits)), bias=0.25)
    for name in ("m0", "m1", "m2"):
        values = np.array([e[name] for e in adapter.entries])
        assert abs(np.median(values) - 16) <= 1 and np.all(np.abs(values - 16) <= 8), (name, values)


def test_predictor_follows_correlated_noise():
    rng = np.random.default_rng(3)
    bits = rng.integers(0, 2, 400000)
    white = 0.25 * rng.standard_normal(len(bits))
    noise = white.copy()
    for k in range(1, len(noise)):
        noise[k] += 0.5 * noise[k - 1]
    adapter = ddnp.Adapter([ddnp.default_entry() for _ in range(32)], control(pred=1), ddnp.Lfsr())
    run(adapter, bits, noise)
    w1 = np.array([e["w1"] for e in adapter.entries])
    w2 = np.array([e["w2"] for e in adapter.entries])
    assert abs(np.median(w1) - 64) <= 6 and np.all(np.abs(w1 - 64) <= 32), w1
    assert abs(np.median(w2)) <= 6 and np.all(np.abs(w2) <= 32), w2


def test_zero_llr_skips_and_the_gates_decimate():
    adapter = ddnp.Adapter([ddnp.default_entry() for _ in range(32)], control(var=1, var_shift=15), ddnp.Lfsr())
    table = ddnp.Table(adapter.entries, *TARGET, [0] * 8)
    for _ in range(64):
        adapter.word([1, 0] * 4, [0] * 8, [5] * 8, table.means)
    assert all(e["ivar"] == 8 for e in adapter.entries)
    assert adapter.word_number == 64


# VARIANCE VOTES


def ones_word(offset=0, llr=9):
    """A word of eight 1 bits, all in pattern 31, with samples off the mean by offset."""
    table = ddnp.Table([ddnp.default_entry() for _ in range(32)], *TARGET, [0] * 8)
    ideal = int(round(table.means[0, 31] / 4))
    return [1] * 8, [llr] * 8, [ideal + offset] * 8, table.means


def test_every_bit_of_a_word_votes_on_its_pattern():
    adapter = ddnp.Adapter([ddnp.default_entry() for _ in range(32)], control(var=1), ddnp.Lfsr())
    hard, llr, y, means = ones_word()
    adapter.word(hard, llr, y, means)          # word 0: lanes 4..7 only, k below 4 is skipped
    assert (adapter.entries[31]["ivar"], adapter.fractions[31]) == (9, 0)
    adapter.word(hard, llr, y, means)          # word 1: eight votes of pattern 31
    assert (adapter.entries[31]["ivar"], adapter.fractions[31]) == (10, 0)
    assert adapter.entries[31]["lvar"] == ddnp.log_variance(10)
    assert all(e["ivar"] == 8 for p, e in enumerate(adapter.entries) if p != 31)


def test_votes_of_both_signs_cancel():
    adapter = ddnp.Adapter([ddnp.default_entry() for _ in range(32)], control(var=1), ddnp.Lfsr())
    hard, llr, y, means = ones_word()
    _, _, far, _ = ones_word(12)
    adapter.previous = (hard, llr, y)
    adapter.word_number = 1
    adapter.word(hard, llr, y[:4] + far[4:], means)
    assert (adapter.entries[31]["ivar"], adapter.fractions[31]) == (8, 4) and not adapter.changed


def test_fraction_only_change_is_not_marked():
    adapter = ddnp.Adapter([ddnp.default_entry() for _ in range(32)], control(var=1), ddnp.Lfsr())
    hard, llr, y, means = ones_word()
    adapter.previous = (hard, llr, y)
    adapter.word_number = 1
    adapter.word(hard, [0, 9, 9, 0, 9, 9, 9, 9], y, means)   # zero LLRs take out lanes 0 to 5
    assert (adapter.entries[31]["ivar"], adapter.fractions[31]) == (8, 6)
    assert adapter.entries[31]["lvar"] == 55 and not adapter.changed


@pytest.mark.parametrize("ivar, fraction, offset, want", [
    (255, 4, 0, (255, 7)),     # eight votes up, held at the top
    (1, 4, -60, (1, 0)),       # eight votes down, held at ivar_fine 8
    (1, 0, -60, (1, 0)),
])
def test_saturation_with_eight_votes_of_one_sign(ivar, fraction, offset, want):
    entry = ddnp.default_entry(ivar=ivar)
    hard, llr, y, means = ones_word(offset)
    steps = ddnp.word_steps([entry] * 32, means, hard + hard, llr + llr, y + y, 1, control(var=1), (True, True))
    assert steps[31]["votes"] == (8 if offset == 0 else -8)
    new_fraction, changed = ddnp.land_step(entry, fraction, steps[31])
    assert (entry["ivar"], new_fraction) == want and not changed


def test_loaded_ivar_of_zero_holds_until_its_first_step():
    entries = [ddnp.default_entry(ivar=0, lvar=0) for _ in range(32)]
    adapter = ddnp.Adapter(entries, control(var=1, var_shift=15), ddnp.Lfsr(1 << 16))
    hard, llr, y, means = ones_word()
    adapter.word(hard, llr, y, means)         # the gate is closed
    assert (adapter.entries[31]["ivar"], adapter.fractions[31]) == (0, 4)
    adapter.control["var_shift"] = 0
    adapter.word(hard, llr, y, means)         # q is 0, eight votes up from ivar_fine 4
    assert (adapter.entries[31]["ivar"], adapter.fractions[31]) == (1, 4)
    assert adapter.entries[31]["lvar"] == ddnp.log_variance(1) and adapter.changed


def test_mean_and_predictor_step_only_one_bit_a_word():
    adapter = ddnp.Adapter([ddnp.default_entry() for _ in range(32)], control(mean=1, pred=1), ddnp.Lfsr())
    hard, llr, y, means = ones_word(20)
    adapter.previous = (hard, llr, y)
    adapter.word_number = 1
    adapter.word(hard, llr, y, means)
    assert [adapter.entries[31][name] for name in ("m0", "m1", "m2")] == [1, 1, 1]
    assert adapter.entries[31]["ivar"] == 8 and adapter.fractions[31] == 4
