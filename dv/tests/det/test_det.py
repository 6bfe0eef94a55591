import os
import pickle

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from swr_model import ddnp, det
from swr_model import det_stream as ds
from swr_model.fixed import BANKS, BM_REQ, BM_SET, CLOSE, CTL, DEC_WORD, P, PKG, SYNC_POS, Y_WORD, wrap

TARGET = (154, 38)            # g1 = 0.60, g2 = 0.15
ENGINES = P["SWR_ENGINES"]
DRAIN_CYCLES = 700            # longest window life after its last sample, with margin
RELOAD_AFTER = 10             # first cycle after a close leaves the detector in which its bank may load again
SNAP_HDR = PKG["swr_snap_hdr_t"]
DDNP_SNAP = PKG["swr_ddnp_snap_t"]
TGT_UPD = PKG["swr_tgt_upd_t"]
LTS_UPD = PKG["swr_lts_upd_t"]



def sigma_for(snr_db):
    return 10.0 ** (-snr_db / 20.0)


# BENCH


class Bench:
    def __init__(self, dut, banks):
        self.dut = dut
        self.banks = banks
        self.cycle = 0
        self.words = []
        self.closes = []
        self.requests = {engine: [] for engine in range(ENGINES)}
        self.sets = {}
        self.request_cycles = {}
        self.snaps = []
        self.driven = []

    async def reset(self):
        dut = self.dut

        # reset goes low before the first clock edge, so no flop starts from a random value
        dut.rst_n.value = 0
        dut.cfg_banks.value = BANKS.pack(self.banks)
        dut.eq_det_word.value = 0
        dut.itr_det_sync.value = 0
        dut.eq_ddnp_tgt.value = 0
        dut.lts_ddnp_est.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.cycle = 0

    def sample(self):
        """Record the outputs of the current cycle; fields are only read where they are defined."""
        dut = self.dut
        cycle = self.cycle
        word = read_valid(dut.det_dec_word, DEC_WORD, VALID_BIT["dec"], "det_dec_word", cycle)
        if word is not None:
            word["cycle"] = cycle
            self.words.append(word)
        close = read_valid(dut.det_cfg_close, CLOSE, VALID_BIT["close"], "det_cfg_close", cycle)
        if close is not None:
            close["cycle"] = cycle
            self.closes.append(close)
        requests = str(dut.bm_req.value)
        for engine in range(ENGINES):
            request = read_valid_text(field_text(requests, engine * BM_REQ.width, BM_REQ.width), BM_REQ,
                                      VALID_BIT["request"], f"det_ddnp_bm_req[{engine}]", cycle)
            if request is not None:
                request["cycle"] = cycle
                self.requests[engine].append(request)
                self.request_cycles.setdefault(cycle + det.BM_LATENCY, set()).add(engine)
        if cycle in self.request_cycles:
            sets = str(dut.bm_set.value)
            for engine in self.request_cycles[cycle]:
                text = field_text(sets, engine * BM_SET.width, BM_SET.width)
                self.sets[(cycle, engine)] = resolve(text, f"ddnp_det_bm[{engine}]", cycle)
        header = read_valid(dut.ddnp_cfg_snap_hdr, SNAP_HDR, VALID_BIT["snap"], "ddnp_cfg_snap_hdr", cycle)
        if header is not None:
            snap = DDNP_SNAP.unpack(resolve(str(dut.ddnp_cfg_snap.value), "ddnp_cfg_snap", cycle))
            self.snaps.append((cycle, header, snap))

    def reload_waits(self, word, entered):
        """A load word waits until every close of its bank has left the detector
        RELOAD_AFTER cycles ago, the earliest the done reports allow."""
        if word is None or not word["ctl"].get("valid") or not word["ctl"].get("bank_load"):
            return False
        bank = word["ctl"].get("bank", 0)
        left = [close["cycle"] for close in self.closes if close["bank"] == bank]
        if len(left) < entered.get(bank, 0):
            return True
        return bool(left) and self.cycle < left[-1] + RELOAD_AFTER

    async def run(self, cycles, expected_words, drain=DRAIN_CYCLES, updates=None):
        """Drive (word, sync) per cycle and stop when every expected word is out.

        A load word is held back while its bank's last close is still in the units,
        and self.driven keeps what was driven in each cycle. updates maps a cycle to
        {"tgt": swr_tgt_upd_t dict} or {"est": swr_lts_upd_t dict}.
        """
        dut = self.dut
        updates = updates or {}
        entered = {}
        queue = list(cycles)
        self.driven = []
        while queue:
            self.sample()
            if self.reload_waits(queue[0][0], entered):
                word, sync = None, None
            else:
                word, sync = queue.pop(0)
                if word is not None and word["ctl"].get("valid") and word["ctl"].get("close"):
                    bank = word["ctl"].get("bank", 0)
                    entered[bank] = entered.get(bank, 0) + 1
            self.driven.append((word, sync))
            dut.eq_det_word.value = Y_WORD.pack(word) if word is not None else 0
            dut.itr_det_sync.value = SYNC_POS.pack(sync) if sync is not None else 0
            update = updates.get(self.cycle, {})
            dut.eq_ddnp_tgt.value = TGT_UPD.pack(update["tgt"]) if "tgt" in update else 0
            dut.lts_ddnp_est.value = LTS_UPD.pack(update["est"]) if "est" in update else 0
            await FallingEdge(dut.clk)
            self.cycle += 1
        dut.eq_det_word.value = 0
        dut.itr_det_sync.value = 0
        dut.eq_ddnp_tgt.value = 0
        dut.lts_ddnp_est.value = 0

        # cycle watchdog
        for _ in range(drain):
            self.sample()
            update = updates.get(self.cycle, {})
            dut.eq_ddnp_tgt.value = TGT_UPD.pack(update["tgt"]) if "tgt" in update else 0
            dut.lts_ddnp_est.value = LTS_UPD.pack(update["est"]) if "est" in update else 0
            if len(self.words) >= expected_words and self.cycle > max(self.last_expected, max(updates, default=0)):
                break
            await FallingEdge(dut.clk)
            self.cycle += 1
        else:
            seen = [len(self.requests[engine]) for engine in range(ENGINES)]
            return (f"watchdog: {len(self.words)} of {expected_words} decision words after {drain} drain "
                    f"cycles, requests per engine {seen}")
        for _ in range(8):
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.sample()
        return None

    last_expected = 0


def field_text(text, low, width):
    """Bits [low +: width] of a binary string written MSB first."""
    top = len(text) - low
    return text[top - width:top]


def resolve(text, name, cycle):
    if any(c not in "01" for c in text):
        raise AssertionError(f"{name} is not 0 or 1 in cycle {cycle}: {text}")
    return int(text, 2)


def read_valid_text(text, kind, valid_bit, name, cycle):
    flag = text[len(text) - 1 - valid_bit]
    if flag not in "01":
        raise AssertionError(f"valid of {name} is {flag} in cycle {cycle}")
    if flag == "0":
        return None
    return kind.unpack(resolve(text, name, cycle))


def read_valid(handle, kind, valid_bit, name, cycle):
    return read_valid_text(str(handle.value), kind, valid_bit, name, cycle)


VALID_BIT = {
    "dec": DEC_WORD.offsets["ctl"] + CTL.offsets["valid"],
    "close": CLOSE.offsets["valid"],
    "request": BM_REQ.offsets["valid"],
    "snap": SNAP_HDR.offsets["valid"],
}


# MODEL AND COMPARISON


def model_of(banks, cycles):
    model = det.DetModel(banks)
    for cycle, (word, sync) in enumerate(cycles):
        model.step(cycle, word, sync)
    return model


def compare_words(observed, expected, log):
    """Content and order of the decision stream; returns the list of faults."""
    faults = []
    for index, (seen, want) in enumerate(zip(observed, expected)):
        seen_ctl = CTL.pack(seen["ctl"])
        want_ctl = CTL.pack(want["ctl"])
        seen_llr = [wrap(v, 6) for v in seen["llr"]]
        seen_y = [wrap(v, 8) for v in seen["y"]]
        seen_hard = [(seen["hard"] >> lane) & 1 for lane in range(8)]
        problems = []
        if seen_ctl != want_ctl:
            problems.append(f"ctl {CTL.unpack(seen_ctl)} expected {CTL.unpack(want_ctl)}")
        if seen_hard != want["hard"]:
            problems.append(f"hard {seen_hard} expected {want['hard']}")
        if seen_llr != want["llr"]:
            problems.append(f"llr {seen_llr} expected {want['llr']}")
        if seen_y != want["y"]:
            problems.append(f"y {seen_y} expected {want['y']}")
        if problems:
            faults.append(f"word {index} (seq {want['ctl']['seq']}, window {want['window']}, "
                          f"cycle {seen['cycle']}): " + "; ".join(problems))
    if len(observed) != len(expected):
        faults.append(f"{len(observed)} decision words, expected {len(expected)}")
    for fault in faults[:12]:
        log.error(fault)
    return faults


def compare_closes(observed, expected, log):
    faults = []
    for seen, want in zip(observed, expected):
        if (seen["bank"], seen["seq"]) != (want["bank"], want["seq"]):
            faults.append(f"close bank {seen['bank']} seq {seen['seq']}, expected {want['bank']} {want['seq']}")
    if len(observed) != len(expected):
        faults.append(f"{len(observed)} closes, expected {len(expected)}")
    for fault in faults[:6]:
        log.error(fault)
    return faults


def split_slots(requests):
    """Requests of one engine by slot; slot A issues on even cycles, so its requests are on odd ones."""
    slots = ([], [])
    for request in requests:
        slots[1 - request["cycle"] % 2].append(request)
    return slots


def compare_requests(bench, expected, log):
    """Branch-metric requests of every engine and slot, content in order."""
    faults = []
    for engine in range(ENGINES):
        for slot, (seen_list, want_list) in enumerate(zip(split_slots(bench.requests[engine]),
                                                          split_slots(expected[engine]))):
            for index, (seen, want) in enumerate(zip(seen_list, want_list)):
                seen_y = [wrap(v, 8) for v in seen["y"]]
                if (seen["bank"], seen_y, seen["zero_info"]) != (want["bank"], want["y"], want["zero_info"]):
                    faults.append(f"engine {engine} slot {'AB'[slot]} request {index} (window {want['window']} "
                                  f"step {want['step']}, cycle {seen['cycle']}): bank {seen['bank']} y {seen_y} "
                                  f"zero_info {seen['zero_info']}, expected {want['bank']} {want['y']} "
                                  f"{want['zero_info']}")
            if len(seen_list) != len(want_list):
                faults.append(f"engine {engine} slot {'AB'[slot]}: {len(seen_list)} requests, "
                              f"expected {len(want_list)}")
    for fault in faults[:8]:
        log.error(fault)
    return faults


def compare_metrics(bench, log):
    """Every observed request against the metric set that follows it."""
    faults = []
    tables = {}
    for engine in range(ENGINES):
        for request in bench.requests[engine]:
            bank = request["bank"]
            if bank not in tables:
                tables[bank] = ddnp.Table.from_bank(bench.banks[bank])
            y = [wrap(v, 8) for v in request["y"]]
            want = tables[bank].bm4(y, request["zero_info"])
            cycle = request["cycle"] + det.BM_LATENCY
            if (cycle, engine) not in bench.sets:
                faults.append(f"engine {engine}: no metric set sampled in cycle {cycle}")
                continue
            seen = BM_SET.unpack(bench.sets[(cycle, engine)])
            if list(seen) != [int(v) for v in want]:
                first = next(i for i in range(64) if seen[i] != want[i])
                faults.append(f"engine {engine} cycle {cycle}: metric {first} is {seen[first]}, expected "
                              f"{int(want[first])} (bank {bank}, y {y}, zero_info {request['zero_info']})")
    for fault in faults[:8]:
        log.error(fault)
    return faults


def compare_timing(bench, expected_words, expected_closes, expected_requests, log, strict=True):
    faults = []
    for index, (seen, want) in enumerate(zip(bench.words, expected_words)):
        if want["cycle"] is not None and seen["cycle"] != want["cycle"]:
            faults.append(f"word {index} (seq {want['ctl']['seq']}, window {want['window']}) in cycle "
                          f"{seen['cycle']}, expected {want['cycle']}")
    for seen, want in zip(bench.closes, expected_closes):
        if want["cycle"] is not None and seen["cycle"] != want["cycle"]:
            faults.append(f"close of seq {want['seq']} in cycle {seen['cycle']}, expected {want['cycle']}")
    for engine in range(ENGINES):
        for seen_list, want_list in zip(split_slots(bench.requests[engine]), split_slots(expected_requests[engine])):
            for seen, want in zip(seen_list, want_list):
                if seen["cycle"] != want["cycle"]:
                    faults.append(f"engine {engine} window {want['window']} step {want['step']} request in "
                                  f"cycle {seen['cycle']}, expected {want['cycle']}")
                    break
    for fault in faults[:10 if strict else 3]:
        (log.error if strict else log.warning)(fault)
    return faults


async def check_run(dut, banks, plans, rng, timing=True, **options):
    cycles = ds.schedule(plans, rng, **options)
    count = len(model_of(banks, cycles).finish()[0])
    bench = Bench(dut, banks)
    await bench.reset()
    stuck = await bench.run(cycles, count)
    cycles = bench.driven
    model = model_of(banks, cycles)
    expected_words, expected_closes, expected_requests, schedule = model.finish()
    faults = [stuck] if stuck else []
    if stuck:
        dut._log.error(stuck)
    faults += compare_words(bench.words, expected_words, dut._log)
    faults += compare_closes(bench.closes, expected_closes, dut._log)
    faults += compare_requests(bench, expected_requests, dut._log)
    faults += compare_metrics(bench, dut._log)
    timing_faults = compare_timing(bench, expected_words, expected_closes, expected_requests, dut._log, timing)
    if timing:
        faults += timing_faults
    elif timing_faults:
        dut._log.warning(f"{len(timing_faults)} cycle differences from the model, checked in the latency test")
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"
    return bench, expected_words, schedule, cycles


def plain_banks(data_words, shifts=(0, 0, 0), rng=None, spread=0.5):
    banks = []
    for bank in range(3):
        entries = ds.random_entries(rng, spread) if rng is not None else None
        banks.append(ds.make_bank(data_words[bank] if isinstance(data_words, tuple) else data_words,
                                  shifts[bank], TARGET, entries=entries))
    return banks


# TESTS


@cocotb.test()
async def noiseless_sector_error_free(dut):
    rng = np.random.default_rng(101)
    banks = plain_banks(320)
    plan = ds.build_sector(ds.SectorPlan(320, bank=0, seq=1, bank_load=1, target=TARGET), rng)
    bench, _, _, _ = await check_run(dut, banks, [plan], rng)
    start = plan.preamble_bits + ds.SYNC_LENGTH
    data = [w for w in bench.words if not w["ctl"]["close"]]
    hard = np.array([(w["hard"] >> lane) & 1 for w in data for lane in range(8)])
    llr = np.array([wrap(v, 6) for w in data for v in w["llr"]])
    assert np.array_equal(hard, plan.bits[start:start + 8 * 320]), "noiseless sector has bit errors"
    assert np.all(llr != 0), "noiseless sector has a zero LLR"


@cocotb.test()
async def random_data_several_snr(dut):
    rng = np.random.default_rng(202)
    banks = plain_banks(96, shifts=(0, 2, 3), rng=rng)
    plans = []
    for seq, snr in enumerate((12.0, 15.0, 18.0, 22.0, 26.0)):
        bank = seq % 3
        plans.append(ds.build_sector(ds.SectorPlan(96, bank=bank, seq=seq, bank_load=1, target=TARGET,
                                                   sigma=sigma_for(snr), preamble_bits=192 + seq), rng))
    await check_run(dut, banks, plans, rng)


@cocotb.test()
async def short_last_windows(dut):
    rng = np.random.default_rng(303)
    plans = []
    banks = plain_banks((17, 23, 33), rng=rng)
    for seq, bank in enumerate((0, 1, 2, 0, 1)):
        plans.append(ds.build_sector(ds.SectorPlan((17, 23, 33)[bank], bank=bank, seq=seq, bank_load=1,
                                                   target=TARGET, sigma=sigma_for(17.0),
                                                   preamble_bits=195 + seq), rng))
    await check_run(dut, banks, plans, rng)


@cocotb.test()
async def minimum_and_single_window_sectors(dut):
    rng = np.random.default_rng(304)
    banks = plain_banks((16, 32, 31))
    plans = [ds.build_sector(ds.SectorPlan((16, 32, 31)[seq % 3], bank=seq % 3, seq=seq, bank_load=1,
                                           target=TARGET, sigma=sigma_for(20.0)), rng) for seq in range(6)]
    await check_run(dut, banks, plans, rng, gap=(2, 6))


@cocotb.test()
async def aborted_sectors(dut):
    rng = np.random.default_rng(404)
    banks = plain_banks(64, rng=rng)
    aborts = (300, 130, 95, 94, 127, 128, 1, 500, 540)
    plans = []
    for seq, delivered in enumerate(aborts):
        plans.append(ds.build_sector(ds.SectorPlan(64, seq=seq, bank_load=int(seq == 0), target=TARGET,
                                                   sigma=sigma_for(18.0), abort_after=delivered,
                                                   preamble_bits=192 + (seq % 8)), rng))
    await check_run(dut, banks, plans, rng)


@cocotb.test()
async def sectors_without_data(dut):
    rng = np.random.default_rng(505)
    banks = plain_banks(32)
    plans = [
        ds.build_sector(ds.SectorPlan(32, seq=0, bank_load=1, target=TARGET, no_sync=True), rng),
        ds.build_sector(ds.SectorPlan(32, seq=1, target=TARGET, sigma=sigma_for(20.0)), rng),
        ds.build_sector(ds.SectorPlan(32, seq=2, target=TARGET, no_sync=True, empty_sos=True), rng),
        ds.build_sector(ds.SectorPlan(32, seq=3, target=TARGET, no_sync=True), rng),
        ds.build_sector(ds.SectorPlan(32, seq=4, target=TARGET, sigma=sigma_for(20.0)), rng),
    ]
    await check_run(dut, banks, plans, rng, gap=(3, 10))


@cocotb.test()
async def adc_bubbles(dut):
    rng = np.random.default_rng(606)
    banks = plain_banks(80, shifts=(1, 1, 1), rng=rng)
    plans = [ds.build_sector(ds.SectorPlan(80, seq=seq, bank_load=int(seq == 0), target=TARGET,
                                           sigma=sigma_for(16.0), empty_sos=bool(seq % 2),
                                           preamble_bits=193 + 2 * seq), rng) for seq in range(3)]
    await check_run(dut, banks, plans, rng, bubble_rate=0.25, empty_rate=0.05)


@cocotb.test()
async def back_to_back_banks(dut):
    rng = np.random.default_rng(707)
    banks = [
        ds.make_bank(40, 0, TARGET, entries=ds.random_entries(rng, 0.5)),
        ds.make_bank(24, 2, (120, 60), sync_pattern=0x35B1, entries=ds.random_entries(rng, 0.5)),
        ds.make_bank(57, 1, (180, 20), sync_pattern=0xA5A6, entries=ds.random_entries(rng, 0.5)),
    ]
    targets = {0: TARGET, 1: (120, 60), 2: (180, 20)}
    patterns = {0: ds.SYNC_PATTERN, 1: 0x35B1, 2: 0xA5A6}
    plans = []
    previous = None
    for seq, bank in enumerate((0, 1, 2, 2, 0, 1, 0)):
        plans.append(ds.build_sector(ds.SectorPlan(
            int(banks[bank]["det"]["data_words"]), bank=bank, seq=seq, bank_load=int(bank != previous),
            snap_en=1, target=targets[bank], sync_pattern=patterns[bank], sigma=sigma_for(19.0),
            preamble_bits=192 + (3 * seq) % 8), rng))
        previous = bank
    bench, _, _, _ = await check_run(dut, banks, plans, rng, gap=(0, 2))

    # with adaptation off, every snapshot holds the bank's own entries
    assert len(bench.snaps) == len(plans), f"{len(bench.snaps)} snapshots for {len(plans)} sectors"
    for (cycle, header, snap), plan in zip(bench.snaps, plans):
        assert (header["seq"], header["bank"]) == (plan.seq, plan.bank), f"snapshot header {header}"
        entries = [ddnp.ENTRY.unpack(v) for v in snap["table_bits"]]
        want = ddnp.bank_entries(banks[plan.bank])
        assert entries == want, f"snapshot of seq {plan.seq} differs from bank {plan.bank}"


@cocotb.test()
async def sync_position_timing(dut):
    rng = np.random.default_rng(808)
    banks = plain_banks(48)
    plans = [ds.build_sector(ds.SectorPlan(48, seq=seq, bank_load=int(seq == 0), target=TARGET,
                                           sigma=sigma_for(20.0), sync_delay=delay,
                                           preamble_bits=192 + seq, stray_sync=(20 if seq % 3 == 1 else None)),
                             rng)
             for seq, delay in enumerate((0, 10, 5, 1, 23, 0, 13, 3, 17))]
    await check_run(dut, banks, plans, rng)


@cocotb.test()
async def erasures(dut):
    rng = np.random.default_rng(909)
    banks = plain_banks(64, rng=rng)
    plans = [ds.build_sector(ds.SectorPlan(64, seq=seq, bank_load=int(seq == 0), target=TARGET,
                                           sigma=sigma_for(18.0), erase_rate=0.05, status=0x40), rng)
             for seq in range(2)]
    await check_run(dut, banks, plans, rng)


@cocotb.test()
async def latency(dut):
    rng = np.random.default_rng(1001)
    banks = plain_banks(128)
    plans = [ds.build_sector(ds.SectorPlan(128, seq=seq, bank_load=int(seq == 0), target=TARGET,
                                           sigma=sigma_for(20.0), preamble_bits=192 + lane), rng)
             for seq, lane in enumerate(range(8))]
    bench, expected, schedule, cycles = await check_run(dut, banks, plans, rng, gap=(4, 12))

    # input cycle of every non-empty word, by sector and word number
    arrival = {}
    sector = -1
    number = 0
    for cycle, (word, _) in enumerate(cycles):
        if word is None or not word["ctl"].get("valid"):
            continue
        if word["ctl"].get("sos"):
            sector += 1
            number = 0
        if not word["ctl"].get("empty"):
            arrival[(sector, number)] = cycle
            number += 1

    figures = []
    out_by_window = {}
    for seen, want in zip(bench.words, expected):
        out_by_window.setdefault(want["window"], seen["cycle"])
    for window in schedule:
        plan = plans[window.sector]
        first_bit = plan.preamble_bits + ds.SYNC_LENGTH + 128 * window.number
        source = arrival[(window.sector, first_bit // 8)]
        if window.number:
            figures.append(out_by_window[window.index] - source)
    dut._log.info(f"latency from eq_det_word to det_dec_word of bit 0 of windows with a warm-up: "
                  f"min {min(figures)}, max {max(figures)} cycles over {len(figures)} windows")
    # the detector's lines in the latency budget add up to 287 cycles
    assert max(figures) <= 287, "latency above the detector's share of the budget"


@cocotb.test()
async def longest_sector_noiseless(dut):
    rng = np.random.default_rng(1102)
    words = 5120
    banks = plain_banks(words)
    plan = ds.build_sector(ds.SectorPlan(words, bank=2, seq=200, bank_load=1, target=TARGET), rng)
    bench, _, _, _ = await check_run(dut, banks, [plan], rng)
    start = plan.preamble_bits + ds.SYNC_LENGTH
    data = [w for w in bench.words if not w["ctl"]["close"]]
    hard = np.array([(w["hard"] >> lane) & 1 for w in data for lane in range(8)])
    assert np.array_equal(hard, plan.bits[start:start + 8 * words]), "longest noiseless sector has bit errors"


@cocotb.test()
async def reset_in_mid_traffic(dut):
    rng = np.random.default_rng(1203)
    banks = plain_banks(64, rng=rng)
    first = ds.build_sector(ds.SectorPlan(64, seq=0, bank_load=1, target=TARGET, sigma=sigma_for(18.0)), rng)
    bench = Bench(dut, banks)
    await bench.reset()
    cycles = ds.schedule([first], rng)
    await bench.run(cycles[: len(cycles) // 2 + 150], 0, drain=1)

    # reset with words in every stage, then a sector from the first cycle after reset
    dut.rst_n.value = 0
    dut.eq_det_word.value = 0
    dut.itr_det_sync.value = 0
    await ClockCycles(dut.clk, 3)
    plans = [ds.build_sector(ds.SectorPlan(64, seq=1, bank_load=1, target=TARGET, sigma=sigma_for(18.0)), rng),
             ds.build_sector(ds.SectorPlan(64, seq=2, target=TARGET, sigma=sigma_for(18.0)), rng)]
    cycles = ds.schedule(plans, rng, gap=(0, 0))
    model = model_of(banks, cycles)
    expected_words, expected_closes, expected_requests, _ = model.finish()
    bench = Bench(dut, banks)
    bench.last_expected = max(w["cycle"] for w in expected_words if w["cycle"] is not None)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    stuck = await bench.run(cycles, len(expected_words))
    faults = [stuck] if stuck else []
    faults += compare_words(bench.words, expected_words, dut._log)
    faults += compare_closes(bench.closes, expected_closes, dut._log)
    faults += compare_requests(bench, expected_requests, dut._log)
    assert not faults, f"{len(faults)} faults after reset, first: {faults[0]}"


# ADAPTING TABLES


def dump(bench, name):
    """Keep the observed traffic for offline debugging when SWR_DET_DUMP names a folder."""
    folder = os.environ.get("SWR_DET_DUMP")
    if folder:
        with open(os.path.join(folder, f"{name}.pickle"), "wb") as handle:
            pickle.dump({"words": bench.words, "closes": bench.closes, "requests": bench.requests,
                         "sets": bench.sets, "snaps": bench.snaps}, handle)


def versioned_metrics(bench, cycles, expected_requests, banks, updates, log):
    """Check every metric set against the table that the copy model has in force for its request.

    Returns the faults, the copy model and the observed sets keyed by (window, step)
    for the detector model.
    """
    copies = ddnp.Copies(banks)
    for cycle, (word, _) in enumerate(cycles):
        if word is not None:
            copies.ctl(cycle, word["ctl"])
    for cycle, update in (updates or {}).items():
        if "tgt" in update:
            copies.target(cycle, update["tgt"])
        if "est" in update:
            copies.estimates_update(cycle, update["est"])
    for word in bench.words:
        copies.decision(word["cycle"], word)
    copies.finish()

    faults = []
    metric_sets = {}
    for engine in range(ENGINES):
        for seen_list, want_list in zip(split_slots(bench.requests[engine]), split_slots(expected_requests[engine])):
            for seen, want in zip(seen_list, want_list):
                arrival = seen["cycle"]
                bank = seen["bank"]
                key = (seen["cycle"] + det.BM_LATENCY, engine)
                if key not in bench.sets:
                    faults.append(f"engine {engine}: no metric set sampled in cycle {key[0]}")
                    continue
                observed = [int(v) for v in BM_SET.unpack(bench.sets[key])]
                table = copies.table_at(bank, arrival)
                y = [wrap(v, 8) for v in seen["y"]]
                if table is None or observed != [int(v) for v in table.bm4(y, seen["zero_info"])]:
                    versions = [start for start, _ in copies.versions[bank]]
                    faults.append(f"engine {engine} window {want['window']} step {want['step']} cycle {key[0]}: "
                                  f"metric set differs from the table of bank {bank} in force for a request in "
                                  f"cycle {arrival} (tables from cycles {[v for v in versions if abs(v - arrival) < 40]})")
                metric_sets[(want["window"], want["step"])] = np.array(observed, np.int64)
    for fault in faults[:8]:
        log.error(fault)
    return faults, copies, metric_sets


def compare_snapshots(bench, copies):
    faults = []
    if len(bench.snaps) != len(copies.snaps):
        faults.append(f"{len(bench.snaps)} snapshots, expected {len(copies.snaps)}")
    for (cycle, header, snap), (seq, bank, entries) in zip(bench.snaps, copies.snaps):
        seen = [ddnp.ENTRY.unpack(v) for v in snap["table_bits"]]
        if (header["seq"], header["bank"]) != (seq, bank):
            faults.append(f"snapshot header seq {header['seq']} bank {header['bank']}, expected {seq} {bank}")
        elif seen != entries:
            wrong = [p for p in range(32) if seen[p] != entries[p]]
            faults.append(f"snapshot of seq {seq}: {len(wrong)} patterns differ, pattern {wrong[0]} is "
                          f"{seen[wrong[0]]}, expected {entries[wrong[0]]}")
    return faults


async def check_adaptive_run(dut, banks, plans, rng, cycles=None, updates=None):
    cycles = cycles or ds.schedule(plans, rng)
    count = len(model_of(banks, cycles).finish()[0])
    bench = Bench(dut, banks)
    await bench.reset()
    stuck = await bench.run(cycles, count, updates=updates)
    cycles = bench.driven
    model = model_of(banks, cycles)
    first_words, _, expected_requests, _ = model.finish()
    dump(bench, "adaptive" if updates is None else "updates")
    faults, copies, metric_sets = versioned_metrics(bench, cycles, expected_requests, banks, updates, dut._log)
    expected_words, expected_closes, _, _ = model.finish(metric_sets)
    if stuck and len(bench.words) < len(expected_words):
        faults.append(stuck)
    faults += compare_words(bench.words, expected_words, dut._log)
    faults += compare_closes(bench.closes, expected_closes, dut._log)
    faults += compare_requests(bench, expected_requests, dut._log)
    return bench, copies, faults


@cocotb.test()
async def adaptation_in_closed_loop(dut):
    rng = np.random.default_rng(1304)
    banks = plain_banks((48, 40, 33), shifts=(1, 1, 2), rng=rng)
    for number, bank in enumerate(banks):
        bank["ddnp"]["ctl"].update(pred_en=1, var_en=1, mean_en=0, mean_shift=2 + number, var_shift=1)
    plans = []
    previous = None
    for seq, bank in enumerate((0, 0, 1, 2, 0, 1)):
        plans.append(ds.build_sector(ds.SectorPlan(
            int(banks[bank]["det"]["data_words"]), bank=bank, seq=seq, bank_load=int(bank != previous), snap_en=1,
            target=TARGET, sigma=sigma_for(16.0), preamble_bits=192 + seq), rng))
        previous = bank
    bench, copies, faults = await check_adaptive_run(dut, banks, plans, rng)

    faults += compare_snapshots(bench, copies)
    for fault in faults[-3:]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test()
async def reload_at_first_allowed_cycle(dut):
    """Banks 0, 1, 0 with a short middle sector: bank 0 loads again in the first cycle after its
    close has passed the units, and the first sector's adaptation and snapshot and the new load
    all match the copy model."""
    rng = np.random.default_rng(1350)
    banks = plain_banks((64, 16, 64), shifts=(1, 1, 2), rng=rng)
    for bank in banks:
        bank["ddnp"]["ctl"].update(pred_en=1, var_en=1, mean_en=1, mean_shift=1, var_shift=1)
    plans = []
    for seq, bank in enumerate((0, 1, 0, 2, 0)):
        plans.append(ds.build_sector(ds.SectorPlan(
            int(banks[bank]["det"]["data_words"]), bank=bank, seq=seq, bank_load=1, snap_en=1,
            target=TARGET, sigma=sigma_for(16.0), preamble_bits=192 + seq), rng))
    bench, copies, faults = await check_adaptive_run(dut, banks, plans, rng, cycles=ds.schedule(plans, rng, gap=(0, 2)))
    faults += compare_snapshots(bench, copies)

    loads = [cycle for cycle, (word, _) in enumerate(bench.driven)
             if word is not None and word["ctl"].get("bank_load") and word["ctl"].get("bank") == 0]
    closes = [close["cycle"] for close in bench.closes if close["bank"] == 0]
    for load, close in zip(loads[1:], closes):
        if load != close + RELOAD_AFTER:
            faults.append(f"bank 0 loaded {load - close} cycles after its close, expected {RELOAD_AFTER}")
    for fault in faults[-3:]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test()
async def tagged_target_and_estimate_updates(dut):
    rng = np.random.default_rng(1405)
    banks = plain_banks(64, rng=rng)
    plans = [ds.build_sector(ds.SectorPlan(64, bank=1, seq=seq, bank_load=int(seq == 0), target=TARGET,
                                           sigma=sigma_for(18.0), preamble_bits=194), rng) for seq in range(2)]
    cycles = ds.schedule(plans, rng)

    # updates land inside the windows of the decision stream, each before a different boundary
    out_cycles = [w["cycle"] for w in model_of(banks, cycles).finish()[0]]
    updates = {
        out_cycles[5]: {"tgt": {"valid": 1, "bank": 1, "tgt": [170 & 0x3FF, 30 & 0x3FF]}},
        out_cycles[21]: {"est": {"valid": 1, "bank": 1, "est": [v & 0xFF for v in (12, -6, 20, 3, -9, 6, -14, 0)]}},
        out_cycles[25]: {"tgt": {"valid": 1, "bank": 2, "tgt": [100, 100]}},
        out_cycles[40]: {"est": {"valid": 1, "bank": 1, "est": [v & 0xFF for v in (-20, 5, 0, 0, 7, -5, 9, 30)]}},
        out_cycles[41]: {"tgt": {"valid": 1, "bank": 1, "tgt": [140, 50]}},
        out_cycles[70]: {"tgt": {"valid": 1, "bank": 1, "tgt": [150, 40]}},
    }
    bench, copies, faults = await check_adaptive_run(dut, banks, plans, rng, cycles=cycles, updates=updates)
    switches = len(copies.versions[1])
    if switches != 5:
        faults.append(f"bank 1 took {switches} table versions, expected 5")
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test()
async def slot_reuse_at_full_rate(dut):
    rng = np.random.default_rng(1506)
    banks = plain_banks(320)
    plan = ds.build_sector(ds.SectorPlan(320, seq=7, bank_load=1, target=TARGET, sigma=sigma_for(20.0)), rng)
    await check_run(dut, banks, [plan], rng)


@cocotb.test()
async def mean_adaptation_in_closed_loop(dut):
    rng = np.random.default_rng(1607)
    banks = plain_banks((64, 48, 40), shifts=(1, 2, 1), rng=rng)
    for number, bank in enumerate(banks):
        bank["ddnp"]["ctl"].update(pred_en=int(number != 1), var_en=1, mean_en=1, mean_shift=1 + number,
                                   var_shift=2)
    plans = []
    previous = None
    for seq, bank in enumerate((0, 1, 1, 2, 0)):
        plans.append(ds.build_sector(ds.SectorPlan(
            int(banks[bank]["det"]["data_words"]), bank=bank, seq=seq, bank_load=int(bank != previous), snap_en=1,
            target=TARGET, sigma=sigma_for(15.0), preamble_bits=197 + seq), rng))
        previous = bank
    bench, copies, faults = await check_adaptive_run(dut, banks, plans, rng)
    faults += compare_snapshots(bench, copies)
    for fault in faults[-3:]:
        dut._log.error(fault)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test()
async def sync_position_ahead_of_data(dut):
    rng = np.random.default_rng(1708)
    banks = plain_banks(32)
    plans = [ds.build_sector(ds.SectorPlan(32, seq=seq, bank_load=int(seq == 0), target=TARGET,
                                           sigma=sigma_for(20.0), sync_delay=delay, preamble_bits=190 + seq), rng)
             for seq, delay in enumerate((-1, -2, -1, -3))]
    await check_run(dut, banks, plans, rng)


@cocotb.test()
async def random_mix(dut):
    rng = np.random.default_rng(int(os.environ.get("SWR_DET_SEED", "1809")))
    lengths = tuple(int(rng.integers(16, int(os.environ.get("SWR_DET_LONGEST", "193")))) for _ in range(3))
    banks = [ds.make_bank(lengths[bank], int(rng.integers(0, 4)), TARGET, entries=ds.random_entries(rng, 0.5))
             for bank in range(3)]
    plans = []
    previous = None
    for seq in range(14):
        bank = int(rng.integers(0, 3))
        kind = rng.random()
        plan = ds.SectorPlan(lengths[bank], bank=bank, seq=(seq * 37) % 256, bank_load=int(bank != previous),
                             target=TARGET, sigma=sigma_for(float(rng.uniform(12.0, 24.0))),
                             preamble_bits=192 + int(rng.integers(0, 8)), sync_delay=int(rng.integers(0, 11)),
                             empty_sos=bool(rng.random() < 0.3), erase_rate=0.02 if rng.random() < 0.3 else 0.0,
                             status=int(rng.integers(0, 2)) << 5)
        if kind < 0.15:
            plan.no_sync = True
        elif kind < 0.35:
            plan.abort_after = int(rng.integers(1, 8 * lengths[bank]))
        plans.append(ds.build_sector(plan, rng))
        previous = bank
    await check_run(dut, banks, plans, rng, bubble_rate=0.1, empty_rate=0.02, gap=(0, 30))


@cocotb.test()
async def sync_position_with_the_close_word(dut):
    rng = np.random.default_rng(1910)
    banks = plain_banks((16, 17, 32), shifts=(0, 1, 0))

    # normal closes: the sync position goes out with the close word itself, within word W + 23
    plans = [ds.build_sector(ds.SectorPlan(words, bank=bank, seq=seq, bank_load=1, target=TARGET,
                                           sigma=sigma_for(20.0), sync_delay=40, preamble_bits=192 + lane), rng)
             for seq, (words, bank, lane) in enumerate(((16, 0, 0), (17, 1, 3), (16, 0, 7), (17, 1, 5)))]
    for plan in plans:
        assert plan.sync[2] == len(plan.words) - 1 and plan.words[-1][0].get("close")

    # aborts: the sync position goes out with the empty close word that follows the last data word
    for seq, delivered in enumerate((1, 40, 95, 130), start=len(plans)):
        plan = ds.build_sector(ds.SectorPlan(32, bank=2, seq=seq, bank_load=int(seq == len(plans)), target=TARGET,
                                             sigma=sigma_for(20.0), abort_after=delivered,
                                             preamble_bits=193 + seq), rng)
        plan.sync = (plan.sync[0], plan.sync[1], len(plan.words) - 1)
        plans.append(plan)
    await check_run(dut, banks, plans, rng, gap=(0, 3))


@cocotb.test()
async def close_after_a_history_only_window(dut):
    rng = np.random.default_rng(1911)
    banks = plain_banks(64, rng=rng)
    plans = []
    for seq, (window, extra) in enumerate(((1, 0), (2, 1), (3, 0), (1, 1), (2, 0), (3, 1))):
        # bit 128 w - 34 or - 33 is the last delivered, so window w opens on its history samples
        # and the abort's close word follows in the next cycle
        delivered = 128 * window - 33 + extra
        plans.append(ds.build_sector(ds.SectorPlan(64, seq=seq, bank_load=int(seq == 0), target=TARGET,
                                                   sigma=sigma_for(18.0), abort_after=delivered,
                                                   preamble_bits=192 + (3 * seq) % 8), rng))
        plans.append(ds.build_sector(ds.SectorPlan(64, seq=seq + 100, target=TARGET, sigma=sigma_for(18.0),
                                                   preamble_bits=194 + seq), rng))
    await check_run(dut, banks, plans, rng, gap=(0, 1))
