import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamSink

from swr_model.fixed import CTL, DEC_WORD
from swr_model.out import CAP_BEATS, OVERFLOW, RECORD_LOST, RECORDS, OutModel, compare_beat

NO_SYNC, ABORT_RG, ABORT_SG = 0x01, 0x02, 0x04


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = OutModel()
        self.cycle = 0
        self.ready_rate = 1.0
        self.stalled = False
        self.dones = []
        self.discards = []
        self.faults = []
        self.transfers = 0
        self.port_sectors = []     # (seq, beats, status) of every tlast beat seen
        self.beats_in_sector = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.det_dec_word.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.sink.log.setLevel("WARNING")
        self.sink.set_pause_generator(self._pauses())
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def _pauses(self):
        while True:
            yield self.stalled or self.rng.random() >= self.ready_rate

    # ONE CYCLE
    # A word driven at the falling edge is taken at the next rising edge, which
    # also completes any transfer seen with tvalid and tready high here.

    async def tick(self, word=None):
        dut, cycle = self.dut, self.cycle
        dut.det_dec_word.value = DEC_WORD.pack(dict(word, ctl=CTL.pack(word["ctl"]))) if word else 0
        if word:
            self.model.arrive(cycle, word)
        self.sample(cycle)
        await FallingEdge(dut.clk)
        self.cycle += 1

    def sample(self, cycle):
        dut = self.dut
        if int(dut.sector_done.value):
            self.dones.append((cycle, int(dut.sector_status.value), int(dut.sector_seq.value)))
        if int(dut.discard.value):
            self.discards.append(cycle)
        if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
            self.transfers += 1
            beat, early = self.model.transfer(cycle)
            data, user, last = int(dut.m_axis_tdata.value), int(dut.m_axis_tuser.value), int(dut.m_axis_tlast.value)
            faults = compare_beat(beat, data, user, last, cycle)
            if early:
                faults.append(f"cycle {cycle}: beat of seq {beat.seq} sent before its word or the next one arrived")
            if faults and len(self.faults) < 8:
                self.faults += faults
            self.beats_in_sector += 1
            if last:
                self.port_sectors.append(((user >> 9) & 0xFF, self.beats_in_sector, (user >> 1) & 0xFF))
                self.beats_in_sector = 0

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def reset(self, cycles=2):
        """Reset for a few cycles; the model and the records of the port start over."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.det_dec_word.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            if int(dut.m_axis_tvalid.value) or int(dut.sector_done.value):
                self.faults.append(f"cycle {self.cycle}: tvalid or sector done high in reset")
        dut.rst_n.value = 1
        self.model = OutModel()
        self.dones, self.discards, self.port_sectors, self.beats_in_sector = [], [], [], 0

    # STREAM

    async def sector(self, seq, beats, status=0, close_on_data=True, bubble=0.0, close=True):
        """One sector of decision words: beats data words, then the close unless close is false."""
        rng = self.rng
        for index in range(beats):
            while rng.random() < bubble:
                await self.tick()
            ctl = {"valid": 1, "seq": seq, "sos": int(index == 0)}
            if close and close_on_data and index == beats - 1:
                ctl.update(close=1, status=status)
            llr = [rng.randint(0, 63) for _ in range(8)]
            await self.tick({"ctl": ctl, "hard": rng.randint(0, 255), "llr": llr, "y": [0] * 8})
        if close and (beats == 0 or not close_on_data):
            while rng.random() < bubble:
                await self.tick()
            await self.tick({"ctl": {"valid": 1, "empty": 1, "close": 1, "status": status, "seq": seq,
                                     "sos": int(beats == 0)}, "hard": 0, "llr": [0] * 8, "y": [0] * 8})

    async def drain(self, limit):
        for _ in range(limit):
            if not self.model.pending() and not int(self.dut.m_axis_tvalid.value):
                break
            await self.tick()
        await self.idle(4)
        assert not self.model.pending(), f"watchdog: {self.model.pending()} beats still expected after {limit} cycles"

    # CHECK

    def compare(self, sectors):
        assert not self.faults, "\n".join(self.faults)
        assert self.dones == self.model.done, \
            f"sector dones differ: {len(self.dones)} seen, {len(self.model.done)} expected, " \
            f"first seen {first_difference(self.dones, self.model.done)}"
        assert self.discards == self.model.discards, \
            f"{len(self.discards)} discard pulses, {len(self.model.discards)} expected, " \
            f"first {first_difference(self.discards, self.model.discards)}"
        assert [seq for _, _, seq in self.dones] == [s & 0xFF for s in sectors], "sector dones out of order"


def first_difference(seen, want):
    for index, (a, b) in enumerate(zip(seen, want)):
        if a != b:
            return f"#{index}: seen {a}, expected {b}"
    return f"lengths {len(seen)} and {len(want)}"


async def started(dut, seed, ready_rate=1.0):
    bench = Bench(dut, seed)
    bench.ready_rate = ready_rate
    await bench.start()
    return bench


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_backpressure(dut):
    """Sixty sectors of random length and status under random tready: each once, in order, bit-exact."""
    bench = await started(dut, 41, ready_rate=0.6)
    rng = random.Random(41)
    sent = []
    for seq in range(60):
        beats = rng.choice((0, 1, 2, 3, rng.randint(4, 40), rng.randint(40, 300)))
        status = NO_SYNC if beats == 0 and rng.random() < 0.7 else rng.choice((0, 0, 0, ABORT_RG, ABORT_SG, 0x20))
        await bench.sector(seq, beats, status, close_on_data=rng.random() < 0.5, bubble=0.1)
        sent.append(seq)
        if rng.random() < 0.2:
            bench.ready_rate = rng.choice((0.1, 0.5, 0.9, 1.0))
    await bench.drain(20000)
    bench.compare(sent)
    assert len(bench.port_sectors) == len(sent)
    assert [s for s, _, _ in bench.port_sectors] == sent


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_status_only_beats(dut):
    """No-sync and aborted sectors without data between data sectors give one status-only beat each."""
    bench = await started(dut, 42, ready_rate=0.7)
    plan = [(8, 0), (0, NO_SYNC), (0, ABORT_RG), (5, ABORT_SG), (0, ABORT_SG), (1, 0), (0, NO_SYNC), (0, NO_SYNC),
            (12, ABORT_RG), (0, 0)]
    for seq, (beats, status) in enumerate(plan):
        await bench.sector(seq + 200, beats, status, close_on_data=bool(seq % 2), bubble=0.2)
    await bench.drain(2000)
    bench.compare([seq + 200 for seq in range(len(plan))])
    want = [(seq + 200 & 0xFF, max(1, beats), status) for seq, (beats, status) in enumerate(plan)]
    assert bench.port_sectors == want, f"port sectors {bench.port_sectors}, expected {want}"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_stall_longer_than_buffer(dut):
    """The sink stalls through 11,264 beats: the third sector is cut at the capacity with overflow and discards counted."""
    bench = await started(dut, 43)
    bench.stalled = True
    lengths = (5120, 4096, 2048, 300)
    for seq, beats in enumerate(lengths):
        await bench.sector(seq, beats)
    await bench.idle(4)
    assert bench.transfers == 0, "beats passed a stalled sink"
    statuses = [status for _, status, _ in bench.dones]
    assert statuses == [0, 0, OVERFLOW, OVERFLOW], f"sector done statuses {statuses}"
    assert len(bench.discards) == (5120 + 4096 + 2048 + 300) - CAP_BEATS

    bench.stalled = False
    bench.ready_rate = 0.8
    await bench.idle(200)
    await bench.sector(len(lengths), 64)
    await bench.drain(20000)
    bench.compare(range(len(lengths) + 1))
    assert bench.port_sectors == [(0, 5120, 0), (1, 4096, 0), (2, 1024, OVERFLOW), (3, 1, OVERFLOW), (4, 64, 0)], \
        f"port sectors {bench.port_sectors}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_record_reservation(dut):
    """Data-less sectors fill the record FIFO while the buffer has room; the next data sector is lost whole."""
    bench = await started(dut, 44)
    bench.stalled = True
    await bench.sector(0, 20)
    for seq in range(1, RECORDS):
        await bench.sector(seq, 0, NO_SYNC, bubble=0.3)
    await bench.sector(RECORDS, 50)
    await bench.sector(RECORDS + 1, 0, NO_SYNC)
    await bench.idle(4)
    lost = OVERFLOW | RECORD_LOST
    assert [s for _, s, _ in bench.dones[-2:]] == [lost, NO_SYNC | lost], \
        f"statuses of the sectors without a record {[hex(s) for _, s, _ in bench.dones[-2:]]}"
    assert len(bench.discards) == 50

    # records free again once the sink runs, later sectors keep their place
    bench.stalled = False
    bench.ready_rate = 0.5
    await bench.idle(200)
    await bench.sector(RECORDS + 2, 30)
    await bench.sector(RECORDS + 3, 0, NO_SYNC)
    await bench.drain(5000)
    bench.compare(range(RECORDS + 4))
    want = [(0, 20, 0)] + [(seq, 1, NO_SYNC) for seq in range(1, RECORDS)] + [(RECORDS + 2, 30, 0),
                                                                             (RECORDS + 3, 1, NO_SYNC)]
    assert bench.port_sectors == want, f"port sectors {bench.port_sectors}"
    assert bench.model.lost_records == 2


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_full_buffer_and_free_record(dut):
    """A sector whose first beat finds the buffer full but a record free appears as one status-only beat with overflow."""
    bench = await started(dut, 45)
    bench.stalled = True
    await bench.sector(0, 5120)
    await bench.sector(1, 5120)
    await bench.sector(2, 7, ABORT_RG)
    await bench.idle(4)
    bench.stalled = False
    bench.ready_rate = 0.9
    await bench.drain(30000)
    bench.compare(range(3))
    assert bench.port_sectors == [(0, 5120, 0), (1, 5120, 0), (2, 1, ABORT_RG | OVERFLOW)], \
        f"port sectors {bench.port_sectors}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reset_in_traffic(dut):
    """Reset while beats are held and a sector is open, then a sector whose first word comes in the first cycle after it."""
    bench = await started(dut, 46, ready_rate=0.3)
    await bench.sector(0, 200)
    await bench.sector(1, 0, NO_SYNC)
    await bench.sector(2, 90, close=False)
    await bench.reset()
    bench.ready_rate = 0.7
    await bench.sector(3, 40, bubble=0.1)
    await bench.sector(4, 0, ABORT_RG)
    await bench.sector(5, 17, ABORT_SG)
    await bench.drain(3000)
    bench.compare(range(3, 6))
    assert bench.port_sectors == [(3, 40, 0), (4, 1, ABORT_RG), (5, 17, ABORT_SG)], \
        f"port sectors after the reset {bench.port_sectors}"
