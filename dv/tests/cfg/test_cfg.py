import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from cfg_model import (ADDRESS, BANK_MASKS, BANK_WORDS, COMPLETE, DRAINING, FIELD_MASKS, IDLE,
                       ACTIVE, IRQ, REGIONS, REGISTERS, SAVE_WORDS, UNITS, CfgModel, Inputs,
                       snap_words)
from swr_model.lts import SHIFT_MIN

PERIOD_NS = 4
DDNP_DONE_DELAY = 8    # cycles from a close leaving the detector to each unit's done report
LTS_DONE_DELAY = 9
BANK_BITS = BANK_WORDS * 32
UNDEFINED = [0x0028, 0x002C, 0x005C, 0x008C, 0x00FC, 0x0100, 0x01FC, 0x0200 + 4 * SAVE_WORDS,
             0x0400 + 4 * SAVE_WORDS, 0x0600, 0x0FFC, 0x1000 + 4 * BANK_WORDS, 0x13FC, 0x1C00,
             0x1FFC, 0x2000, 0x8000, 0xFFFC]
SNAP_BITS = {"fe": 24, "itr": 32, "eq": 120, "ddnp": 2048, "lts": 64}


def bank_base(bank):
    return REGIONS[f"BANK{bank}"][0]


def save_base(buffer):
    return REGIONS[f"SAVE{buffer}"][0]


# ENVIRONMENT
class Env:
    def __init__(self, dut):
        self.dut = dut
        self.model = CfgModel(tad=True, mon=True)
        self.reduced = CfgModel(tad=False, mon=False)
        self.errors = []
        self.cycle = 0
        self.sectors = []
        self.lts_done_cycles = []
        self.writes = []                # (cycle, paddr, pslverr) of every completed write
        self.rng = random.Random(20261220)

    async def start(self):
        dut = self.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot",
                     "fmt_read_gate", "fmt_servo_gate", "fmt_head", "fmt_zone", "close_valid",
                     "close_bank", "close_seq", "ddnp_done_valid", "ddnp_done_bank",
                     "lts_done_valid", "lts_done_bank", "snap_valid", "snap_seq", "snap_bank", "fe_snap",
                     "itr_snap", "eq_snap", "ddnp_snap", "lts_snap", "lts_est_valid",
                     "lts_est_bank", "lts_est", "mon_live", "mon_result", "done", "done_status",
                     "done_seq", "discard"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        self.apb = ApbMaster(ApbBus.from_entity(dut), dut.clk, seednum=1)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        cocotb.start_soon(self.monitor())
        await ClockCycles(dut.clk, 3)
        await self.release()

    async def release(self):
        await RisingEdge(self.dut.clk)
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 2)

    async def reset(self):
        await RisingEdge(self.dut.clk)
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 2)

    def sample(self):
        dut = self.dut
        value = lambda name: int(getattr(dut, name).value)  # noqa: E731
        inputs = Inputs(psel=value("psel"), penable=value("penable"), pwrite=value("pwrite"),
                        paddr=value("paddr"), pwdata=value("pwdata"), pstrb=value("pstrb"),
                        read_gate=value("fmt_read_gate"), servo_gate=value("fmt_servo_gate"),
                        head=value("fmt_head"), zone=value("fmt_zone"),
                        close_valid=value("close_valid"), close_bank=value("close_bank"),
                        ddnp_done=value("ddnp_done_bank") if value("ddnp_done_valid") else None,
                        lts_done=value("lts_done_bank") if value("lts_done_valid") else None,
                        discard=value("discard"), mon_live=value("mon_live"),
                        mon_result=value("mon_result"))
        valid = value("snap_valid")
        if valid:
            seqs = value("snap_seq")
            banks = value("snap_bank")
            for index, unit in enumerate(UNITS):
                if valid >> index & 1:
                    inputs.snap[unit] = (seqs >> (8 * index) & 0xFF, banks >> (2 * index) & 3,
                                         value(f"{unit}_snap"))
        if value("lts_est_valid"):
            inputs.lts_est = (value("lts_est_bank"), value("lts_est"))
        if value("done"):
            inputs.done = (value("done_status"), value("done_seq"))
        return inputs

    def check(self, what, seen, expected):
        if seen != expected and len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {what} {seen:#x} expected {expected:#x}")

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                self.model.reset()
                self.reduced.reset()
                self.check("pready in reset", int(dut.pready.value), 0)
                self.check("sector_start in reset", int(dut.sector_start.value), 0)
                continue
            inputs = self.sample()
            if inputs.lts_done is not None:
                self.lts_done_cycles.append(self.cycle)
            if inputs.psel and inputs.penable and inputs.pwrite and int(dut.pready.value):
                self.writes.append((self.cycle, inputs.paddr, int(dut.pslverr.value)))
            for model, prefix in ((self.model, ""), (self.reduced, "reduced_")):
                expected = model.outputs(inputs)
                pready = int(getattr(dut, f"{prefix}pready").value)
                self.check(f"{prefix}pready", pready, expected["pready"])
                self.check(f"{prefix}mon_freeze", int(getattr(dut, f"{prefix}mon_freeze").value),
                           expected["mon_freeze"])
                if pready:
                    self.check(f"{prefix}pslverr", int(getattr(dut, f"{prefix}pslverr").value),
                               expected["pslverr"])
                    if not inputs.pwrite:
                        self.check(f"{prefix}prdata {inputs.paddr:#06x}",
                                   int(getattr(dut, f"{prefix}prdata").value), expected["prdata"])
            expected = self.model.outputs(inputs)
            sector = expected["sector"]
            self.check("irq", int(dut.irq.value), expected["irq"])
            self.check("sector_start", int(dut.sector_start.value), int(sector is not None))
            if sector is not None:
                for field in ("bank", "bank_load", "bank_miss", "seq", "snap_en"):
                    self.check(f"sector {field}", int(getattr(dut, f"sector_{field}").value),
                               sector[field])
                self.sectors.append(sector)
            self.model.clock(inputs)
            self.reduced.clock(inputs)

    def finish(self):
        assert not self.errors, "\n".join(self.errors)

    # DRIVERS
    async def edge(self, cycles=1):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await Timer(1, unit="ns")

    async def gates(self, read_gate, servo_gate=0, head=None, zone=None):
        await self.edge()
        self.dut.fmt_read_gate.value = read_gate
        self.dut.fmt_servo_gate.value = servo_gate
        if head is not None:
            self.dut.fmt_head.value = head
        if zone is not None:
            self.dut.fmt_zone.value = zone

    async def sector(self, head, zone, length=6):
        """A whole read-gate pulse; returns the sector decision."""
        count = len(self.sectors)
        await self.gates(1, 0, head, zone)
        await self.edge(length)
        self.dut.fmt_read_gate.value = 0
        await self.edge(2)
        assert len(self.sectors) == count + 1, "no sector start seen"
        return self.sectors[-1]

    async def close(self, bank, delays=(0, DDNP_DONE_DELAY, LTS_DONE_DELAY)):
        """A close and its done reports, each the given number of cycles after the first edge."""
        signals = ("close", "ddnp_done", "lts_done")
        await self.edge()
        for cycle in range(max(delays) + 1):
            for name, delay in zip(signals, delays):
                getattr(self.dut, f"{name}_valid").value = int(delay == cycle)
                getattr(self.dut, f"{name}_bank").value = bank
            await self.edge()
        for name in signals:
            getattr(self.dut, f"{name}_valid").value = 0

    async def done(self, status, seq=0, cycles=1):
        await self.edge()
        self.dut.done.value = 1
        self.dut.done_status.value = status
        self.dut.done_seq.value = seq
        await self.edge(cycles)
        self.dut.done.value = 0

    async def snap(self, units, seq, bank, data):
        await self.edge()
        valid = 0
        seqs = 0
        banks = 0
        for index, unit in enumerate(UNITS):
            if unit in units:
                valid |= 1 << index
                seqs |= seq << (8 * index)
                banks |= bank << (2 * index)
                getattr(self.dut, f"{unit}_snap").value = data[unit]
        self.dut.snap_valid.value = valid
        self.dut.snap_seq.value = seqs
        self.dut.snap_bank.value = banks
        await self.edge()
        self.dut.snap_valid.value = 0

    async def raw(self, write, addr, data=0, strb=0):
        """One APB transfer whose response is left to the monitor."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = write
        dut.paddr.value = addr
        dut.pwdata.value = data if write else 0
        dut.pstrb.value = strb if write else 0
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        while True:
            await FallingEdge(dut.clk)
            if int(dut.pready.value):
                break
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0

    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def write(self, addr, data, strb=0xF, error=False):
        await self.apb.write(addr, data, strb=strb, error_expected=error)

    async def cmd(self, bank, complete=0, cancel=0, clear=0, error=False):
        await self.write(ADDRESS["CMD"], bank | complete << 4 | cancel << 5 | clear << 8,
                         error=error)

    async def program(self, bank, head, zone):
        await self.write(bank_base(bank), head | zone << 4)

    async def bank_state(self):
        value = await self.read(ADDRESS["BANK_STATE"])
        return [value >> (2 * b) & 3 for b in range(3)], value >> 8 & 3

    def bank_view(self, bank):
        flat = int(self.dut.banks.value)
        return (flat >> (BANK_BITS * bank)) & ((1 << BANK_BITS) - 1)


async def setup(dut):
    env = Env(dut)
    await env.start()
    return env


# RESET VALUES AND ACCESS TYPES
@cocotb.test()
async def reset_values_and_access(dut):
    env = await setup(dut)
    for name, row in REGISTERS.items():
        value = await env.read(ADDRESS[name])
        assert value == int(row["reset"], 16), f"{name} reads {value:#x}"

    for name, row in REGISTERS.items():
        address = ADDRESS[name]
        reset = int(row["reset"], 16)
        if row["access"] == "RO":
            await env.write(address, 0xFFFFFFFF, error=True)
            assert await env.read(address) == reset, name
        elif row["access"] == "RW":
            await env.write(address, 0xFFFFFFFF)
            assert await env.read(address) == FIELD_MASKS[name], name
            await env.write(address, 0)
            assert await env.read(address) == 0, name
            await env.write(address, reset)
        elif row["access"] == "W1C":
            await env.write(address, 0xFFFFFFFF)
            assert await env.read(address) == 0, name
        else:
            await env.write(address, 0)
            assert await env.read(address) == 0, name

    for address in UNDEFINED:
        assert await env.read(address, error=True) == 0, f"{address:#x}"
        await env.write(address, 0xFFFFFFFF, error=True)

    for buffer in range(2):
        for word in range(SAVE_WORDS):
            assert await env.read(save_base(buffer) + 4 * word) == 0
        await env.write(save_base(buffer), 1, error=True)
        await env.write(save_base(buffer) + 4 * (SAVE_WORDS - 1), 1, error=True)

    for bank in range(3):
        for word in range(BANK_WORDS):
            assert await env.read(bank_base(bank) + 4 * word) == 0
    for word in range(BANK_WORDS):
        await env.write(bank_base(1) + 4 * word, 0xFFFFFFFF)
    for word in range(BANK_WORDS):
        value = await env.read(bank_base(1) + 4 * word)
        assert value == BANK_MASKS[word], f"bank word {word} reads {value:#x}"
    await env.edge()
    expected = sum(mask << (32 * word) for word, mask in enumerate(BANK_MASKS))
    assert env.bank_view(1) == expected
    assert env.bank_view(0) == 0 and env.bank_view(2) == 0
    env.finish()


@cocotb.test()
async def strobes(dut):
    env = await setup(dut)
    await env.write(bank_base(2) + 12, 0x11223344)
    await env.write(bank_base(2) + 12, 0xAABBCCDD, strb=0b0101)
    assert await env.read(bank_base(2) + 12) == 0x11BB33DD
    await env.write(ADDRESS["IRQ_ENABLE"], 0xFFFFFFFF, strb=0b0010)
    assert await env.read(ADDRESS["IRQ_ENABLE"]) == 0x300
    await env.write(ADDRESS["CTRL"], 0, strb=0b1110)
    assert await env.read(ADDRESS["CTRL"]) == 1
    await env.program(0, 1, 1)
    await env.write(ADDRESS["CMD"], 0x10, strb=0b1110)
    assert (await env.bank_state())[0][0] == IDLE
    await env.write(ADDRESS["CMD"], 0x10, strb=0b0001)
    assert (await env.bank_state())[0][0] == COMPLETE
    await env.write(bank_base(0), 0, strb=0, error=True)
    env.finish()


@cocotb.test()
async def lts_shift_clamp(dut):
    """SHIFT of every value through 15 and beyond the field, with and without byte 0 in the write."""
    env = await setup(dut)
    word = 80
    for bank in range(3):
        address = bank_base(bank) + 4 * word
        assert await env.read(address) == 0, "word 80 leaves reset nonzero"
        for shift in range(16):
            data = 0x0ABC_DEE0 | shift
            await env.write(address, data)
            want = (data & BANK_MASKS[word] & ~0xF) | max(shift, SHIFT_MIN)
            assert await env.read(address) == want, f"bank {bank} SHIFT {shift}: {await env.read(address):#x}"
            await env.edge()
            assert (env.bank_view(bank) >> (32 * word)) & 0xFFFF_FFFF == want

        # 16 and 31 do not fit the field, their low four bits and the EN bit arrive
        for data in (0x10, 0x1F, 0xFFFF_FFF0):
            await env.write(address, data)
            value = data & BANK_MASKS[word]
            want = (value & ~0xF) | max(value & 0xF, SHIFT_MIN)
            assert await env.read(address) == want, f"bank {bank} write {data:#x}"

        # a write without byte 0 keeps SHIFT and takes the upper bytes
        await env.write(address, 0x0000_000F)
        await env.write(address, 0x1234_5600, strb=0b1110)
        assert await env.read(address) == (0x1234_5600 & BANK_MASKS[word]) | 0x0F
        await env.write(address, 0x0000_0003, strb=0b0001)
        assert await env.read(address) == (0x1234_5600 & BANK_MASKS[word]) | SHIFT_MIN
    env.finish()


@cocotb.test()
async def lts_step_shift_clamp(dut):
    """A bank write of the LTS step shift below 11 stores 11, and the rest of the word as written."""
    env = await setup(dut)
    word = bank_base(1) + 4 * 80
    for shift, stored in ((0, 11), (1, 11), (8, 11), (10, 11), (11, 11), (12, 12), (15, 15)):
        await env.write(word, 0x0AAAAAA0 | shift)
        assert await env.read(word) == 0x0AAAAAA0 | stored, f"shift {shift}"
    # without byte 0 the field keeps its value
    await env.write(word, 0x15555553, strb=0b1110)
    assert await env.read(word) == 0x155555AF
    await env.write(word, 0x00000013, strb=0b0001)
    assert await env.read(word) == 0x1555551B
    env.finish()


# BANK COMMIT
@cocotb.test()
async def commit_sequence(dut):
    env = await setup(dut)

    # No bank active yet
    sector = await env.sector(head=1, zone=2)
    assert (sector["bank"], sector["bank_load"], sector["bank_miss"], sector["seq"]) == (0, 1, 1, 0)
    await env.close(0)

    # First switch
    await env.program(0, 1, 2)
    await env.cmd(0, complete=1)
    await env.cmd(0, complete=1, error=True)
    await env.write(bank_base(0) + 4, 5, error=True)
    states, active = await env.bank_state()
    assert states == [COMPLETE, IDLE, IDLE] and active == 3
    sector = await env.sector(head=1, zone=2)
    assert (sector["bank"], sector["bank_load"], sector["bank_miss"]) == (0, 1, 0)
    states, active = await env.bank_state()
    assert states == [ACTIVE, IDLE, IDLE] and active == 0
    assert await env.read(ADDRESS["BANK_OPEN"]) == 1
    assert await env.read(ADDRESS["IRQ_STATUS"]) & (1 << IRQ["BANK_SWITCH"])

    # Same bank again, then a miss
    sector = await env.sector(head=1, zone=2)
    assert (sector["bank"], sector["bank_load"], sector["bank_miss"]) == (0, 0, 0)
    sector = await env.sector(head=7, zone=2)
    assert (sector["bank"], sector["bank_load"], sector["bank_miss"]) == (0, 0, 1)
    assert await env.read(ADDRESS["BANK_OPEN"]) == 3

    # Commands refused
    await env.cmd(3, complete=1, error=True)
    await env.cmd(1, complete=1, cancel=1, error=True)
    await env.cmd(1, cancel=1, error=True)
    await env.cmd(0, cancel=1, error=True)
    await env.cmd(0, complete=1, clear=1, error=True)

    # Switch to bank 2, bank 0 drains
    await env.program(2, 7, 2)
    await env.cmd(2, complete=1)
    sector = await env.sector(head=7, zone=2)
    assert (sector["bank"], sector["bank_load"], sector["bank_miss"]) == (2, 1, 0)
    states, active = await env.bank_state()
    assert states == [DRAINING, IDLE, ACTIVE] and active == 2
    await env.write(bank_base(0), 0, error=True)
    await env.write(bank_base(2), 0, error=True)
    for _ in range(3):
        await env.close(0)
    await env.edge(2)
    states, _ = await env.bank_state()
    assert states == [IDLE, IDLE, ACTIVE]
    assert await env.read(ADDRESS["IRQ_STATUS"]) & (1 << IRQ["BANK_IDLE"])
    await env.write(bank_base(0), 0)

    # Cancel a complete bank
    await env.program(1, 3, 3)
    await env.cmd(1, complete=1)
    await env.cmd(1, cancel=1)
    sector = await env.sector(head=3, zone=3)
    assert (sector["bank"], sector["bank_miss"]) == (2, 1)

    # Two complete banks match: the lower one wins
    await env.program(0, 3, 3)
    await env.cmd(0, complete=1)
    await env.cmd(1, complete=1)
    sector = await env.sector(head=3, zone=3)
    assert (sector["bank"], sector["bank_load"]) == (0, 1)
    states, _ = await env.bank_state()
    assert states == [ACTIVE, COMPLETE, DRAINING]
    env.finish()


@cocotb.test()
async def close_reports_join(dut):
    """A draining bank waits for all three reports of its close, in any order, and accepts a
    reload from the second cycle after the last one and not a cycle earlier."""
    env = await setup(dut)
    await env.program(0, 1, 1)
    await env.cmd(0, complete=1)
    await env.sector(head=1, zone=1)
    await env.program(1, 2, 2)
    await env.cmd(1, complete=1)
    await env.sector(head=2, zone=2)

    # reports of bank 0's close, LTS first, then the detector, then the DDNP unit
    for name in ("lts_done", "close", "ddnp_done"):
        states, _ = await env.bank_state()
        assert states[0] == DRAINING, f"bank 0 left draining before the {name} report"
        await env.edge()
        getattr(dut, f"{name}_valid").value = 1
        getattr(dut, f"{name}_bank").value = 0
        await env.edge()
        getattr(dut, f"{name}_valid").value = 0
    await env.edge(2)
    assert (await env.bank_state())[0] == [IDLE, ACTIVE, IDLE]

    # bank 1 drains while firmware keeps writing its first word, at three phases
    heads = ((2, 2), (1, 1))
    for offset in range(3):
        active = 1 - offset % 2
        other = 1 - active
        await env.program(other, *heads[other])
        await env.cmd(other, complete=1)
        await env.sector(*heads[other])
        writes = len(env.writes)
        closing = cocotb.start_soon(env.close(active))
        await env.edge(LTS_DONE_DELAY - 3 + offset)
        while not closing.done():
            await env.raw(1, bank_base(active), heads[active][0] | heads[active][1] << 4, 0xF)
        for _ in range(2):
            await env.raw(1, bank_base(active), heads[active][0] | heads[active][1] << 4, 0xF)
        last_report = env.lts_done_cycles[-1]
        for cycle, _, error in env.writes[writes:]:
            assert error == int(cycle < last_report + 2), \
                f"write in cycle {cycle - last_report} after the last report: pslverr {error}"
        assert (await env.bank_state())[0][active] == IDLE
    env.finish()


@cocotb.test()
async def cancel_against_sector_start(dut):
    """A cancel in the sector start's cycle loses, one cycle earlier it wins."""
    env = await setup(dut)
    for offset, cancel_wins in ((0, False), (-1, True), (1, False)):
        for bank in range(3):
            states, _ = await env.bank_state()
            if states[bank] == COMPLETE:
                await env.cmd(bank, cancel=1)
        await env.edge(4)
        states, _ = await env.bank_state()
        bank = states.index(IDLE)
        await env.program(bank, 5, 9)
        await env.cmd(bank, complete=1)
        await env.edge(2)

        # The host drives the setup phase after the next edge and the access one
        # cycle later, and read gate set after an edge shows in the registered gate
        # one edge later, so both land in the same cycle for offset 0.
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        if offset == 1:
            dut.fmt_head.value = 5
            dut.fmt_zone.value = 9
            dut.fmt_read_gate.value = 1
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
        env.apb.write_nowait(ADDRESS["CMD"], bank | 1 << 5, strb=0xF, error_expected=not cancel_wins)
        if offset == -1:
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
        if offset != 1:
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
            dut.fmt_head.value = 5
            dut.fmt_zone.value = 9
            dut.fmt_read_gate.value = 1
        await env.apb.wait()
        await env.edge(3)
        dut.fmt_read_gate.value = 0
        await env.edge(2)
        states, active = await env.bank_state()
        if cancel_wins:
            assert states[bank] == IDLE, f"offset {offset}: cancel lost"
        else:
            assert states[bank] == ACTIVE and active == bank, f"offset {offset}: switch lost"
        for _ in range(await env.read(ADDRESS["BANK_OPEN"]) >> (8 * active) & 0xFF
                       if active != 3 else 0):
            await env.close(active)
    env.finish()


@cocotb.test()
async def commit_in_servo_gate_and_last_window(dut):
    env = await setup(dut)
    await env.program(0, 1, 1)
    await env.program(1, 2, 2)
    await env.cmd(0, complete=1)
    sector = await env.sector(head=1, zone=1)
    assert sector["bank"] == 0

    # Mark during a servo gate inside a sector: nothing changes until the next start
    await env.gates(1, 0, 2, 2)
    await env.edge(3)
    await env.gates(1, 1)
    await env.cmd(1, complete=1)
    await env.edge(3)
    await env.gates(1, 0)
    await env.edge(3)
    states, _ = await env.bank_state()
    assert states == [ACTIVE, COMPLETE, IDLE]
    assert env.sectors[-1]["bank"] == 0 and env.sectors[-1]["bank_miss"] == 1
    await env.gates(0)
    await env.edge(2)

    # Read gate rises in a servo gate: the start waits for the servo gate to fall
    count = len(env.sectors)
    await env.gates(1, 1, 2, 2)
    await env.edge(4)
    assert len(env.sectors) == count
    await env.gates(1, 0)
    await env.edge(2)
    assert len(env.sectors) == count + 1 and env.sectors[-1]["bank"] == 1
    await env.gates(0)
    await env.edge(2)

    # Bank 0 still has sectors in its last windows: it stays draining
    states, _ = await env.bank_state()
    assert states == [DRAINING, ACTIVE, IDLE]
    await env.write(bank_base(0), 0, error=True)
    await env.close(0)
    states, _ = await env.bank_state()
    assert states[0] == DRAINING
    await env.close(0)
    await env.edge(2)
    states, _ = await env.bank_state()
    assert states == [IDLE, ACTIVE, IDLE]

    # Mark after read gate fell, while the last sector is still closing
    await env.program(2, 1, 1)
    await env.cmd(2, complete=1)
    sector = await env.sector(head=1, zone=1)
    assert (sector["bank"], sector["bank_load"]) == (2, 1)
    states, _ = await env.bank_state()
    assert states == [IDLE, DRAINING, ACTIVE]
    env.finish()


# SAVE BUFFERS
def snapshot_data(rng):
    return {unit: rng.getrandbits(bits) for unit, bits in SNAP_BITS.items()}


@cocotb.test()
async def save_buffer_sequence(dut):
    env = await setup(dut)
    await env.program(0, 4, 4)
    await env.cmd(0, complete=1)
    first = await env.sector(head=4, zone=4)
    assert first["snap_en"] == 1 and first["seq"] == 0
    second = await env.sector(head=4, zone=4)
    assert second["snap_en"] == 1 and second["seq"] == 1
    third = await env.sector(head=4, zone=4)
    assert third["snap_en"] == 0 and third["seq"] == 2
    assert await env.read(ADDRESS["CNT_SNAP_SKIP"]) == 1

    data = snapshot_data(env.rng)
    base = save_base(0)
    await env.snap(["itr"], 0, 0, data)
    assert await env.read(base) == 1
    assert await env.read(base + 4) == 0
    await env.snap(["fe", "eq"], 0, 0, data)
    await env.snap(["lts"], 3, 0, data)
    assert await env.read(base) == 1
    await env.snap(["ddnp", "lts"], 0, 0, data)
    assert await env.read(base) == 2
    assert await env.read(ADDRESS["IRQ_STATUS"]) & (1 << IRQ["SNAP_DONE"])
    offset = 2
    for unit in UNITS:
        for word in range(snap_words(unit)):
            value = await env.read(base + 4 * (offset + word))
            assert value == (data[unit] >> (32 * word)) & 0xFFFFFFFF, f"{unit} word {word}"
        offset += snap_words(unit)

    # All five units in one cycle advance the count by two
    await env.snap(UNITS, 1, 0, snapshot_data(env.rng))
    assert await env.read(save_base(1)) == 2
    assert await env.read(save_base(1) + 4) == 1

    # Buffer 0 is free again
    fourth = await env.sector(head=4, zone=4)
    assert fourth["seq"] == 3 and fourth["snap_en"] == 1
    fifth = await env.sector(head=4, zone=4)
    assert fifth["seq"] == 4 and fifth["snap_en"] == 1

    # A read whose first access cycle meets a snapshot write sees the old count
    env.apb.read_nowait(save_base(0))
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.snap_valid.value = 1
    dut.snap_seq.value = 4
    await env.edge()
    dut.snap_valid.value = 0
    await env.apb.wait()
    assert await env.read(save_base(0)) == 3

    # Snapshots disabled
    await env.write(ADDRESS["CTRL"], 0)
    sixth = await env.sector(head=4, zone=4)
    assert sixth["snap_en"] == 0
    assert await env.read(ADDRESS["CNT_SNAP_SKIP"]) == 1
    env.finish()


# INTERRUPTS AND COUNTERS
@cocotb.test()
async def interrupts_and_counters(dut):
    env = await setup(dut)
    await env.write(ADDRESS["IRQ_ENABLE"], 1 << IRQ["OVERFLOW"])
    await env.done(0x00, seq=3)
    await env.edge(2)
    assert int(dut.irq.value) == 0
    assert await env.read(ADDRESS["SECTOR_LAST"]) == 0x10300
    await env.done(0x08, seq=4)
    await env.edge(2)
    assert int(dut.irq.value) == 1
    status = await env.read(ADDRESS["IRQ_STATUS"])
    assert status == (1 << IRQ["SECTOR_DONE"]) | (1 << IRQ["SECTOR_ERR"]) | (1 << IRQ["OVERFLOW"])
    await env.write(ADDRESS["IRQ_STATUS"], 1 << IRQ["OVERFLOW"])
    await env.edge(2)
    assert int(dut.irq.value) == 0

    await env.done(0xFF, seq=5)
    await env.done(0x40, seq=6)
    for name, count in (("CNT_OVERFLOW", 2), ("CNT_REC_LOST", 1), ("CNT_BANK_MISS", 1),
                        ("CNT_NO_SYNC", 1), ("CNT_ABORT_RG", 1), ("CNT_ABORT_SG", 1)):
        assert await env.read(ADDRESS[name]) == count, name

    for _ in range(5):
        await env.edge()
        dut.discard.value = 1
    await env.edge()
    dut.discard.value = 0
    assert await env.read(ADDRESS["CNT_DISCARD"]) == 5

    # Clear meets an event, and a W1C clear meets a new event of the same bit
    env.apb.write_nowait(ADDRESS["CMD"], 1 << 8, strb=0xF)
    env.apb.write_nowait(ADDRESS["IRQ_STATUS"], 0x1FF, strb=0xF)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    # The clear's access cycle follows two edges, the W1C access two edges later.
    for active in (1, 0, 1, 0):
        dut.done.value = active
        dut.done_status.value = 0x01
        dut.discard.value = active
        await env.edge()
    await env.apb.wait()
    assert await env.read(ADDRESS["CNT_NO_SYNC"]) == 2
    assert await env.read(ADDRESS["CNT_DISCARD"]) == 2
    assert await env.read(ADDRESS["CNT_OVERFLOW"]) == 0
    assert await env.read(ADDRESS["IRQ_STATUS"]) == 0x3

    # LTS estimates and monitor words
    await env.edge()
    dut.lts_est_valid.value = 1
    dut.lts_est_bank.value = 2
    dut.lts_est.value = 0x8877665544332211
    await env.edge()
    dut.lts_est_valid.value = 0
    dut.mon_live.value = env.rng.getrandbits(len(dut.mon_live))
    dut.mon_result.value = env.rng.getrandbits(len(dut.mon_result))
    assert await env.read(ADDRESS["LTS_EST_LO"]) == 0x44332211
    assert await env.read(ADDRESS["LTS_EST_HI"]) == 0x88776655
    assert await env.read(ADDRESS["LTS_BANK"]) == 0x102
    for name in ("MON_SEQ", "MON_SSE", "MON_COUNT", "MON_SNR", "MON_MARGIN", "MON_HIST0",
                 "MON_HIST1", "MON_HIST2", "MON_HIST3"):
        assert await env.read(ADDRESS[name]) == env.model.register(name), name
    env.finish()


# RESET
@cocotb.test()
async def reset_in_transfer(dut):
    env = await setup(dut)
    await env.program(1, 2, 3)
    await env.cmd(1, complete=1)
    await env.sector(head=2, zone=3)

    # A write held through a reset completes after it
    env.apb.write_nowait(ADDRESS["IRQ_ENABLE"], 0x1F, strb=0xF)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await env.edge(3)
    assert int(dut.pready.value) == 0
    dut.rst_n.value = 1
    await env.apb.wait()
    assert await env.read(ADDRESS["IRQ_ENABLE"]) == 0x1F
    states, active = await env.bank_state()
    assert states == [IDLE, IDLE, IDLE] and active == 3
    assert await env.read(ADDRESS["BANK_OPEN"]) == 0
    assert await env.read(bank_base(1)) == 0

    # A read held through a reset
    env.apb.read_nowait(ADDRESS["ID"])
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await env.edge(2)
    dut.rst_n.value = 1
    await env.apb.wait()

    # Setup phase in the first cycle after release
    await env.reset()
    await RisingEdge(dut.clk)
    env.apb.write_nowait(ADDRESS["IRQ_ENABLE"], 0x3, strb=0xF)
    await Timer(1, unit="ns")
    dut.rst_n.value = 1
    await env.apb.wait()
    assert await env.read(ADDRESS["IRQ_ENABLE"]) == 0x3

    # Access phase in the first cycle after release
    await env.reset()
    env.apb.read_nowait(ADDRESS["VERSION"])
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rst_n.value = 1
    await env.apb.wait()

    # A sector started by a read gate already high at release
    await env.reset()
    dut.fmt_read_gate.value = 1
    dut.fmt_head.value = 2
    dut.fmt_zone.value = 3
    await env.release()
    await env.edge(2)
    assert env.sectors[-1]["seq"] == 0 and env.sectors[-1]["bank_load"] == 1
    dut.fmt_read_gate.value = 0
    await env.edge(2)
    env.finish()


# RANDOM TRAFFIC
@cocotb.test()
async def random_traffic(dut):
    env = await setup(dut)
    rng = env.rng
    heads = [(1, 1), (2, 5), (3, 9), (4, 2)]
    open_sectors = []

    async def firmware():
        for _ in range(900):
            choice = rng.random()
            bank = rng.randrange(4)
            if choice < 0.3:
                head, zone = rng.choice(heads)
                word = 0 if rng.random() < 0.6 else rng.randrange(BANK_WORDS)
                data = (head | zone << 4) if word == 0 else rng.getrandbits(32)
                await env.raw(1, bank_base(bank % 3) + 4 * word, data, rng.randrange(16))
            elif choice < 0.55:
                data = bank | rng.choice([0x10, 0x20, 0x10, 0x30, 0x100])
                await env.raw(1, ADDRESS["CMD"], data, 0xF)
            elif choice < 0.9:
                address = rng.choice([ADDRESS[name] for name in REGISTERS]
                                     + [save_base(0), save_base(1) + 4, bank_base(0)])
                await env.raw(0, address)
            else:
                await env.raw(1, ADDRESS["IRQ_STATUS"], rng.getrandbits(9), 0xF)
            for _ in range(rng.randrange(3)):
                await RisingEdge(dut.clk)

    async def formatter():
        for _ in range(250):
            await env.edge(rng.randrange(1, 6))
            head, zone = rng.choice(heads)
            dut.fmt_head.value = head
            dut.fmt_zone.value = zone
            dut.fmt_read_gate.value = 1
            if rng.random() < 0.3:
                dut.fmt_servo_gate.value = 1
                await env.edge(rng.randrange(1, 4))
                dut.fmt_servo_gate.value = 0
            await env.edge(rng.randrange(1, 12))
            if rng.random() < 0.2:
                dut.fmt_servo_gate.value = 1
                await env.edge(rng.randrange(1, 4))
                dut.fmt_servo_gate.value = 0
            dut.fmt_read_gate.value = 0

    async def detector():
        seen = 0
        reports = {"ddnp_done": [], "lts_done": []}   # (cycle, bank) in close order
        last = {"ddnp_done": 0, "lts_done": 0}
        cycle = 0
        while cycle < 6000 or any(reports.values()):
            cycle += 1
            await env.edge()
            dut.close_valid.value = 0
            dut.snap_valid.value = 0
            dut.done.value = 0
            for name, queue in reports.items():
                due = bool(queue) and queue[0][0] <= cycle
                getattr(dut, f"{name}_valid").value = int(due)
                if due:
                    getattr(dut, f"{name}_bank").value = queue.pop(0)[1]
            while seen < len(env.sectors):
                open_sectors.append(env.sectors[seen])
                seen += 1
            if cycle < 6000 and open_sectors and rng.random() < 0.15:
                sector = open_sectors.pop(0)
                dut.close_valid.value = 1
                dut.close_bank.value = sector["bank"]
                dut.close_seq.value = sector["seq"]
                # each unit reports its closes in order, at most one a cycle, some cycles later
                for name, queue in reports.items():
                    last[name] = max(last[name] + 1, cycle + rng.randrange(11))
                    queue.append((last[name], sector["bank"]))
                if sector["snap_en"]:
                    dut.snap_seq.value = sector["seq"] * 0x0101010101
                    dut.snap_bank.value = sector["bank"] * 0x155
                    dut.snap_valid.value = 0x1F if rng.random() < 0.5 else rng.getrandbits(5)
                dut.done.value = 1
                dut.done_status.value = rng.getrandbits(8)
                dut.done_seq.value = sector["seq"]
            elif cycle < 6000 and rng.random() < 0.05:
                dut.snap_valid.value = rng.getrandbits(5)
                dut.snap_seq.value = rng.getrandbits(40)
            dut.discard.value = int(rng.random() < 0.1)

    firmware_task = cocotb.start_soon(firmware())
    formatter_task = cocotb.start_soon(formatter())
    await detector()
    await formatter_task
    await firmware_task
    while open_sectors:
        sector = open_sectors.pop(0)
        await env.close(sector["bank"])
    await env.edge(4)
    env.finish()


@cocotb.test()
async def counters_saturate(dut):
    env = await setup(dut)
    await env.edge()
    dut.done.value = 1
    dut.done_status.value = 0x01
    dut.discard.value = 1
    await env.edge(0x10004)
    dut.done.value = 0
    dut.discard.value = 0
    assert await env.read(ADDRESS["CNT_NO_SYNC"]) == 0xFFFF
    assert await env.read(ADDRESS["CNT_DISCARD"]) == 0x10004
    assert await env.read(ADDRESS["CNT_OVERFLOW"]) == 0
    await env.cmd(0, clear=1)
    assert await env.read(ADDRESS["CNT_NO_SYNC"]) == 0
    env.finish()
