from collections import deque
from dataclasses import dataclass, field

from .fixed import STATUS, wrap

CAP_BEATS = 10240
RECORDS = 16
OVERFLOW = 1 << STATUS.offsets["overflow"]
RECORD_LOST = 1 << STATUS.offsets["record_lost"]
PORT_LATENCY = 3
STATUS_ONLY_LATENCY = 2   # a status-only beat skips the bypass FIFO


def status_bits(status):
    return STATUS.pack(status) if isinstance(status, dict) else int(status)


def beat_data(hard, llr):
    """tdata of a beat: LLR i in bits 6i+5:6i, hard bit i in bit 48+i."""
    data = 0
    for lane in range(8):
        data |= (int(llr[lane]) & 0x3F) << (6 * lane)
        data |= (int(hard[lane]) & 1) << (48 + lane)
    return data


def beat_user(first, status, seq):
    return (int(first) & 1) | ((status_bits(status) & 0xFF) << 1) | ((int(seq) & 0xFF) << 9)


@dataclass
class Beat:
    data: int
    first: bool
    last: bool
    status: int
    seq: int
    arrival: int            # cycle of its word, or of the close for a status-only beat
    release: int = None     # cycle in which the next beat of its sector or the close arrived
    stored: bool = True     # held in the buffer, false for a status-only beat

    @property
    def user(self):
        return beat_user(self.first, self.status if self.last else 0, self.seq)


@dataclass
class Record:
    seq: int = 0
    beats: list = field(default_factory=list)
    closed: bool = False
    status: int = 0
    discarding: bool = False


class OutModel:
    """Transaction-level model of swr_out on the decision stream.

    Call arrive() for every det_dec_word word and transfer() for every completed
    AXI4-Stream transfer, in cycle order; in one cycle, arrivals go first, because
    a beat whose transfer completes in the arrival cycle still counts as held.
    transfer() returns the beat the port must carry.
    """

    def __init__(self, cap_beats=CAP_BEATS, records=RECORDS):
        self.cap_beats = cap_beats
        self.records = records
        self.held = 0
        self.in_use = deque()         # records reserved whose tlast beat has not been transferred
        self.port = deque()           # beats in port order, from closed or open records
        self.open = None              # the sector being received, a Record or "lost"
        self.open_status = 0
        self.open_discarded = False
        self.done = []                # (cycle, status, seq) of every sector done
        self.discards = []            # cycle of every discard pulse
        self.lost_records = 0

    # INPUT

    def arrive(self, cycle, word):
        ctl = word["ctl"]
        if not ctl.get("valid"):
            return
        data = not ctl.get("empty")
        if self.open is None and (data or ctl.get("close")):
            self._start(cycle)
        if data:
            self._data(cycle, word)
        if ctl.get("close"):
            self._close(cycle, ctl)

    def _start(self, cycle):
        self.open_discarded = False
        if len(self.in_use) >= self.records:
            self.open = "lost"
            self.lost_records += 1
            return
        self.open = Record()
        self.in_use.append(self.open)

    def _data(self, cycle, word):
        record = self.open
        hard = word["hard"]
        hard = [(hard >> lane) & 1 for lane in range(8)] if isinstance(hard, int) else list(hard)
        llr = [wrap(int(v), 6) for v in word["llr"]]
        stored = record != "lost" and not self.open_discarded and self.held < self.cap_beats
        if not stored:
            self.open_discarded = True
            self.discards.append(cycle + 1)
            return
        if record.beats:
            previous = record.beats[-1]
            previous.release = cycle
        beat = Beat(beat_data(hard, llr), not record.beats, False, 0, int(word["ctl"].get("seq", 0)), cycle)
        record.beats.append(beat)
        self.port.append(beat)
        self.held += 1

    def _close(self, cycle, ctl):
        status = status_bits(ctl.get("status", 0))
        seq = int(ctl.get("seq", 0))
        record = self.open
        if record == "lost":
            status |= OVERFLOW | RECORD_LOST
        elif self.open_discarded:
            status |= OVERFLOW
        self.done.append((cycle + 1, status, seq))
        if record != "lost":
            record.closed = True
            record.status = status
            record.seq = seq
            if record.beats:
                last = record.beats[-1]
                last.last = True
                last.status = status
                last.release = cycle
            else:
                beat = Beat(0, True, True, status, seq, cycle, cycle, stored=False)
                record.beats.append(beat)
                self.port.append(beat)
        self.open = None

    # PORT

    def transfer(self, cycle):
        """Take the next beat for a transfer completing in cycle.

        Returns (beat, early): beat is None when the model has no beat to send, and
        early is set when the transfer comes before the beat's word has passed the
        port stages (two for a status-only beat) or before the sector's next beat or close has arrived.
        """
        if not self.port:
            return None, False
        beat = self.port.popleft()
        latency = PORT_LATENCY if beat.stored else STATUS_ONLY_LATENCY
        early = beat.release is None or cycle <= beat.release or cycle < beat.arrival + latency
        if beat.stored:
            self.held -= 1
        if beat.last:
            self.in_use.popleft()
        return beat, early

    def pending(self):
        return len(self.port)


def compare_beat(beat, data, user, last, cycle):
    """Faults of one transferred beat against the model's beat."""
    if beat is None:
        return [f"cycle {cycle}: a beat was transferred where the model has none"]
    faults = []
    if int(data) != beat.data:
        faults.append(f"cycle {cycle}: tdata {int(data):#018x}, expected {beat.data:#018x} (seq {beat.seq})")
    if int(user) != beat.user:
        faults.append(f"cycle {cycle}: tuser {int(user):#07x}, expected {beat.user:#07x} (seq {beat.seq})")
    if bool(last) != beat.last:
        faults.append(f"cycle {cycle}: tlast {int(last)}, expected {int(beat.last)} (seq {beat.seq})")
    return faults
