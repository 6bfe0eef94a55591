import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from swr_model.fixed import BANKS, CLOSE, CTL, DEC_WORD, SYNC_POS, Y_WORD, wrap

TAP1, TAP2 = 8, 4               # target of the bring-up metric lanes, main tap 16
PREAMBLE_BITS = 192
SYNC_PATTERN = 0x35B1           # 16 bits, bit 15 sent first
SYNC_LEN = 16
TAIL_BITS = 32
POSTAMBLE_BITS = 64
SYNC_DELAY = 13                 # sync position trails the data-start word, as in timing recovery
LATENCY_BUDGET = 287            # framer 2, warm-up lead -4, metrics 8, forward 192, backward 85, merge 4


# STIMULUS


def make_banks(data_words, llr_shift=2):
    banks = BANKS.zero()
    for bank in banks:
        bank["det"]["data_words"] = data_words
        bank["det"]["llr_shift"] = llr_shift
        bank["itr"]["sync_pattern"] = SYNC_PATTERN
        bank["itr"]["sync_len"] = SYNC_LEN
    return banks


def samples_of(bits):
    """Noiseless equalized samples on the target (16, TAP1, TAP2)."""
    symbols = [2 * b - 1 for b in bits]
    out = []
    for k, a in enumerate(symbols):
        one = symbols[k - 1] if k >= 1 else -1
        two = symbols[k - 2] if k >= 2 else -1
        out.append(16 * a + TAP1 * one + TAP2 * two)
    return out


class Sector:
    """Bit-grid words of one sector and the outputs it must give."""

    def __init__(self, rng, data_bits, seq, lead=0, bank=0, bank_load=0, abort_at=None,
                 no_sync=False):
        self.seq = seq
        self.bank = bank
        self.data_bits = data_bits
        self.data = [rng.getrandbits(1) for _ in range(data_bits)]
        preamble = [(index // 2 + 1) % 2 for index in range(PREAMBLE_BITS + lead)]
        sync = [(SYNC_PATTERN >> (SYNC_LEN - 1 - index)) & 1 for index in range(SYNC_LEN)]
        post = [rng.getrandbits(1) for _ in range(POSTAMBLE_BITS)]
        bits = preamble + sync + self.data + post
        start = len(preamble) + len(sync)
        y = samples_of(bits)
        self.start_word, self.start_lane = divmod(start, 8)
        self.no_sync = no_sync
        ctl = dict(valid=1, bank=bank, seq=seq)

        # Control-only sos word, then sample words up to the close
        self.words = [dict(ctl=dict(ctl, sos=1, empty=1, bank_load=bank_load), smp=[0] * 8)]
        if no_sync:
            count = PREAMBLE_BITS // 8
            for index in range(count):
                self.words.append(dict(ctl=dict(ctl, preamble=1), smp=y[8 * index:8 * index + 8]))
            self.words.append(dict(ctl=dict(ctl, empty=1, close=1, status=1), smp=[0] * 8))
            self.arrived = 0
            return
        if abort_at is None:
            last_bit = start + data_bits + TAIL_BITS - 1
            last_word = last_bit // 8
        else:
            last_word = (start + abort_at) // 8
        for index in range(last_word + 1):
            word = dict(ctl=dict(ctl), smp=y[8 * index:8 * index + 8])
            if index == last_word and abort_at is None:
                word["ctl"]["close"] = 1
            self.words.append(word)
        if abort_at is not None:
            self.words.append(dict(ctl=dict(ctl, empty=1, close=1, status=2), smp=[0] * 8))
        self.arrived = min(data_bits, 8 * (last_word + 1) - start)

    def expected_words(self):
        return (self.arrived + 7) // 8


# BENCH


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.outputs = []
        self.closes = []
        self.input_cycle = {}

    async def start(self, banks):
        dut = self.dut
        # Reset falls before the first clock edge, so no flop starts from a
        # random state under the simulator's random initialization.
        dut.clk.value = 0
        dut.rst_n.value = 1
        dut.cfg_banks.value = BANKS.pack(banks)
        dut.eq_det_word.value = 0
        dut.itr_det_sync.value = 0
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.count())
        cocotb.start_soon(self.monitor())

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def monitor(self):
        # Outputs come from registers, so mid-cycle samples belong to the cycle
        # that the input drive at the same falling edge also names.
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            word = DEC_WORD.unpack(int(dut.det_dec_word.value))
            if word["ctl"]["valid"]:
                word["cycle"] = self.cycle
                self.outputs.append(word)
            close = CLOSE.unpack(int(dut.det_cfg_close.value))
            if close["valid"]:
                self.closes.append(dict(close, cycle=self.cycle))

    async def drive(self, sectors, rng=None, bubble=0.0, gap=8, sync_delay=SYNC_DELAY):
        """Present the sectors' words, one per cycle unless a bubble comes first."""
        dut = self.dut
        for number, sector in enumerate(sectors):
            sync_index = None
            if not sector.no_sync:
                sync_index = min(1 + sector.start_word + sync_delay, len(sector.words) - 1)
            for index, word in enumerate(sector.words):
                while rng is not None and rng.random() < bubble:
                    await FallingEdge(dut.clk)
                    dut.eq_det_word.value = 0
                    dut.itr_det_sync.value = 0
                await FallingEdge(dut.clk)
                dut.eq_det_word.value = Y_WORD.pack(dict(ctl=CTL.pack(word["ctl"]), smp=word["smp"]))
                self.input_cycle[(number, index)] = self.cycle
                if index == sync_index:
                    dut.itr_det_sync.value = SYNC_POS.pack(
                        dict(valid=1, seq=sector.seq, word=sector.start_word,
                             lane=sector.start_lane))
                else:
                    dut.itr_det_sync.value = 0
            for _ in range(gap):
                await FallingEdge(dut.clk)
                dut.eq_det_word.value = 0
                dut.itr_det_sync.value = 0
        await FallingEdge(dut.clk)
        dut.eq_det_word.value = 0
        dut.itr_det_sync.value = 0

    async def drain(self, sectors, limit=2000):
        expected = sum(s.expected_words() + 1 for s in sectors)
        for _ in range(limit):
            if len(self.outputs) >= expected:
                break
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 40)


def check_sectors(log, bench, sectors, settle_bits=0):
    """Compare the decision stream with the sectors' own data; returns the error count."""
    faults = 0
    stream = list(bench.outputs)
    for sector in sectors:
        words = sector.expected_words()
        got = stream[:words + 1]
        stream = stream[words + 1:]
        if len(got) < words + 1:
            log.error(f"sector {sector.seq}: {len(got)} words, expected {words} and a close")
            return faults + 1
        for index, word in enumerate(got[:words]):
            ctl = word["ctl"]
            if ctl["empty"] or ctl["close"] or ctl["seq"] != sector.seq:
                log.error(f"sector {sector.seq} word {index}: control {ctl}")
                faults += 1
            if ctl["sos"] != (index == 0):
                log.error(f"sector {sector.seq} word {index}: sos {ctl['sos']}")
                faults += 1
            for lane in range(8):
                bit = 8 * index + lane
                if bit >= sector.arrived:
                    if word["hard"] >> lane & 1 or word["llr"][lane]:
                        log.error(f"sector {sector.seq} bit {bit}: output past the last sample")
                        faults += 1
                    continue
                hard = word["hard"] >> lane & 1
                llr = wrap(word["llr"][lane], 6)
                if bit < sector.arrived - settle_bits and hard != sector.data[bit]:
                    faults += 1
                    if faults < 10:
                        log.error(f"sector {sector.seq} bit {bit}: decided {hard}, "
                                  f"sent {sector.data[bit]}")
                if llr != 0 and (llr > 0) != (hard == 1):
                    log.error(f"sector {sector.seq} bit {bit}: LLR {llr} against hard {hard}")
                    faults += 1
                if not -31 <= llr <= 31:
                    log.error(f"sector {sector.seq} bit {bit}: LLR {llr} out of range")
                    faults += 1
        close = got[words]["ctl"]
        if not (close["close"] and close["empty"] and close["seq"] == sector.seq):
            log.error(f"sector {sector.seq}: last word is not its close: {close}")
            faults += 1
        if close["sos"] != (words == 0):
            log.error(f"sector {sector.seq}: close word sos {close['sos']}")
            faults += 1
    if stream:
        log.error(f"{len(stream)} words after the last close")
        faults += 1
    closes = [c["seq"] for c in bench.closes]
    if closes != [s.seq for s in sectors]:
        log.error(f"close reports {closes}")
        faults += 1
    return faults


# TESTS


@cocotb.test()
async def noiseless_sector(dut):
    """A full noiseless sector decodes error-free, and bit 0 of each window meets its latency."""
    rng = random.Random(1)
    data_words = 512
    bench = Bench(dut)
    await bench.start(make_banks(data_words))
    sector = Sector(rng, 8 * data_words, seq=5, lead=3, bank_load=1)
    await bench.drive([sector])
    await bench.drain([sector])
    faults = check_sectors(dut._log, bench, [sector])
    latencies = []
    for window in range(1, data_words // 16):
        bit = 128 * window + sector.start_lane
        arrived = bench.input_cycle[(0, 1 + sector.start_word + bit // 8)]
        latencies.append(bench.outputs[16 * window]["cycle"] - arrived)
    dut._log.info(f"latency of bit 0 of windows 1 on: {min(latencies)} to {max(latencies)} cycles")
    if max(latencies) > LATENCY_BUDGET:
        dut._log.error(f"latency {max(latencies)} over the budget of {LATENCY_BUDGET}")
        faults += 1
    llrs = [abs(wrap(v, 6)) for word in bench.outputs[:-1] for v in word["llr"]]
    dut._log.info(f"LLR magnitude min {min(llrs)} max {max(llrs)}")
    assert faults == 0


@cocotb.test()
async def short_last_window(dut):
    """A sector whose last window holds 40 data bits."""
    rng = random.Random(2)
    data_words = 53
    bench = Bench(dut)
    await bench.start(make_banks(data_words))
    sector = Sector(rng, 8 * data_words, seq=9, lead=6, bank_load=1)
    await bench.drive([sector])
    await bench.drain([sector])
    assert check_sectors(dut._log, bench, [sector]) == 0


@cocotb.test()
async def aborted_sector(dut):
    """Read gate falls at data bit 1000: the arrived bits come out, then the close."""
    rng = random.Random(3)
    data_words = 256
    bench = Bench(dut)
    await bench.start(make_banks(data_words))
    aborted = Sector(rng, 8 * data_words, seq=1, lead=5, bank_load=1, abort_at=1000)
    after = Sector(rng, 8 * data_words, seq=2, lead=1)
    await bench.drive([aborted, after])
    await bench.drain([aborted, after])
    assert check_sectors(dut._log, bench, [aborted, after], settle_bits=40) == 0


@cocotb.test()
async def sector_without_data(dut):
    """A no-sync sector gives one control-only close word with sos."""
    rng = random.Random(4)
    bench = Bench(dut)
    await bench.start(make_banks(32))
    empty = Sector(rng, 256, seq=7, bank_load=1, no_sync=True)
    after = Sector(rng, 256, seq=8, lead=2)
    await bench.drive([empty, after])
    await bench.drain([empty, after])
    assert check_sectors(dut._log, bench, [empty, after]) == 0


@cocotb.test()
async def adc_bubbles(dut):
    """Random bubbles between words change no decision."""
    rng = random.Random(5)
    data_words = 160
    bench = Bench(dut)
    await bench.start(make_banks(data_words))
    sectors = [Sector(rng, 8 * data_words, seq=seq, lead=seq % 8, bank_load=int(seq == 0))
               for seq in range(2)]
    await bench.drive(sectors, rng=rng, bubble=0.3)
    await bench.drain(sectors, limit=6000)
    assert check_sectors(dut._log, bench, sectors) == 0


@cocotb.test()
async def back_to_back_sectors(dut):
    """Short sectors with short gaps, every lane offset, in order."""
    rng = random.Random(6)
    data_words = 40
    bench = Bench(dut)
    await bench.start(make_banks(data_words))
    sectors = [Sector(rng, 8 * data_words, seq=seq, lead=seq % 8, bank_load=int(seq == 0))
               for seq in range(8)]
    await bench.drive(sectors, gap=1)
    await bench.drain(sectors, limit=4000)
    assert check_sectors(dut._log, bench, sectors) == 0


@cocotb.test()
async def sync_early_and_late(dut):
    """Sync positions from one word before the data start to the latest allowed, 23 words after."""
    rng = random.Random(7)
    data_words = 48
    delays = (-1, 0, 11, 12, 20, 23)
    bench = Bench(dut)
    await bench.start(make_banks(data_words))
    sectors = [Sector(rng, 8 * data_words, seq=number, lead=(3 * number) % 8,
                      bank_load=int(number == 0))
               for number in range(len(delays))]
    for sector, delay in zip(sectors, delays):
        await bench.drive([sector], sync_delay=delay)
    await bench.drain(sectors)
    assert check_sectors(dut._log, bench, sectors) == 0
