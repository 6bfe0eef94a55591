import itertools

import numpy as np
import cocotb
from cocotb.triggers import FallingEdge

import results
import topenv
from topenv import STATUS, SectorPlan, TopEnv, frozen_bank, make_bank, model_rows, port_sectors, sector_bits
from swr_model import chain, channel, flt
from swr_model.fixed import PKG

ACCURACY_SNR_DB = channel.OPERATING_SNR_DB


def calibrated(snr_db, **channel_options):
    """FIR and target codes from the floating-point calibration of a channel at snr_db, the default
    channel unless channel_options say otherwise, with the calibration itself.

    The float model's FIR takes ADC codes times its front-end gain (1/20 in the calibration,
    whatever the channel's adc_peak), the front end delivers 4 codes per ADC code at unity gain,
    and y is coded at 16 per target unit, so a tap scales by 256 * 16 * gain / 4.
    """
    config = channel.ChannelConfig(snr_db=snr_db, **channel_options)
    settings = flt.calibrate(config)
    scale = 256.0 * 16.0 * settings.gain / 4.0
    fir = np.clip(np.round(np.array(settings.fir) * scale), -512, 511).astype(int)
    target = [256] + [int(round(256 * g)) for g in settings.target[1:]]
    return [int(t) for t in fir], target, settings


def calibrated_taps():
    """FIR and target codes at the plain operating point."""
    fir, target, _ = calibrated(ACCURACY_SNR_DB)
    return fir, target


FIR, TARGET = calibrated_taps()


def noiseless(phase=0.05, **options):
    return channel.ChannelConfig(noise=False, jitter_rms=0.0, phase=phase, **options)


def readback(config, bits, seed):
    rng = np.random.default_rng(seed)
    return channel.readback(None, config, rng, data_len=bits)


def check_port_sector(beats, expected, what):
    """Port beats of one sector against the chain model's sector."""
    want = expected.beats()
    problems = []
    if len(beats) != len(want):
        problems.append(f"{what}: {len(beats)} beats, expected {len(want)}")
    for index, (beat, (data, user, last)) in enumerate(zip(beats, want)):
        if (beat.data, beat.user, beat.last) != (data, user, last):
            problems.append(f"{what}: beat {index} data {beat.data:#018x} user {beat.user:#07x} last {beat.last}, "
                            f"expected {data:#018x} {user:#07x} {last}")
            break
    return problems


def assert_decodes(beats, data_bits, what):
    hard, llr = sector_bits(beats)
    assert len(hard) >= len(data_bits), f"{what}: {len(hard)} bits on the port, {len(data_bits)} written"
    hard, llr = hard[: len(data_bits)], llr[: len(data_bits)]
    errors = int(np.count_nonzero(hard != data_bits))
    assert errors == 0, f"{what}: {errors} hard-bit errors"
    wrong_sign = int(np.count_nonzero(np.where(data_bits == 1, llr <= 0, llr >= 0)))
    assert wrong_sign == 0, f"{what}: {wrong_sign} LLRs whose sign disagrees with the bit"


def assert_chain(env, banks, decisions, first=0):
    """Every port sector from ``first`` on, bit-exact against the chain model run on the driven rows."""
    expected = chain.run(banks, model_rows(env.driven, decisions))
    port, partial = port_sectors(env.beats[first:])
    problems = [] if not partial else [f"{len(partial)} beats after the last tlast"]
    if len(port) != len(expected.sectors):
        problems.append(f"{len(port)} sectors on the port, model expects {len(expected.sectors)}")
    for index, (beats, want) in enumerate(zip(port, expected.sectors)):
        problems += check_port_sector(beats, want, f"sector {index} (seq {want.seq})")
    assert not problems, "\n".join(problems)
    return expected, port


async def finish(env):
    await env.cycles(3)
    env.check_clean()
    if not env.resets:
        frames = 0
        while not env.sink.empty():
            env.sink.recv_nowait()
            frames += 1
        tlasts = sum(beat.last for beat in env.beats)
        assert frames == tlasts, f"the stream sink received {frames} frames, the monitor saw {tlasts} tlast beats"
    results.cover_statuses(status for _, status, _ in env.dones)
    results.export_coverage()


async def started(dut, seed, ready_rate=0.8):
    env = TopEnv(dut, seed=seed)
    env.record_rows = True
    await env.start(ready_rate)
    return env


def sector_plan(config, bits, seed, **options):
    return SectorPlan(readback(config, bits, seed), **options)


def rows_of(plans):
    rows = []
    for tag, plan in enumerate(plans):
        rows += topenv.sector_rows(plan, tag)
    return rows


def data_word_row(plan, bit):
    """Row index, within a plan's rows, of the ADC word holding a data bit's sample."""
    readback = plan.readback
    word = int(np.floor(readback.bit_time[readback.data.start + bit] + 0.5)) // 8
    return plan.lead + plan.servo_before + word + sum(1 for b in plan.bubbles if b <= word)


BANK_IDS = ((3, 5), (7, 12), (11, 40))


def three_banks(frozen=True, words=(128, 96, 60), taus=(1.001, 1.002, 1.003), shifts=(1, 0, 2)):
    build = frozen_bank if frozen else make_bank
    return [build(FIR, TARGET, head=BANK_IDS[b][0], zone=BANK_IDS[b][1], data_words=words[b], tau=taus[b],
                  llr_shift=shifts[b]) for b in range(3)]


def on_bank(banks, bank, bits=None, seed=0, snr=None, phase=0.05, **options):
    tau = banks[bank]["itr"]["tau"] / 2**30
    config = noiseless(phase, tau=tau) if snr is None else channel.ChannelConfig(snr_db=snr, phase=phase, tau=tau)
    bits = bits or 8 * banks[bank]["det"]["data_words"]
    head, zone = BANK_IDS[bank]
    return sector_plan(config, bits, seed, head=head, zone=zone, **options)


# NOISELESS SECTOR


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_noiseless_sector_bit_exact(dut):
    """A noiseless 4,096-bit sector on bank 0, loops frozen: error-free and bit-exact against the chain model."""
    env = await started(dut, 11, ready_rate=1.0)
    bank = frozen_bank(FIR, TARGET, head=3, zone=5, data_words=512)
    banks = [bank, frozen_bank(FIR, TARGET), frozen_bank(FIR, TARGET)]
    await env.commit(0, bank)

    plan = sector_plan(noiseless(), 4096, 1, head=3, zone=5)
    await env.send(rows_of([plan]))
    await env.wait_beats_for(1, limit=2000)

    port, _ = port_sectors(env.beats)
    assert len(port) == 1, f"{len(port)} sectors on the port"
    assert port[0][-1].status == 0, f"status {port[0][-1].status:#x}"
    assert_decodes(port[0], plan.readback.data_bits, "noiseless sector")
    assert_chain(env, banks, [chain.sector_start(0, 0, 1, snap_en=1)])
    await finish(env)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_noiseless_sector_live_loops(dut):
    """A noiseless 4,096-bit sector with the timing, gain and baseline loops and LMS running, random phase."""
    env = await started(dut, 12)
    bank = make_bank(FIR, TARGET, head=1, zone=1, data_words=512)
    bank["fe"].update(gain_en=1, base_en=1)
    bank["eq"].update(lms_en=1)
    await env.commit(0, bank)

    plan = sector_plan(noiseless(phase=0.62, ppm=300.0), 4096, 2, head=1, zone=1)
    await env.send(rows_of([plan]))
    await env.wait_beats_for(1, limit=2000)

    port, _ = port_sectors(env.beats)
    assert len(port) == 1 and port[0][-1].status == 0
    assert_decodes(port[0], plan.readback.data_bits, "noiseless sector, loops live")
    await finish(env)


# LATENCY


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_latency_full_sector(dut):
    """Every bit of a 40,960-bit sector, from its ADC word to the first beat carrying its LLR, against 320 cycles."""
    env = await started(dut, 13, ready_rate=1.0)
    bits = 40960
    bank = make_bank(FIR, TARGET, head=2, zone=9, data_words=bits // 8)
    await env.commit(0, bank)

    plan = sector_plan(channel.ChannelConfig(snr_db=24.0, phase=0.3), bits, 3, head=2, zone=9)
    await env.send(rows_of([plan]))
    await env.wait_beats_for(1, limit=3000)

    port, _ = port_sectors(env.beats)
    assert len(port) == 1 and port[0][-1].status == 0, "latency sector did not close normally"
    assert len(port[0]) == bits // 8
    readback = plan.readback
    adc_cycle = {word: cycle for cycle, tag, word in env.adc_cycles if tag == 0}
    sample = np.floor(readback.bit_time[readback.data] + 0.5).astype(int)
    beat_cycle = np.array([beat.cycle for beat in port[0]])
    latency = beat_cycle[np.arange(bits) // 8] - np.array([adc_cycle[s // 8] for s in sample])
    worst = int(np.argmax(latency))
    results.record("latency", max_cycles=int(latency.max()), min_cycles=int(latency.min()), worst_bit=worst,
                   limit_cycles=320, bits=bits)
    dut._log.info(f"latency: max {latency.max()} cycles at data bit {worst}, min {latency.min()}")
    assert latency.max() <= 320, f"latency {latency.max()} cycles at data bit {worst}, limit 320"
    await finish(env)


# BANK SWITCHING


async def ready_bank(env, bank, limit=3000):
    """Bring a bank to complete, waiting for it to drain first."""
    for _ in range(limit // 8):
        states, active = await env.bank_states()
        if states[bank] == topenv.COMPLETE or (states[bank] == topenv.ACTIVE and active == bank):
            return
        if states[bank] == topenv.IDLE:
            await env.command(bank, complete=1)
            return
        await env.cycles(4)
    raise AssertionError(f"watchdog: bank {bank} did not drain")


def decisions_for(order, first_seq=0, loaded=None):
    decisions, previous = [], loaded
    for index, bank in enumerate(order):
        decisions.append(chain.sector_start(first_seq + index, bank, int(bank != previous)))
        previous = bank
    return decisions


async def read_save(env, buffer, words):
    base = topenv.SAVE_BASE[buffer]
    return [await env.read(base + 4 * offset) for offset in range(words)]


def words_value(words):
    return sum(int(w) << (32 * i) for i, w in enumerate(words))


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_first_commit_after_reset_each_bank(dut):
    """After reset, bank 0, then bank 1, then bank 2 committed first: each sector decodes on it and every unit loaded it."""
    env = await started(dut, 14)
    for first in range(3):
        if first:
            await env.reset()
            env.driven.clear()
            await env.cycles(4)
        first_beat = len(env.beats)
        banks = three_banks()
        bank = banks[first]
        bank["fe"]["gain_init"] = 1024 + 8 * first
        bank["lts"]["est"] = [(v + first) & 0xFF for v in (3, 253, 0, 2, 3, 253, 1, 255)]
        await env.commit(first, bank)

        plan = on_bank(banks, first, seed=20 + first)
        dones = len(env.dones)
        await env.send(rows_of([plan]))
        await env.wait_beats_for(first + 1, limit=2000)
        await env.wait_dones(dones + 1)
        expected, port = assert_chain(env, banks, [chain.sector_start(0, first, 1)], first_beat)
        assert port[0][-1].status == 0 and port[0][0].seq == 0
        assert_decodes(port[0], plan.readback.data_bits, f"first sector on bank {first}")

        # save buffer 0 holds the loaded parameters of every unit
        for _ in range(100):
            seqcnt = await env.read(topenv.SAVE_BASE[0])
            if seqcnt and seqcnt % 2 == 0:
                break
            await env.cycles(8)
        save = await read_save(env, 0, 74)
        assert save[0] == 2, f"bank {first}: save buffer 0 SEQCNT {save[0]}, expected 2"
        assert save[1] == first << 8, f"bank {first}: SECTOR word {save[1]:#x}"
        fe_snap = PKG["swr_fe_snap_t"].unpack(save[2])
        assert fe_snap["gain"] == bank["fe"]["gain_init"], f"front end gain {fe_snap['gain']}"
        assert save[3] == 0, f"timing recovery frequency {save[3]:#x} with frozen loops"
        eq_snap = PKG["swr_eq_snap_t"].unpack(words_value(save[4:8]))
        assert eq_snap["fir"] == bank["eq"]["fir"] and eq_snap["tgt"] == bank["eq"]["tgt"], \
            f"equalizer snapshot {eq_snap}"
        ddnp_snap = PKG["swr_ddnp_snap_t"].unpack(words_value(save[8:72]))
        assert ddnp_snap["table_bits"] == bank["ddnp"]["table_bits"], "DDNP table snapshot differs from the bank"
        lts_snap = PKG["swr_lts_snap_t"].unpack(words_value(save[72:74]))
        assert lts_snap["est"] == bank["lts"]["est"], f"LTS snapshot {lts_snap['est']}"
    await finish(env)


@cocotb.test(timeout_time=16, timeout_unit="ms")
async def test_switch_between_all_banks(dut):
    """Sectors on banks 0, 1, 2, 0, 2, 1, 0: every ordered pair, no sample lost, bit-exact on each bank."""
    env = await started(dut, 15)
    banks = three_banks()
    for index, bank in enumerate(banks):
        await env.commit(index, bank)

    order = (0, 1, 2, 0, 2, 1, 0)
    plans = []
    for index, bank in enumerate(order):
        await ready_bank(env, bank)
        plan = on_bank(banks, bank, seed=30 + index, snr=26.0, lead=1, gap=6,
                       bubbles=(40, 41, 97) if index == 0 else ())
        plans.append(plan)
        env.drained.clear()
        env.rows.extend(topenv.sector_rows(plan, index))
        await env.wait_for(lambda: len(env.rows) < 40, 4000, "rows of the previous sector")
    await env.drained.wait()
    await env.wait_beats_for(len(order), limit=3000)

    _, port = assert_chain(env, banks, decisions_for(order))
    for index, (bank, beats) in enumerate(zip(order, port)):
        assert beats[-1].status == 0, f"sector {index}: status {beats[-1].status:#x}"
        assert beats[0].seq == index
        assert len(beats) == banks[bank]["det"]["data_words"], f"sector {index}: {len(beats)} beats"
        assert_decodes(beats, plans[index].readback.data_bits, f"sector {index} on bank {bank}")
    assert [seq for _, _, seq in env.dones] == list(range(len(order)))
    for previous, bank in zip(order, order[1:]):
        results.cover_bank_switch(previous, bank)
    results.cover_detector("adc_bubble")
    results.cover_detector("short_last_window")
    await finish(env)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_short_read_gate_gap(dut):
    """Three sectors on three banks with read gate low for only three cycles between them."""
    env = await started(dut, 19)
    banks = three_banks()
    for index, bank in enumerate(banks):
        await env.commit(index, bank)
    plans = [on_bank(banks, bank, seed=35 + bank, lead=1, gap=2) for bank in range(3)]
    await env.send(rows_of(plans))
    await env.wait_beats_for(3, limit=3000)

    port, _ = port_sectors(env.beats)
    assert [beats[0].seq for beats in port] == [0, 1, 2]
    for bank, beats in enumerate(port):
        assert beats[-1].status == 0, f"sector {bank}: status {beats[-1].status:#x}"
        assert_decodes(beats, plans[bank].readback.data_bits, f"sector on bank {bank}")
    assert_chain(env, banks, decisions_for((0, 1, 2)))
    await finish(env)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_switch_abort_switch(dut):
    """Switch from bank 0 to bank 1, abort bank 1 in its preamble, switch to bank 2 at once: bank 2 decodes."""
    env = await started(dut, 16)
    banks = three_banks()
    for index, bank in enumerate(banks):
        await env.commit(index, bank)

    plans = [on_bank(banks, 0, seed=40, gap=6),
             on_bank(banks, 1, seed=41, lead=1, gap=6, drop_at=12),
             on_bank(banks, 2, seed=42, lead=1)]
    await env.send(rows_of(plans))
    await env.wait_beats_for(3, limit=3000)

    _, port = assert_chain(env, banks, decisions_for((0, 1, 2)))
    assert [beats[-1].status for beats in port] == [0, STATUS["abort_rg"], 0]
    assert len(port[1]) == 1 and port[1][0].data == 0, "aborted sector should be one status-only beat"
    results.cover_detector("no_data")
    assert_decodes(port[2], plans[2].readback.data_bits, "sector on bank 2 after the abort")
    results.cover_output("status_only_beat")
    results.cover_bank_switch(0, 1)
    results.cover_bank_switch(1, 2)
    await finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_commit_in_last_window_and_servo_gate(dut):
    """COMPLETE of bank 1 in sector 0's last window and of bank 2 inside a servo gate: each activates at the next start."""
    env = await started(dut, 17)
    banks = three_banks()
    await env.commit(0, banks[0])
    await env.write_bank(1, banks[1])
    await env.write_bank(2, banks[2])

    plans = [on_bank(banks, 0, seed=50, gap=40), on_bank(banks, 1, seed=51, gap=20),
             on_bank(banks, 2, seed=52, servo_before=30, lead=2)]
    rows = rows_of(plans)
    last_window = data_word_row(plans[0], 8 * 128 - 100)
    servo_row = len(topenv.sector_rows(plans[0])) + len(topenv.sector_rows(plans[1])) + plans[2].lead + 4
    start = env.rows_driven
    env.drained.clear()
    env.rows.extend(rows)

    await env.wait_for(lambda: env.rows_driven - start >= last_window + 4, 2000, "sector 0's last window")
    await env.command(1, complete=1)
    states, active = await env.bank_states()
    assert states[1] == topenv.COMPLETE and active == 0, f"bank states {states}, active {active}"

    await env.wait_for(lambda: env.rows_driven - start >= servo_row, 4000, "the servo gate before sector 2")
    await env.command(2, complete=1)
    at = env.rows_driven - start
    assert at < servo_row + 20, f"COMPLETE of bank 2 left the servo gate ({at - servo_row} rows in)"
    await env.drained.wait()
    await env.wait_beats_for(3, limit=3000)

    _, port = assert_chain(env, banks, decisions_for((0, 1, 2)))
    for index, beats in enumerate(port):
        assert beats[-1].status == 0, f"sector {index}: status {beats[-1].status:#x}"
        assert len(beats) == banks[index]["det"]["data_words"], f"sector {index} did not run on bank {index}"
    results.cover_bank_switch(0, 1)
    results.cover_bank_switch(1, 2)
    await finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_back_to_back_short_sectors_save_buffers(dut):
    """A long sector then two 128-bit sectors on other banks back to back, with save-buffer reads while they run."""
    env = await started(dut, 18)
    banks = three_banks(words=(128, 16, 16))
    for index, bank in enumerate(banks):
        bank["fe"]["gain_init"] = (1000, 1040, 1080)[index]
        bank["eq"]["fir"][0] = index + 1
        await env.commit(index, bank)

    plans = [on_bank(banks, b, seed=60 + b, lead=1, gap=6) for b in range(3)]
    env.drained.clear()
    env.rows.extend(rows_of(plans))

    snapshots = []
    done = False
    for _ in range(400):
        for buffer in (0, 1):
            before = await env.read(topenv.SAVE_BASE[buffer])
            sector = await env.read(topenv.SAVE_BASE[buffer] + 4)
            fe_word = await env.read(topenv.SAVE_BASE[buffer] + 8)
            eq_word = await env.read(topenv.SAVE_BASE[buffer] + 16)
            after = await env.read(topenv.SAVE_BASE[buffer])
            if before == after and before and before % 2 == 0:
                snapshots.append((buffer, before, sector, fe_word, eq_word))
        if done:
            break
        done = len(env.dones) >= 3
    await env.wait_beats_for(3, limit=3000)

    _, port = assert_chain(env, banks, decisions_for((0, 1, 2)))
    assert [beats[-1].status for beats in port] == [0, 0, 0]
    assert [seq for _, _, seq in env.dones] == [0, 1, 2]

    skipped = await env.read(0x003C)
    final = {buffer: (await env.read(topenv.SAVE_BASE[buffer]), await env.read(topenv.SAVE_BASE[buffer] + 4))
             for buffer in (0, 1)}
    assert final[1] == (2, 1 | 1 << 8), f"save buffer 1 {final[1]}"
    holds_two = final[0] == (4, 2 | 2 << 8)
    holds_zero = final[0] == (2, 0)
    assert (holds_two and skipped == 0) or (holds_zero and skipped == 1), \
        f"save buffer 0 {final[0]} with {skipped} skipped snapshots"

    # a consistent snapshot never mixes two sectors' banks
    for buffer, count, sector, fe_word, eq_word in snapshots:
        bank = banks[(sector >> 8) & 3]
        assert sector & 0xFF in ((0, 2) if buffer == 0 else (1,)), f"buffer {buffer} holds sector {sector & 0xFF}"
        assert PKG["swr_fe_snap_t"].unpack(fe_word)["gain"] == bank["fe"]["gain_init"], \
            f"buffer {buffer} count {count}: front-end gain of another bank"
        assert eq_word & 0x3FF == bank["eq"]["fir"][0], f"buffer {buffer} count {count}: FIR of another bank"
    assert snapshots, "no consistent snapshot was read"
    await finish(env)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_bank_miss(dut):
    """A sector before any commit, then one on an unmatched head while bank 0 is active: both report bank_miss."""
    env = await started(dut, 20)
    banks = three_banks()
    plan = on_bank(banks, 0, seed=25, gap=20)
    await env.send(rows_of([plan]))
    await env.wait_dones(1, limit=3000)
    await env.wait_beats_for(1, limit=500)
    assert env.dones[0][1] & STATUS["bank_miss"], f"sector without an active bank: status {env.dones[0][1]:#x}"
    assert env.dones[0][2] == 0
    first_beat = len(env.beats)
    env.driven.clear()

    await env.commit(0, banks[0])
    plans = [on_bank(banks, 0, seed=26, gap=8), on_bank(banks, 0, seed=27)]
    plans[1].head, plans[1].zone = 9, 9
    await env.send(rows_of(plans))
    await env.wait_beats_for(3, limit=3000)
    decisions = [chain.sector_start(1, 0, 1), chain.sector_start(2, 0, 0, bank_miss=1)]
    _, port = assert_chain(env, banks, decisions, first_beat)
    assert [beats[-1].status for beats in port] == [0, STATUS["bank_miss"]]
    assert_decodes(port[1], plans[1].readback.data_bits, "sector with a bank miss")
    assert await env.read(0x0040) == 2, "CNT_BANK_MISS"
    await finish(env)


# ERRORS AND MODES


async def error_then_normal(dut, seed, broken, cover=None):
    """A sector with an error on bank 0, then a noiseless sector that must decode."""
    env = await started(dut, seed)
    banks = three_banks()
    await env.commit(0, banks[0])
    plans = [broken(banks), on_bank(banks, 0, seed=seed + 100, lead=2)]
    await env.send(rows_of(plans))
    await env.wait_beats_for(2, limit=3000)
    await env.wait_dones(2)
    _, port = assert_chain(env, banks, decisions_for((0, 0)))
    assert port[1][-1].status == 0, f"sector after the error: status {port[1][-1].status:#x}"
    assert_decodes(port[1], plans[1].readback.data_bits, "sector after the error")
    assert [seq for _, _, seq in env.dones] == [0, 1]
    if cover:
        results.cover_gate(cover)
    results.cover_bank_switch(0, 0)
    return env, port


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_read_gate_drop_mid_window(dut):
    """Read gate and adc_valid fall together at data bit 600, inside window 4."""
    def broken(banks):
        plan = on_bank(banks, 0, seed=70, snr=24.0)
        plan.drop_at = data_word_row(plan, 600) - plan.lead
        return plan

    env, port = await error_then_normal(dut, 70, broken, "read_gate_data")
    assert port[0][-1].status == STATUS["abort_rg"], f"status {port[0][-1].status:#x}"
    assert 0 < len(port[0]) < 128, f"aborted sector carried {len(port[0])} beats"
    await finish(env)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_read_gate_drop_in_postamble(dut):
    """Read gate and adc_valid fall after the last data bit, before the last tail bit and its look-ahead."""
    def broken(banks):
        plan = on_bank(banks, 0, seed=71, snr=24.0)
        plan.drop_at = data_word_row(plan, 1024 + 8) - plan.lead
        return plan

    env, port = await error_then_normal(dut, 71, broken, "read_gate_tail")
    assert port[0][-1].status == STATUS["abort_rg"], f"status {port[0][-1].status:#x}"
    await finish(env)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_read_gate_drop_after_tail(dut):
    """Read gate and adc_valid fall in the postamble after the last tail bit's look-ahead: a normal close."""
    def broken(banks):
        plan = on_bank(banks, 0, seed=78, snr=24.0)
        plan.drop_at = data_word_row(plan, 1024 + 31) - plan.lead + 3
        return plan

    env, port = await error_then_normal(dut, 78, broken, "read_gate_postamble")
    assert port[0][-1].status == 0, f"status {port[0][-1].status:#x}"
    assert len(port[0]) == 128
    await finish(env)


async def check_close_counters(dut, env, port, counters):
    """Each close counter agrees with the number of port sectors whose status carries its bit."""
    statuses = [beats[-1].status for beats in port]
    dut._log.info("close status by sector: %s", [hex(s) for s in statuses])
    for name, address in counters:
        count = sum(1 for status in statuses if status & STATUS[name])
        assert await env.read(address) == count, f"counter of {name}, {count} sectors closed with it"


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gates_around_the_last_tail_bit(dut):
    """Frozen loops at tau 1.37: read gate falls, or servo gate rises, from one word before to three
    words after the word with the last tail bit's sample. Each sector closes as the chain model
    says, and the counters agree with the close statuses."""
    env = await started(dut, 79)
    banks = three_banks(taus=(1.37, 1.002, 1.003), words=(16, 96, 60))
    await env.commit(0, banks[0])
    plans = []
    for index, (extra, servo, _) in enumerate(itertools.product(range(-1, 4), (False, True), range(2))):
        plan = on_bank(banks, 0, seed=120 + index, phase=0.05 + 0.043 * index, lead=2, gap=12)
        row = data_word_row(plan, 128 + 31) - plan.lead + extra
        if servo:
            plan.servo = (row,)
            plan.words = row + 1
        else:
            plan.drop_at = row
        plans.append(plan)
    await env.send(rows_of(plans))
    await env.wait_beats_for(len(plans), limit=12000)
    await env.wait_dones(len(plans))
    _, port = assert_chain(env, banks, decisions_for((0,) * len(plans)))
    await check_close_counters(dut, env, port, (("abort_rg", topenv.CNT_ABORT_RG),
                                                ("abort_sg", topenv.CNT_ABORT_SG),
                                                ("no_sync", topenv.CNT_NO_SYNC)))
    await finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_read_gate_falls_as_the_sync_search_ends(dut):
    """Read gate falls word by word around the cycle in which the returned word that ends the sync
    search reaches timing recovery, once with the mark that ends it and once with a mark that never
    matches. Each sector closes as the chain model says, and the counters agree with the statuses."""
    env = await started(dut, 80)
    banks = three_banks()
    await env.commit(0, banks[0])
    head, zone = BANK_IDS[0]
    plans = []
    for index, (match, delay) in enumerate(itertools.product((True, False), range(6, 30))):
        if match:
            plan = on_bank(banks, 0, bits=256, seed=140 + index, lead=2, gap=12)
            last = -1
        else:
            plan = sector_plan(noiseless(0.05, tau=1.001, sync_pattern=0x1C3B), 256, 140 + index, head=head,
                               zone=zone, lead=2, gap=12)
            last = banks[0]["itr"]["sync_window"] - 16 - 1
        plan.drop_at = data_word_row(plan, last) - plan.lead + delay
        plans.append(plan)
    await env.send(rows_of(plans))
    await env.wait_beats_for(len(plans), limit=12000)
    await env.wait_dones(len(plans))
    _, port = assert_chain(env, banks, decisions_for((0,) * len(plans)))
    await check_close_counters(dut, env, port, (("abort_rg", topenv.CNT_ABORT_RG),
                                                ("no_sync", topenv.CNT_NO_SYNC)))
    await finish(env)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_servo_gate_in_preamble(dut):
    """Servo gate for four words early in a 256-bit preamble: acquisition restarts and the sector decodes."""
    env = await started(dut, 72)
    banks = three_banks()
    await env.commit(0, banks[0])
    config = noiseless(0.05, preamble_len=256)
    plan = sector_plan(config, 1024, 72, head=BANK_IDS[0][0], zone=BANK_IDS[0][1], servo=(2, 3, 4, 5))
    await env.send(rows_of([plan]))
    await env.wait_beats_for(1, limit=3000)
    _, port = assert_chain(env, banks, decisions_for((0,)))
    assert port[0][-1].status == 0, f"status {port[0][-1].status:#x}"
    assert_decodes(port[0], plan.readback.data_bits, "sector with servo gate in the preamble")
    results.cover_gate("servo_preamble")
    await finish(env)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_servo_gate_in_sync_search(dut):
    """Servo gate over the sync mark: acquisition restarts after it, the sector closes as the model says, the next decodes."""
    def broken(banks):
        plan = on_bank(banks, 0, seed=77, snr=24.0)
        row = data_word_row(plan, -12) - plan.lead
        plan.servo = tuple(range(row - 2, row + 2))
        return plan

    env, port = await error_then_normal(dut, 77, broken, "servo_sync")
    dut._log.info(f"servo gate over the sync mark: {len(port[0])} beats, status {port[0][-1].status:#x}")
    await finish(env)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_servo_gate_in_data(dut):
    """Servo gate rises during data: the sector closes with abort_sg and the next one decodes."""
    def broken(banks):
        plan = on_bank(banks, 0, seed=73, snr=24.0)
        row = data_word_row(plan, 400) - plan.lead
        plan.servo = tuple(range(row, row + 4))
        return plan

    env, port = await error_then_normal(dut, 73, broken, "servo_data")
    assert port[0][-1].status == STATUS["abort_sg"], f"status {port[0][-1].status:#x}"
    await finish(env)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_no_sync(dut):
    """A sector written with another sync mark closes with no_sync as one status-only beat."""
    def broken(banks):
        return sector_plan(noiseless(0.05, tau=1.001, sync_pattern=0x1C3B), 1024, 74, head=BANK_IDS[0][0],
                           zone=BANK_IDS[0][1])

    env, port = await error_then_normal(dut, 74, broken)
    assert len(port[0]) == 1, f"no-sync sector carried {len(port[0])} beats"
    beat = port[0][0]
    assert beat.data == 0 and beat.sos and beat.last and beat.status == STATUS["no_sync"], \
        f"no-sync beat data {beat.data:#x} user {beat.user:#x}"
    assert env.dones[0][1] == STATUS["no_sync"]
    assert await env.read(topenv.CNT_NO_SYNC) == 1
    results.cover_output("status_only_beat")
    await finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_record_fifo_full(dut):
    """Sink stalled for 18 short sectors: 16 keep their records, the last two lose them with overflow and record_lost."""
    env = await started(dut, 75)
    banks = three_banks(words=(16, 16, 16))
    await env.commit(0, banks[0])
    env.set_ready_rate(1.0, stall=10**9)

    count = 18
    plans = [on_bank(banks, 0, seed=80 + i, snr=26.0, lead=1, gap=2) for i in range(count)]
    await env.send(rows_of(plans))
    await env.wait_dones(count, limit=4000)
    assert not env.beats, "beats passed a stalled sink"
    lost = STATUS["overflow"] | STATUS["record_lost"]
    statuses = [status for _, status, _ in env.dones]
    assert statuses == [0] * 16 + [lost, lost], f"sector done statuses {[hex(s) for s in statuses]}"
    assert await env.read(topenv.CNT_REC_LOST) == 2
    assert await env.read(topenv.CNT_DISCARD) == 2 * 16

    env.set_ready_rate(0.6)
    await env.wait_beats_for(16, limit=3000)
    await env.cycles(50)
    port, partial = port_sectors(env.beats)
    assert len(port) == 16 and not partial, f"{len(port)} sectors on the port"
    assert [beats[0].seq for beats in port] == list(range(16))
    assert all(len(beats) == 16 and beats[-1].status == 0 for beats in port)
    for index, beats in enumerate(port):
        assert_decodes(beats, plans[index].readback.data_bits, f"sector {index}")
    results.cover_output("record_fifo_full")
    await finish(env)


async def apb_read_raw(env, address, limit=8):
    """APB read driven by hand; returns (data, pslverr, wait states)."""
    dut = env.dut
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = address
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    waits = 0
    for _ in range(limit):
        await FallingEdge(dut.clk)
        if int(dut.pready.value):
            break
        waits += 1
    assert int(dut.pready.value), f"watchdog: read of {address:#x} not done in {limit} cycles"
    data, error = int(dut.prdata.value), int(dut.pslverr.value)
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    return data, error, waits


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """Reset in the middle of a sector with ADC words and beats flowing; a read whose access phase is the first cycle after it."""
    env = await started(dut, 76, ready_rate=0.7)
    banks = three_banks()
    await env.commit(0, banks[0])
    plans = [on_bank(banks, 0, seed=90, snr=24.0), on_bank(banks, 0, seed=91, snr=24.0)]
    env.drained.clear()
    env.rows.extend(rows_of(plans))
    await env.wait_for(lambda: len(env.beats) >= 20, 3000, "beats of the first sector")
    dones_before = len(env.dones)

    await env.reset(3, keep_rows=True)
    beats_at_reset = len(env.beats)
    data, error, waits = await apb_read_raw(env, 0x0000)
    assert (data, error) == (topenv.ID_VALUE, 0), f"first read after reset {data:#x} pslverr {error}"
    assert waits == 2, f"first read after reset had {waits} wait states, expected 2"
    states, active = await env.bank_states()
    assert states == [topenv.IDLE] * 3 and active == 3, f"bank states after reset {states}, active {active}"

    # the words taken in reset start nothing, and the lost sector has no sector done
    await env.cycles(400)
    assert len(env.beats) == beats_at_reset and len(env.dones) == dones_before, "output after the reset"

    env.driven.clear()
    await env.commit(0, banks[0])
    plan = on_bank(banks, 0, seed=92, lead=2)
    await env.send(rows_of([plan]))
    await env.wait_beats_for(1, limit=3000)
    await env.wait_dones(dones_before + 1)

    port, partial = port_sectors(env.beats[beats_at_reset:])
    assert len(port) == 1 and not partial, f"{len(port)} sectors after reset"
    assert port[0][0].seq == 0 and port[0][-1].status == 0
    assert len(env.dones) == dones_before + 1 and env.dones[-1][2] == 0
    assert_chain(env, banks, decisions_for((0,)), beats_at_reset)
    assert_decodes(port[0], plan.readback.data_bits, "sector after reset")
    await finish(env)
