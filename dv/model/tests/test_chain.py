import numpy as np

from swr_model import chain, channel, ddnp, fixed


def plain_bank(gain_init, data_words=16, adapt=False):
    bank = fixed.BANK.zero()
    bank["fe"].update(gain_init=gain_init, gain_shift=6, base_shift=4)
    bank["itr"].update(tau=int(round(1.001 * 2**30)), sync_pattern=channel.DEFAULT_SYNC,
                       sync_len=channel.DEFAULT_SYNC_LEN, sync_window=64)
    bank["eq"]["fir"] = [0, 0, 0, 256, 0, 0, 0, 0, 0, 0]
    bank["eq"]["tgt"] = [256 & 0x3FF, 77]
    bank["det"]["data_words"] = data_words
    bank["ddnp"]["table_bits"] = ddnp.pack_entries([ddnp.default_entry() for _ in range(32)])
    bank["lts"]["est"] = [5, 0, 250, 0, 3, 0, 1, 0]
    if adapt:
        bank["ddnp"]["ctl"].update(mean_en=1, pred_en=1, mean_shift=0)
    return bank


def sector_rows(seed, start):
    config = channel.ChannelConfig(noise=False, jitter_rms=0.0, phase=0.2)
    readback = channel.readback(None, config, np.random.default_rng(seed), data_len=128)
    rows = [dict(valid=0, adc=[0] * 8, rg=0, sg=0) for _ in range(3)]
    for index, word in enumerate(readback.words):
        row = dict(valid=1, adc=[int(v) for v in word], rg=1, sg=0)
        if index == 0:
            row["sector"] = start
        rows.append(row)
    return rows + [dict(valid=0, adc=[0] * 8, rg=0, sg=0) for _ in range(400)]


def test_entries_of_a_sector_without_adaptation_are_the_loaded_bank():
    banks = [plain_bank(1000), plain_bank(1100), plain_bank(1200)]
    rows = sector_rows(1, chain.sector_start(0, 1, 1, snap_en=1))
    result = chain.run(banks, rows)
    assert result.snapshots["fe"][0]["gain"] == 1100 and result.snapshots["fe"][0]["bank"] == 1
    assert result.snapshots["itr"][0]["freq"] == 0
    assert result.snapshots["ddnp"][0]["entries"] == ddnp.bank_entries(banks[1])
    assert result.snapshots["lts"][0]["est"] == [fixed.wrap(v, 8) for v in banks[1]["lts"]["est"]]
    assert len(result.sectors) == 1 and result.sectors[0].status == 0


def test_adapted_entries_follow_the_decisions():
    banks = [plain_bank(1000, adapt=True), plain_bank(1100), plain_bank(1200)]
    rows = sector_rows(2, chain.sector_start(0, 0, 1, snap_en=1))
    result = chain.run(banks, rows)
    entries = result.snapshots["ddnp"][0]["entries"]
    assert entries != ddnp.bank_entries(banks[0])
    assert all(abs(a["m0"] - b["m0"]) <= 16 for a, b in zip(entries, ddnp.bank_entries(banks[0])))
