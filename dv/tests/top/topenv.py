import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamSink

from swr_model import channel, ddnp, fixed
from swr_model.fixed import BANK

PERIOD_NS = 2
LANES = 8

# REGISTERS
CTRL = 0x0008
CMD = 0x000C
BANK_STATE = 0x0010
BANK_OPEN = 0x0014
SECTOR_CUR = 0x0018
SECTOR_LAST = 0x001C
IRQ_STATUS = 0x0020
CNT_OVERFLOW = 0x0030
CNT_DISCARD = 0x0034
CNT_REC_LOST = 0x0038
CNT_NO_SYNC = 0x0044
CNT_ABORT_RG = 0x0048
CNT_ABORT_SG = 0x004C
SAVE_BASE = (0x0200, 0x0400)
BANK_BASE = (0x1000, 0x1400, 0x1800)
ID_VALUE = 0x53575243
IDLE, COMPLETE, ACTIVE, DRAINING = range(4)

STATUS = {"no_sync": 1, "abort_rg": 2, "abort_sg": 4, "overflow": 8, "itr_overrun": 16, "bank_miss": 32,
          "erasures": 64, "record_lost": 128}

ACQ_SHIFTS = (2, 8)
TRK_SHIFTS = (7, 12)   # (4, 10) overran within 100 data words at 18.5 dB in the chain model
FROZEN = (0, 0)


# BANKS


def plain_entries():
    return [ddnp.default_entry() for _ in range(32)]


def make_bank(fir, target, head=0, zone=0, data_words=64, tau=1.001, acq=ACQ_SHIFTS, trk=TRK_SHIFTS,
              sync_window=64, llr_shift=1, gain_init=1024, entries=None, lts_est=(0,) * 8):
    """Plain Viterbi bank: DDNP predictors zero, unit variance, ideal means, every loop but timing off."""
    bank = BANK.zero()
    bank["id"]["id"].update(head=head, zone=zone)
    bank["fe"].update(gain_init=gain_init, gain_shift=6, base_shift=4)
    bank["itr"].update(tau=int(round(tau * 2**30)), acq_kp_shift=acq[0], acq_ki_shift=acq[1],
                       trk_kp_shift=trk[0], trk_ki_shift=trk[1], sync_pattern=channel.DEFAULT_SYNC,
                       sync_len=channel.DEFAULT_SYNC_LEN, sync_max_err=0, sync_window=sync_window)
    bank["eq"].update(fir=[int(t) & 0x3FF for t in fir], tgt=[int(g) & 0x3FF for g in target[1:]],
                      lms_shift=8, tgt_shift=10)
    bank["det"].update(data_words=data_words, llr_shift=llr_shift)
    bank["ddnp"]["table_bits"] = ddnp.pack_entries(entries or plain_entries())
    bank["lts"]["est"] = [int(v) & 0xFF for v in lts_est]
    return bank


def frozen_bank(fir, target, **options):
    return make_bank(fir, target, acq=FROZEN, trk=FROZEN, **options)


# FORMATTER AND AFE


@dataclass
class SectorPlan:
    readback: object
    head: int = 0
    zone: int = 0
    lead: int = 4            # idle cycles with read gate low before the sector
    gap: int = 8             # idle cycles with read gate low after it
    servo: tuple = ()        # word indices read with servo gate high
    servo_before: int = 0    # cycles of servo gate, read gate high, before word 0
    bubbles: tuple = ()      # a cycle with adc_valid low before each of these words
    drop_at: int = None      # read gate and adc_valid fall at this word
    words: int = None        # ADC words sent, all when None
    expected: dict = field(default_factory=dict)


def sector_rows(plan, tag=None):
    """Per-cycle formatter and ADC inputs of one sector, with the ADC word index of each row."""
    words = plan.readback.words
    count = len(words) if plan.words is None else plan.words
    rows = [idle_row(plan.head, plan.zone) for _ in range(plan.lead)]
    for _ in range(plan.servo_before):
        rows.append(dict(idle_row(plan.head, plan.zone), rg=1, sg=1))
    for index in range(count):
        if plan.drop_at is not None and index >= plan.drop_at:
            break
        servo = int(index in plan.servo)
        if index in plan.bubbles:
            rows.append(dict(idle_row(plan.head, plan.zone), rg=1, sg=servo))
        rows.append(dict(valid=1, adc=[int(v) for v in words[index]], rg=1, sg=servo, head=plan.head,
                         zone=plan.zone, word=index, tag=tag))
    rows += [idle_row(plan.head, plan.zone) for _ in range(plan.gap)]
    return rows


def idle_row(head=0, zone=0, rg=0, sg=0):
    return dict(valid=0, adc=[0] * LANES, rg=rg, sg=sg, head=head, zone=zone)


def model_rows(rows, decisions):
    """Rows for the chain model, with each sector-start decision on the cycle the gates start it."""
    out = []
    pending = deque(decisions)
    armed = True
    for row in rows:
        row = dict(row)
        if not row["rg"]:
            armed = True
        elif armed and not row["sg"] and pending:
            row["sector"] = pending.popleft()
            armed = False
        out.append(row)
    assert not pending, "more sector decisions than sector starts"
    return out


# ENVIRONMENT


@dataclass
class Beat:
    cycle: int
    data: int
    user: int
    last: int

    @property
    def sos(self):
        return self.user & 1

    @property
    def status(self):
        return (self.user >> 1) & 0xFF

    @property
    def seq(self):
        return (self.user >> 9) & 0xFF


def read_int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


class TopEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.rows = deque()
        self.idle = idle_row()
        self.drained = Event()
        self.drained.set()
        self.beats = []
        self.dones = []
        self.syncs = []
        self.adc_cycles = []        # (cycle, ADC word index) of every row with adc_valid
        self.driven = []            # every row as driven, with its cycle
        self.record_rows = False
        self.rows_driven = 0
        self.errors = []
        self.reset_cycles = 0
        self.resets = 0
        self.ready_rate = 1.0

    # START AND RESET

    async def start(self, ready_rate=1.0):
        dut = self.dut
        for name in ("adc_valid", "adc_data", "fmt_read_gate", "fmt_servo_gate", "fmt_head", "fmt_zone",
                     "psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, name).value = 0
        dut.m_axis_tready.value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start(start_high=False))
        self.apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.sink.log.setLevel("WARNING")
        self.set_ready_rate(ready_rate)
        cocotb.start_soon(self._clocked())
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.cycles(4)

    def set_ready_rate(self, rate, stall=None):
        """tready high with the given probability; ``stall`` holds it low for that many cycles first."""
        self.ready_rate = rate
        rng = self.rng

        def pauses():
            for _ in range(stall or 0):
                yield True
            while True:
                yield rate < 1.0 and rng.random() >= rate

        self.sink.set_pause_generator(pauses())

    async def reset(self, cycles=3, keep_rows=False, through=False):
        """Reset for some cycles; with ``keep_rows`` the ADC and gate rows go on until the release,
        and with ``through`` past it as well."""
        self.resets += 1
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        if not (keep_rows or through):
            self.rows.clear()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        if not through:
            self.rows.clear()
            self.drained.set()

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    # PER-CYCLE MONITOR AND DRIVER
    # Outputs are sampled and inputs driven at the falling edge, so a row set here
    # is taken at the next rising edge and belongs to the cycle that edge starts.

    async def _clocked(self):
        dut = self.dut
        after_reset = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if not int(dut.rst_n.value):
                after_reset = 2
                self.reset_cycles += 1
                # outputs are unknown until the first clock edge of the reset
                if cycle > 2:
                    self._expect_quiet(cycle, "in reset")
            elif after_reset:
                after_reset -= 1
                self._expect_quiet(cycle, "in the cycles after reset")
            else:
                self._sample(cycle)
            self._drive(cycle)

    def _expect_quiet(self, cycle, when):
        dut = self.dut
        for name in ("pready", "m_axis_tvalid", "fmt_sector_done", "fmt_sync_found", "irq"):
            if read_int(getattr(dut, name)) != 0 and len(self.errors) < 20:
                self.errors.append(f"cycle {cycle}: {name} high {when}")

    def _sample(self, cycle):
        dut = self.dut
        if read_int(dut.m_axis_tvalid) and read_int(dut.m_axis_tready):
            self.beats.append(Beat(cycle, read_int(dut.m_axis_tdata), read_int(dut.m_axis_tuser),
                                   read_int(dut.m_axis_tlast)))
        if read_int(dut.fmt_sector_done):
            self.dones.append((cycle, read_int(dut.fmt_sector_status), read_int(dut.fmt_sector_seq)))
        if read_int(dut.fmt_sync_found):
            self.syncs.append(cycle)

    def _drive(self, cycle):
        dut = self.dut
        row = self.rows.popleft() if self.rows else self.idle
        dut.adc_valid.value = row["valid"]
        dut.adc_data.value = fixed.pack_adc(row["adc"])
        dut.fmt_read_gate.value = row["rg"]
        dut.fmt_servo_gate.value = row["sg"]
        dut.fmt_head.value = row["head"]
        dut.fmt_zone.value = row["zone"]
        # the row is taken at the rising edge that ends this cycle, as is a beat seen here
        self.rows_driven += 1
        if row["valid"] and "word" in row:
            self.adc_cycles.append((cycle, row.get("tag"), row["word"]))
        if self.record_rows:
            self.driven.append(row)
        if not self.rows:
            self.drained.set()

    async def send(self, rows):
        """Queue rows and wait until the last one has been driven."""
        self.drained.clear()
        self.rows.extend(rows)
        await self.drained.wait()

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        assert condition(), f"watchdog: {what} not seen within {limit} cycles"

    async def wait_dones(self, count, limit=20000):
        await self.wait_for(lambda: len(self.dones) >= count, limit, f"{count} sector dones")

    async def wait_beats_for(self, sectors, limit=40000):
        """Until the port has carried the tlast beat of ``sectors`` sectors in all."""
        await self.wait_for(lambda: sum(b.last for b in self.beats) >= sectors, limit,
                            f"{sectors} tlast beats")

    def check_clean(self):
        assert not self.errors, "\n".join(self.errors)

    # REGISTERS

    async def write(self, address, value, error=False):
        await self.apb.write(address, value, error_expected=error)

    async def read(self, address, error=False):
        return await self.apb.read(address, error_expected=error)

    async def write_bank(self, index, bank):
        for offset, word in enumerate(fixed.bank_words(bank)):
            await self.write(BANK_BASE[index] + 4 * offset, word)

    async def command(self, bank, complete=0, cancel=0, clear=0, error=False):
        await self.write(CMD, (bank & 3) | (complete << 4) | (cancel << 5) | (clear << 8), error)

    async def commit(self, index, bank):
        await self.write_bank(index, bank)
        await self.command(index, complete=1)

    async def bank_states(self):
        value = await self.read(BANK_STATE)
        return [(value >> (2 * b)) & 3 for b in range(3)], (value >> 8) & 3

    async def save_buffer(self, buffer):
        base = SAVE_BASE[buffer]
        return [await self.read(base), await self.read(base + 4)]


# SECTOR VIEW OF THE PORT


def port_sectors(beats):
    """Beats grouped by tlast, each as (first beat, last beat, data beats)."""
    sectors, current = [], []
    for beat in beats:
        current.append(beat)
        if beat.last:
            sectors.append(current)
            current = []
    return sectors, current


def beat_bits(beat):
    hard = [(beat.data >> (48 + lane)) & 1 for lane in range(LANES)]
    llr = [fixed.wrap((beat.data >> (6 * lane)) & 63, 6) for lane in range(LANES)]
    return hard, llr


def sector_bits(beats):
    hard, llr = [], []
    for beat in beats:
        h, l = beat_bits(beat)
        hard += h
        llr += l
    return np.array(hard), np.array(llr)


def port_errors(beats, written):
    """Hard-bit errors of one port sector; a sector that did not close normally counts whole."""
    hard, _ = sector_bits(beats)
    if beats[-1].status != 0 or len(hard) != len(written):
        return len(written)
    return int(np.count_nonzero(hard != written))
