import os
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import results  # noqa: E402
import test_top  # noqa: E402
import topenv  # noqa: E402
from topenv import STATUS, SectorPlan, frozen_bank, make_bank, port_errors, port_sectors, sector_bits  # noqa: E402
from swr_model import chain, channel, ddnp, ddnp_float, ddnp_point, flt  # noqa: E402
from swr_model.fixed import PKG, wrap  # noqa: E402

BER_AT_OPERATING_POINT = 1.0e-3
BER_LIMIT = 1.3 * BER_AT_OPERATING_POINT
ACCURACY_BITS = 200000
SECTOR_BITS = 40960


def record(name, **figures):
    """Record a figure set; the suite of the reduced build keeps its own names."""
    module = os.environ.get("COCOTB_TEST_MODULES", "").split(",")[0]
    results.record(f"{name}_reduced" if module.endswith("_reduced") else name, **figures)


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

    record(name, snr_db=test_top.ACCURACY_SNR_DB, bits=bits, errors=errors, ber=ber, limit=BER_LIMIT,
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


# DDNP AND LTS RUNNING
# The banks start from a neutral table (zero predictors and residual means, ivar
# 1.0) in the shipped configuration: the inverse variances adapt at the fastest
# gate rate, the means and predictors are held, and the LTS loop runs from zero
# class estimates. The first SETTLE_SECTORS sectors of a head are not measured.

DDNP_CONTROL = replace(ddnp_float.SHIPPED, llr_shift=ddnp_point.LLR_SHIFT)
LTS_SHIFT = DDNP_CONTROL.lts_shift
DDNP_BITS = ddnp_point.MEASURED_SECTORS * ddnp_point.SECTOR_BITS
SNAP_WORDS = 74


DDNP_FIR, DDNP_TARGET, DDNP_SETTINGS = test_top.calibrated(ddnp_point.SNR_DB)


def ddnp_bank(head, entries=None, lts_est=(0,) * 8):
    bank = make_bank(DDNP_FIR, DDNP_TARGET, head=head, zone=8, data_words=ddnp_point.SECTOR_BITS // 8,
                     llr_shift=DDNP_CONTROL.llr_shift, entries=entries, lts_est=lts_est)
    bank["fe"].update(gain_en=1, base_en=1)
    bank["eq"].update(lms_en=1)
    bank["itr"]["sync_max_err"] = 2
    bank["ddnp"]["ctl"].update(mean_en=int(DDNP_CONTROL.mean_en), pred_en=int(DDNP_CONTROL.pred_en),
                               var_en=int(DDNP_CONTROL.var_en), mean_shift=DDNP_CONTROL.mean_shift,
                               var_shift=DDNP_CONTROL.var_shift)
    bank["lts"].update(en=1, shift=LTS_SHIFT)
    return bank


def ddnp_plans(heads, seed):
    configs = ddnp_float.sector_configs(ddnp_point.SNR_DB, len(heads), seed)
    rng = np.random.default_rng(seed + 1)
    return [SectorPlan(channel.readback(None, config, rng, data_len=ddnp_point.SECTOR_BITS), head=head, zone=8,
                       gap=8) for config, head in zip(configs, heads)]


def float_reads(plans):
    """Floating-point DDNP and plain Viterbi reads of every sector, one DDNP reader per head.

    Each reader starts from the entries that the head's first bank is programmed with.
    """
    readers, ddnp_reads, plain_reads = {}, [], []
    start = ddnp_float.Entries.from_codes(topenv.plain_entries())
    for plan in plans:
        if plan.head not in readers:
            readers[plan.head] = ddnp_float.DdnpReader(DDNP_SETTINGS, DDNP_CONTROL, entries=start)
        reader = readers[plan.head]
        result = reader.front_end(plan.readback)
        ddnp_reads.append(reader.read(plan.readback, result))
        plain_reads.append(ddnp_float.plain_read(result, plan.readback))
    return ddnp_reads, plain_reads



def ddnp_measure(dut, name, port, plans, measured):
    """BER of the measured sectors against the limit, with the floating-point reads beside it."""
    assert len(port) == len(plans), f"{len(port)} sectors on the port for {len(plans)} sent"
    ddnp_reads, plain_reads = float_reads(plans)
    per_sector = [port_errors(port[i], plans[i].readback.data_bits) for i in measured]
    bits = sum(len(plans[i].readback.data_bits) for i in measured)
    errors = sum(per_sector)
    ber = errors / bits
    float_ddnp = sum(ddnp_reads[i].errors for i in measured) / bits
    float_plain = sum(plain_reads[i].errors for i in measured) / bits
    record(name, snr_db=ddnp_point.SNR_DB, bits=bits, errors=errors, ber=ber, limit=BER_LIMIT,
           ratio_to_operating_ber=ber / BER_AT_OPERATING_POINT,
           float_ddnp_ber_same_sectors=float_ddnp, float_plain_ber_same_sectors=float_plain,
           float_ddnp_ber_at_point=ddnp_point.FLOAT_DDNP_BER,
           float_plain_ber_at_point=ddnp_point.FLOAT_PLAIN_BER, settle_sectors=ddnp_point.SETTLE_SECTORS,
           errors_per_sector=per_sector,
           float_errors_per_sector=[ddnp_reads[i].errors for i in measured],
           unmeasured_errors=[port_errors(port[i], plans[i].readback.data_bits)
                              for i in range(len(plans)) if i not in measured])
    dut._log.info(f"{name}: RTL BER {ber:.3e} ({errors} in {bits}), {ber / BER_AT_OPERATING_POINT:.2f} x 1e-3; "
                  f"floating-point DDNP {float_ddnp:.3e} and plain Viterbi {float_plain:.3e} on the same sectors; "
                  f"per sector {per_sector}")
    assert ber <= BER_LIMIT, f"BER {ber:.3e} above {BER_LIMIT:.2e} ({errors} errors in {bits} bits)"
    return ddnp_reads


async def ddnp_one_bank(dut, seed):
    """Settling and measured sectors back to back on one bank; the port sectors and the plans."""
    env = await test_top.started(dut, seed, ready_rate=1.0)
    await env.commit(0, ddnp_bank(4))
    plans = ddnp_plans([4] * (ddnp_point.SETTLE_SECTORS + ddnp_point.MEASURED_SECTORS), seed)
    await env.send(test_top.rows_of(plans))
    await env.wait_beats_for(len(plans), limit=4000)
    port, _ = port_sectors(env.beats)
    return env, port, plans


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_accuracy_ddnp(dut):
    """BER in the shipped DDNP configuration with the LTS loop on, after the settling sectors, at the DDNP
    operating point."""
    env, port, plans = await ddnp_one_bank(dut, 201)
    measured = list(range(ddnp_point.SETTLE_SECTORS, len(plans)))
    ddnp_measure(dut, "accuracy_ddnp", port, plans, measured)
    await test_top.finish(env)


async def read_snapshot(env, seq):
    """DDNP entries and LTS estimates of the sector's save buffer, read as firmware does."""
    base = topenv.SAVE_BASE[seq & 1]
    for _ in range(50):
        before = await env.read(base)
        words = [await env.read(base + 4 * offset) for offset in range(SNAP_WORDS)]
        after = await env.read(base)
        if before == after and before % 2 == 0 and words[1] & 0xFF == seq & 0xFF:
            table = PKG["swr_ddnp_snap_t"].unpack(test_top.words_value(words[8:72]))["table_bits"]
            est = PKG["swr_lts_snap_t"].unpack(test_top.words_value(words[72:74]))["est"]
            return [PKG["swr_ddnp_entry_t"].unpack(word) for word in table], list(est)
        await env.cycles(16)
    raise AssertionError(f"watchdog: no consistent snapshot of sector {seq} in save buffer {seq & 1}")


async def load_idle_bank(env, index, bank, limit=20000):
    for _ in range(limit // 16):
        states, _ = await env.bank_states()
        if states[index] == topenv.IDLE:
            await env.commit(index, bank)
            return
        await env.cycles(8)
    raise AssertionError(f"watchdog: bank {index} did not become idle")


@cocotb.test(timeout_time=160, timeout_unit="ms")
async def test_accuracy_ddnp_first_sector_after_switch(dut):
    """Heads 4 and 5 settle on banks 0 and 1, then alternate; every measured sector is the first after a switch
    and its bank was loaded from that head's last snapshot."""
    env = await test_top.started(dut, 202, ready_rate=1.0)
    await env.write(topenv.CTRL, 1)
    settle = ddnp_point.SETTLE_SECTORS
    heads = [4] * settle + [5] * settle + [4, 5] * ((ddnp_point.MEASURED_SECTORS + 1) // 2)
    heads = heads[: 2 * settle + ddnp_point.MEASURED_SECTORS]
    plans = ddnp_plans(heads, 202)
    bank_of = {4: 0, 5: 1}
    snapshots = {}
    await env.commit(0, ddnp_bank(4))
    await env.commit(1, ddnp_bank(5))

    for index, plan in enumerate(plans):
        head = plan.head
        if index >= 2 * settle:
            entries, est = snapshots[head]
            await load_idle_bank(env, bank_of[head], ddnp_bank(head, entries=entries, lts_est=est))
        await env.send(topenv.sector_rows(plan, index))
        await env.wait_beats_for(index + 1, limit=12000)
        await env.wait_dones(index + 1)
        snapshots[head] = await read_snapshot(env, index)

    # the snapshots show the variances adapted from the neutral start, and the means and taps held
    adapted = {}
    for head, (entries, est) in snapshots.items():
        ivar = sorted(entry["ivar"] for entry in entries)
        held = sorted({wrap(entry[name], 8) for entry in entries for name in ("m0", "m1", "m2", "w1", "w2")})
        adapted[head] = dict(ivar_min=ivar[0], ivar_median=ivar[16], ivar_max=ivar[-1], held_values=held,
                             lts_est=[wrap(v, 8) for v in est])
        assert 3 * 8 <= ivar[16] <= 32 * 8 and ivar[0] != ivar[-1], f"head {head}: variances not adapted {adapted}"
        assert held == [0], f"head {head}: means or taps moved with their adaptation off {adapted}"
    record("ddnp_snapshots", **{f"head_{head}": figures for head, figures in adapted.items()})

    port, _ = port_sectors(env.beats)
    assert [beats[0].seq for beats in port] == list(range(len(plans)))
    measured = list(range(2 * settle, len(plans)))
    ddnp_measure(dut, "accuracy_ddnp_first_sector_after_switch", port, plans, measured)
    await test_top.finish(env)


# LLR QUALITY


def llr_quality(bits, rtl_llr, float_llr):
    """Figures and problems of the RTL LLRs against the floating-point LLRs on the same bits.

    At and above every bin edge the RTL may have 1.3 times the floating-point errors, plus three
    standard deviations of that count and three more. Its mutual information may fall short of the
    floating-point detector's by what that detector itself loses between the operating point and the
    SNR at which its BER is 1.3 x 1e-3.
    """
    rtl_bins = ddnp_float.error_rate_per_bin(bits, rtl_llr)
    float_bins = ddnp_float.error_rate_per_bin(bits, float_llr)
    problems = []
    for edge in (low for low, _ in ddnp_float.MAGNITUDE_BINS if low > 0):
        rtl_errors = sum(e for low, _, _, e in rtl_bins if low >= edge)
        float_errors = sum(e for low, _, _, e in float_bins if low >= edge)
        allowed = 1.3 * float_errors + 3.0 * np.sqrt(1.3 * float_errors) + 3.0
        if rtl_errors > allowed:
            problems.append(f"{rtl_errors} errors with |LLR| >= {edge}, floating point {float_errors}, "
                            f"allowed {allowed:.1f}")
    rtl_mi = ddnp_float.mutual_information(bits, rtl_llr)
    float_mi = ddnp_float.mutual_information(bits, float_llr)
    if rtl_mi < float_mi - ddnp_point.MI_ALLOWED_LOSS:
        problems.append(f"mutual information {rtl_mi:.5f}, floating point {float_mi:.5f}, "
                        f"allowed loss {ddnp_point.MI_ALLOWED_LOSS:.5f}")
    figures = dict(rtl_bins=rtl_bins, float_bins=float_bins, rtl_mutual_information=rtl_mi,
                   float_mutual_information=float_mi, mi_allowed_loss=ddnp_point.MI_ALLOWED_LOSS)
    return figures, problems


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_llr_quality(dut):
    """RTL LLRs against the floating-point DDNP SOVA's on the same measured sectors: errors per magnitude bin
    and mutual information."""
    env, port, plans = await ddnp_one_bank(dut, 201)
    measured = list(range(ddnp_point.SETTLE_SECTORS, len(plans)))
    assert len(port) == len(plans) and all(port[i][-1].status == 0 for i in measured), \
        f"sector statuses {[beats[-1].status for beats in port]}"
    ddnp_reads, _ = float_reads(plans)
    bits = np.concatenate([plans[i].readback.data_bits for i in measured]).astype(np.int64)
    rtl_llr = np.concatenate([sector_bits(port[i])[1][: len(plans[i].readback.data_bits)] for i in measured])
    float_llr = np.concatenate([ddnp_float.quantize(ddnp_reads[i].soft, DDNP_CONTROL.llr_shift)
                                for i in measured])
    figures, problems = llr_quality(bits, rtl_llr, float_llr)
    record("llr_quality", snr_db=ddnp_point.SNR_DB, bits=len(bits), llr_shift=DDNP_CONTROL.llr_shift,
           **figures)
    dut._log.info(f"LLR quality: RTL bins {figures['rtl_bins']}, floating point {figures['float_bins']}, "
                  f"mutual information {figures['rtl_mutual_information']:.5f} against "
                  f"{figures['float_mutual_information']:.5f}")
    assert not problems, "\n".join(problems)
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
