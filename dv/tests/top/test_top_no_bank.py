import random
from types import SimpleNamespace

import cocotb

import topenv
from test_top import (apb_read_raw, assert_chain, assert_decodes, finish, on_bank, rows_of, started,
                      three_banks)
from topenv import LANES, STATUS, SectorPlan, TopEnv, port_sectors
from swr_model import chain, fixed

CNT_BANK_MISS = 0x0040
IRQ_BANK_MISS = 1 << 6
NO_ACTIVE_BANK = 3


# STIMULUS
# Short sectors with no bank active run on bank 0 at its reset value, whose tau
# is zero. Their data are undefined, so the ADC codes are random.


def short_plans(rng, counts, first_lead=3):
    """One read-gate burst of each given length, adc_valid high throughout, a few idle cycles apart."""
    plans = []
    for index, count in enumerate(counts):
        words = [[rng.randint(-32, 31) for _ in range(LANES)] for _ in range(count)]
        head, zone = (0, 0) if index == 0 else (rng.randrange(16), rng.randrange(64))
        lead = first_lead if index == 0 else rng.randint(1, 3)
        plans.append(SectorPlan(SimpleNamespace(words=words), head=head, zone=zone, lead=lead,
                                gap=rng.randint(2, 5)))
    return plans


# CHECKS


async def check_no_bank_sectors(env, first_beat, first_done, first_seq, count):
    """Each sector closes once with bank_miss, on the port and at the formatter, and nothing is activated."""
    await env.wait_dones(first_done + count, limit=4000)
    await env.wait_beats_for(sum(beat.last for beat in env.beats[:first_beat]) + count, limit=4000)
    dones = env.dones[first_done:]
    port, partial = port_sectors(env.beats[first_beat:])
    seqs = [(first_seq + index) & 0xFF for index in range(count)]

    assert len(dones) == count, f"{len(dones)} sector dones, expected {count}"
    assert [seq for _, _, seq in dones] == seqs, f"sector done sequence numbers {[s for _, _, s in dones]}"
    assert all(status & STATUS["bank_miss"] for _, status, _ in dones), \
        f"sector done statuses {[hex(s) for _, s, _ in dones]} without bank_miss"
    assert len(port) == count and not partial, f"{len(port)} closed sectors and {len(partial)} open beats on the port"
    for index, beats in enumerate(port):
        assert beats[0].sos and not any(beat.sos for beat in beats[1:]), f"sector {seqs[index]}: sector start marks"
        assert {beat.seq for beat in beats} == {seqs[index]}, f"sector {seqs[index]}: beats of another sector"
        assert beats[-1].status == dones[index][1], \
            f"sector {seqs[index]}: tlast status {beats[-1].status:#x}, sector done {dones[index][1]:#x}"

    # open counts fall nine cycles after the last sector done
    await env.cycles(12)
    states, active = await env.bank_states()
    assert states == [topenv.IDLE] * 3 and active == NO_ACTIVE_BANK, \
        f"bank states {states}, active {active} after sectors with no active bank"
    assert await env.read(topenv.BANK_OPEN) == 0, "open-sector counts after the closes"
    current = await env.read(topenv.SECTOR_CUR)
    assert current & 0xFF == seqs[-1] and (current >> 8) & 3 == 0, f"SECTOR_CUR {current:#x}"
    assert current >> 12 & 1 and current >> 13 & 1, f"SECTOR_CUR {current:#x} without BANK_LOAD and BANK_MISS"
    assert await env.read(CNT_BANK_MISS) == count, "CNT_BANK_MISS"
    assert await env.read(topenv.IRQ_STATUS) & IRQ_BANK_MISS, "IRQ_STATUS.BANK_MISS"
    return port


async def bank_zero_reads_zero(env):
    words = len(fixed.bank_words(fixed.BANK.zero()))
    nonzero = {}
    for offset in range(words):
        value = await env.read(topenv.BANK_BASE[0] + 4 * offset)
        if value:
            nonzero[offset] = hex(value)
    assert not nonzero, f"bank 0 words after reset {nonzero}"


async def sector_on_committed_bank(env, banks, bank, seq, seed):
    """Commit a bank, read one sector on it and check it bit-exact against the chain model."""
    env.driven.clear()
    first_beat = len(env.beats)
    dones = len(env.dones)
    await env.commit(bank, banks[bank])
    plan = on_bank(banks, bank, seed=seed, lead=2)
    await env.send(rows_of([plan]))
    await env.wait_beats_for(sum(beat.last for beat in env.beats[:first_beat]) + 1, limit=3000)
    await env.wait_dones(dones + 1)

    _, port = assert_chain(env, banks, [chain.sector_start(seq, bank, 1)], first_beat)
    assert port[0][-1].status == 0 and port[0][0].seq == seq, \
        f"sector on bank {bank}: status {port[0][-1].status:#x}, seq {port[0][0].seq}"
    assert len(port[0]) == banks[bank]["det"]["data_words"], f"sector on bank {bank}: {len(port[0])} beats"
    assert_decodes(port[0], plan.readback.data_bits, f"sector on bank {bank} after the sectors with no bank")
    states, active = await env.bank_states()
    assert active == bank and states[bank] == topenv.ACTIVE, f"bank states {states}, active {active}"


# TESTS


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_no_bank_short_sectors_after_reset(dut):
    """Four sectors of 3 to 20 words right after reset with no bank committed, then bank 1 committed and a sector on it."""
    env = await started(dut, 301)
    rng = random.Random(301)
    plans = short_plans(rng, (3, 20, 9, 14), first_lead=1)
    await env.send(rows_of(plans))
    await check_no_bank_sectors(env, 0, 0, 0, len(plans))

    # bank 0 keeps its state, so its writes are taken
    await env.write(topenv.BANK_BASE[0], 0x2A5)
    assert await env.read(topenv.BANK_BASE[0]) == 0x2A5, "bank 0 ID word after a write with no active bank"

    await sector_on_committed_bank(env, three_banks(), 1, len(plans), seed=302)
    await finish(env)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_no_bank_read_gate_high_as_reset_ends(dut):
    """Read gate and adc_valid high through the release of reset at power-on and after an idle reset, with a read
    in the first cycle after the second; short sectors with no bank follow, then a committed bank and a sector on it."""
    rng = random.Random(311)
    banks = three_banks()

    # read gate high from the first cycle of the power-on reset
    plans = short_plans(rng, (4 + 7, 3, 20, 6), first_lead=0)
    env = TopEnv(dut, seed=311)
    env.record_rows = True
    env.drained.clear()
    env.rows.extend(rows_of(plans))
    await env.start(0.8)
    await env.drained.wait()
    await check_no_bank_sectors(env, 0, 0, 0, len(plans))
    await sector_on_committed_bank(env, banks, 1, len(plans), seed=312)

    # read gate rises in the reset's first cycle and stays high past the release
    plans = short_plans(rng, (2 + 9, 5, 17, 3), first_lead=1)
    first_beat, first_done = len(env.beats), len(env.dones)
    env.drained.clear()
    env.rows.extend(rows_of(plans))
    await env.reset(3, through=True)
    data, error, waits = await apb_read_raw(env, 0x0000)
    assert (data, error) == (topenv.ID_VALUE, 0), f"first read after reset {data:#x} pslverr {error}"
    assert waits == 2, f"first read after reset had {waits} wait states, expected 2"
    await env.drained.wait()
    await check_no_bank_sectors(env, first_beat, first_done, 0, len(plans))
    await sector_on_committed_bank(env, banks, 1, len(plans), seed=313)
    await finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_no_bank_after_reset_mid_traffic(dut):
    """Reset while a sector runs on bank 0 with beats flowing, a read in the first cycle after it, short sectors
    with no bank, then bank 0 committed again and a sector on it."""
    env = await started(dut, 321, ready_rate=0.7)
    rng = random.Random(321)
    banks = three_banks()
    await env.commit(0, banks[0])
    env.drained.clear()
    env.rows.extend(rows_of([on_bank(banks, 0, seed=322, snr=24.0), on_bank(banks, 0, seed=323, snr=24.0)]))
    await env.wait_for(lambda: len(env.beats) >= 20, 3000, "beats of the first sector")

    await env.reset(3, keep_rows=True)
    first_beat, first_done = len(env.beats), len(env.dones)
    data, error, waits = await apb_read_raw(env, 0x0000)
    assert (data, error) == (topenv.ID_VALUE, 0), f"first read after reset {data:#x} pslverr {error}"
    assert waits == 2, f"first read after reset had {waits} wait states, expected 2"
    states, active = await env.bank_states()
    assert states == [topenv.IDLE] * 3 and active == NO_ACTIVE_BANK, f"bank states after reset {states}, active {active}"
    await bank_zero_reads_zero(env)

    plans = short_plans(rng, (20, 3, 11, 7))
    await env.send(rows_of(plans))
    await check_no_bank_sectors(env, first_beat, first_done, 0, len(plans))
    await sector_on_committed_bank(env, banks, 0, len(plans), seed=324)
    await finish(env)
