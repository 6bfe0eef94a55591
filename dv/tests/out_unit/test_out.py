import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

CAP_BEATS = 10240
RECORDS = 16
MAX_SECTOR = 5120
OVERFLOW = 1 << 3
RECORD_LOST = 1 << 7
PIPE_STATUS = 0b0111_0111   # bits the pipeline itself may set
LATENCY = 3


# PORT MODEL
class Record:
    def __init__(self, seq):
        self.seq = seq
        self.beats = []
        self.closed = False
        self.status = 0
        self.sent = 0


class OutModel:
    """Port behaviour of the output unit as the interface document states it."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.held = 0
        self.used = 0
        self.records = deque()
        self.current = None      # Record of the open sector
        self.open = False
        self.lost = False
        self.truncated = False
        self.done_next = None
        self.discard_next = 0
        self.sectors_out = []
        self.dones = []
        self.discards = 0

    def word(self, word, cycle):
        """Apply one input word; returns nothing, sets next-cycle outputs."""
        self.done_next = None
        self.discard_next = 0
        if word is None:
            return
        data = not word["empty"]
        close = word["close"]
        if not (data or close):
            return
        first = not self.open and not self.lost
        if first:
            self.truncated = False
            if self.used < RECORDS:
                self.current = Record(word["seq"])
                self.records.append(self.current)
                self.used += 1
                self.open = True
            else:
                self.current = None
                self.lost = True
        overflow = False
        if data:
            if self.open and not self.truncated and self.held < CAP_BEATS:
                self.current.beats.append((word["hard"], word["llr"], cycle))
                self.held += 1
            else:
                self.truncated = True
                self.discard_next = 1
                self.discards += 1
        overflow = self.truncated
        if close:
            status = word["status"]
            if overflow:
                status |= OVERFLOW
            if not self.open:
                status |= OVERFLOW | RECORD_LOST
            else:
                self.current.closed = True
                self.current.status = status
            self.done_next = (status, word["seq"])
            self.dones.append((status, word["seq"]))
            self.open = False
            self.lost = False
            self.current = None

    def transfer(self, tdata, tlast, tuser, cycle, errors):
        if not self.records:
            errors.append(f"cycle {cycle}: beat with no record")
            return None
        record = self.records[0]
        expect_status = 0
        if record.closed and not record.beats:
            expected = (0, 1, record.seq << 9 | record.status << 1 | 1)
            self.records.popleft()
            self.used -= 1
            latency = None
        else:
            index = record.sent
            if index >= len(record.beats):
                errors.append(f"cycle {cycle}: beat {index} of sector {record.seq} not stored")
                return None
            hard, llr, arrival = record.beats[index]
            last = tlast == 1
            if last and not (record.closed and index == len(record.beats) - 1):
                errors.append(f"cycle {cycle}: tlast on beat {index} of sector {record.seq}")
            if not last and index + 1 >= len(record.beats):
                errors.append(f"cycle {cycle}: beat {index} of sector {record.seq} sent "
                              "before a later beat or the close")
            if last:
                expect_status = record.status
            expected = (hard << 48 | llr, int(last),
                        record.seq << 9 | expect_status << 1 | int(index == 0))
            record.sent += 1
            self.held -= 1
            latency = cycle - arrival
            if last:
                self.records.popleft()
                self.used -= 1
        seen = (tdata, tlast, tuser)
        if seen != expected:
            errors.append(f"cycle {cycle}: beat {seen[0]:#x}/{seen[1]}/{seen[2]:#x} "
                          f"expected {expected[0]:#x}/{expected[1]}/{expected[2]:#x}")
        return latency


# ENVIRONMENT
class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = OutModel()
        self.errors = []
        self.cycle = 0
        self.words = deque()
        self.latencies = []
        self.ready_mode = "high"
        self.ready_chance = 1.0
        self.transfers = 0

    async def start(self):
        dut = self.dut
        for name in ("word_valid", "word_empty", "word_sos", "word_close", "word_seq",
                     "word_status", "word_hard", "word_llr", "m_axis_tready"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 4, unit="ns").start())
        await ClockCycles(dut.clk, 3)
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.rst_n.value = 1
        cocotb.start_soon(self.driver())
        cocotb.start_soon(self.monitor())

    async def driver(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
            word = self.words.popleft() if self.words else None
            if word is None:
                dut.word_valid.value = 0
                dut.word_close.value = 0
            else:
                dut.word_valid.value = 1
                dut.word_empty.value = word["empty"]
                dut.word_sos.value = word["sos"]
                dut.word_close.value = word["close"]
                dut.word_seq.value = word["seq"]
                dut.word_status.value = word["status"]
                dut.word_hard.value = word["hard"]
                dut.word_llr.value = word["llr"]
            if self.ready_mode == "high":
                dut.m_axis_tready.value = 1
            elif self.ready_mode == "low":
                dut.m_axis_tready.value = 0
            else:
                dut.m_axis_tready.value = int(self.rng.random() < self.ready_chance)

    def sample_word(self):
        dut = self.dut
        if not int(dut.word_valid.value):
            return None
        return dict(empty=int(dut.word_empty.value), sos=int(dut.word_sos.value),
                    close=int(dut.word_close.value), seq=int(dut.word_seq.value),
                    status=int(dut.word_status.value), hard=int(dut.word_hard.value),
                    llr=int(dut.word_llr.value))

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                self.model.reset()
                if int(dut.m_axis_tvalid.value):
                    self.errors.append(f"cycle {self.cycle}: tvalid in reset")
                continue
            model = self.model

            # outputs of the previous cycle's word
            done = int(dut.sector_done.value)
            if done != int(model.done_next is not None):
                self.errors.append(f"cycle {self.cycle}: sector done {done}")
            elif done:
                seen = (int(dut.sector_status.value), int(dut.sector_seq.value))
                if seen != model.done_next:
                    self.errors.append(f"cycle {self.cycle}: done {seen} expected {model.done_next}")
            if int(dut.discard.value) != model.discard_next:
                self.errors.append(f"cycle {self.cycle}: discard pulse")

            transfer = int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value)
            beat = None
            if transfer:
                beat = (int(dut.m_axis_tdata.value), int(dut.m_axis_tlast.value),
                        int(dut.m_axis_tuser.value))
                latency = model.transfer(*beat, self.cycle, self.errors)
                if latency is not None:
                    self.latencies.append(latency)
                self.transfers += 1
            model.word(self.sample_word(), self.cycle)

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:20])

    # STIMULUS
    def sector(self, seq, beats, close_apart=False, status=None, gaps=0.0, close_gap=None):
        if status is None:
            status = self.rng.getrandbits(8) & PIPE_STATUS
        words = []
        for index in range(beats):
            while self.rng.random() < gaps:
                words.append(None)
            words.append(dict(empty=0, sos=int(index == 0), close=0, seq=seq, status=0,
                              hard=self.rng.getrandbits(8), llr=self.rng.getrandbits(48)))
        if beats and not close_apart:
            words[-1]["close"] = 1
            words[-1]["status"] = status
        else:
            for _ in range(self.rng.randrange(3) if close_gap is None else close_gap):
                words.append(None)
            words.append(dict(empty=1, sos=0, close=1, seq=seq, status=status, hard=0, llr=0))
        self.words.extend(words)

    async def drain(self, limit=200000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if not self.words and not self.model.records and not self.model.open:
                break
        await ClockCycles(self.dut.clk, 8)
        assert not self.model.records, f"{len(self.model.records)} sectors never left"


# TESTS
@cocotb.test()
async def latency_with_empty_buffer(dut):
    env = Env(dut, 1)
    await env.start()
    for seq in range(3):
        env.sector(seq, 40, close_apart=bool(seq & 1), close_gap=0)
        for _ in range(10):
            env.words.append(None)
    await env.drain()
    env.finish()
    assert env.latencies and max(env.latencies) == LATENCY and min(env.latencies) == LATENCY, \
        f"latency {min(env.latencies)} to {max(env.latencies)}"


@cocotb.test()
async def random_backpressure(dut):
    env = Env(dut, 2)
    await env.start()
    env.ready_mode = "random"
    for seq in range(60):
        kind = env.rng.random()
        if kind < 0.15:
            env.sector(seq, 0)
        else:
            env.sector(seq, env.rng.randrange(16, 400), close_apart=env.rng.random() < 0.5,
                       gaps=0.2 * env.rng.random())
        env.ready_chance = env.rng.choice([0.2, 0.5, 0.9, 1.0])
    await env.drain()
    env.finish()
    assert env.model.discards == 0


@cocotb.test()
async def stall_longer_than_buffer(dut):
    env = Env(dut, 3)
    await env.start()
    env.ready_mode = "low"
    env.sector(0, MAX_SECTOR)
    env.sector(1, MAX_SECTOR, close_apart=True)
    env.sector(2, MAX_SECTOR)
    env.sector(3, 100)
    await ClockCycles(dut.clk, 4 * MAX_SECTOR + 400)
    assert env.model.held == CAP_BEATS
    env.ready_mode = "random"
    env.ready_chance = 0.7
    await env.drain()
    env.sector(4, 4000)
    env.sector(5, 4000)
    env.sector(6, 4000)
    env.ready_mode = "low"
    await ClockCycles(dut.clk, 12500)
    env.ready_mode = "high"
    await env.drain()
    env.finish()
    statuses = {seq: status for status, seq in env.model.dones}
    assert statuses[2] & OVERFLOW and not statuses[2] & RECORD_LOST
    assert statuses[3] & OVERFLOW
    assert statuses[6] & OVERFLOW and not statuses[4] & OVERFLOW
    assert env.model.discards == MAX_SECTOR + 100 + (12000 - CAP_BEATS)


@cocotb.test()
async def no_data_sectors(dut):
    env = Env(dut, 4)
    await env.start()
    env.ready_mode = "random"
    env.ready_chance = 0.6
    for seq in range(12):
        env.sector(seq, 0 if seq % 3 == 0 else 20, close_apart=seq % 2 == 1)
    env.sector(12, 0)
    env.sector(13, 0)
    await env.drain()
    env.finish()
    assert env.model.discards == 0


@cocotb.test()
async def record_reservation(dut):
    """No-data sectors fill the record FIFO while the data buffer has room."""
    env = Env(dut, 5)
    await env.start()
    env.ready_mode = "low"
    for seq in range(RECORDS + 3):
        env.sector(seq, 0)
    env.sector(RECORDS + 3, 200)
    await ClockCycles(dut.clk, 400)
    env.ready_mode = "high"
    await ClockCycles(dut.clk, 50)
    env.sector(RECORDS + 4, 50)
    env.sector(RECORDS + 5, 0)
    await env.drain()
    env.finish()
    statuses = {seq: status for status, seq in env.model.dones}
    for seq in range(RECORDS):
        assert not statuses[seq] & RECORD_LOST
    for seq in range(RECORDS, RECORDS + 4):
        assert statuses[seq] & (OVERFLOW | RECORD_LOST) == OVERFLOW | RECORD_LOST
    assert not statuses[RECORDS + 4] & OVERFLOW
    assert env.model.discards == 200
    assert env.transfers == RECORDS + 50 + 1


@cocotb.test()
async def reset_in_traffic(dut):
    env = Env(dut, 6)
    await env.start()
    env.ready_mode = "random"
    env.ready_chance = 0.5
    for seq in range(4):
        env.sector(seq, 300)
    await ClockCycles(dut.clk, 500)
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    env.words.clear()

    # Words offered in reset are ignored
    env.sector(7, 20)
    await ClockCycles(dut.clk, 30)

    # The first word after the release arrives in the first cycle out of reset
    await RisingEdge(dut.clk)
    env.words.clear()
    for seq in range(10, 14):
        env.sector(seq, 100, close_apart=seq % 2 == 0)
    await Timer(1, unit="ns")
    dut.rst_n.value = 1
    await env.drain()
    env.finish()
    assert [seq for _, seq in env.model.dones] == [10, 11, 12, 13]
