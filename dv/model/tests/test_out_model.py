import numpy as np

from swr_model import out

CLOSE_STATUS = 0x20  # bank_miss, passed through


def sector_words(seq, beats, rng, close_alone=True, status=0):
    words = []
    for number in range(beats):
        words.append({"ctl": {"valid": 1, "empty": 0, "sos": int(number == 0), "seq": seq, "close": 0},
                      "hard": int(rng.integers(0, 256)), "llr": [int(v) for v in rng.integers(-31, 32, 8)]})
    if close_alone or not words:
        words.append({"ctl": {"valid": 1, "empty": 1, "close": 1, "sos": int(not words), "seq": seq,
                              "status": status}, "hard": 0, "llr": [0] * 8})
    else:
        words[-1]["ctl"].update(close=1, status=status)
    return words


def simulate(model, stream, ready):
    """Ideal port: the oldest beat leaves as soon as the model allows it and tready is high."""
    sent = []
    for cycle in range(len(ready)):
        if cycle < len(stream) and stream[cycle] is not None:
            model.arrive(cycle, stream[cycle])
        if ready[cycle] and model.port:
            head = model.port[0]
            if head.release is not None and cycle > head.release and cycle >= head.arrival + out.PORT_LATENCY:
                beat, early = model.transfer(cycle)
                assert not early
                sent.append((cycle, beat))
    return sent


def test_beat_fields():
    assert out.beat_data([1, 0, 0, 0, 0, 0, 0, 1], [-1, 2, 0, 0, 0, 0, 0, 31]) == \
        (0x3F | (2 << 6) | (31 << 42) | (1 << 48) | (1 << 55))
    assert out.beat_user(1, 0x81, 0x5A) == 1 | (0x81 << 1) | (0x5A << 9)


def test_flowing_sectors_keep_order_and_status():
    rng = np.random.default_rng(1)
    stream = []
    for seq, (beats, alone) in enumerate(((40, True), (17, False), (0, True), (5, True))):
        stream += sector_words(seq, beats, rng, alone, CLOSE_STATUS)
    model = out.OutModel()
    sent = simulate(model, stream, [1] * (len(stream) + 10))
    assert [b.seq for _, b in sent] == [0] * 40 + [1] * 17 + [2] + [3] * 5
    assert not model.discards and not model.port
    for _, beat in sent:
        if beat.last:
            assert beat.status == CLOSE_STATUS and beat.user >> 1 & 0xFF == CLOSE_STATUS
        else:
            assert beat.user >> 1 & 0xFF == 0
    status_only = [b for _, b in sent if b.seq == 2]
    assert status_only[0].data == 0 and status_only[0].first and status_only[0].last
    assert [d[1] for d in model.done] == [CLOSE_STATUS] * 4


def test_stall_longer_than_the_buffer():
    rng = np.random.default_rng(2)
    stream = []
    for seq in range(4):
        stream += sector_words(seq, 30, rng)
    model = out.OutModel(cap_beats=60, records=16)
    ready = [0] * (len(stream) + 5) + [1] * 200
    sent = simulate(model, stream, ready)
    assert [d[1] for d in model.done] == [0, 0, out.OVERFLOW, out.OVERFLOW]
    assert len(model.discards) == 60
    by_seq = {}
    for _, beat in sent:
        by_seq.setdefault(beat.seq, []).append(beat)
    assert [len(by_seq[s]) for s in range(4)] == [30, 30, 1, 1]
    assert by_seq[2][0].data == 0 and by_seq[2][0].status == out.OVERFLOW


def test_partial_sector_is_a_prefix():
    rng = np.random.default_rng(3)
    stream = sector_words(0, 50, rng) + sector_words(1, 30, rng)
    model = out.OutModel(cap_beats=64)
    ready = [0] * 70 + [1] * 200
    sent = simulate(model, stream, ready)
    seq1 = [b for _, b in sent if b.seq == 1]
    assert len(seq1) == 14 and seq1[-1].last and seq1[-1].status == out.OVERFLOW
    originals = [w for w in stream if w["ctl"]["seq"] == 1 and not w["ctl"]["empty"]][:14]
    assert [b.data for b in seq1] == [out.beat_data([(w["hard"] >> i) & 1 for i in range(8)], w["llr"])
                                      for w in originals]


def test_record_fifo_full_loses_the_sector():
    rng = np.random.default_rng(4)
    stream = []
    for seq in range(6):
        stream += sector_words(seq, 0, rng)
        stream += [None] * 3
    model = out.OutModel(records=4)
    ready = [0] * len(stream) + [1] * 50
    sent = simulate(model, stream, ready)
    statuses = [d[1] for d in model.done]
    assert statuses == [0] * 4 + [out.OVERFLOW | out.RECORD_LOST] * 2
    assert [b.seq for _, b in sent] == [0, 1, 2, 3]
    assert model.lost_records == 2


def test_transfer_in_the_arrival_cycle_still_counts_as_held():
    rng = np.random.default_rng(5)
    stream = sector_words(0, 2, rng) + [None] * 4 + sector_words(1, 1, rng, close_alone=False)
    model = out.OutModel(cap_beats=2)
    for cycle, word in enumerate(stream[:3]):
        model.arrive(cycle, word)
    arrival = 7
    model.arrive(arrival, stream[7])
    beat, early = model.transfer(arrival)
    assert beat.seq == 0 and not early
    assert model.done[-1][1] == out.OVERFLOW


def test_compare_beat():
    beat = out.Beat(out.beat_data([1] * 8, [3] * 8), True, True, 0x08, 12, 0, 0)
    assert out.compare_beat(beat, beat.data, beat.user, 1, 5) == []
    assert len(out.compare_beat(beat, beat.data ^ 1, beat.user ^ 2, 0, 5)) == 3
    assert out.compare_beat(None, 0, 0, 0, 5)
