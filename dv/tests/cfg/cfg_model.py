import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "regmap"))

from pkg_layout import Layout  # noqa: E402
from swr_model.lts import SHIFT_WORD, shift_word_write  # noqa: E402
from test_regmap import Doc  # noqa: E402

IDLE, COMPLETE, ACTIVE, DRAINING = range(4)
BANKS = 3
UNITS = ("fe", "itr", "eq", "ddnp", "lts")
SNAP_TYPES = {
    "fe": "swr_fe_snap_t",
    "itr": "swr_itr_snap_t",
    "eq": "swr_eq_snap_t",
    "ddnp": "swr_ddnp_snap_t",
    "lts": "swr_lts_snap_t",
}
COUNTER_NAMES = ("CNT_OVERFLOW", "CNT_REC_LOST", "CNT_SNAP_SKIP", "CNT_BANK_MISS",
                 "CNT_NO_SYNC", "CNT_ABORT_RG", "CNT_ABORT_SG")
STATUS_BITS = {"no_sync": 0, "abort_rg": 1, "abort_sg": 2, "overflow": 3, "itr_overrun": 4,
               "bank_miss": 5, "erasures": 6, "record_lost": 7}
IRQ = {"SECTOR_DONE": 0, "SECTOR_ERR": 1, "OVERFLOW": 2, "RECORD_LOST": 3, "BANK_SWITCH": 4,
       "BANK_IDLE": 5, "BANK_MISS": 6, "SNAP_DONE": 7, "SNAP_SKIP": 8, "TAD_EVENT": 9}
IRQ_MASK = (1 << len(IRQ)) - 1

DOC = Doc()
LAYOUT = Layout()
REGISTERS = {row["name"]: row for row in DOC.registers}
ADDRESS = {name: int(row["address"], 16) for name, row in REGISTERS.items()}
REGIONS = {row["name"]: (int(row["base"], 16), int(row["words"])) for row in DOC.regions}
BANK_WORDS = REGIONS["BANK0"][1]
SAVE_WORDS = REGIONS["SAVE0"][1]


def bank_write_masks():
    """Per-word mask of the non-reserved bits of swr_bank_t."""
    masks = [0] * BANK_WORDS
    for path, lsb, width in LAYOUT.flatten("swr_bank_t"):
        if path.split(".")[-1].startswith("rsvd"):
            continue
        for bit in range(lsb, lsb + width):
            masks[bit // 32] |= 1 << (bit % 32)
    entry = LAYOUT.fields["swr_ddnp_entry_t"]["rsvd"]
    table = LAYOUT.fields["swr_bank_t"]["ddnp"][0] + LAYOUT.fields["swr_ddnp_par_t"]["table_bits"][0]
    for pattern in range(32):
        for bit in range(entry[0], entry[0] + entry[1]):
            absolute = table + 64 * pattern + bit
            masks[absolute // 32] &= ~(1 << (absolute % 32))
    return masks


BANK_MASKS = bank_write_masks()


def field_masks():
    """Mask of the documented bits of each register."""
    masks = {}
    for register, _, high, low in DOC.field_list():
        masks[register] = masks.get(register, 0) | (((1 << (high - low + 1)) - 1) << low)
    return masks


FIELD_MASKS = field_masks()


def snap_words(unit):
    return math.ceil(LAYOUT.widths[SNAP_TYPES[unit]] / 32)


def save_offsets():
    offsets = {}
    for row in DOC.save:
        offsets[row["name"]] = int(row["offset"], 16) // 4
    return offsets


SAVE_OFFSETS = save_offsets()


class Inputs:
    """Values of the block's inputs during one cycle."""

    def __init__(self, **values):
        self.psel = 0
        self.penable = 0
        self.pwrite = 0
        self.paddr = 0
        self.pwdata = 0
        self.pstrb = 0
        self.read_gate = 0
        self.servo_gate = 0
        self.head = 0
        self.zone = 0
        self.close_valid = 0
        self.close_bank = 0
        self.ddnp_done = None     # bank of a DDNP done report
        self.lts_done = None      # bank of an LTS done report
        self.snap = {}
        self.lts_est = None
        self.done = None
        self.discard = 0
        self.mon_live = 0
        self.mon_result = 0
        for key, value in values.items():
            setattr(self, key, value)


class SaveBuffer:
    def __init__(self):
        self.busy = False
        self.grant_seq = 0
        self.grant_bank = 0
        self.written = set()
        self.count = 0
        self.sector_seq = 0
        self.sector_bank = 0
        self.data = {unit: 0 for unit in UNITS}

    def word(self, index):
        if index == 0:
            return self.count
        if index == 1:
            return self.sector_seq | (self.sector_bank << 8)
        for unit in UNITS:
            base = SAVE_OFFSETS[unit.upper()]
            if base <= index < base + snap_words(unit):
                return (self.data[unit] >> (32 * (index - base))) & 0xFFFFFFFF
        raise ValueError(index)


class CfgModel:
    def __init__(self, tad=True, mon=True):
        self.tad = tad
        self.mon = mon
        self.reset()

    def reset(self):
        self.alive = False
        self.read_gate_q = 0
        self.servo_gate_q = 0
        self.select_q = (0, 0)
        self.in_sector = False
        self.state = [IDLE] * BANKS
        self.open = [0] * BANKS
        self.pending = [[0, 0, 0] for _ in range(BANKS)]   # unmatched close, DDNP and LTS reports
        self.prev_valid = False
        self.prev_bank = 0
        self.seq = 0
        self.cur = dict(seq=0, bank=0, load=0, miss=0, snap=0, started=0)
        self.banks = [[0] * BANK_WORDS for _ in range(BANKS)]
        self.snap_enable = 1
        self.irq_enable = 0
        self.irq_status = 0
        self.irq = 0
        self.counters = [0] * len(COUNTER_NAMES)
        self.discard = 0
        self.last = dict(status=0, seq=0, valid=0)
        self.lts = dict(est=0, bank=0, valid=0)
        self.save = [SaveBuffer(), SaveBuffer()]
        self.addr_q = 0
        self.read_done = False
        self.read_error = False
        self.read_data = 0
        self.mon_values = (0, 0)

    def mon_field(self, name):
        lsb, width, _ = LAYOUT.fields["swr_mon_result_t"][name]
        return self.mon_values[1] >> lsb & ((1 << width) - 1)

    def mon_register(self, name):
        if name == "MON_SEQ":
            head = {field: self.mon_values[0] >> lsb & ((1 << width) - 1)
                    for field, (lsb, width, _) in LAYOUT.fields["swr_mon_head_t"].items()}
            return (head["seq"] | head["bank"] << 8 | head["valid"] << 16
                    | head["mse_lost"] << 17)
        if name == "MON_SSE":
            return self.mon_field("sse")
        if name == "MON_COUNT":
            return self.mon_field("errors") | self.mon_field("bits") << 16
        if name == "MON_SNR":
            return self.mon_field("snr")
        if name == "MON_MARGIN":
            return self.mon_field("low") | self.mon_field("thresh") << 16
        pair = int(name[len("MON_HIST"):])
        return self.mon_field("hist") >> (32 * pair) & 0xFFFFFFFF

    def mon_freeze(self, inputs):
        """The freeze strobe of this cycle: a MON_SEQ read in its first access cycle."""
        read_capture = (self.alive and inputs.psel and inputs.penable and not inputs.pwrite
                        and not self.read_done)
        return int(bool(self.mon and read_capture
                        and self.decode(self.addr_q) == ("reg", "MON_SEQ")))

    # DECISIONS OF ONE CYCLE
    def bank_id(self, bank):
        word = self.banks[bank][0]
        return word & 0xF, (word >> 4) & 0x3F

    def sector(self):
        """Sector-start fields of the current cycle, or None."""
        start = self.read_gate_q and not self.servo_gate_q and not self.in_sector
        if not start:
            return None
        hits = [b for b in range(BANKS)
                if self.state[b] == COMPLETE and self.bank_id(b) == self.select_q]
        actives = [b for b in range(BANKS) if self.state[b] == ACTIVE]
        if hits:
            tag, valid, miss = hits[0], True, False
        elif actives:
            tag, valid = actives[0], True
            miss = self.bank_id(tag) != self.select_q
        else:
            tag, valid, miss = 0, False, True
        load = (not self.prev_valid) or self.prev_bank != tag
        busy = self.save[self.seq & 1].busy
        return dict(start=1, bank=tag, bank_load=int(load), bank_miss=int(miss), seq=self.seq,
                    snap_en=int(self.snap_enable and not busy), hit=hits[0] if hits else None,
                    tag_valid=valid, skip=int(self.snap_enable and busy))

    def decode(self, addr):
        """(kind, index): kind is 'reg', 'save', 'bank' or None for undefined."""
        addr &= 0xFFFC
        for name, value in ADDRESS.items():
            if value == addr:
                return "reg", name
        for name, (base, words) in REGIONS.items():
            if base <= addr < base + 4 * words:
                index = (addr - base) // 4
                if name.startswith("SAVE"):
                    return "save", (int(name[-1]), index)
                return "bank", (int(name[-1]), index)
        return None, None

    def write_error(self, inputs, sector):
        kind, index = self.decode(inputs.paddr)
        if kind is None or kind == "save":
            return True
        if kind == "bank":
            return self.state[index[0]] != IDLE
        if REGISTERS[index]["access"] == "RO":
            return True
        if index == "CMD":
            return self.cmd_error(self.strobed(inputs), sector)
        return False

    @staticmethod
    def strobed(inputs):
        mask = 0
        for byte in range(4):
            if inputs.pstrb >> byte & 1:
                mask |= 0xFF << (8 * byte)
        return inputs.pwdata & mask

    def cmd_error(self, data, sector):
        complete = data >> 4 & 1
        cancel = data >> 5 & 1
        bank = data & 3
        if not (complete or cancel):
            return False
        if complete and cancel:
            return True
        if bank == 3:
            return True
        if complete:
            return self.state[bank] != IDLE
        activated = sector is not None and sector["hit"] == bank
        return self.state[bank] != COMPLETE or activated

    def read_value(self, addr):
        kind, index = self.decode(addr)
        if kind is None:
            return 0
        if kind == "bank":
            return self.banks[index[0]][index[1]]
        if kind == "save":
            return self.save[index[0]].word(index[1])
        return self.register(index)

    def register(self, name):
        if name == "ID":
            return int(REGISTERS["ID"]["reset"], 16)
        if name == "VERSION":
            return 0x100 | (int(self.tad) << 16) | (int(self.mon) << 17)
        if name == "CTRL":
            return self.snap_enable
        if name == "CMD":
            return 0
        if name == "BANK_STATE":
            actives = [b for b in range(BANKS) if self.state[b] == ACTIVE]
            value = sum(state << (2 * b) for b, state in enumerate(self.state))
            return value | ((actives[0] if actives else 3) << 8)
        if name == "BANK_OPEN":
            return sum(count << (8 * b) for b, count in enumerate(self.open))
        if name == "SECTOR_CUR":
            cur = self.cur
            return (cur["seq"] | cur["bank"] << 8 | cur["load"] << 12 | cur["miss"] << 13
                    | cur["snap"] << 14 | int(self.in_sector) << 16 | cur["started"] << 17)
        if name == "SECTOR_LAST":
            return self.last["status"] | self.last["seq"] << 8 | self.last["valid"] << 16
        if name == "IRQ_STATUS":
            return self.irq_status
        if name == "IRQ_ENABLE":
            return self.irq_enable
        if name == "CNT_DISCARD":
            return self.discard
        if name in COUNTER_NAMES:
            return self.counters[COUNTER_NAMES.index(name)]
        if name == "LTS_EST_LO":
            return self.lts["est"] & 0xFFFFFFFF
        if name == "LTS_EST_HI":
            return self.lts["est"] >> 32
        if name == "LTS_BANK":
            return self.lts["bank"] | self.lts["valid"] << 8
        if name.startswith("MON_"):
            return self.mon_register(name) if self.mon else 0
        if name in ("TAD_SECTOR", "TAD_WORDS"):
            return 0  # the testbench ties the defect detector's record to zero
        raise KeyError(name)

    def outputs(self, inputs):
        """Expected outputs during this cycle."""
        sector = self.sector()
        pready = int(self.alive and inputs.psel and inputs.penable
                     and (inputs.pwrite or self.read_done))
        if not pready:
            pslverr = 0
        elif inputs.pwrite:
            pslverr = int(self.write_error(inputs, sector))
        else:
            pslverr = int(self.read_error)
        return dict(sector=sector, pready=pready, pslverr=pslverr, prdata=self.read_data,
                    irq=self.irq, mon_freeze=self.mon_freeze(inputs))

    # CLOCK EDGE
    def clock(self, inputs):
        self.mon_values = (inputs.mon_live, inputs.mon_result)
        sector = self.sector()
        start = sector is not None
        read_capture = (self.alive and inputs.psel and inputs.penable and not inputs.pwrite
                        and not self.read_done)
        write_fire = self.alive and inputs.psel and inputs.penable and inputs.pwrite
        events = 0
        irq_next = int(bool(self.irq_status & self.irq_enable))
        if read_capture:
            read_error = self.decode(self.addr_q)[0] is None
            read_data = self.read_value(self.addr_q)

        # APB write
        cmd = None
        if write_fire and not self.write_error(inputs, sector):
            kind, index = self.decode(inputs.paddr)
            data = self.strobed(inputs)
            strobe = self.strobed(type("I", (), {"pwdata": 0xFFFFFFFF, "pstrb": inputs.pstrb})())
            if kind == "bank":
                bank, word = index
                mask = strobe & BANK_MASKS[word]
                if word == SHIFT_WORD:
                    self.banks[bank][word] = shift_word_write(self.banks[bank][word], inputs.pwdata, inputs.pstrb,
                                                              BANK_MASKS[word])
                else:
                    self.banks[bank][word] = (self.banks[bank][word] & ~mask) | (inputs.pwdata & mask)
            elif index == "CTRL" and inputs.pstrb & 1:
                self.snap_enable = inputs.pwdata & 1
            elif index == "IRQ_ENABLE":
                mask = strobe & IRQ_MASK
                self.irq_enable = (self.irq_enable & ~mask) | (inputs.pwdata & mask)
            elif index == "CMD":
                cmd = data
        irq_clear = 0
        if write_fire and self.decode(inputs.paddr) == ("reg", "IRQ_STATUS"):
            irq_clear = self.strobed(inputs) & IRQ_MASK

        # Commit
        next_state = list(self.state)
        drained = [self.state[b] == DRAINING and self.open[b] == 0 for b in range(BANKS)]
        for b in range(BANKS):
            if start and sector["hit"] == b:
                next_state[b] = ACTIVE
            elif start and sector["hit"] is not None and self.state[b] == ACTIVE:
                next_state[b] = DRAINING
            elif drained[b]:
                next_state[b] = IDLE
            elif cmd is not None and cmd & 3 == b and cmd >> 4 & 1:
                next_state[b] = COMPLETE
            elif cmd is not None and cmd & 3 == b and cmd >> 5 & 1:
                next_state[b] = IDLE
        # A close leaves the count once the detector, the DDNP unit and the LTS loop
        # have all reported it.
        reports = (inputs.close_bank if inputs.close_valid else None, inputs.ddnp_done, inputs.lts_done)
        for b in range(BANKS):
            now = [int(bank == b) for bank in reports]
            retire = all(n or p for n, p in zip(now, self.pending[b]))
            self.pending[b] = [p + n - int(retire) for p, n in zip(self.pending[b], now)]
            self.open[b] = (self.open[b] + int(start and sector["bank"] == b) - int(retire)) & 0xFF
        self.state = next_state
        if start:
            events |= int(sector["hit"] is not None) << IRQ["BANK_SWITCH"]
            events |= sector["bank_miss"] << IRQ["BANK_MISS"]
            events |= sector["skip"] << IRQ["SNAP_SKIP"]
            self.prev_valid = sector["tag_valid"]
            self.prev_bank = sector["bank"]
            self.cur = dict(seq=self.seq, bank=sector["bank"], load=sector["bank_load"],
                            miss=sector["bank_miss"], snap=sector["snap_en"], started=1)
            self.seq = (self.seq + 1) & 0xFF
        events |= int(any(drained)) << IRQ["BANK_IDLE"]

        # Save buffers
        for index, buffer in enumerate(self.save):
            accepted = {unit for unit, (seq, _bank, _data) in inputs.snap.items()
                        if seq & 1 == index and buffer.busy and seq == buffer.grant_seq}
            first = accepted and not buffer.written
            last = accepted and (buffer.written | accepted) == set(UNITS)
            for unit in accepted:
                buffer.data[unit] = inputs.snap[unit][2]
            if first:
                buffer.sector_seq = buffer.grant_seq
                buffer.sector_bank = buffer.grant_bank
            if accepted:
                buffer.count = (buffer.count + int(bool(first)) + int(bool(last))) & 0xFFFF
                buffer.written = set() if last else buffer.written | accepted
            if start and sector["snap_en"] and sector["seq"] & 1 == index:
                buffer.busy = True
                buffer.grant_seq = sector["seq"]
                buffer.grant_bank = sector["bank"]
            elif last:
                buffer.busy = False
            if last:
                events |= 1 << IRQ["SNAP_DONE"]

        # Sector done and counters
        counted = [0] * len(COUNTER_NAMES)
        if inputs.done is not None:
            status, seq = inputs.done
            events |= 1 << IRQ["SECTOR_DONE"]
            events |= int(bool(status & ~0x40)) << IRQ["SECTOR_ERR"]
            events |= (status >> STATUS_BITS["overflow"] & 1) << IRQ["OVERFLOW"]
            events |= (status >> STATUS_BITS["record_lost"] & 1) << IRQ["RECORD_LOST"]
            for name, bit in (("CNT_OVERFLOW", "overflow"), ("CNT_REC_LOST", "record_lost"),
                              ("CNT_BANK_MISS", "bank_miss"), ("CNT_NO_SYNC", "no_sync"),
                              ("CNT_ABORT_RG", "abort_rg"), ("CNT_ABORT_SG", "abort_sg")):
                counted[COUNTER_NAMES.index(name)] = status >> STATUS_BITS[bit] & 1
            self.last = dict(status=status, seq=seq, valid=1)
        if start:
            counted[COUNTER_NAMES.index("CNT_SNAP_SKIP")] = sector["skip"]
        clear = cmd is not None and cmd >> 8 & 1
        for index, event in enumerate(counted):
            if clear:
                self.counters[index] = event
            elif event:
                self.counters[index] = min(self.counters[index] + 1, 0xFFFF)
        if clear:
            self.discard = inputs.discard
        elif inputs.discard:
            self.discard = min(self.discard + 1, 0xFFFFFFFF)
        if inputs.lts_est is not None:
            bank, est = inputs.lts_est
            self.lts = dict(est=est, bank=bank, valid=1)

        # Interrupts and read pipeline, from the registers before this edge
        self.irq = irq_next
        self.irq_status = (self.irq_status & ~irq_clear) | events
        if read_capture:
            self.read_error = read_error
            self.read_data = read_data
        self.read_done = read_capture
        if inputs.psel:
            self.addr_q = inputs.paddr & 0xFFFC
        if start or not self.read_gate_q:
            self.in_sector = bool(self.read_gate_q)
        self.read_gate_q = inputs.read_gate
        self.servo_gate_q = inputs.servo_gate
        self.select_q = (inputs.head, inputs.zone)
        self.alive = True
