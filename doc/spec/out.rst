Output unit (swr_out)
=====================

swr_out turns the detector's decision words into AXI4-Stream beats, buffers up
to two full sectors while the LDPC decoder stalls, and reports every sector with
a sector done. The port behaviour (capacity, discard rule, record rule, beat
format) is fixed in the interface document (Beat format, Output buffer and
sector records). This chapter fixes the structure and timing behind it.

The unit has two modules. ``swr_out`` classifies the input words, keeps the
sector records and drives the port. ``swr_out_buf`` holds the beats in order, in
a single-port RAM behind a bypass FIFO.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - type
     - dir
     - meaning
   * - ``det_dec_word``
     - ``swr_dec_word_t``
     - in
     - decisions and LLRs in bit order, with the stream control
   * - ``m_axis_*``
     - AXI4-Stream
     - out/in
     - as at the top level
   * - ``out_fmt_sector_done``, ``out_fmt_sector_status``, ``out_fmt_sector_seq``
     - logic, ``swr_status_t``, 8 bits
     - out
     - sector done, also wired to ``out_cfg_done``, ``out_cfg_status`` and
       ``out_cfg_seq`` of swr_cfg
   * - ``out_cfg_discard``
     - logic
     - out
     - one pulse per discarded beat

The parameters are ``CAP_BEATS`` (10,240), ``RECORDS`` (16) and ``ROWS``
(2,576). The equalized samples in ``det_dec_word.y`` are not used here.

Input words
-----------

A word with ``ctl.valid`` set and ``ctl.empty`` clear is a data beat of eight
bits. A word with ``ctl.close`` set ends its sector, with the sector's status and
sequence number in its control. The close may sit on the last data word or on
an empty word of its own. ``ctl.sos`` marks the first data word, but the unit does
not rely on it: the first data beat or close after a close starts the next
sector.

In the cycle a word arrives, the unit decides from registered state alone:

* whether a record is reserved (first word of a sector, fewer than ``RECORDS``
  records in use),
* whether the beat is stored (the sector has a record, no earlier beat of it was
  discarded, and fewer than ``CAP_BEATS`` beats are held),
* the sector's final status if the word closes it. ``overflow`` is added when any
  beat was discarded, and ``overflow`` and ``record_lost`` when there is no
  record. ``erasures`` is added when any data beat of the sector, the closing
  word's own included, has an ``erase`` bit set.

A record holds the stored-beat count (14 bits), a closed flag, the final status
and the sequence number. The count and the closed flag of the open sector's
record are updated in place, so the reader sees them one cycle after each word.
The sector done and the discard pulse are registered, one cycle after the word.

Buffer
------

Stored beats are 56 bits (eight hard bits over eight LLRs). They pass a register
and then go one of two ways, keeping their order:

* Bypass. When the RAM path holds nothing and the 8-entry bypass FIFO has room,
  the beat goes straight into the FIFO.
* RAM path. Otherwise the beat goes into a row assembly register. A row is
  complete with four beats, or at the sector's close with fewer. Complete rows
  wait in a 4-entry row queue and are written on even cycles into a RAM of
  ``ROWS`` rows of 226 bits (four beats and a two-bit beat count). On odd cycles
  a row is read when the FIFO has room for four beats, and its beats enter the
  FIFO on the next cycle.

The RAM path counts as empty only when the assembly, the queue and the RAM are
empty and no read is in flight, so the bypass never overtakes a stored beat. A
row is only ever partly filled at a close, so the RAM needs at most
``CAP_BEATS / 4`` rows plus one per record, which is 2,576.

The RAM is ``swr_ram_sp`` with ``DEPTH = 2576`` and ``WIDTH = 226``. Writes and
reads alternate, so the RAM delivers four beats every two cycles at most, twice
the port rate.

Reader and port
---------------

The reader serves the oldest record. It sends

* a status-only beat (data zero, ``tuser[0]`` and ``tlast`` set, the status and
  sequence number) when the record is closed with a count of zero,
* otherwise the FIFO head, if the record's count shows a later beat or the record
  is closed. The beat gets ``tuser[0]`` if it is the first of the sector, and
  ``tlast`` and the status if the record is closed and it is the last one.

The port is one register stage that loads when it is empty or its beat is taken,
so ``tvalid`` and the beat are stable while ``tready`` is low. Beats held counts
stored beats not yet transferred, and records in use counts reserved records
whose ``tlast`` beat has not been transferred.

Latency
-------

With an empty buffer and ``tready`` high, a beat whose word arrives in cycle
``t`` is on the port in cycle ``t + 3``: the input register, the bypass FIFO and
the port register. A beat waits longer only when the next beat of its sector
has not arrived yet, which ADC bubbles and a close on a later word can cause.
A status-only beat needs no data path, so with an empty buffer and ``tready``
high it is on the port in cycle ``t + 2`` for a close word that arrives in cycle
``t``, the cycle after its sector done.

Timing
------

The store decision, the record update and the held-beat count are all formed
from ``det_dec_word`` in the cycle it arrives, so the word must come straight
from a register in the detector merge. Synthesized alone with the top-level
input delay of 30 % of the period, the unit meets 2,083 ps only by the layout
estimate (ideal-clock WNS about -200 ps, on the held-beat count).

Reset
-----

Every register of the unit is reset. ``m_axis_tvalid`` is low in reset, and
beats and records in flight are lost. The first word after the reset starts a
new sector.

Verification
------------

The bring-up suite in ``dv/tests/out_unit`` checks the port against a model of
the interface rules, cycle by cycle for the sector done and the discard pulse,
and beat by beat for the stream. It covers random backpressure, a stall longer
than the buffer, sectors without data, the record-reservation case and a reset
in traffic, and it measures the latency above. ``dv/checkers/swr_out_chk.sv``
asserts the AXI4-Stream hold rule and the FIFO, queue, RAM and count limits.
