import copy
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import test_top  # noqa: E402
import topenv  # noqa: E402
from topenv import STATUS, SectorPlan, port_sectors, read_int, sector_rows  # noqa: E402
from test_top_hazard import compare_save, expected_save, read_buffer, start_at, write_at  # noqa: E402
from swr_model import chain, channel, ddnp, mon  # noqa: E402
from swr_model.fixed import bank_words  # noqa: E402

BANK_MISS = STATUS["bank_miss"]
CNT_BANK_MISS = 0x0040
NO_BANK_HEAD = (9, 9)        # matches no bank ID used here
WORD_DATA = 12
CLOSE_LIMIT = 30000          # cycles allowed for the last close of a group
BANK_WORDS = 83
LTS_EST_LO = 0x0050
LTS_EST_HI = 0x0054
LTS_BANK = 0x0058
MON_SEQ = 0x0060
MON_COUNT = 0x0068
MON_SSE = 0x0064
MON_SNR = 0x006C
LTS_LOAD_CYCLES = 400        # from a sector start to past its load word on the decision stream
COMMITTED_SNR_DB = 26.0      # noise keeps most LLRs below their limit, so a changed metric shows


# BANK 0 CONTENTS


def plausible_bank(data_words=64, tau=1.05):
    """Bank 0 as firmware might leave it before its commit: its sectors find their mark at ``tau``."""
    return topenv.frozen_bank(test_top.FIR, test_top.TARGET, head=2, zone=2, data_words=data_words, tau=tau,
                              llr_shift=1)


def tau_code(tau):
    return int(round(tau * 2**30)) & 0xFFFFFFFF


def signed(value, width):
    return int(value) & ((1 << width) - 1)


def extreme_entries(w, m, ivar, lvar):
    entry = {"rsvd": 0, "w1": signed(w, 8), "w2": signed(w, 8), "m0": signed(m, 8), "m1": signed(m, 8),
             "m2": signed(m, 8), "ivar": ivar, "lvar": lvar}
    return ddnp.pack_entries([dict(entry) for _ in range(32)])


def adapting_extremes(bank):
    """Every loop that adapts in the data at its fastest or widest setting. Acquisition, the sync search and
    timing tracking keep usable settings and the defect detector holds its largest thresholds, so the
    sector's words reach every unit."""
    bank["fe"].update(gain_en=1, base_en=1, gain_shift_data=0, base_shift_data=0)
    bank["eq"].update(lms_en=1, tgt_en=1, lms_shift=0, tgt_shift=0)
    bank["ddnp"]["ctl"].update(mean_en=1, pred_en=1, var_en=1, mean_shift=0, var_shift=0)
    bank["lts"].update(en=1, shift=11, kernel=[signed(v, 6) for v in (31, -32, 31, -32)],
                       est=[signed(v, 8) for v in (127, -128, 127, -128, -128, 127, -128, 127)])
    bank["tad"].update(sat_count=15, sat_margin=0, jump_thresh=31, level_shift=7, md_shift=3, md_frac=0,
                       md_len=15, ext_before=3, ext_after=63)
    bank["mon"].update(margin_thresh=31, signal_db=0xFFF)
    return bank


# SECTORS WITH NO ACTIVE BANK


@dataclass
class Case:
    label: str
    edit: object = None           # changes bank 0 before the sector
    bits: int = 512               # data bits the channel writes
    tau: float = 1.05             # the channel's tau
    cut: str = None               # preamble, sync, data or tail: read gate falls there
    options: dict = field(default_factory=dict)


def no_bank_plan(case, seed):
    config = channel.ChannelConfig(noise=False, jitter_rms=0.0, phase=0.3, tau=case.tau)
    readback = channel.readback(None, config, np.random.default_rng(seed), data_len=case.bits)
    plan = SectorPlan(readback, head=NO_BANK_HEAD[0], zone=NO_BANK_HEAD[1], lead=3, gap=12, **case.options)
    if case.cut == "preamble":
        plan.drop_at = 6
    elif case.cut == "sync":
        plan.drop_at = test_top.data_word_row(plan, -8) - plan.lead
    elif case.cut == "data":
        plan.drop_at = test_top.data_word_row(plan, case.bits // 2) - plan.lead
    elif case.cut == "tail":
        plan.drop_at = test_top.data_word_row(plan, case.bits + 8) - plan.lead
    return plan


class OutputWatch:
    """Outputs that are unknown while the block is out of reset."""

    def __init__(self, env):
        self.env = env
        self.problems = []
        self.task = cocotb.start_soon(self._run())

    def _note(self, text):
        if len(self.problems) < 10:
            self.problems.append(f"cycle {self.env.cycle}: {text}")

    async def _run(self):
        dut = self.env.dut
        settled = 0
        while True:
            await FallingEdge(dut.clk)
            if read_int(dut.rst_n) != 1:
                settled = 0
                continue
            settled += 1
            if settled < 4:
                continue
            controls = {name: read_int(getattr(dut, name)) for name in
                        ("m_axis_tvalid", "fmt_sector_done", "fmt_sync_found", "irq", "pready")}
            for name, value in controls.items():
                if value is None:
                    self._note(f"{name} unknown")
            if controls["m_axis_tvalid"]:
                for name in ("m_axis_tdata", "m_axis_tuser", "m_axis_tlast"):
                    if read_int(getattr(dut, name)) is None:
                        self._note(f"{name} unknown on a valid beat")
            if controls["fmt_sector_done"]:
                for name in ("fmt_sector_status", "fmt_sector_seq"):
                    if read_int(getattr(dut, name)) is None:
                        self._note(f"{name} unknown with fmt_sector_done")
            if controls["pready"] and read_int(dut.pslverr) is None:
                self._note("pslverr unknown with pready")


async def write_changed(env, image, bank):
    """Write the words of ``bank`` that differ from ``image``, the words bank 0 holds now."""
    words = bank_words(bank)
    for offset, word in enumerate(words):
        if image is None or image[offset] != word:
            await env.write(topenv.BANK_BASE[0] + 4 * offset, word)
    return words


async def wait_quietly(env, condition, limit):
    for _ in range(limit):
        if condition():
            return True
        await FallingEdge(env.dut.clk)
    return condition()


async def closes_of(env, first_seq, count, first_beat, what):
    """One sector done and one closing beat, with bank_miss, for each of ``count`` sectors."""
    problems = []
    total = first_seq + count
    if not await wait_quietly(env, lambda: len(env.dones) >= total, CLOSE_LIMIT):
        problems.append(f"{what}: {len(env.dones) - first_seq} of {count} sector dones seen")
    tlasts = sum(beat.last for beat in env.beats[:first_beat])
    if not await wait_quietly(env, lambda: sum(b.last for b in env.beats) >= tlasts + count, 3000):
        problems.append(f"{what}: {sum(b.last for b in env.beats) - tlasts} of {count} closing beats seen")
    await env.cycles(40)

    dones = [done for done in env.dones[first_seq:] if done[2] < total]
    statuses = [status for _, status, _ in dones]
    env.dut._log.info(f"{what}: sector done statuses {[hex(s) for s in statuses]}")
    if [seq for _, _, seq in dones] != list(range(first_seq, total))[:len(dones)] or len(dones) > count:
        problems.append(f"{what}: sector dones for {[seq for _, _, seq in dones]}, expected {first_seq} to {total - 1}")
    for _, status, seq in dones:
        if not status & BANK_MISS:
            problems.append(f"{what}: sector {seq} done with status {status:#x}, no bank_miss")

    port, partial = port_sectors(env.beats[first_beat:])
    port = [beats for beats in port if beats[-1].seq < total]
    if partial:
        problems.append(f"{what}: {len(partial)} beats after the last closing beat")
    if len(port) > count:
        problems.append(f"{what}: {len(port)} closing beats for {count} sectors")
    for index, beats in enumerate(port):
        seq = first_seq + index
        if any(beat.seq != seq for beat in beats) or not beats[0].sos:
            problems.append(f"{what}: port sector {index} mixes sequence numbers or lacks its start flag")
        if not beats[-1].status & BANK_MISS:
            problems.append(f"{what}: closing beat of sector {seq} has status {beats[-1].status:#x}")
    return problems


async def bank_registers_after(env, count):
    problems = []
    states, active = await env.bank_states()
    if states != [topenv.IDLE] * 3 or active != 3:
        problems.append(f"bank states {states}, active {active}, expected all idle and none active")
    open_counts = await env.read(topenv.BANK_OPEN)
    if open_counts != 0:
        problems.append(f"BANK_OPEN {open_counts:#x} after every sector closed")
    misses = await env.read(CNT_BANK_MISS)
    if misses != count:
        problems.append(f"CNT_BANK_MISS {misses}, expected {count}")
    return problems


async def run_cases(env, cases, base, seed, first_seq=0, what="no-bank sectors"):
    """Each case edits bank 0, then its sector runs with no active bank; every sector is queued behind the last."""
    image = await write_changed(env, None, base)
    first_beat = len(env.beats)
    for index, case in enumerate(cases):
        bank = copy.deepcopy(base)
        if case.edit:
            case.edit(bank)
        await env.drained.wait()
        image = await write_changed(env, image, bank)
        plan = no_bank_plan(case, seed + index)
        env.drained.clear()
        env.rows.extend(sector_rows(plan, first_seq + index))
        env.dut._log.info(f"sector {first_seq + index}: {case.label}")
    await env.drained.wait()
    return await closes_of(env, first_seq, len(cases), first_beat, what)


# COMMITTED SECTOR AFTER THEM


def committed_banks():
    return test_top.three_banks(words=(64, 32, 32))


async def committed_sector(env, banks, bank, seq, seed, what, snap=True):
    """Bank ``bank`` written and committed, then one sector on it: bit-exact against the chain model run on
    that sector's rows alone, with its save-buffer entries."""
    await env.drained.wait()
    await env.write_bank(bank, banks[bank])
    await env.command(bank, complete=1)
    plan = test_top.on_bank(banks, bank, seed=seed, snr=COMMITTED_SNR_DB, lead=4)
    start_row, first_beat = len(env.driven), len(env.beats)
    await env.send(sector_rows(plan, seq))
    return await committed_check(env, banks, bank, seq, plan, start_row, first_beat, what, snap)


async def committed_check(env, banks, bank, seq, plan, start_row, first_beat, what, snap=True):
    problems = []
    if not await wait_quietly(env, lambda: any(b.last and b.seq == seq for b in env.beats[first_beat:]), 6000):
        return [f"{what}: the committed sector {seq} never closed on the port"]
    if not await wait_quietly(env, lambda: any(s == seq for _, _, s in env.dones), 500):
        problems.append(f"{what}: no sector done for the committed sector {seq}")
    expected = chain.run(banks, topenv.model_rows(env.driven[start_row:],
                                                  [chain.sector_start(seq, bank, 1, snap_en=1)]))
    port, _ = port_sectors(env.beats[first_beat:])
    sector = next((beats for beats in port if beats[0].seq == seq), None)
    if sector is None:
        return [f"{what}: no port sector with sequence number {seq}"]
    if sector[-1].status != 0:
        problems.append(f"{what}: committed sector {seq} closed with status {sector[-1].status:#x}")
    problems += test_top.check_port_sector(sector, expected.sectors[0], f"{what}, committed sector {seq}")
    want = expected.sectors[0]
    if len(sector) == len(want.data):
        hard, llr = topenv.sector_bits(sector)
        wrong_llr = int(np.count_nonzero(llr != np.array(want.llr)))
        wrong_hard = int(np.count_nonzero(hard != np.array(want.hard)))
        if wrong_llr or wrong_hard:
            problems.append(f"{what}, committed sector {seq}: {wrong_llr} of {len(llr)} LLRs and {wrong_hard} "
                            f"hard bits differ from the chain model")
    try:
        test_top.assert_decodes(sector, plan.readback.data_bits, f"{what}, committed sector {seq}")
    except AssertionError as error:
        problems.append(str(error))
    problems += await monitor_of(env, seq, 8 * len(sector), what)
    if snap and not all(seq in expected.snapshots[unit] for unit in ("fe", "itr", "eq", "ddnp", "lts")):
        problems.append(f"{what}: the chain model has no complete snapshot of committed sector {seq}")
    elif snap:
        saved = await read_buffer(env, seq % 2, seq)
        problems += compare_save(saved, expected_save(expected.snapshots, seq), f"{what}, save buffer of {seq}")
    return problems


async def monitor_of(env, seq, bits, what):
    """The monitor's live set after a committed sector holds that sector's sums and counts."""
    header = await env.read(MON_SEQ)
    counts = await env.read(MON_COUNT)
    problems = []
    if header & 0xFF != seq or not header >> 16 & 1 or header >> 17 & 1:
        problems.append(f"{what}: MON_SEQ {header:#x} after committed sector {seq}")
    if counts & 0xFFFF == 0 or counts >> 16 != bits:
        problems.append(f"{what}: MON_COUNT {counts:#x} after committed sector {seq}, expected error samples and "
                        f"{bits} bits")
    return problems


async def finish_probe(env, watch, problems):
    watch.task.cancel()
    problems = problems + watch.problems
    for line in problems:
        env.dut._log.warning(line)
    assert not problems, "\n".join(problems[:30])
    await test_top.finish(env)


async def no_bank_sweep(dut, seed, base, cases, what):
    """The sweep's sectors with no active bank, then a committed sector that must be exact."""
    env = await test_top.started(dut, seed)
    watch = OutputWatch(env)
    problems = await run_cases(env, cases, base, seed * 100, what=what)
    problems += await bank_registers_after(env, len(cases))
    banks = committed_banks()
    problems += await committed_sector(env, banks, 0, len(cases), seed * 100 + 99, what)
    await finish_probe(env, watch, problems)


def set_itr(**fields):
    return lambda bank: bank["itr"].update(**fields)


def set_det(**fields):
    return lambda bank: bank["det"].update(**fields)


# TIMING RECOVERY FIELDS


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_no_bank_tau_below_one(dut):
    """Bank 0 holds tau below 1.0 (0.999, 0.9, 0.5, one LSB and zero), and twice with read gate falling, in
    the preamble and in the sync mark: each sector closes once with bank_miss, and a committed sector after
    them is exact."""
    cases = [Case("tau 0.999", set_itr(tau=tau_code(0.999))),
             Case("tau 0.9", set_itr(tau=tau_code(0.9))),
             Case("tau 0.5", set_itr(tau=tau_code(0.5))),
             Case("tau of one LSB", set_itr(tau=1)),
             Case("tau zero", set_itr(tau=0)),
             Case("tau 0.999, read gate falls in the preamble", set_itr(tau=tau_code(0.999)), cut="preamble"),
             Case("tau 0.75, read gate falls in the sync mark", set_itr(tau=tau_code(0.75)), cut="sync")]
    await no_bank_sweep(dut, 201, plausible_bank(), cases, "tau below 1.0")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_commit_after_no_bank_sector_at_tau_0_999(dut):
    """One sector with no active bank at tau 0.999 and frozen loops, which closes normally, then a committed
    sector on bank 0 at tau 1.001: the committed sector and its save-buffer entries are exact."""
    await no_bank_sweep(dut, 216, plausible_bank(), [Case("tau 0.999", set_itr(tau=tau_code(0.999)))],
                        "after tau 0.999")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_commit_after_no_bank_sector_at_tau_0_9(dut):
    """One sector with no active bank at tau 0.9, which overruns, then a committed sector on bank 0 at tau
    1.001: the committed sector and its save-buffer entries are exact."""
    await no_bank_sweep(dut, 217, plausible_bank(), [Case("tau 0.9", set_itr(tau=tau_code(0.9)))],
                        "after tau 0.9")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_no_bank_tau_two_and_above(dut):
    """Bank 0 holds tau of 2.0 and above, up to the largest code: each sector closes once with bank_miss,
    and a committed sector after them is exact."""
    cases = [Case("tau 2.0", set_itr(tau=tau_code(2.0)), tau=1.99),
             Case("tau 2.5", set_itr(tau=tau_code(2.5)), tau=1.5),
             Case("tau 3.0", set_itr(tau=tau_code(3.0))),
             Case("largest tau code", set_itr(tau=0xFFFFFFFF)),
             Case("tau 2.0, read gate falls in the data", set_itr(tau=tau_code(2.0)), tau=1.99, cut="data"),
             Case("largest tau, read gate falls in the preamble", set_itr(tau=0xFFFFFFFF), cut="preamble")]
    await no_bank_sweep(dut, 202, plausible_bank(), cases, "tau of 2.0 and above")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_no_bank_sync_fields_at_limits(dut):
    """Bank 0's sync length of 0, 1, 3, 33 and 63, a tolerance of 15 errors, and search windows of 0, 1 and
    the largest: each sector closes once with bank_miss, and a committed sector after them is exact."""
    cases = [Case("sync length 0", set_itr(sync_len=0)),
             Case("sync length 1, 15 errors", set_itr(sync_len=1, sync_max_err=15)),
             Case("sync length 3", set_itr(sync_len=3)),
             Case("sync length 33", set_itr(sync_len=33)),
             Case("sync length 63", set_itr(sync_len=63, sync_pattern=0xFFFFFFFF)),
             Case("sync length 32, 15 errors", set_itr(sync_len=32, sync_max_err=15, sync_pattern=0xFFFFFFFF)),
             Case("15 errors on the default mark", set_itr(sync_max_err=15)),
             Case("search window 0", set_itr(sync_window=0)),
             Case("search window 1", set_itr(sync_window=1)),
             Case("largest search window, mark never matches", set_itr(sync_window=0xFFFF, sync_pattern=0x1C3B),
                  cut="data"),
             Case("sync length 0, read gate falls in the sync mark", set_itr(sync_len=0), cut="sync")]
    await no_bank_sweep(dut, 203, plausible_bank(), cases, "sync fields")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_no_bank_data_length_at_limits(dut):
    """Bank 0's data length of 0, 1, 15 and 8,191 words (the largest code, 65,528 bits, run to its normal
    close): each sector closes once with bank_miss, and a committed sector after them is exact."""
    cases = [Case("data length 0", set_det(data_words=0)),
             Case("data length 1", set_det(data_words=1)),
             Case("data length 15", set_det(data_words=15), bits=120),
             Case("data length 0, read gate falls in the tail", set_det(data_words=0), bits=256, cut="tail"),
             Case("data length 8191", set_det(data_words=8191), bits=8 * 8191),
             Case("data length 8191, read gate falls in the data", set_det(data_words=8191), bits=2048,
                  cut="data")]
    await no_bank_sweep(dut, 204, plausible_bank(), cases, "data length")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_commit_after_no_bank_sector_with_no_data_words(dut):
    """One sector with no active bank and a data length of 0, then a committed sector on bank 0: the
    committed sector, its save-buffer entries and its monitor sums are exact."""
    await no_bank_sweep(dut, 218, plausible_bank(), [Case("data length 0", set_det(data_words=0))],
                        "after data length 0")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_no_bank_loop_shifts_at_limits(dut):
    """Bank 0's acquisition and tracking shifts at 1 and at 15, and each path alone: each sector closes once
    with bank_miss, and a committed sector after them is exact."""
    cases = [Case("every shift 1", set_itr(acq_kp_shift=1, acq_ki_shift=1, trk_kp_shift=1, trk_ki_shift=1),
                  bits=2048, options={"bubbles": (30, 31)}),
             Case("every shift 15", set_itr(acq_kp_shift=15, acq_ki_shift=15, trk_kp_shift=15, trk_ki_shift=15),
                  bits=2048),
             Case("acquisition integral 1 alone", set_itr(acq_kp_shift=0, acq_ki_shift=1)),
             Case("tracking integral 1 alone", set_itr(acq_kp_shift=2, acq_ki_shift=8, trk_kp_shift=0,
                                                        trk_ki_shift=1), bits=2048, tau=1.051),
             Case("every shift 1, read gate falls in the tail",
                  set_itr(acq_kp_shift=1, acq_ki_shift=1, trk_kp_shift=1, trk_ki_shift=1), cut="tail")]
    await no_bank_sweep(dut, 205, plausible_bank(), cases, "loop shifts")


# FRONT END, EQUALIZER, DDNP, LTS, DEFECT DETECTOR AND MONITOR FIELDS


def fe_edit(**fields):
    return lambda bank: bank["fe"].update(**fields)


def eq_edit(fir=None, tgt=None, **fields):
    def edit(bank):
        if fir is not None:
            bank["eq"]["fir"] = [signed(v, 10) for v in fir]
        if tgt is not None:
            bank["eq"]["tgt"] = [signed(v, 10) for v in tgt]
        bank["eq"].update(**fields)
    return edit


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_no_bank_front_end_and_equalizer_at_limits(dut):
    """Bank 0's gain, baseline and asymmetry at their extremes with the loops at shifts 0 and 1, FIR and
    target taps at their extremes, LMS and target adaptation at shift 0: each sector closes once with
    bank_miss, and a committed sector after them is exact."""
    cases = [Case("gain 0", fe_edit(gain_init=0)),
             Case("largest gain, baseline and asymmetry", fe_edit(gain_init=0xFFF, base_init=signed(2047, 12),
                                                                  asym_alpha=signed(127, 8))),
             Case("smallest baseline and asymmetry, loops at shift 0",
                  fe_edit(base_init=signed(-2048, 12), asym_alpha=signed(-128, 8), gain_en=1, base_en=1,
                          gain_shift=0, base_shift=0, gain_shift_data=0, base_shift_data=0), bits=2048),
             Case("loops at shift 1 and 15", fe_edit(gain_en=1, base_en=1, gain_shift=1, base_shift=15,
                                                     gain_shift_data=15, base_shift_data=1), bits=2048),
             Case("FIR taps all 511", eq_edit(fir=[511] * 10)),
             Case("FIR taps all -512, target -512", eq_edit(fir=[-512] * 10, tgt=[-512, -512])),
             Case("target 511, LMS and target at shift 0", eq_edit(tgt=[511, 511], lms_en=1, tgt_en=1, lms_shift=0,
                                                                   tgt_shift=0), bits=2048),
             Case("LMS and target at shift 0, read gate falls in the data",
                  eq_edit(lms_en=1, tgt_en=1, lms_shift=0, tgt_shift=0), bits=2048, cut="data")]
    await no_bank_sweep(dut, 206, plausible_bank(), cases, "front end and equalizer")


def ddnp_edit(table=None, **ctl):
    def edit(bank):
        if table is not None:
            bank["ddnp"]["table_bits"] = table
        bank["ddnp"]["ctl"].update(**ctl)
    return edit


def lts_edit(kernel=None, est=None, **fields):
    def edit(bank):
        if kernel is not None:
            bank["lts"]["kernel"] = [signed(v, 6) for v in kernel]
        if est is not None:
            bank["lts"]["est"] = [signed(v, 8) for v in est]
        bank["lts"].update(**fields)
    return edit


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_no_bank_ddnp_and_lts_at_limits(dut):
    """Bank 0's DDNP entries, adaptation shifts, LTS step, kernel and estimates at their extremes: each
    sector closes once with bank_miss, and a committed sector after them is exact."""
    every_on = {"mean_en": 1, "pred_en": 1, "var_en": 1}
    cases = [Case("entries at their largest", ddnp_edit(extreme_entries(127, 127, 255, 255))),
             Case("entries at their smallest", ddnp_edit(extreme_entries(-128, -128, 0, 0))),
             Case("ivar 0, adaptation at shift 0", ddnp_edit(extreme_entries(0, 0, 0, 0), mean_shift=0,
                                                            var_shift=0, **every_on), bits=2048),
             Case("ivar 255, adaptation at shift 15", ddnp_edit(extreme_entries(-128, 127, 255, 0), mean_shift=15,
                                                               var_shift=15, **every_on), bits=2048),
             Case("LTS at step 11, kernel and estimates at their extremes",
                  lts_edit(kernel=(31, -32, 31, -32), est=(127, -128, 127, -128, -128, 127, -128, 127), en=1,
                           shift=11), bits=2048),
             Case("LTS at step 15, run-2 estimates apart", lts_edit(est=(0, 127, 0, 0, 0, -128, 0, 0), en=1,
                                                                    shift=15), bits=2048),
             Case("LTS at step 11, read gate falls in the data",
                  lts_edit(kernel=(-32, 31, -32, 31), est=(-128,) * 8, en=1, shift=11), bits=2048, cut="data")]
    await no_bank_sweep(dut, 207, plausible_bank(), cases, "DDNP and LTS")


def tad_mon_edit(tad=None, mon=None):
    def edit(bank):
        bank["tad"].update(**(tad or {}))
        bank["mon"].update(**(mon or {}))
    return edit


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_no_bank_defect_and_monitor_fields_at_limits(dut):
    """Bank 0's defect-detector and monitor fields at their extremes: each sector closes once with bank_miss,
    and a committed sector after them is exact."""
    cases = [Case("detector at its most sensitive", tad_mon_edit(
                 tad=dict(sat_count=1, sat_margin=7, jump_thresh=1, level_shift=0, md_shift=0, md_frac=7, md_len=0,
                          ext_before=3, ext_after=63), mon=dict(margin_thresh=31, signal_db=0xFFF)), bits=2048),
             Case("detector fields at their largest", tad_mon_edit(
                 tad=dict(sat_count=15, sat_margin=7, jump_thresh=31, level_shift=7, md_shift=3, md_frac=7,
                          md_len=15, ext_before=3, ext_after=63), mon=dict(margin_thresh=0, signal_db=0))),
             Case("detector at its most sensitive, read gate falls in the sync mark", tad_mon_edit(
                 tad=dict(sat_count=1, sat_margin=7, jump_thresh=1, md_frac=7, ext_before=2, ext_after=63)),
                  cut="sync")]
    await no_bank_sweep(dut, 208, plausible_bank(), cases, "defect detector and monitor")


# LONG SECTOR AND READ GATE IN EACH PHASE


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_no_bank_long_sector_then_read_gate_in_each_phase(dut):
    """A 32,768-bit sector with no active bank, every loop of bank 0 at its fastest setting, so its words
    pass every unit, with bank 0 rewritten while it runs. Then four sectors whose read gate falls in the
    preamble, the sync mark, the data and the tail. Each closes once with bank_miss, and a committed
    sector after them is exact."""
    env = await test_top.started(dut, 209)
    watch = OutputWatch(env)
    base = adapting_extremes(plausible_bank(data_words=4096))
    image = await write_changed(env, None, base)

    # the long sector, with bank 0 rewritten after its start
    long_case = Case("long sector, every loop at its fastest", bits=8 * 4096)
    first_row = env.rows_driven
    env.drained.clear()
    env.rows.extend(sector_rows(no_bank_plan(long_case, 2090), 0))
    await env.wait_for(lambda: env.rows_driven > first_row + 60, 500, "the long sector's start")
    other = adapting_extremes(plausible_bank(data_words=64))
    other["lts"]["est"] = [signed(v, 8) for v in (-128, 127, -128, 127, 127, -128, 127, -128)]
    other["ddnp"]["table_bits"] = extreme_entries(-128, 127, 0, 255)
    image = await write_changed(env, image, other)
    await env.drained.wait()
    image = await write_changed(env, image, plausible_bank(data_words=64))

    cases = [Case(f"read gate falls in the {phase}", bits=512, cut=phase)
             for phase in ("preamble", "sync", "data", "tail")]
    for index, case in enumerate(cases, start=1):
        plan = no_bank_plan(case, 2090 + index)
        env.drained.clear()
        env.rows.extend(sector_rows(plan, index))
        dut._log.info(f"sector {index}: {case.label}")
    await env.drained.wait()
    problems = await closes_of(env, 0, 1 + len(cases), 0, "long sector and cut sectors")
    problems += await bank_registers_after(env, 1 + len(cases))
    statuses = [status for _, status, _ in env.dones]
    port, _ = port_sectors(env.beats)
    long_beats = port[0] if port else []
    dut._log.info(f"long sector: {len(long_beats)} beats on the port")
    if len(long_beats) < 4096:
        problems.append(f"the long sector carried {len(long_beats)} beats, so its data did not pass every unit")
    for index, status in enumerate(statuses[1:5], start=1):
        if not status & STATUS["abort_rg"]:
            problems.append(f"sector {index} ({cases[index - 1].label}) closed with {status:#x}, no abort_rg")

    banks = committed_banks()
    problems += await committed_sector(env, banks, 0, 1 + len(cases), 2099, "after the long sector")
    await finish_probe(env, watch, problems)


# BANK 0 WRITTEN WHILE THE SECTORS RUN


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_bank0_written_at_random_while_no_bank_sectors_run(dut):
    """Random values written to random words of bank 0, about one every seven cycles, through a 8,192-bit
    sector and three shorter ones with no active bank, two of them cut: each closes once with bank_miss,
    every write is accepted, and a committed sector after them is exact."""
    env = await test_top.started(dut, 210)
    watch = OutputWatch(env)
    rng = random.Random(210)
    await write_changed(env, None, plausible_bank(data_words=1024))
    refused = []
    running = True

    async def scribble():
        while running:
            offset = rng.randrange(BANK_WORDS)
            value = rng.getrandbits(32)
            try:
                await env.write(topenv.BANK_BASE[0] + 4 * offset, value)
            except Exception as error:  # a refused write raises in the APB master
                refused.append(f"write of {value:#010x} to bank 0 word {offset}: {error}")
            await env.cycles(rng.randrange(1, 8))

    cases = [Case("8,192-bit sector", bits=8192), Case("read gate falls in the data", bits=2048, cut="data"),
             Case("random contents", bits=1024), Case("read gate falls in the sync mark", bits=1024, cut="sync")]
    first_row = env.rows_driven
    env.drained.clear()
    for index, case in enumerate(cases):
        env.rows.extend(sector_rows(no_bank_plan(case, 2100 + index), index))
    await env.wait_for(lambda: env.rows_driven > first_row + 30, 500, "the first sector's start")
    writer = cocotb.start_soon(scribble())
    await env.drained.wait()
    problems = await closes_of(env, 0, len(cases), 0, "sectors under random writes")
    running = False
    await writer
    problems += refused[:5]
    problems += await bank_registers_after(env, len(cases))
    banks = committed_banks()
    problems += await committed_sector(env, banks, 0, len(cases), 2199, "after random writes")
    await finish_probe(env, watch, problems)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_bank0_data_length_written_between_unit_loads(dut):
    """Bank 0's data length switched between 16 and 40 words from 0 to 46 cycles after each sector start
    with no active bank, so timing recovery and the detector can load different lengths: each sector closes
    once with bank_miss, and a committed sector after them is exact."""
    env = await test_top.started(dut, 211)
    watch = OutputWatch(env)
    base = plausible_bank(data_words=16)
    longer = copy.deepcopy(base)
    longer["det"]["data_words"] = 40
    words = (bank_words(base)[WORD_DATA], bank_words(longer)[WORD_DATA])
    await write_changed(env, None, base)

    problems = []
    delays = list(range(0, 48, 2))
    for seq, delay in enumerate(delays):
        plan = no_bank_plan(Case("", bits=8 * 40), 2110 + seq)
        plan.gap = 24
        start = env.cycle + 8
        await start_at(env, start, plan, seq)
        error = await write_at(env, start + delay, topenv.BANK_BASE[0] + 4 * WORD_DATA, words[(seq + 1) % 2])
        if error:
            problems.append(f"data length write {delay} cycles after the start of sector {seq} refused")
        await env.drained.wait()
    problems += await closes_of(env, 0, len(delays), 0, "data length between loads")
    problems += await bank_registers_after(env, len(delays))
    banks = committed_banks()
    problems += await committed_sector(env, banks, 0, len(delays), 2119, "after data length writes")
    await finish_probe(env, watch, problems)


def lts_edit_moving(bank):
    bank["lts"].update(en=1, shift=11, est=[signed(v, 8) for v in (40, 0, -30, 20, -40, 0, 30, -20)])


async def back_to_back_then_commit(dut, seed, cases, what, base=None, bank=0):
    """The cases' sectors with no active bank, read gate low for three cycles between them, each case's
    contents written while the sector ahead runs. During the last, ``bank`` is written and committed, and
    its own sector follows three cycles behind. That sector is exact against the chain model run on its
    own rows, and so are its save-buffer entries."""
    env = await test_top.started(dut, seed)
    watch = OutputWatch(env)
    base = base or plausible_bank(data_words=64)
    images = []
    for case in cases:
        image = copy.deepcopy(base)
        if case.edit:
            case.edit(image)
        images.append(image)
    banks = committed_banks()

    image = await write_changed(env, None, images[0])
    rows, starts = [], []
    for index, case in enumerate(cases):
        plan = no_bank_plan(case, seed * 10 + index)
        plan.lead, plan.gap = (3 if index == 0 else 1), 2
        starts.append(len(rows) + plan.lead)
        rows += sector_rows(plan, index)
    committed = test_top.on_bank(banks, bank, seed=seed * 10 + 9, snr=COMMITTED_SNR_DB, lead=1)
    starts.append(len(rows) + committed.lead)
    first_row = env.rows_driven
    start_row = len(env.driven) + len(env.rows) + len(rows)
    env.drained.clear()
    env.rows.extend(rows + sector_rows(committed, len(cases)))

    # each sector's contents are written once the sector ahead has loaded its timing recovery fields
    problems = []
    for index in range(1, len(cases) + 1):
        await env.wait_for(lambda: env.rows_driven > first_row + starts[index - 1] + 10, 20000,
                           f"the start of sector {index - 1}")
        if index < len(cases):
            image = await write_changed(env, image, images[index])
        else:
            # the LTS loop loads on the decision stream, far behind the front end
            if images[-1]["lts"]["en"]:
                await env.wait_for(lambda: env.rows_driven > first_row + starts[index - 1] + LTS_LOAD_CYCLES,
                                   20000, "the LTS load of the last sector")
            await env.write_bank(bank, banks[bank])
            await env.command(bank, complete=1)
        if env.rows_driven >= first_row + starts[index]:
            problems.append(f"{what}: contents of sector {index} written after its start")

    # estimates of the earlier sector that the loop reports after the committed sector's loads
    committed_start = first_row + starts[-1] + 2
    reports = []
    while not any(seq == len(cases) for _, _, seq in env.dones) and env.rows_driven < committed_start + 4000:
        estimates = (await env.read(LTS_EST_LO), await env.read(LTS_EST_HI), await env.read(LTS_BANK))
        if not reports or reports[-1][1] != estimates:
            reports.append((env.rows_driven, estimates))
    late = [row - committed_start for row, (_, _, tag) in reports if tag == 0x100 and row > committed_start + 30]
    dut._log.info(f"{what}: bank 0 estimates reported {late} cycles after the committed sector's start")
    if images[-1]["lts"]["en"] and not late:
        problems.append(f"{what}: no bank 0 estimate was reported after the committed sector's loads")
    await env.drained.wait()

    problems += await committed_check(env, banks, bank, len(cases), committed, start_row, 0, what)
    problems += await closes_of(env, 0, len(cases), 0, what)
    await finish_probe(env, watch, problems)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_no_bank_sectors_back_to_back_then_commit(dut):
    """Seven sectors with no active bank back to back, each with other illegal contents, the last a
    6,144-bit sector with the LTS loop on. Bank 0 is committed during the last and its own sector follows
    three cycles behind: every earlier sector closes once with bank_miss and the committed one is exact."""
    cases = [Case("tau 0.9", set_itr(tau=tau_code(0.9))),
             Case("data length 0", set_det(data_words=0), bits=256),
             Case("search window 0", set_itr(sync_window=0)),
             Case("largest tau code", set_itr(tau=0xFFFFFFFF)),
             Case("sync length 63, read gate falls in the sync mark", set_itr(sync_len=63), cut="sync"),
             Case("data length 1", set_det(data_words=1), bits=256),
             Case("LTS loop on, 6,144 bits", lambda bank: set_det(data_words=768)(bank) or lts_edit_moving(bank),
                  bits=6144)]
    await back_to_back_then_commit(dut, 215, cases, "seven back to back")


# COMMIT RIGHT BEHIND A SECTOR WITH NO ACTIVE BANK


async def commit_behind(dut, seed, no_bank, bank, what):
    """One sector with no active bank on ``no_bank``, then a committed sector on ``bank`` three cycles behind."""
    case = Case("sector ahead of the commit", bits=8 * no_bank["det"]["data_words"], tau=1.001)
    await back_to_back_then_commit(dut, seed, [case], what, base=no_bank, bank=bank)


def lts_moving_bank(data_words=768):
    """Bank 0 with its LTS loop on and estimates far from the channel's, so each window moves them."""
    bank = plausible_bank(data_words=data_words, tau=1.001)
    lts_edit_moving(bank)
    return bank


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_commit_bank0_behind_plain_no_bank_sector(dut):
    """Bank 0 committed with new contents while a plain sector with no active bank runs on it, and its own
    sector three cycles behind: that sector is exact."""
    bank = plausible_bank(data_words=384, tau=1.001)
    bank["fe"]["gain_init"] = 1200
    bank["eq"]["fir"][0] = signed(-40, 10)
    await commit_behind(dut, 212, bank, 0, "bank 0 behind a plain sector")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_commit_bank0_behind_no_bank_sector_with_lts_loop(dut):
    """Bank 0 committed with its LTS loop off while a sector with no active bank runs bank 0's LTS loop,
    and its own sector three cycles behind: that sector's beats and DDNP table are exact, so no estimate
    update of the earlier sector reaches it."""
    await commit_behind(dut, 213, lts_moving_bank(), 0, "bank 0 behind an LTS sector")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_commit_bank1_behind_no_bank_sector_with_lts_loop(dut):
    """Bank 1 committed while a sector with no active bank runs bank 0's LTS loop, and its own sector three
    cycles behind: that sector is exact."""
    await commit_behind(dut, 214, lts_moving_bank(), 1, "bank 1 behind an LTS sector")


# MONITOR SUMS OF SECTORS WITH A DATA LENGTH OF 0 OR 1


class MonitorTimes:
    """Cycles of the monitor's store pushes, discards and captures."""

    def __init__(self, env):
        self.env = env
        self.events = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        err = self.env.dut.u_top.g_mon.u_mon.u_err
        while True:
            await FallingEdge(self.env.dut.clk)
            if read_int(err.close_e8):
                kind = "stale" if read_int(err.stale) else "push"
                self.events.append((self.env.cycle, kind, read_int(err.seq_e8)))
            if read_int(err.hist_err_take):
                self.events.append((self.env.cycle, "take", read_int(err.hist_err_seq)))


async def monitor_set(env):
    """MON_SEQ first, which freezes the live set, then the sums and the SNR."""
    header = await env.read(MON_SEQ)
    sse = await env.read(MON_SSE)
    counts = await env.read(MON_COUNT)
    snr = await env.read(MON_SNR)
    return {"seq": header & 0xFF, "valid": header >> 16 & 1, "mse_lost": header >> 17 & 1, "sse": sse,
            "errors": counts & 0xFFFF, "snr": snr & 0xFFFF}


def reference_set(result):
    return {"seq": result.seq, "valid": result.valid, "mse_lost": result.mse_lost, "sse": result.sse,
            "errors": result.errors, "snr": result.snr & 0xFFFF}


def close_cycles(expected):
    """Cycle of each sector's close word on eq_loop_fb and on det_dec_word, in the model's cycles."""
    fed = {word["ctl"]["seq"]: cycle for cycle, word in expected.feedback if word["ctl"].get("close")}
    decided = {word["ctl"]["seq"]: word["cycle"] for word in expected.decisions if word["ctl"].get("close")}
    return fed, decided


def compare_sets(seen, results, what):
    """The design's live set after a sector against the monitor model's set of that sector."""
    want = {result.seq: result for result in results}.get(seen["seq"])
    if want is None:
        return [f"{what}: MON_SEQ names sector {seen['seq']}, which the monitor model did not capture"]
    reference = reference_set(want)
    return [f"{what}: {name} reads {seen[name]}, monitor model {reference[name]}"
            for name in reference if seen[name] != reference[name]]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_no_bank_short_data_length_monitor_sums(dut):
    """Sectors with no active bank and short data lengths: a data length of 0 alone after reset, a data length
    of 0 one cycle behind a sector with 64 data words, and a data length of 1 whose read gate stays high long
    after its window. Then bank 0 is committed and its own sector follows. After each, the design's monitor
    set (sequence number, valid, mse_lost, SSE, ERRORS and SNR) matches the monitor model run on the chain
    model's stream, and each no-bank sector's done follows the chain model's close on the decision stream by
    one cycle. The committed sector is also exact on the port and in the save buffer."""
    env = await test_top.started(dut, 230)
    watch = OutputWatch(env)
    times = MonitorTimes(env)
    problems = []
    seen = {}
    lone = plausible_bank(data_words=0)
    image = await write_changed(env, None, lone)

    # alone
    plan = no_bank_plan(Case("data length 0", bits=256), 2300)
    env.drained.clear()
    env.rows.extend(sector_rows(plan, 0))
    await env.drained.wait()
    await wait_quietly(env, lambda: len(env.dones) >= 1, 4000)
    seen[0] = await monitor_set(env)
    dut._log.info(f"alone: design events {times.events}, set {seen[0]}")

    # one cycle behind a sector with data, bank 0's data length set to 0 between their loads
    ahead = plausible_bank(data_words=64)
    image = await write_changed(env, image, ahead)
    first = no_bank_plan(Case("64 data words", bits=512), 2301)
    first.gap = 1
    second = no_bank_plan(Case("data length 0", bits=256), 2302)
    second.lead = 0
    events = len(times.events)
    env.drained.clear()
    begin = env.rows_driven
    env.rows.extend(sector_rows(first, 1) + sector_rows(second, 2))
    await env.wait_for(lambda: env.rows_driven > begin + 60, 500, "the first sector's loads")
    image = await write_changed(env, image, lone)
    await env.drained.wait()
    await wait_quietly(env, lambda: len(env.dones) >= 3, 4000)
    seen[2] = await monitor_set(env)
    dut._log.info(f"behind: design events {times.events[events:]}, set {seen[2]}")

    # a data length of 1 with read gate high long after its window
    short = plausible_bank(data_words=1)
    image = await write_changed(env, image, short)
    plan = no_bank_plan(Case("data length 1", bits=4096), 2303)
    events = len(times.events)
    env.drained.clear()
    env.rows.extend(sector_rows(plan, 3))
    await env.drained.wait()
    await wait_quietly(env, lambda: len(env.dones) >= 4, 4000)
    seen[3] = await monitor_set(env)
    dut._log.info(f"data length 1: design events {times.events[events:]}, set {seen[3]}")

    # reference of the no-bank sectors, one chain model run from reset
    # The chain model reads each bank's contents once for the whole run, while the block reloads bank 0 at each
    # of these sectors after it was rewritten. Sectors 1 and 3 therefore take their contents from model banks 1
    # and 2.
    no_bank = [lone, ahead, short]
    starts = [chain.sector_start(seq, slot, 1, bank_miss=1) for seq, slot in enumerate((0, 1, 0, 2))]
    expected = chain.run(no_bank, topenv.model_rows(env.driven, starts))
    monitor = mon.Monitor(no_bank)
    results = monitor.run(expected.feedback, expected.decisions)
    fed, decided = close_cycles(expected)
    dut._log.info(f"no-bank sectors: model feedback closes {fed}, decision closes {decided}, "
                  f"monitor events {monitor.events}")
    cycle, tag, word = env.adc_cycles[0]
    offset = cycle - next(i for i, row in enumerate(env.driven) if row.get("tag") == tag and row.get("word") == word)
    dones = {seq: cycle - offset - 1 for cycle, _, seq in env.dones}
    for seq in range(4):
        if seq not in decided or dones.get(seq) != decided[seq] + 1:
            problems.append(f"sector {seq}: done in model cycle {dones.get(seq)}, chain model close on the decision "
                            f"stream in {decided.get(seq)}")
    for seq, what in ((0, "alone"), (2, "behind"), (3, "data length 1")):
        if seen[seq]["seq"] != seq:
            problems.append(f"{what}: MON_SEQ names sector {seen[seq]['seq']}, expected {seq}")
        problems += compare_sets(seen[seq], results, what)

    # committed sector after them
    banks = committed_banks()
    start_row = len(env.driven)
    problems += await committed_sector(env, banks, 0, 4, 2304, "after short data lengths")
    seen[4] = await monitor_set(env)
    # start on an even row, so that the detector model's slot parity is that of a run from reset
    start_row -= start_row % 2
    expected = chain.run(banks, topenv.model_rows(env.driven[start_row:], [chain.sector_start(4, 0, 1, snap_en=1)]))
    monitor.banks = banks
    results = monitor.run(expected.feedback, expected.decisions)
    dut._log.info(f"committed: set {seen[4]}, monitor events {monitor.events}")
    if seen[4]["seq"] != 4:
        problems.append(f"committed: MON_SEQ names sector {seen[4]['seq']}, expected 4")
    problems += compare_sets(seen[4], results, "committed")
    times.task.cancel()
    await finish_probe(env, watch, problems)
