import math
import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import results  # noqa: E402
import test_top  # noqa: E402
import topenv  # noqa: E402
from topenv import STATUS, SectorPlan, make_bank, model_rows, port_sectors  # noqa: E402
from swr_model import chain, channel, mon  # noqa: E402

VERSION = 0x0004
MON_REGISTERS = {"MON_SEQ": 0x0060, "MON_SSE": 0x0064, "MON_COUNT": 0x0068, "MON_SNR": 0x006C,
                 "MON_MARGIN": 0x0070, "MON_HIST0": 0x0074, "MON_HIST1": 0x0078, "MON_HIST2": 0x007C,
                 "MON_HIST3": 0x0080}
READ_SET = [name for name in MON_REGISTERS if name != "MON_SEQ"]
BANK_IDS = ((3, 5), (7, 12), (11, 40))
SECTOR_BITS = 4096


# BANKS AND SECTORS


def signal_db(target):
    power = 1.0 + sum((g / 256.0) ** 2 for g in target[1:])
    return int(math.floor(160.0 * math.log10(256.0 * power) + 0.5))


def monitor_banks(words=SECTOR_BITS // 8, thresholds=(6, 11, 20), offsets=(0, 40, -24), shifts=(1, 0, 2)):
    """Three banks with the gain, baseline, timing and LMS loops running, each with its own monitor fields."""
    banks = []
    for index, (head, zone) in enumerate(BANK_IDS):
        bank = make_bank(test_top.FIR, test_top.TARGET, head=head, zone=zone, data_words=words,
                         llr_shift=shifts[index])
        bank["fe"].update(gain_en=1, base_en=1)
        bank["eq"].update(lms_en=1)
        bank["itr"]["sync_max_err"] = 2
        bank["mon"].update(margin_thresh=thresholds[index], signal_db=signal_db(test_top.TARGET) + offsets[index])
        banks.append(bank)
    return banks


def plan_on(bank, seed, snr, bits=SECTOR_BITS, **options):
    config = channel.ChannelConfig(snr_db=snr, ppm=200.0, phase=0.4)
    head, zone = BANK_IDS[bank]
    return SectorPlan(channel.readback(None, config, np.random.default_rng(seed), data_len=bits), head=head,
                      zone=zone, **options)


def starts(order):
    decisions, previous = [], None
    for index, bank in enumerate(order):
        decisions.append(chain.sector_start(index, bank, int(bank != previous)))
        previous = bank
    return decisions


# REGISTER READS


async def read_set(env):
    """MON_SEQ first, which freezes the set, then every other monitor register."""
    seen = {"MON_SEQ": await env.read(MON_REGISTERS["MON_SEQ"])}
    for name in READ_SET:
        seen[name] = await env.read(MON_REGISTERS[name])
    return seen


def expected_sets(env, banks, decisions):
    """The chain model's port check, and the monitor model's result set of every sector by sequence number."""
    expected, port = test_top.assert_chain(env, banks, decisions)
    sets = {result.seq: result for result in mon.results_of(banks, expected)}
    return expected, port, sets


def compare(seen, want, what):
    words = want.registers()
    problems = [f"{what}: {name} reads {seen[name]:#x}, model {words[name]:#x}"
                for name in seen if seen[name] != words[name]]
    assert not problems, "\n".join(problems)


def assert_estimates(result, banks, what):
    """SNR within the chapter's 0.22 dB of the exact figure, and the margin counts in line with the histogram."""
    assert result.errors > 0, f"{what}: no error samples"
    power = 10 ** (banks[result.bank]["mon"]["signal_db"] / 160.0)
    exact = 10.0 * math.log10(power * result.errors / max(result.sse, 1))
    assert abs(result.snr / 16.0 - exact) <= 0.22, f"{what}: SNR {result.snr / 16:.3f} dB, exact {exact:.3f} dB"
    assert sum(result.bins) == result.bits, f"{what}: bins add to {sum(result.bins)}, {result.bits} bits"


# TESTS


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_monitor_figures_at_two_snrs(dut):
    """Two sectors at 24 dB and two at 18 dB on one bank: every monitor register after each sector against the model."""
    env = await test_top.started(dut, 401, ready_rate=0.9)
    version = await env.read(VERSION)
    assert version >> 17 & 1, f"VERSION {version:#x} without the monitor"
    banks = monitor_banks()
    await env.commit(0, banks[0])

    snrs = (24.0, 18.0, 24.0, 18.0)
    plans = [plan_on(0, 410 + index, snr, lead=2, gap=8) for index, snr in enumerate(snrs)]
    reads = []
    for index, plan in enumerate(plans):
        await env.send(topenv.sector_rows(plan, index))
        await env.wait_dones(index + 1, limit=4000)
        reads.append(await read_set(env))
    await env.wait_beats_for(len(plans), limit=4000)

    _, port, sets = expected_sets(env, banks, starts((0,) * len(plans)))
    figures = []
    for index, seen in enumerate(reads):
        want = sets[index]
        compare(seen, want, f"sector {index} at {snrs[index]} dB")
        assert_estimates(want, banks, f"sector {index}")
        assert want.bits == SECTOR_BITS and port[index][-1].status == 0
        figures.append({"snr_db": snrs[index], "estimate_db": want.snr / 16, "mse": want.sse / (256 * want.errors),
                        "low_fraction": want.low / want.bits, "bins": want.bins})
    assert min(f["estimate_db"] for f in figures[0::2]) > max(f["estimate_db"] for f in figures[1::2]) + 3.0, \
        f"estimates {[f['estimate_db'] for f in figures]} do not follow the channel SNR"
    dut._log.info(f"monitor figures {figures}")
    results.record("monitor_two_snrs", sectors=figures)
    await test_top.finish(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_monitor_across_bank_switches(dut):
    """Sectors on banks 0, 1, 2 and 0, each bank with its own margin threshold, signal level and LLR shift."""
    env = await test_top.started(dut, 402, ready_rate=0.9)
    banks = monitor_banks(words=256)
    for index, bank in enumerate(banks):
        await env.commit(index, bank)

    order = (0, 1, 2, 0)
    snrs = (20.0, 18.0, 22.0, 19.0)
    reads = []
    for index, (bank, snr) in enumerate(zip(order, snrs)):
        await test_top.ready_bank(env, bank)
        await env.send(topenv.sector_rows(plan_on(bank, 420 + index, snr, bits=2048, lead=2, gap=8), index))
        await env.wait_dones(index + 1, limit=4000)
        reads.append(await read_set(env))
    await env.wait_beats_for(len(order), limit=4000)

    _, port, sets = expected_sets(env, banks, starts(order))
    for index, (bank, seen) in enumerate(zip(order, reads)):
        want = sets[index]
        compare(seen, want, f"sector {index} on bank {bank}")
        assert want.thresh == banks[bank]["mon"]["margin_thresh"] and want.bank == bank
        assert_estimates(want, banks, f"sector {index}")
    await test_top.finish(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_monitor_read_set_held_while_sectors_close(dut):
    """A set frozen by MON_SEQ stays whole while two more sectors close, and a MON_SEQ read in the cycle after a done sees that sector."""
    env = await test_top.started(dut, 403, ready_rate=1.0)
    banks = monitor_banks(words=64)
    await env.commit(0, banks[0])
    plans = [plan_on(0, 430 + index, 18.0 + 2 * index, bits=512, lead=1, gap=4) for index in range(4)]

    # freeze sector 0's set, then read it piece by piece while sectors 1 and 2 close
    await env.send(topenv.sector_rows(plans[0], 0))
    await env.wait_dones(1, limit=3000)
    frozen = {"MON_SEQ": await env.read(MON_REGISTERS["MON_SEQ"])}
    env.drained.clear()
    env.rows.extend(topenv.sector_rows(plans[1], 1) + topenv.sector_rows(plans[2], 2))
    for name in READ_SET:
        await env.wait_for(lambda: len(env.dones) >= 2 + READ_SET.index(name) // 4, 4000, "the next sector done")
        frozen[name] = await env.read(MON_REGISTERS[name])
    await env.drained.wait()
    await env.wait_dones(3, limit=3000)
    late = {"MON_SEQ": await env.read(MON_REGISTERS["MON_SEQ"])}
    for name in READ_SET:
        late[name] = await env.read(MON_REGISTERS[name])

    # a MON_SEQ read whose access phase starts in the cycle after sector 3's done
    env.drained.clear()
    env.rows.extend(topenv.sector_rows(plans[3], 3))
    await env.wait_for(lambda: len(env.dones) >= 4, 4000, "sector 3's done")
    first_cycle = await apb_read_at_once(env)
    await env.drained.wait()
    await env.wait_beats_for(4, limit=3000)

    _, _, sets = expected_sets(env, banks, starts((0,) * 4))
    compare(frozen, sets[0], "set frozen before sectors 1 and 2 closed")
    compare(late, sets[2], "set read after sector 2")
    assert first_cycle & 0xFF == 3 and first_cycle >> 16 & 1, \
        f"MON_SEQ {first_cycle:#x} right after sector 3's done, expected sector 3"
    await test_top.finish(env)


async def apb_read_at_once(env):
    """MON_SEQ read driven by hand, its setup phase in the cycle of the done just seen."""
    dut = env.dut
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = MON_REGISTERS["MON_SEQ"]
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    for _ in range(8):
        await FallingEdge(dut.clk)
        if int(dut.pready.value):
            break
    assert int(dut.pready.value), "MON_SEQ read did not complete"
    data = int(dut.prdata.value)
    dut.psel.value = 0
    dut.penable.value = 0
    await FallingEdge(dut.clk)
    return data


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_monitor_no_sync_sector(dut):
    """A no-sync sector between two good ones gives a valid set with zero sums and counts."""
    env = await test_top.started(dut, 404, ready_rate=1.0)
    banks = monitor_banks(words=128)
    await env.commit(0, banks[0])
    good = [plan_on(0, 440, 20.0, bits=1024, lead=2, gap=8), plan_on(0, 442, 20.0, bits=1024, lead=2)]
    # The written mark and the data keep at least 7 bits from the bank's mark at every position, so no
    # decision error can make a match. 0x1C3B with random data came within 3 bits, and the sector found a
    # mark once the channel's jitter and taps changed.
    config = channel.ChannelConfig(snr_db=20.0, sync_pattern=0xD980, phase=0.4)
    lost = SectorPlan(channel.readback(channel.preamble_bits(1024), config, np.random.default_rng(441)),
                      head=BANK_IDS[0][0], zone=BANK_IDS[0][1], lead=2, gap=8)
    reads = []
    for index, plan in enumerate((good[0], lost, good[1])):
        await env.send(topenv.sector_rows(plan, index))
        await env.wait_dones(index + 1, limit=4000)
        reads.append(await read_set(env))
    await env.wait_beats_for(3, limit=3000)

    _, port, sets = expected_sets(env, banks, starts((0, 0, 0)))
    assert port[1][-1].status == STATUS["no_sync"]
    for index, seen in enumerate(reads):
        compare(seen, sets[index], f"sector {index}")
    assert reads[1]["MON_SEQ"] == 1 | 1 << 16 and all(reads[1][name] == 0 for name in READ_SET if name != "MON_MARGIN")
    await test_top.finish(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_monitor_leaves_out_erased_bits(dut):
    """With the defect detector built in, a sector with 200 saturated samples: erased bits are in neither the error sums nor the histogram."""
    env = await test_top.started(dut, 405, ready_rate=0.9)
    version = await env.read(VERSION)
    assert version >> 16 & 3 == 3, f"VERSION {version:#x}: this test needs both the defect detector and the monitor"
    banks = monitor_banks()
    for bank in banks:
        bank["tad"].update(sat_count=6, sat_margin=1, jump_thresh=24, level_shift=6, md_shift=3, md_frac=5, md_len=4,
                           ext_before=2, ext_after=4)
    await env.commit(0, banks[0])
    plans = [plan_on(0, 450 + index, 22.0, lead=2, gap=8) for index in range(2)]
    start = int(np.floor(plans[0].readback.bit_time[plans[0].readback.data.start + 1800] + 0.5))
    plans[0].readback.adc[start:start + 200] = 31
    reads = []
    for index, plan in enumerate(plans):
        await env.send(topenv.sector_rows(plan, index))
        await env.wait_dones(index + 1, limit=4000)
        reads.append(await read_set(env))
    await env.wait_beats_for(2, limit=4000)

    decisions = starts((0, 0))
    expected = chain.run_with_tad(banks, model_rows(env.driven, decisions))
    port, _ = port_sectors(env.beats)
    problems = []
    for index, (beats, want) in enumerate(zip(port, expected.sectors)):
        problems += test_top.check_port_sector(beats, want, f"sector {index}")
    assert not problems, "\n".join(problems)
    sets = {result.seq: result for result in mon.results_of(banks, expected)}
    for index, seen in enumerate(reads):
        compare(seen, sets[index], f"sector {index}")
    erased = int(np.sum(expected.sectors[0].erase))
    assert erased and sets[0].bits == SECTOR_BITS - erased, f"{sets[0].bits} bits counted with {erased} erased"
    assert sets[1].bits == SECTOR_BITS
    await test_top.finish(env)
