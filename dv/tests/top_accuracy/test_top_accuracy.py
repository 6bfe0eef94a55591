import sys
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import results  # noqa: E402
import test_top  # noqa: E402
import topenv  # noqa: E402
from topenv import STATUS, SectorPlan, frozen_bank, make_bank, port_sectors, sector_bits  # noqa: E402
from swr_model import chain, channel, flt  # noqa: E402

BER_AT_OPERATING_POINT = 1.0e-3
BER_LIMIT = 1.3 * BER_AT_OPERATING_POINT
ACCURACY_BITS = 200000
SECTOR_BITS = 40960


# ACCURACY


def accuracy_bank(head):
    bank = make_bank(test_top.FIR, test_top.TARGET, head=head, zone=8, data_words=SECTOR_BITS // 8)
    bank["fe"].update(gain_en=1, base_en=1)
    bank["eq"].update(lms_en=1)
    bank["itr"]["sync_max_err"] = 2
    return bank


def accuracy_plans(heads):
    rng = np.random.default_rng(2026)
    plans = []
    while sum(len(p.readback.data_bits) for p in plans) < ACCURACY_BITS:
        config = channel.ChannelConfig(snr_db=test_top.ACCURACY_SNR_DB, phase=float(rng.uniform()))
        readback = channel.readback(None, config, rng, data_len=SECTOR_BITS)
        plans.append(SectorPlan(readback, head=heads[len(plans) % len(heads)], zone=8, gap=8))
    return plans


def measure(dut, name, port, plans):
    """BER of the port sectors against the written bits, a sector that did not close normally counting whole."""
    assert len(port) == len(plans), f"{len(port)} sectors on the port for {len(plans)} sent"
    errors, bits, per_sector, closes = 0, 0, [], []
    for beats, plan in zip(port, plans):
        written = plan.readback.data_bits
        hard, _ = sector_bits(beats)
        if beats[-1].status != 0 or len(hard) != len(written):
            sector_errors = len(written)
        else:
            sector_errors = int(np.count_nonzero(hard != written))
        per_sector.append(sector_errors)
        closes.append((len(beats), beats[-1].status))
        errors += sector_errors
        bits += len(written)
    ber = errors / bits

    # floating-point chain on the same sectors, for reference
    flt_config = flt.calibrate(channel.ChannelConfig(snr_db=test_top.ACCURACY_SNR_DB))
    flt_per_sector = [int(flt.detect(flt.FloatChain(flt_config).run(p.readback), p.readback)[2]) for p in plans]
    flt_ber = sum(flt_per_sector) / bits

    results.record(name, snr_db=test_top.ACCURACY_SNR_DB, bits=bits, errors=errors, ber=ber, limit=BER_LIMIT,
                   ratio_to_operating_ber=ber / BER_AT_OPERATING_POINT, float_ber_same_sectors=flt_ber,
                   errors_per_sector=per_sector, float_errors_per_sector=flt_per_sector,
                   beats_and_status=closes)
    dut._log.info(f"{name}: RTL BER {ber:.3e} ({errors} in {bits}), {ber / BER_AT_OPERATING_POINT:.2f} x 1e-3, "
                  f"floating-point BER on the same sectors {flt_ber:.3e}, per sector {per_sector}")
    assert ber <= BER_LIMIT, f"BER {ber:.3e} above {BER_LIMIT:.2e} ({errors} errors in {bits} bits)"


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_accuracy_plain_viterbi(dut):
    """BER over five 40,960-bit sectors in a row on one bank, at the floating-point model's 1e-3 SNR."""
    env = await test_top.started(dut, 101, ready_rate=1.0)
    await env.commit(0, accuracy_bank(4))
    plans = accuracy_plans((4,))
    await env.send(test_top.rows_of(plans))
    await env.wait_beats_for(len(plans), limit=4000)

    port, _ = port_sectors(env.beats)
    measure(dut, "accuracy", port, plans)
    await test_top.finish(env)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_accuracy_first_sector_after_switch(dut):
    """The same sectors on two banks in turn, so every sector is the first after a switch and starts from its bank."""
    env = await test_top.started(dut, 103, ready_rate=1.0)
    for index, head in enumerate((4, 5)):
        await env.commit(index, accuracy_bank(head))
    plans = accuracy_plans((4, 5))
    for index, plan in enumerate(plans):
        await test_top.ready_bank(env, index % 2, limit=12000)
        env.drained.clear()
        env.rows.extend(topenv.sector_rows(plan, index))
        await env.wait_for(lambda: len(env.rows) < 200, 12000, "rows of the previous sector")
    await env.drained.wait()
    await env.wait_beats_for(len(plans), limit=4000)

    port, _ = port_sectors(env.beats)
    assert [beats[0].seq for beats in port] == list(range(len(plans)))
    measure(dut, "accuracy_first_sector_after_switch", port, plans)
    await test_top.finish(env)


# STALL LONGER THAN THE BUFFER


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_stall_longer_than_buffer(dut):
    """Sink stalled through 11,264 beats and one more sector: every sector appears once, in order, truncated with overflow."""
    env = await test_top.started(dut, 102)
    words = (5120, 4096, 2048)
    banks = [frozen_bank(test_top.FIR, test_top.TARGET, head=b, zone=b, data_words=words[b]) for b in range(3)]
    for index, bank in enumerate(banks):
        await env.commit(index, bank)
    env.set_ready_rate(1.0, stall=10**9)

    def plan(bank, seed):
        config = channel.ChannelConfig(snr_db=24.0, phase=0.05)
        return SectorPlan(test_top.readback(config, 8 * words[bank], seed), head=bank, zone=bank, gap=8)

    stalled = [plan(0, 110), plan(1, 111), plan(2, 112), plan(2, 113)]
    await env.send(test_top.rows_of(stalled))
    await env.wait_dones(4, limit=6000)
    assert not env.beats, "beats passed a stalled sink"
    overflow = STATUS["overflow"]
    assert [status for _, status, _ in env.dones] == [0, 0, overflow, overflow], \
        f"sector done statuses {[hex(s) for _, s, _ in env.dones]}"
    results.cover_output("buffer_full")

    env.set_ready_rate(0.9)
    last = plan(2, 114)
    await env.send(topenv.sector_rows(last, 4))
    await env.wait_beats_for(5, limit=16000)
    results.cover_output("buffer_empty")

    port, partial = port_sectors(env.beats)
    assert not partial and [beats[0].seq for beats in port] == [0, 1, 2, 3, 4], \
        f"sectors on the port {[beats[0].seq for beats in port]}"
    assert [len(beats) for beats in port] == [5120, 4096, 1024, 1, 2048], \
        f"beats per sector {[len(beats) for beats in port]}"
    assert [beats[-1].status for beats in port] == [0, 0, overflow, overflow, 0]
    assert await env.read(topenv.CNT_DISCARD) == 1024 + 2048
    assert await env.read(topenv.CNT_OVERFLOW) == 2
    assert await env.read(topenv.IRQ_STATUS) & 0x4, "overflow interrupt status not set"

    # stored beats are the model's beats, the truncated sector a prefix of them
    expected = chain.run(banks, topenv.model_rows(env.driven, test_top.decisions_for((0, 1, 2, 2, 2))))
    problems = []
    for index in (0, 1, 4):
        problems += test_top.check_port_sector(port[index], expected.sectors[index], f"sector {index}")
    want = expected.sectors[2].beats()[:1024]
    seen = [(b.data, b.user & ~0x1FE, b.last) for b in port[2][:-1]]
    if seen != [(d, u & ~0x1FE, 0) for d, u, _ in want[:-1]] or port[2][-1].data != want[-1][0]:
        problems.append("sector 2: stored beats are not the model's first 1,024")
    assert not problems, "\n".join(problems)
    results.cover_output("status_only_beat")
    await test_top.finish(env)
