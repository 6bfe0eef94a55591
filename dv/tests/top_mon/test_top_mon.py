import math
import sys
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import test_top  # noqa: E402
import topenv  # noqa: E402
from topenv import model_rows, port_sectors, sector_bits  # noqa: E402
from swr_model import chain  # noqa: E402

MON_SEQ = 0x0060
MON_SSE = 0x0064
MON_COUNT = 0x0068
MON_SNR = 0x006C
MON_MARGIN = 0x0070
MON_HIST = (0x0074, 0x0078, 0x007C, 0x0080)
VERSION = 0x0004

BIN_EDGES = (0, 1, 2, 4, 8, 12, 16, 31)  # lowest reliability of each bin


# EXPECTED FIGURES, FROM THE CHAIN MODEL AND THE PORT
def log_table(value):
    value = max(value, 1)
    position = value.bit_length() - 1
    fraction = ((value << 5) >> position) - 32
    return round(160 * position * math.log10(2)) + round(160 * math.log10(1 + (2 * fraction + 1) / 64))


def signal_db(target):
    power = 1 + sum((g / 256) ** 2 for g in target[1:])
    return round(160 * math.log10(256 * power))


def error_sums(banks, rows):
    """SSE and ERRORS of every sector, by sequence number, from the model's loop feedback words."""
    _, _, _, emitted = chain._sample_chain(banks, rows, 64)
    words = sorted((word for word in emitted if word.release is not None), key=lambda word: word.fb_cycle)
    sums, sse, errors, past_dend = {}, 0, 0, False
    for word in words:
        ctl = word.ctl
        if not ctl.get("valid", 1):
            continue
        if ctl.get("sos"):
            sse, errors, past_dend = 0, 0, False
        data = not (ctl.get("empty") or ctl.get("servo") or ctl.get("preamble") or past_dend)
        for lane in range(topenv.LANES):
            erased = (ctl.get("erase", 0) >> lane) & 1
            beyond = ctl.get("dend") and lane > ctl.get("lane", 0)
            if data and not erased and not beyond:
                sse += int(word.err[lane]) ** 2
                errors += 1
        past_dend = past_dend or bool(ctl.get("dend"))
        if ctl.get("close"):
            sums[ctl["seq"]] = (sse, errors)
    return sums


def expected_set(seq, bank, sums, beats, mon):
    sse, errors = sums.get(seq, (0, 0))
    if not errors:
        sse = 0
    _, llr = sector_bits(beats)
    rel = np.abs(llr)
    hist = [0] * 8
    for value in rel:
        hist[max(b for b, edge in enumerate(BIN_EDGES) if value >= edge)] += 1
    snr = (mon["signal_db"] + log_table(errors) - log_table(sse)) & 0xFFFF if errors else 0
    return {
        MON_SEQ: seq | bank << 8 | 1 << 16,
        MON_SSE: sse,
        MON_COUNT: errors | len(rel) << 16,
        MON_SNR: snr,
        MON_MARGIN: int(np.count_nonzero(rel < mon["margin_thresh"])) | mon["margin_thresh"] << 16,
        **{MON_HIST[h]: hist[2 * h] | hist[2 * h + 1] << 16 for h in range(4)},
    }


async def read_set(env):
    return {address: await env.read(address) for address in (MON_SEQ, MON_SSE, MON_COUNT, MON_SNR, MON_MARGIN,
                                                               *MON_HIST)}


def compare(seen, expected, what):
    problems = [f"{what}: {address:#06x} reads {seen[address]:#x}, expected {value:#x}"
                for address, value in expected.items() if seen[address] != value]
    assert not problems, "\n".join(problems)


# SMOKE TEST
@cocotb.test(timeout_time=16, timeout_unit="ms")
async def test_monitor_two_snrs_and_bank_switch(dut):
    """Sectors at 24 and 18.5 dB on bank 0, then one on bank 1: every monitor figure, and a read set held over a sector."""
    env = await test_top.started(dut, 41)
    assert (await env.read(VERSION)) >> 17 & 1 == 1, "VERSION.MON clear in the default build"
    banks = test_top.three_banks()
    banks[0]["mon"].update(margin_thresh=6, signal_db=signal_db(test_top.TARGET))
    banks[1]["mon"].update(margin_thresh=11, signal_db=signal_db(test_top.TARGET) + 40)
    for index in (0, 1):
        await env.commit(index, banks[index])

    order = (0, 0, 1)
    snrs = (24.0, 18.5, 21.0)
    plans = [test_top.on_bank(banks, bank, seed=50 + index, snr=snr, lead=2, gap=8)
             for index, (bank, snr) in enumerate(zip(order, snrs))]
    reads = []

    # sector 0, then its set frozen before sector 1 runs
    await env.send(topenv.sector_rows(plans[0], 0))
    await env.wait_dones(1)
    await env.cycles(2)
    reads.append({MON_SEQ: await env.read(MON_SEQ)})
    await env.send(topenv.sector_rows(plans[1], 1))
    await env.wait_dones(2)
    await env.cycles(2)
    for address in (MON_SSE, MON_COUNT, MON_SNR, MON_MARGIN, *MON_HIST):
        reads[0][address] = await env.read(address)
    reads.append(await read_set(env))

    # bank switch
    await env.send(topenv.sector_rows(plans[2], 2))
    await env.wait_dones(3)
    reads.append(await read_set(env))
    await env.wait_beats_for(3, limit=3000)

    decisions = test_top.decisions_for(order)
    _, port = test_top.assert_chain(env, banks, decisions)
    sums = error_sums(banks, model_rows(env.driven, decisions))
    for index, bank in enumerate(order):
        dut._log.info(f"sector {index}: " + ", ".join(f"{a:#06x}={v:#x}" for a, v in reads[index].items()))
        want = expected_set(index, bank, sums, port[index], banks[bank]["mon"])
        compare(reads[index], want, f"sector {index} at {snrs[index]} dB on bank {bank}")
    snr_db = [np.int16(reads[index][MON_SNR]) / 16 for index in range(3)]
    assert snr_db[0] > snr_db[1], f"SNR estimates {snr_db} do not fall with the channel SNR"
    await test_top.finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_monitor_abort_and_no_sync(dut):
    """An aborted sector, then a no-sync sector and a normal one back to back, each set read while the next runs."""
    env = await test_top.started(dut, 43)
    banks = test_top.three_banks()
    banks[0]["mon"].update(margin_thresh=4, signal_db=signal_db(test_top.TARGET))
    await env.commit(0, banks[0])

    aborted = test_top.on_bank(banks, 0, seed=80, snr=24.0, lead=2, gap=400)
    aborted.drop_at = test_top.data_word_row(aborted, 600) - aborted.lead
    no_sync = test_top.sector_plan(test_top.noiseless(0.05, tau=1.001, sync_pattern=0x1C3B), 1024, 81,
                                   head=test_top.BANK_IDS[0][0], zone=test_top.BANK_IDS[0][1], lead=2, gap=4)
    normal = test_top.on_bank(banks, 0, seed=82, snr=22.0, lead=2, gap=8)
    plans = [aborted, no_sync, normal]

    reads = {}

    async def reader():
        for count in range(1, len(plans) + 1):
            await env.wait_dones(count)
            seen = await read_set(env)
            reads[seen[MON_SEQ] & 0xFF] = seen

    task = cocotb.start_soon(reader())
    await env.send(test_top.rows_of(plans))
    await env.wait_beats_for(len(plans), limit=4000)
    await task

    decisions = test_top.decisions_for((0, 0, 0))
    _, port = test_top.assert_chain(env, banks, decisions)
    sums = error_sums(banks, model_rows(env.driven, decisions))
    statuses = [beats[-1].status for beats in port]
    assert statuses == [topenv.STATUS["abort_rg"], topenv.STATUS["no_sync"], 0], f"statuses {statuses}"
    assert reads, "no monitor set was read"
    for seq, seen in sorted(reads.items()):
        dut._log.info(f"seq {seq}: " + ", ".join(f"{a:#06x}={v:#x}" for a, v in seen.items()))
        want = expected_set(seq, 0, sums, port[seq], banks[0]["mon"])
        if seq == 0:
            # Lanes past the aborted window's last data bit are not data bits, so the
            # histogram is checked for its total only.
            for address in (MON_MARGIN, *MON_HIST):
                want.pop(address)
            bits = seen[MON_COUNT] >> 16
            hist = [seen[a] >> s & 0xFFFF for a in MON_HIST for s in (0, 16)]
            assert sum(hist) == bits and 8 * (len(port[0]) - 1) < bits <= 8 * len(port[0]), \
                f"aborted sector: BITS {bits}, bins {hist}, {len(port[0])} beats"
            want[MON_COUNT] = (want[MON_COUNT] & 0xFFFF) | bits << 16
        if seq == 1:
            want = {address: 0 for address in want} | {MON_SEQ: 1 | 1 << 16, MON_MARGIN: 4 << 16}
        compare(seen, want, f"seq {seq}")
    assert sorted(reads) == [0, 1, 2], f"sets read for sectors {sorted(reads)}"
    await test_top.finish(env)
