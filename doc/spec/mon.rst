Signal-quality monitor
======================

The monitor measures every sector for margin tests and head screening. It sums
the equalizer's squared errors over the sector's data, estimates the SNR from
that sum, and counts the detector's reliabilities into a histogram and against a
programmed margin threshold. At the sector's close it captures the figures with
the sector's sequence number into a result set that firmware reads over APB. It
listens to the loop feedback bus and to the decision stream and drives nothing
on the main path, so the chain is bit-exact with and without it and its latency
is unchanged. The unit is present when the top's ``SWR_MON_EN`` is 1.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - clock and asynchronous reset, active low
   * - ``cfg_banks``
     - in
     - ``swr_banks_t``
     - the three parameter banks
   * - ``eq_loop_fb``
     - in
     - ``swr_fb_word_t``
     - errors of the equalizer with the stream control
   * - ``det_dec_word``
     - in
     - ``swr_dec_word_t``
     - the detector's decision stream
   * - ``det_mon_rel``
     - in
     - ``swr_det_rel_t``
     - reliabilities of the bits on ``det_dec_word``, same cycle
   * - ``cfg_mon_freeze``
     - in
     - ``logic``
     - a read of ``MON_SEQ`` is in its first access cycle
   * - ``mon_cfg_live``
     - out
     - ``swr_mon_head_t``
     - header of the latest result set
   * - ``mon_cfg_result``
     - out
     - ``swr_mon_result_t``
     - the result set frozen by the last ``MON_SEQ`` read

Parameters
----------

The monitor loads ``margin_thresh`` and ``signal_db`` from
``cfg_banks[ctl.bank].mon`` when a word of ``det_dec_word`` with
``ctl.bank_load`` reaches it, and that word already uses them. After reset both
are zero.

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``margin_thresh``
     - u5
     - a bit is a low-margin bit when its reliability is below this value, so 0
       counts none
   * - ``signal_db``
     - u12
     - signal power per sample in the error's units, as ``160 log10`` of it
       (1/16 dB)

For a target ``(1, g1, g2)`` and random data the ideal samples have a power of
``1 + g1^2 + g2^2`` target units squared per sample. The error has 4 fraction
bits, so firmware programs ``signal_db = round(160 log10(256 (1 + g1^2 + g2^2)))``,
which is 385 for a target of ``(1, 0, 0)``.

Equalizer error energy
----------------------

A lane of an ``eq_loop_fb`` word is a data lane when all of these hold:

* ``ctl.valid`` is set and ``ctl.empty``, ``ctl.servo`` and ``ctl.preamble`` are
  clear,
* no earlier word of the sector carried ``ctl.dend``,
* ``ctl.erase`` of the lane is clear,
* on the word with ``ctl.dend``, the lane is at or below ``ctl.lane``.

Timing recovery clears ``ctl.preamble`` from the first word after its sync
decision, which trails data bit 0 by about 13 words, as the timing recovery
chapter states. The sums therefore start about 100 bits into the data, and a
sector's data lanes are its data bits from there to the last one, less the
erased ones.

Over a sector the monitor keeps two sums, cleared by the word with ``ctl.sos``
before its own lanes count:

* ``SSE``, the sum of ``e^2`` over the data lanes (u32), with ``e`` the lane's
  ``err`` (s9, 1/16 target unit),
* ``ERRORS``, the number of data lanes (u16).

Neither can overflow. A sector has at most 40,960 data lanes, and
40,960 x 256^2 is below 2^32. The mean-square error is ``SSE / (256 ERRORS)``
target units squared.

The word with ``ctl.close`` adds its own lanes. If the sector then has data
lanes, its sums, their log ratio ``L(ERRORS) - L(SSE)`` (see below) and
``ctl.seq`` are written into a store of 16 entries, which keeps them in the
order of writing. A sector without data lanes writes nothing.

Store and capture
-----------------

A sector's store write and its capture fall in cycles fixed by the unit's ports,
whatever bubbles either stream carries. With the sector's close word on
``eq_loop_fb`` in cycle ``t`` and on ``det_dec_word`` in cycle ``d``:

* its sums are written into the store in cycle ``t + 7``,
* its result set is captured in cycle ``d + 1``.

The capture reads the oldest entry. If that entry's sequence number is the
sector's own, the capture takes its sums and removes it from the store.
Otherwise the sector's ``SSE``, ``ERRORS`` and SNR are zero and the store keeps
its entries.

A sector therefore reports its own sums when its store write comes before its
capture, which is when ``d`` is at least ``t + 7``. Sums whose store write comes
in or after their sector's capture cycle are discarded, and that sector reports
zero sums.

Every sector of a legal data length (stream chapter, Data length) that has data
lanes is captured with its sums. Its data lanes start after the sync decision,
when window 0 is already open. From then until the close some window of the
sector still waits for a sample, because window ``w + 1`` opens before window
``w`` has all its samples, and the last window's tail reaches at least the data
bit of the normal close. That window ends its forward pass only after the close
word has entered the detector, and the close leaves the merge behind it, so
``d`` is more than 90 cycles after ``t``.

A shorter data length can reach only a sector with no active bank, which runs on
bank 0 while firmware may still write it (interface document, Bank states and
commit). Such a sector can close with no window of its own left in the detector,
or with no window at all. When no window of an earlier sector is ahead of it
either, its close passes the detector as stated for that case (detector chapter,
Scheduling and latency), which puts ``d`` at ``t + 1``, so its sums are
discarded. Windows still ahead of its close in the merge delay the close, and
the rule above then decides.

Discarding is decided at the store write. The monitor keeps the sequence number
of its latest capture, and sums whose sequence number equals it or lies up to
127 behind it, modulo 256, are discarded without counting as dropped. A capture
in the cycle of the write counts as the latest. Until the first capture after
reset no sums are discarded.

When a capture and a store write fall in the same cycle, the capture comes
first. It sees the store as it was at the start of the cycle, so it cannot take
the sums being written, and the write is then checked against that capture's
sequence number. A write finds the store full when it held 16 entries at the
start of the cycle, even if the capture in that cycle removes one.

A sector with data lanes spans at least the 24 cycles of its preamble, and a
legal sector's entry waits at most about 300 cycles for its capture, so the
store never holds more than about 12 entries. Should a write that is not
discarded still find it full, its sums are dropped. From the next cycle on, every capture that finds no sums
reports ``mse_lost``, including captures of sectors without data lanes, up to
and including the capture of the latest dropped sector.

SNR estimate
------------

The SNR needs a ratio, which is formed as a difference of logarithms. For an
unsigned ``x`` from 1 to 2^32 - 1, ``L(x)`` approximates ``160 log10(x)``. With
``p`` the position of the leading one (0 to 31) and ``f`` the five bits after
it, ``floor(x 2^(5-p)) - 32``, it is ``L(x) = P[p] + T[f]``, where
``P[p] = round(160 p log10 2)`` and ``T[f] = round(160 log10(1 + (2f + 1)/64))``.

.. list-table::
   :header-rows: 1

   * - table
     - entries 0 to 31
   * - ``P``
     - 0, 48, 96, 144, 193, 241, 289, 337, 385, 433, 482, 530, 578, 626, 674,
       722, 771, 819, 867, 915, 963, 1011, 1060, 1108, 1156, 1204, 1252, 1300,
       1349, 1397, 1445, 1493
   * - ``T``
     - 1, 3, 5, 7, 9, 11, 13, 15, 16, 18, 20, 21, 23, 24, 26, 27, 29, 30, 32, 33,
       34, 36, 37, 38, 40, 41, 42, 43, 44, 45, 47, 48

The estimate in 1/16 dB is

``SNR = signal_db + L(ERRORS) - L(SSE)``

when ``ERRORS`` is not zero, and 0 otherwise. It is a signed 16-bit value. For
every ``x`` from 1 to 2^32 - 1, ``L(x)`` is within 1.7 units (0.11 dB) of
``160 log10(x)``, so the estimate is within 0.22 dB of
``10 log10(S ERRORS / SSE)`` for the signal power ``S`` that ``signal_db`` encodes.
An ``SSE`` of zero is taken as one, which gives the largest estimate rather than
an infinite one.

Reliability histogram and margin
--------------------------------

The detector gives every bit of ``det_dec_word`` its reliability ``r`` (0 to 31)
on ``det_mon_rel``, before the sign and the erasure are applied. ``r`` is the
smallest metric difference of a competing path, truncated by ``llr_shift`` and
saturated at 31 where the detector stores it, so one step of ``r`` is
``2^llr_shift`` path-metric units. With ``llr_shift`` at 0 the histogram shows the
differences at full resolution up to 30.

A bit counts when ``ctl.valid`` and the lane's flag in ``det_mon_rel.bits`` are
set and the lane's ``ctl.erase`` is clear. Each counted bit adds one to
``BITS``, to one bin, and to ``LOW`` when ``r`` is below ``margin_thresh``. The
word with ``ctl.sos`` clears the counts before its own bits count.

.. list-table::
   :header-rows: 1

   * - bin
     - ``r``
   * - 0
     - 0
   * - 1
     - 1
   * - 2
     - 2 to 3
   * - 3
     - 4 to 7
   * - 4
     - 8 to 11
   * - 5
     - 12 to 15
   * - 6
     - 16 to 30
   * - 7
     - 31

Every count is u16, and a sector has at most 40,960 data bits, so none can
overflow. The margin figure is the fraction ``LOW / BITS``, which firmware forms
from the two counts. An erased bit is in neither count, because its LLR is zero
whatever its reliability.

Result capture
--------------

In the cycle after a word with ``ctl.close`` is on ``det_dec_word``, the monitor
captures the sector's result set:

.. list-table::
   :header-rows: 1

   * - field
     - source
   * - ``seq``, ``bank``
     - ``ctl.seq`` and ``ctl.bank`` of the close word
   * - ``valid``
     - 1
   * - ``mse_lost``
     - sums were dropped, as stated under store and capture
   * - ``sse``, ``errors``
     - the sector's stored sums, or zero, as stated under store and capture
   * - ``snr``
     - the estimate from them with the ``signal_db`` in use
   * - ``bits``, ``low``, ``hist``
     - the sector's counts after the close word
   * - ``thresh``
     - the ``margin_thresh`` in use

A sector with no data, such as a no-sync sector, gives a set with zero counts.
The set becomes the live set two cycles after the close word is on
``det_dec_word``, which is the cycle after the sector's ``fmt_sector_done``.
The live set then holds until the next sector's set replaces it. After reset
every field of the live set is zero.

Register reads
--------------

Firmware sees the result set through the registers ``MON_SEQ`` to ``MON_HIST3``
that the interface document lists. ``MON_SEQ`` reads the live set's header. Its
read also copies the whole live set into a read set, in the first access cycle,
and every other ``MON_`` register reads the read set. The copy and the value
returned by ``MON_SEQ`` are taken in the same cycle, so they always describe the
same sector, and a sector closing during the reads changes only the live set.

The rule for firmware is to read ``MON_SEQ`` first and then any of the others.
They belong to the sector in ``MON_SEQ.SEQ`` until the next ``MON_SEQ`` read. A
read whose first access cycle comes after the sector's ``fmt_sector_done`` sees
that sector's set or a later one, so a read started on the ``SECTOR_DONE``
interrupt always finds it. After reset the read set is zero.

Reduced build
-------------

With ``SWR_MON_EN`` at 0 the unit is not built. Every ``MON_`` register reads
zero, a ``MON_SEQ`` read has no other effect, and the registers are still in the
register map, so reads are not refused. ``VERSION.MON`` reads 0. The bank's mon
block is still stored and can be written and read back.
