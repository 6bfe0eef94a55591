import copy
import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, ReadWrite

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import test_top  # noqa: E402
import topenv  # noqa: E402
from topenv import SectorPlan, idle_row, make_bank, model_rows, port_sectors, sector_rows  # noqa: E402
from swr_model import chain, channel, ddnp, det_stream  # noqa: E402
from swr_model.fixed import PKG, bank_words, wrap  # noqa: E402

HEADS = ((3, 5), (7, 12), (11, 40))
SAVE_WORDS = 74
SNAP_STRUCTS = (("fe", "swr_fe_snap_t"), ("itr", "swr_itr_snap_t"), ("eq", "swr_eq_snap_t"),
                ("ddnp", "swr_ddnp_snap_t"), ("lts", "swr_lts_snap_t"))
CNT_SNAP_SKIP = 0x003C
IDLE_AFTER_DONE = 10    # a draining bank is idle from this many cycles after its last sector done


# BANKS


def live_bank(index, data_words, adapt=False):
    """A bank with the gain, baseline, timing and LMS loops running, distinct in every unit's state."""
    head, zone = HEADS[index]
    bank = make_bank(test_top.FIR, test_top.TARGET, head=head, zone=zone, data_words=data_words,
                     tau=(1.001, 1.002, 1.003)[index], llr_shift=(1, 0, 2)[index],
                     lts_est=[(v + 2 * index) & 0xFF for v in (3, 253, 0, 2, 3, 253, 1, 255)])
    bank["fe"].update(gain_en=1, base_en=1, gain_init=(1000, 1040, 1080)[index], base_init=(4, 12, 20)[index])
    bank["eq"].update(lms_en=1)
    bank["eq"]["fir"][0] = index + 1
    if adapt:
        bank["ddnp"]["ctl"].update(mean_en=1, pred_en=1, var_en=1, mean_shift=0, var_shift=2)
    return bank


def adapting_bank(data_words):
    """Bank 0 with DDNP adaptation and the LTS loop, and the loops on the equalizer error frozen."""
    head, zone = HEADS[0]
    bank = topenv.frozen_bank(test_top.FIR, test_top.TARGET, head=head, zone=zone, data_words=data_words,
                              llr_shift=1, lts_est=[3, 253, 0, 2, 3, 253, 1, 255])
    bank["ddnp"]["ctl"].update(mean_en=1, pred_en=1, var_en=1, mean_shift=0, var_shift=2)
    bank["lts"].update(en=1, shift=11)
    return bank


def reloaded_bank(data_words, seed):
    """New contents for bank 0: other gain, FIR tap, estimates and a random DDNP table, adaptation off."""
    bank = live_bank(0, data_words)
    bank["fe"]["gain_init"] = 1130
    bank["eq"]["fir"][0] = 7
    bank["lts"]["est"] = [(v * 3) & 0xFF for v in (2, 1, 255, 0, 4, 255, 254, 3)]
    entries = det_stream.random_entries(np.random.default_rng(seed), spread=0.5)
    bank["ddnp"]["table_bits"] = ddnp.pack_entries(entries)
    return bank


def plan_on(bank_index, bits, seed, phase=0.3, **options):
    head, zone = HEADS[bank_index]
    config = channel.ChannelConfig(noise=False, jitter_rms=0.0, phase=phase, tau=(1.001, 1.002, 1.003)[bank_index])
    readback = channel.readback(None, config, np.random.default_rng(seed), data_len=bits)
    return SectorPlan(readback, head=head, zone=zone, **options)


def start_of(seq, bank):
    return chain.sector_start(seq, bank, 1, snap_en=1)


# CYCLE-EXACT ACCESS
# Each step waits for a falling edge and then for the environment to have sampled and
# driven it, so env.cycle is the cycle whose inputs are set here.


async def edge(env):
    await FallingEdge(env.dut.clk)
    await ReadWrite()
    return env.cycle


async def until(env, cycle):
    now = env.cycle
    while now < cycle:
        now = await edge(env)
    assert now == cycle, f"cycle {cycle} had passed ({now}) before the access could be placed"


async def write_at(env, access, address, value):
    """APB write whose access phase is cycle ``access``; returns pslverr."""
    dut = env.dut
    await until(env, access - 1)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = address
    dut.pwdata.value = value
    dut.pstrb.value = 0xF
    await edge(env)
    dut.penable.value = 1
    await ReadOnly()
    ready, error = int(dut.pready.value), int(dut.pslverr.value)
    await edge(env)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    assert ready, f"write to {address:#06x} in cycle {access} did not complete in its access cycle"
    return error


async def start_at(env, cycle, plan, tag):
    """Queue a sector whose first cycle, with the gate registers showing read gate high, is ``cycle``."""
    now = await edge(env)
    assert not env.rows, f"{len(env.rows)} rows of earlier sectors still queued in cycle {now}"
    idle = cycle - 2 - now
    assert idle >= 0, f"cycle {now} is too late for a sector start in cycle {cycle}"
    plan.lead = 0
    env.drained.clear()
    env.rows.extend([idle_row(plan.head, plan.zone) for _ in range(idle)] + sector_rows(plan, tag))


async def done_cycle(env, seq, limit=4000):
    await env.wait_for(lambda: any(s == seq for _, _, s in env.dones), limit, f"sector done of sector {seq}")
    return next(cycle for cycle, _, s in env.dones if s == seq)


# SAVE BUFFERS


def struct_words(name, value):
    kind = PKG[name]
    word = kind.pack(value)
    return [(word >> (32 * i)) & 0xFFFFFFFF for i in range((kind.width + 31) // 32)]


def expected_save(snapshots, seq):
    """SECTOR and the five units' words of a sector's save buffer, from the chain model."""
    fe = snapshots["fe"][seq]
    words = [seq | fe["bank"] << 8]
    words += struct_words("swr_fe_snap_t", {"base": fe["base"], "gain": fe["gain"]})
    words += struct_words("swr_itr_snap_t", {"freq": snapshots["itr"][seq]["freq"]})
    eq = snapshots["eq"][seq]
    words += struct_words("swr_eq_snap_t", {"fir": eq["fir"], "tgt": eq["tgt"]})
    table = ddnp.pack_entries(snapshots["ddnp"][seq]["entries"])
    words += struct_words("swr_ddnp_snap_t", {"table_bits": table})
    words += struct_words("swr_lts_snap_t", {"est": snapshots["lts"][seq]["est"]})
    return words


async def read_buffer(env, buffer, seq, limit=200):
    """A whole save buffer once it holds ``seq`` complete, read with the SEQCNT retry."""
    base = topenv.SAVE_BASE[buffer]
    for _ in range(limit):
        count = await env.read(base)
        sector = await env.read(base + 4)
        if count % 2 == 0 and count and sector & 0xFF == seq:
            words = [count, sector] + [await env.read(base + 4 * offset) for offset in range(2, SAVE_WORDS)]
            if await env.read(base) == count:
                return words
        await env.cycles(4)
    raise AssertionError(f"watchdog: save buffer {buffer} never held sector {seq} complete")


def table_entries(value):
    return [ddnp.ENTRY.unpack(word) for word in PKG["swr_ddnp_snap_t"].unpack(value)["table_bits"]]


def compare_save(words, want, what):
    """Per-unit differences between a read save buffer and the model's entries."""
    problems = []
    if words[1] != want[0]:
        problems.append(f"{what}: SECTOR {words[1]:#x}, expected {want[0]:#x}")
    offset = 2
    for unit, name in SNAP_STRUCTS:
        count = (PKG[name].width + 31) // 32
        seen, expected = words[offset:offset + count], want[offset - 1:offset - 1 + count]
        if seen != expected:
            value = sum(w << (32 * i) for i, w in enumerate(seen))
            model = sum(w << (32 * i) for i, w in enumerate(expected))
            if unit == "ddnp":
                seen_entries, want_entries = table_entries(value), table_entries(model)
                wrong = [p for p in range(ddnp.PATTERNS) if seen_entries[p] != want_entries[p]]
                detail = (f" in {len(wrong)} patterns, first {wrong[0]}: {seen_entries[wrong[0]]}, "
                          f"expected {want_entries[wrong[0]]}")
            else:
                detail = f" {PKG[name].unpack(value)}, expected {PKG[name].unpack(model)}"
            problems.append(f"{what}: {unit} entry differs{detail}")
        offset += count
    return problems


def check_beats(port, expected, indices, what):
    problems = []
    for index in indices:
        problems += test_top.check_port_sector(port[index], expected.sectors[index], f"{what}, sector {index}")
    return problems


async def complete_when_idle(env, bank, limit=4000):
    for _ in range(limit // 8):
        states, _ = await env.bank_states()
        if states[bank] == topenv.COMPLETE:
            return
        if states[bank] == topenv.IDLE:
            await env.command(bank, complete=1)
            return
        await env.cycles(4)
    raise AssertionError(f"watchdog: bank {bank} did not become idle")


async def pair_then_drain(env, banks, first, second):
    """Sector on bank 0 with DDNP adaptation, then one on bank 1 three cycles later, so bank 0 drains."""
    for index, bank in enumerate(banks):
        await env.commit(index, bank)
    env.drained.clear()
    env.rows.extend(sector_rows(first, 0) + sector_rows(second, 1))
    return await done_cycle(env, 0)


# RELOAD AFTER THE LAST CLOSE


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_reload_in_first_idle_cycle(dut):
    """Bank 0 rewritten from the first cycle it is idle after its adapted sector, then read on by the next sector."""
    env = await test_top.started(dut, 41)
    banks = [live_bank(0, 128, adapt=True), live_bank(1, 16), live_bank(2, 16)]
    new = reloaded_bank(64, 5)
    plans = [plan_on(0, 1024, 400, gap=2), plan_on(1, 128, 401, lead=1), plan_on(0, 512, 402, lead=2)]
    done = await pair_then_drain(env, banks, plans[0], plans[1])

    # first word of the new contents in the first cycle the bank is idle
    words = bank_words(new)
    error = await write_at(env, done + IDLE_AFTER_DONE, topenv.BANK_BASE[0], words[0])
    states, _ = await env.bank_states()
    saved = await read_buffer(env, 0, 0)
    for offset, word in enumerate(words[1:], start=1):
        await env.write(topenv.BANK_BASE[0] + 4 * offset, word)
    await env.command(0, complete=1)
    await env.send(sector_rows(plans[2], 2))
    await env.wait_beats_for(3, limit=4000)
    await env.wait_dones(3)
    later = {buffer: await read_buffer(env, buffer, seq) for buffer, seq in ((0, 2), (1, 1))}

    decisions = [start_of(0, 0), start_of(1, 1), start_of(2, 0)]
    rows = model_rows(env.driven, decisions)
    before = chain.run(banks, rows)
    after = chain.run([new] + banks[1:], rows)
    port, _ = port_sectors(env.beats)
    problems = [] if error == 0 else [f"bank write in cycle {done + IDLE_AFTER_DONE} (sector done {done} + "
                                      f"{IDLE_AFTER_DONE}) refused"]
    if states[0] != topenv.IDLE:
        problems.append(f"bank 0 in state {states[0]} after its first idle cycle")
    assert before.snapshots["ddnp"][0]["entries"] != ddnp.bank_entries(banks[0]), "the model's table did not adapt"
    problems += compare_save(saved, expected_save(before.snapshots, 0), "adapted sector 0")
    problems += compare_save(later[1], expected_save(before.snapshots, 1), "sector 1")
    problems += compare_save(later[0], expected_save(after.snapshots, 2), "sector 2 on the reloaded bank")
    if len(port) != 3:
        problems.append(f"{len(port)} sectors on the port")
    else:
        problems += check_beats(port, before, [1], "old contents")
        problems += check_beats(port, after, [2], "reloaded bank")
        test_top.assert_decodes(port[0], plans[0].readback.data_bits, "adapted sector 0")
    assert not problems, "\n".join(problems)
    await test_top.finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_complete_in_first_idle_cycle_and_start_next(dut):
    """COMPLETE in the first idle cycle and a sector on the bank in the next: it loads the registers, not the adapted copy."""
    env = await test_top.started(dut, 42)
    banks = [adapting_bank(256), live_bank(1, 16), live_bank(2, 16)]
    plans = [plan_on(0, 2048, 410, phase=0.05, gap=2), plan_on(1, 128, 411, lead=1),
             plan_on(0, 2048, 412, phase=0.1)]
    done = await pair_then_drain(env, banks, plans[0], plans[1])

    idle = done + IDLE_AFTER_DONE
    await start_at(env, idle + 1, plans[2], 2)
    error = await write_at(env, idle, topenv.CMD, 0 | 1 << 4)
    saved = await read_buffer(env, 0, 0)
    await env.drained.wait()
    await env.wait_beats_for(3, limit=6000)
    await env.wait_dones(3)
    later = {buffer: await read_buffer(env, buffer, seq) for buffer, seq in ((0, 2), (1, 1))}
    states, active = await env.bank_states()

    decisions = [start_of(0, 0), start_of(1, 1), start_of(2, 0)]
    expected = chain.run(banks, model_rows(env.driven, decisions))
    port, _ = port_sectors(env.beats)
    problems = [] if error == 0 else [f"COMPLETE in cycle {idle} (sector done {done} + {IDLE_AFTER_DONE}) refused"]
    if active != 0:
        problems.append(f"active bank {active} after the sector on bank 0, states {states}")
    for seq in (0, 2):
        assert expected.snapshots["lts"][seq]["est"] != [wrap(v, 8) for v in banks[0]["lts"]["est"]], \
            f"the model's LTS estimates did not move in sector {seq}"
    problems += compare_save(saved, expected_save(expected.snapshots, 0), "adapted sector 0")
    problems += compare_save(later[1], expected_save(expected.snapshots, 1), "sector 1")
    problems += compare_save(later[0], expected_save(expected.snapshots, 2), "sector 2, started the cycle after")
    if len(port) != 3:
        problems.append(f"{len(port)} sectors on the port")
    else:
        problems += check_beats(port, expected, [1], "bank 1")
        if len(port[2]) != 256 or port[2][-1].status != 0:
            problems.append(f"sector 2: {len(port[2])} beats, status {port[2][-1].status:#x}")
        for index in (0, 2):
            test_top.assert_decodes(port[index], plans[index].readback.data_bits, f"adapted sector {index}")
    assert not problems, "\n".join(problems)
    await test_top.finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_write_one_cycle_early_is_refused(dut):
    """A bank write in the cycle before the bank turns idle is refused and leaves the bank as it was."""
    env = await test_top.started(dut, 43)
    banks = [live_bank(0, 64), live_bank(1, 16), live_bank(2, 16)]
    plans = [plan_on(0, 512, 420, gap=2), plan_on(1, 128, 421, lead=1), plan_on(0, 512, 422, lead=2)]
    done = await pair_then_drain(env, banks, plans[0], plans[1])

    # the word that holds the front end's initial gain, written with another gain
    changed = copy.deepcopy(banks[0])
    changed["fe"]["gain_init"] = 1500
    offset = next(i for i, (a, b) in enumerate(zip(bank_words(banks[0]), bank_words(changed))) if a != b)
    error = await write_at(env, done + IDLE_AFTER_DONE - 1, topenv.BANK_BASE[0] + 4 * offset,
                           bank_words(changed)[offset])
    states, _ = await env.bank_states()
    held = await env.read(topenv.BANK_BASE[0] + 4 * offset)
    await env.command(0, complete=1)
    await env.send(sector_rows(plans[2], 2))
    await env.wait_beats_for(3, limit=4000)
    await env.wait_dones(3)
    saved = await read_buffer(env, 0, 2)

    expected = chain.run(banks, model_rows(env.driven, [start_of(0, 0), start_of(1, 1), start_of(2, 0)]))
    port, _ = port_sectors(env.beats)
    problems = [] if error == 1 else [f"bank write in cycle {done + IDLE_AFTER_DONE - 1}, one before idle, accepted"]
    if states[0] != topenv.IDLE:
        problems.append(f"bank 0 in state {states[0]} after the refused write")
    if held != bank_words(banks[0])[offset]:
        problems.append(f"bank word {offset} reads {held:#x} after the refused write")
    problems += compare_save(saved, expected_save(expected.snapshots, 2), "sector 2 on the unchanged bank")
    if len(port) != 3:
        problems.append(f"{len(port)} sectors on the port")
    else:
        problems += check_beats(port, expected, [0, 1, 2], "unchanged bank")
    assert not problems, "\n".join(problems)
    await test_top.finish(env)


# SNAPSHOTS AT EVERY GAP


def cut_after_tail(plan, data_bits=128):
    """Read gate falls three words after the word with the last tail bit, so the close is a normal one."""
    plan.drop_at = test_top.data_word_row(plan, data_bits + 31) - plan.lead + 3
    return plan


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_snapshot_every_gap(dut):
    """Three sectors on three banks, read gate low for gap + 1 cycles before the second and the third, for every gap
    from 0 to 24. The second is three words long, so for short gaps both later sectors start before the first
    one's close has returned to the front end. The entries of the first two against the chain model, and the third
    refused a buffer because the first still holds it."""
    env = await test_top.started(dut, 44)
    banks = [live_bank(index, 16) for index in range(3)]
    for index, bank in enumerate(banks):
        await env.commit(index, bank)

    problems, groups = [], []
    previous = 2
    for gap in range(25):
        seq = 3 * gap
        order = ((previous + 1) % 3, previous, (previous + 2) % 3)
        await complete_when_idle(env, order[0])
        await complete_when_idle(env, order[2])
        first = cut_after_tail(plan_on(order[0], 128, 500 + seq, phase=0.1 + 0.03 * gap, lead=2, gap=gap + 1))
        short = plan_on(order[1], 128, 501 + seq, lead=0, gap=gap + 1, drop_at=3)
        last = plan_on(order[2], 128, 502 + seq, phase=0.8 - 0.03 * gap, lead=0, gap=30)
        start, beats = len(env.driven), len(env.beats)
        env.drained.clear()
        env.rows.extend(sector_rows(first, seq) + sector_rows(short, seq + 1) + sector_rows(last, seq + 2))

        # the last bank drains once the first sector has started, and must be complete again before the second
        await complete_when_idle(env, order[1])
        assert env.rows_driven - start < len(sector_rows(first)), f"gap {gap}: bank {order[1]} late for its sector"
        await env.drained.wait()
        await done_cycle(env, seq + 2)
        await env.wait_beats_for(seq + 3, limit=2000)
        saved = {index: await read_buffer(env, (seq + index) % 2, seq + index) for index in (0, 1)}
        skipped = await env.read(CNT_SNAP_SKIP)
        groups.append((gap, seq, order, start, len(env.driven), beats, len(env.beats), saved, skipped))
        previous = order[2]

    for gap, seq, order, start, stop, first_beat, last_beat, saved, skipped in groups:
        decisions = [start_of(seq, order[0]), start_of(seq + 1, order[1]),
                     chain.sector_start(seq + 2, order[2], 1, snap_en=0)]
        expected = chain.run(banks, model_rows(env.driven[start:stop], decisions))
        for index in (0, 1):
            problems += compare_save(saved[index], expected_save(expected.snapshots, seq + index),
                                     f"gap {gap}, sector {seq + index}")
        if skipped != gap + 1:
            problems.append(f"gap {gap}: CNT_SNAP_SKIP {skipped}, expected {gap + 1}")
        port, partial = port_sectors(env.beats[first_beat:last_beat])
        if len(port) != 3 or partial:
            problems.append(f"gap {gap}: {len(port)} sectors on the port")
            continue
        for index in range(3):
            problems += test_top.check_port_sector(port[index], expected.sectors[index],
                                                   f"gap {gap}, sector {seq + index}")
    dut._log.info(f"snapshots at gaps 0 to 24: {len(problems)} differences")
    assert not problems, "\n".join(problems[:40])
    await test_top.finish(env)


# BANK 0 WITH NO ACTIVE BANK


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_bank0_tau_written_at_a_bank_miss_start(dut):
    """No bank is active after reset, so sectors run on bank 0, which stays writable. Its TAU word is
    written from one cycle before to six cycles after each sector start: every sector closes with
    bank_miss, and a sector after bank 0's commit matches the chain model."""
    env = await test_top.started(dut, 45)
    bank = live_bank(0, 16)
    words = bank_words(bank)
    for offset, word in enumerate(words):
        await env.write(topenv.BANK_BASE[0] + 4 * offset, word)
    other = copy.deepcopy(bank)
    other["itr"]["tau"] = int(round(1.0017 * 2**30))
    tau_words = (words[3], bank_words(other)[3])
    assert tau_words[0] != tau_words[1]

    delays = range(-1, 7)
    problems = []
    for seq, delay in enumerate(delays):
        plan = plan_on(0, 128, 430 + seq, gap=24)
        start = env.cycle + 8
        await start_at(env, start, plan, seq)
        error = await write_at(env, start + delay, topenv.BANK_BASE[0] + 4 * 3, tau_words[(seq + 1) % 2])
        if error:
            problems.append(f"TAU write {delay} cycles after the start of sector {seq} refused")
        await env.drained.wait()
        await done_cycle(env, seq)
    statuses = [status for _, status, _ in env.dones]
    if any(not status & topenv.STATUS["bank_miss"] for status in statuses):
        problems.append(f"sector statuses {[hex(s) for s in statuses]}, each should have bank_miss")

    # bank 0 with its own TAU again, committed, then one sector checked against the model
    await env.wait_beats_for(len(delays), limit=2000)
    first_beat = len(env.beats)
    await env.write(topenv.BANK_BASE[0] + 4 * 3, tau_words[0])
    await env.command(0, complete=1)
    env.driven.clear()
    plan = plan_on(0, 128, 440)
    await env.send(sector_rows(plan, len(delays)))
    await env.wait_beats_for(len(delays) + 1, limit=2000)
    expected = chain.run([bank, live_bank(1, 16), live_bank(2, 16)],
                         model_rows(env.driven, [chain.sector_start(len(delays), 0, 1)]))
    port, _ = port_sectors(env.beats[first_beat:])
    problems += check_beats(port, expected, [0], "after the commit")
    assert not problems, "\n".join(problems)
    await test_top.finish(env)
