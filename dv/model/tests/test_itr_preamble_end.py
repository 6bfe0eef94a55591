import numpy as np
import pytest

from swr_model import channel, fixed, itr

G1, G2 = 351, 141          # (1, 1.37, 0.55) in 1/256, with g2 above one half
PB = 192
FIRST_CYCLE = 17           # returned word w comes back in cycle 17 + w


def bank(window):
    value = fixed.BANK.zero()
    value["itr"].update(tau=1 << 30, trk_kp_shift=7, trk_ki_shift=12, sync_pattern=channel.DEFAULT_SYNC,
                        sync_len=channel.DEFAULT_SYNC_LEN, sync_max_err=0, sync_window=window)
    value["eq"]["tgt"] = [G1, G2]
    value["det"]["data_words"] = 64
    return value


def ctl(**fields):
    value = fixed.CTL.zero()
    value.update(valid=1)
    value.update(fields)
    return value


def code(levels, k):
    """Target output of bit k at 16 per target unit, from NRZ levels that carry two history bits first."""
    return int(np.floor((256 * levels[k + 2] + G1 * levels[k + 1] + G2 * levels[k]) / 16 + 0.5))


def late_run_on(preamble_len, data_len=512):
    """Noiseless returned words of a preamble written past PB, with the slicer one bit late up to the mark.

    The samples are the target on the written bits. The decisions follow the
    written bits one bit late on the 2T pattern, which the slicer holds on its
    own when g2 > 1/2, and the written bits from the mark on.
    """
    rng = np.random.default_rng(preamble_len)
    bits = [int(b) for b in channel.write_sector(rng.integers(0, 2, data_len), channel.ChannelConfig(preamble_len=preamble_len))]
    written = [-1, -1] + [2 * b - 1 for b in bits]
    decided = [-1, -1] + [2 * (bits[k - 1] if 0 < k < preamble_len else bits[k]) - 1 for k in range(len(bits))]
    y = [code(written, k) for k in range(len(bits))]
    err = [fixed.sat(y[k] - code(decided, k), 9) for k in range(len(bits))]
    return bits, y, err


def unscreened(y, err, word):
    """Today's word sum without the screen: terms of bits 8w-1 to 8w+6 from bit PB + 1 on."""
    bits = [k for k in range(8 * word - 1, 8 * word + 7) if k >= PB + 1]
    return sum(err[k - 1] * y[k] - err[k] * y[k - 1] for k in bits)


@pytest.mark.parametrize("preamble_len,window", [(208, 96), (272, 96)])
def test_run_on_read_late_makes_no_tracking_update(preamble_len, window):
    """Every term of the run-on is screened, while the same words without the screen give large sums."""
    bits, y, err = late_run_on(preamble_len)
    words = len(bits) // 8
    returned = [(FIRST_CYCLE + w, {"ctl": ctl(), "ahat": 0, "y": y[8 * w:8 * w + 8], "err": err[8 * w:8 * w + 8]})
                for w in range(words)]
    samples = [(c, ctl(sos=int(c == 0), bank_load=int(c == 0)), [0] * 8) for c in range(words + 4)]
    model = itr.Itr([bank(window)] * 3)
    model.run(samples, returned)

    mark_end = preamble_len + channel.DEFAULT_SYNC_LEN - 1
    assert [8 * e["word"] + e["lane"] for e in model.sync_events] == [mark_end + 1]
    updates = {u["edge"]: u["error"] for u in model.updates if u["source"] == "returned"}

    # words whose terms and screen windows lie inside the run-on
    run_on = [w for w in range(PB // 8, words) if 8 * w + 7 < preamble_len]
    assert len(run_on) == (preamble_len - PB) // 8
    assert all(updates[FIRST_CYCLE + w + 4] == 0 for w in run_on)
    assert max(abs(unscreened(y, err, w)) for w in run_on) > 2000

    # from the mark's end on the decisions are right and the loop sees only rounding
    after = range((mark_end >> 3) + 2, (mark_end >> 3) + 20)
    assert all(abs(updates[FIRST_CYCLE + w + 4]) < 200 for w in after)
