Detector
========

``swr_det`` is a windowed 16-state radix-4 soft-output Viterbi detector. A framer
cuts the data bits of each sector into windows of 128 bits and copies each
window's samples, with a warm-up before it and a tail after it, into one of 12
slot buffers. Six engines each run two slots. An engine's add-compare-select
datapath is pipelined over two cycles and serves slot A on even cycles and slot B
on odd cycles, so each window advances one radix-4 step every two cycles. The
branch metrics come from ``swr_ddnp``, one lane per engine. Each forward step
writes a row into the engine's decision memory. When a window's forward pass
ends, the engine's backward unit sweeps the rows, traces the maximum-likelihood
(ML) path and updates 16 reliability registers, and writes the window's decisions
into a reorder buffer. A merge reads the windows in index order and sends 8 bits
per cycle downstream, with each bit's equalized sample from a delay memory.

All windows of all sectors share one window index that runs on across sectors.
Window ``k`` uses engine ``k mod 6`` and slot ``(k div 6) mod 2``, which is slot
``k mod 12`` of the 12. Because windows arrive at most once every 16 cycles and a
forward pass takes 192 cycles, a slot is free again before its next window.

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
   * - ``eq_det_word``
     - in
     - ``swr_y_word_t``
     - equalized samples with the stream control
   * - ``itr_det_sync``
     - in
     - ``swr_sync_pos_t``
     - data-start position of the current sector, one cycle with ``valid``
   * - ``det_ddnp_bm_req[e]``
     - out
     - ``swr_bm_req_t``
     - one radix-4 step of engine ``e`` (0 to 5), straight from a register
   * - ``ddnp_det_bm[e]``
     - in
     - ``swr_bm_set_t``
     - its 64 metrics, ``SWR_BM_LAT`` = 6 cycles after the request
   * - ``det_dec_word``
     - out
     - ``swr_dec_word_t``
     - decisions, LLRs and equalized samples of the data bits, in order
   * - ``det_cfg_close``
     - out
     - ``swr_close_t``
     - one cycle with ``valid`` when a sector's close word leaves the merge
   * - ``det_mon_rel``
     - out
     - ``swr_det_rel_t``
     - reliabilities of the bits on ``det_dec_word``, for the monitor

A request on ``det_ddnp_bm_req[e]`` in cycle ``t`` has its metric set on
``ddnp_det_bm[e]`` in cycle ``t + SWR_BM_LAT``. The detector has no other flow
control. It never stalls its input, and its output has no ready.

Parameters
----------

The framer loads the following fields when a word with ``ctl.valid`` and
``ctl.bank_load`` set enters it, from ``cfg_banks[ctl.bank]``. They stay until the
next such word and apply to every sector that starts on or after the load word.

.. list-table::
   :header-rows: 1

   * - field
     - source
     - use
   * - ``data_words``
     - ``det.data_words``
     - sector data length ``D`` in 8-bit words, so ``8 D`` data bits
   * - ``llr_shift``
     - ``det.llr_shift``
     - right shift of the metric differences (0 to 15)
   * - start state
     - ``itr.sync_pattern[3:0]``
     - state before data bit 0, the last four sync-mark bits

The sync mark must be at least 4 bits long. After reset all three fields are
zero, so a sector that starts before the first load word has no data windows.

Sector stream
-------------

The framer follows each sector from its ``sos`` word to its ``close`` word.
Words outside that span are ignored, and words with ``ctl.valid`` clear or
``ctl.empty`` set carry no samples. The non-empty words of a sector are numbered
from 0, starting with the ``sos`` word itself when it is non-empty.

``itr_det_sync`` gives the number ``W`` of the non-empty word that holds data bit
0 and its lane ``L``. Data bit ``d`` is then lane ``(L + d) mod 8`` of word
``W + (L + d) div 8``. The framer keeps the last 32 non-empty words of the
sector, so the sync position may arrive after the data start. It must be
presented no later than the cycle that presents word ``W + 23``, and only once
per sector. A sync position with a sequence number other than the current
sector's, or one that arrives after the sector's close, is ignored.

We call data bit ``d`` *arrived* once its word has been presented. The bits of
a sector's close word are arrived if the word is non-empty. Bits after the close
never arrive.

Windows
-------

Window ``w`` of a sector (``w`` from 0) covers data bits ``128 w`` to
``128 w + 127``. Its forward pass runs over 192 bit positions ``p`` = 0 to 191,
where position ``p`` holds data bit ``128 w - 32 + p``. Positions 0 to 31 are the
warm-up, 32 to 159 the data and 160 to 191 the tail. A radix-4 step ``n`` (0 to
95) consumes positions ``2n`` and ``2n + 1``.

* Window 0 has no warm-up. Its pass starts at step 16 from the known start state.
* Every other window starts at step 0 with all states equal.
* A sector with data length ``D`` words has ``ceil(D / 16)`` windows. In the last
  window, the positions past the data are tail as well and take the postamble's
  samples.

A window *opens* when the first of its samples reaches the framer. That is the
sync position for window 0, and for window ``w`` the arrival of data bit
``128 w - 34``, which is the first of the two samples that the first step uses
as history. An open window is launched, runs its forward and backward passes and
passes the merge exactly once. A window whose first sample has not arrived when
its sector closes is never launched.

When data bit 94 has already arrived with the sync position, window 1 is filled
from the word history in the cycle after the sync position. It counts as open
from the sync position on, so it is launched even when the sync position comes
with the sector's close word. The close then takes effect in that next cycle,
behind window 1, and no data bit that arrived is lost. The cycle after such a
close must present neither a close word nor a sync position.

Trellis
-------

A bit value of 1 is the symbol +1. The state after a step is the last four bits,
with the newest bit in state bit 0. A radix-4 step from state ``s`` over bits
``b[k]`` and ``b[k+1]`` reaches ``s' = {s[1:0], b[k], b[k+1]}``. Seen from
``s'``, its four predecessors are ``{i, s'[3:2]}`` for ``i`` = 0 to 3. We call
``i`` the predecessor index. Bit 1 of ``i`` is the older of the two bits that
the step drops (``b[k-4]``) and bit 0 the newer (``b[k-3]``).

The branch from predecessor ``i`` into ``s'`` uses metric ``{i, s'}`` of the set,
which is ``{state before the step, bit k, bit k+1}`` as ``swr_pkg`` defines it.

Branch-metric requests
----------------------

The request of step ``n`` carries the window's bank tag and the samples of
positions ``2n - 2`` to ``2n + 1`` (``y[0]`` to ``y[3]``). Positions -2 and -1 of
a window other than window 0 are data bits ``128 w - 34`` and ``128 w - 33``. A
sample that never arrived or carries the erasure flag is sent as 0, and its
``zero_info`` bit is set: ``zero_info[0]`` for position ``2n`` and
``zero_info[1]`` for position ``2n + 1``. After a sector's close, a step whose
two bits have not arrived therefore gets all 64 metrics equal to 0, and so does
a step over two erased bits. An erased sample at positions ``2n - 2`` or
``2n - 1`` is sent as 0 without a ``zero_info`` bit, because only the
predictors read it there.

A step of a window is issued on a cycle of its slot's parity once positions up to
``2n + 1`` have arrived, or once the sector has closed. Otherwise the step waits
for the next cycle of that parity. Nothing else delays a step.

Forward recursion
-----------------

Path metrics are 14-bit unsigned values that wrap modulo ``2^14``. A metric
``a`` is smaller than ``b`` when bit 13 of ``(a - b) mod 2^14`` is set. The width
follows from the largest radix-4 branch metric, ``M = 2^11 - 1 = 2047``. Any
state can reach any other in two radix-4 steps and metrics never fall along a
path, so two steps after the start the path metrics span at most ``2M = 4094``
and the candidates of one step at most ``3M = 6141``. The start penalty below
adds at most 2,049 more in the first two steps of window 0 (8,190 in all). Every
comparison therefore sees a true difference below ``2^13``, which is half the
modulo range.

Start values:

* window 0: 0 for the start state and 4,096 for every other state,
* other windows: 0 for every state.

For each state ``s'`` the step forms the four candidates
``c[i] = PM[{i, s'[3:2]}] + BM[{i, s'}]`` modulo ``2^14``. The winner ``v`` is the
smallest candidate, and on a tie the lowest index. The new path metric is
``c[v]``.

Two losers are kept per state:

* the older loser ``o``, the smaller of ``c[{~v[1], 0}]`` and ``c[{~v[1], 1}]``,
* the newer loser ``u``, the smaller of ``c[{0, ~v[0]}]`` and ``c[{1, ~v[0]}]``,

each taking the lower index on a tie. The loser's difference is
``min(31, ((c[loser] - c[v]) mod 2^14) >> llr_shift)``, a 5-bit value. The shift
truncates. Because the shift and the saturation are monotonic, applying them here
gives the same LLRs as applying them to the final reliabilities.

Decision rows
-------------

Each step from 18 to 95 writes one row of 224 bits, 14 bits per state, with state
15 in the upper bits. The warm-up steps and steps 16 and 17 write no row, because
their decisions only affect bits before data bit 0.

.. list-table::
   :header-rows: 1

   * - bits of a state's field
     - content
   * - 13:12
     - winner index ``v``
   * - 11
     - bit 0 of the older loser's index (its bit 1 is ``~v[1]``)
   * - 10:6
     - older loser's difference
   * - 5
     - bit 1 of the newer loser's index (its bit 0 is ``~v[0]``)
   * - 4:0
     - newer loser's difference

The two slots of an engine share a memory of 160 rows. Slot A uses rows 0 to 77
and slot B rows 80 to 157. Within its half, each slot writes its windows in
ascending and descending row order by turns, so the backward read of one window
always stays ahead of the writes of the slot's next window.

Backward sweep
--------------

The sweep starts at the end state ``m``, the state with the smallest path metric
after step 95 (the lowest state on a tie), with all 16 reliability registers
``R`` at 31. It reads rows 95 down to 18, one per cycle, and for row ``n`` it
does the following, in this order:

1. Move. For every state ``q`` at the earlier boundary, ``R'[q]`` is the minimum of
   ``R[s]`` over the states ``s`` whose winner leads to ``q`` (``{v[s], s[3:2]}`` =
   ``q``), or 31 if there is none.
2. Inject. With ``v``, ``o`` and ``u`` of the ML state ``m``,
   ``R'[{o, m[3:2]}]`` becomes the minimum of itself and the older loser's
   difference, and ``R'[{u, m[3:2]}]`` the minimum of itself and the newer loser's
   difference. Both apply when the two predecessors are the same state.
3. Trace. The ML state becomes ``m = {v, m[3:2]}``.
4. Clear. ``R'[m]`` is set to 31, because every path through the ML state
   coincides with the ML path from there on.
5. Output. Bits 3 and 2 of ``m`` are the ML bits of positions ``2n - 4`` and
   ``2n - 3``. The reliability of the position held in bit ``j`` of ``m`` is the
   minimum of ``R'[s]`` over the states ``s`` with ``s[j] != m[j]``.
6. ``R = R'``.

Rows 95 to 82 only converge the ML path and feed the registers. Rows 81 down to
18 give the 128 data positions 159 down to 32, newest first.

LLR
---

The LLR of data bit ``d`` is 6-bit two's complement: ``+r`` when the ML bit is 1
and ``-r`` when it is 0, with ``r`` its reliability (0 to 31). The range is
-31 to 31. The LLR is 0 when the bit's sample carries the erasure flag
(``ctl.erase`` of its lane), and the hard bit is then still the ML bit.

Close and short sectors
-----------------------

A sector's close word first delivers its samples, if it has any, and then closes
the sector in the framer. From then on every step of the sector's open windows is
issued without waiting, with zero-information metrics for the positions that
never arrived.

* Window ``w`` has data bits ``128 w`` to ``min(128 w + 128, 8 D, A) - 1``, where
  ``A`` is the number of the first data bit that never arrived (``A`` is at least
  ``8 D`` for a sector that closes normally).
* A sector closed before its sync position, including a no-sync sector, opens no
  window.
* A window can open on its history samples and then have no data bit when an
  abort closes the sector. It is launched and runs as usual, and the merge sends
  no data word for it but still spends one cycle on it.

Merge output
------------

The merge takes the windows in index order and sends ``ceil(n / 8)`` data words
for a window with ``n`` data bits. A data word holds data bits ``8 j`` to
``8 j + 7`` of the sector, bit ``8 j + i`` in lane ``i`` (lane 0 oldest). Lanes
past the window's last data bit get hard 0, LLR 0, ``y`` 0 and no erasure flag.
After the last window of a sector the merge sends the close word, which is
control-only. A sector with no data word gives one control-only close word.

.. list-table::
   :header-rows: 1

   * - ``ctl`` field
     - data word
     - close word
   * - ``valid``
     - 1
     - 1
   * - ``empty``
     - 0
     - 1
   * - ``sos``
     - first word of the sector
     - 1 when the sector has no data word
   * - ``bank_load``
     - as ``sos``, when the sector's ``sos`` word had it
     - as ``sos``, when the sector's ``sos`` word had it
   * - ``close``
     - 0
     - 1
   * - ``bank``, ``seq``, ``snap_en``
     - from the sector's ``sos`` word
     - from the close word
   * - ``status``
     - from the sector's ``sos`` word
     - from the close word
   * - ``erase``
     - the bits' own erasure flags
     - 0
   * - ``dend``, ``lane``, ``preamble``, ``abort``, ``servo``
     - 0
     - 0

``y`` of a data word holds the equalized samples of its bits as they entered
the detector, and is 0 on a close word. When the close word leaves the merge,
``det_cfg_close`` carries ``valid``, the close word's bank and its sequence
number in the same cycle.

``det_mon_rel`` is registered with ``det_dec_word`` and describes the same word.
For every lane that holds a data bit, the lane's flag in ``bits`` is set and its
entry of ``rel`` is the bit's reliability ``r`` (0 to 31), also for an erased
bit. Both are 0 in the other
lanes and on a close word. Only the signal-quality monitor reads it.

Sample delay
------------

The framer writes every non-empty word of a sector, samples and erasure flags,
into a 1R1W delay memory of 320 words, held as two banks of 160 for even and odd
addresses. The merge reads the two words that hold a data word's bits in one
cycle and realigns them by the sector's lane ``L``. A word stays in the memory for
320 non-empty words, which is longer than any bit spends in the detector.

Scheduling and latency
----------------------

Cycle ``c`` is the cycle in which a word is on ``eq_det_word``.

* The framer registers the word at the end of ``c`` and writes the slot buffers,
  the fill levels and the delay memory at the end of ``c + 1``. A sync position
  on ``itr_det_sync`` in cycle ``c`` is taken with the word of cycle ``c``.
* A window that opens in cycle ``c + 1`` can be launched from cycle ``c + 2`` on.
  The scheduler launches windows in index order, one at a time, on a cycle of the
  window's slot parity, once the slot is free. The launch cycle is also the issue
  cycle of the window's first step, if that step is ready.
* Slot parity: slot A (``k div 6`` even) issues on cycles where a free-running
  parity flop, cleared by reset and toggled every cycle, is 0, and slot B when it
  is 1.
* A step issued in cycle ``t`` has its request on the port in ``t + 1``, its
  metrics and its add in ``t + 1 + SWR_BM_LAT`` (``t + 7``) and its
  compare-select in ``t + 8``. Step 95 of a window issued in cycle ``t95`` ends
  the forward pass at the end of ``t95 + 8``. The slot is free for a launch
  from ``t95 + 1``, so the next window on the slot can issue its first step in
  ``t95 + 2``. A window's start metrics enter at its first add, behind the
  previous window's last steps.
* The add and the compare-select take the slot, and so the path metrics, from
  the step's tag, which follows the step down the branch-metric delay. They do
  not use the parity flop, because with ``SWR_BM_LAT`` = 6 the adds of slot A
  fall on odd cycles.
* The best end state is found in ``t95 + 9`` and ``t95 + 10``. Row 95 is read
  in ``t95 + 11`` and each later row one cycle after the one before, so the row
  of step 18 is processed in ``t95 + 89``. The reliabilities of data bits 0 and
  1 are written to the reorder buffer at the end of ``t95 + 90``.
* The merge starts a window in the cycle after its reorder buffer is complete,
  if it has finished the previous window by then, and word ``j`` of the window
  is on ``det_dec_word`` in ``t95 + 93 + j``. A close with no window ahead of it
  is on ``det_dec_word`` 5 cycles after its word was on ``eq_det_word``.
* The merge takes one item per cycle. Every data word and every close word takes
  one cycle, and a window without data words also takes one, in which nothing is
  sent. The close word takes the cycle after the sector's last window, so it
  follows the last data word directly unless that window had none, and the next
  sector's first word comes one cycle after the close word at the earliest.

Without bubbles, the first step of a window with a warm-up is issued on the
first cycle of its slot's parity that is at least two cycles after the word
holding position 1, and the later steps follow on consecutive cycles of that
parity, so ``t95`` is 190 cycles after the first issue. Window 0 issues its step
16 on the first cycle of its parity from two cycles after the later of the sync
cycle and the word holding data bit 1, and ``t95`` follows 158 cycles later. The
latency from the ``eq_det_word`` cycle that carries data bit ``128 w`` of a
window with a warm-up to the ``det_dec_word`` cycle that carries it is then 281
to 283 cycles, set by the slot parity and by the lane of the window's position
0, when the merge is free. The merge sends one word per cycle, so a window whose
words are ready while the previous window is still being sent waits for it.
Bubbles add the cycles that a step waits for its samples.

A sync position that arrives after data bit 94 delays window 1, which then
opens from the history one cycle after the sync. With no slack in the merge, the
later windows of the sector follow window 1 at 16 cycles each. With the sync
position on the cycle of word ``W + 13`` and lane 3, the bring-up suite measures
285 cycles for bit 0 of every window from window 1 on, within the budget of 287
that the architecture's lines give this unit.

These figures fit the architecture's budget lines:

.. list-table::
   :header-rows: 1

   * - stage
     - budget
     - this design
   * - framer into the slot buffer
     - 2
     - 2
   * - warm-up lead before bit 0
     - -4
     - -4
   * - parity wait and branch-metric pipeline
     - 8
     - 7 or 8
   * - forward pass
     - 192
     - 192
   * - backward sweep to reorder write
     - 85
     - 82
   * - merge
     - 4
     - 3

An ADC bubble (a cycle without a non-empty word) changes no arithmetic. A step
whose positions have not arrived waits for its next parity cycle, so a window
issues its last step at most two cycles after its last sample is written.

Memories and buffers
--------------------

.. list-table::
   :header-rows: 1

   * - store
     - size
     - kind
   * - slot buffers
     - 12 of 194 samples (positions -2 to 191)
     - flops
   * - word history
     - 32 words of 64 bits
     - flops
   * - decision memories
     - 6 of 160 rows of 224 bits
     - 1R1W RAM
   * - reorder buffers
     - 6 of 2 windows of 128 bits, each bit with its hard decision and 5-bit
       reliability
     - flops
   * - sample delay
     - 2 banks of 160 words of 72 bits (8 samples and 8 erasure flags)
     - 1R1W RAM

Scheduler proof
---------------

The window scheduler is proved by a bounded model check of 40 cycles in a
reduced configuration: 4 slots, windows of 6 steps, an item queue of 4, and
engine models that issue one step per cycle of their parity and may wait up to
3 times per window. The environment gives windows consecutive slots and sends at
most one item every 4 cycles, which scales the full-size 16 cycles per window.
The proof shows that every window is launched exactly once and in slot order,
never onto a busy slot, within 36 cycles of its item, that the item queue never
overflows, and that every launched window issues its last step within 18 cycles.
The depth covers more than two full turns of the slots. The stalls make a window
outlive four item gaps, so the scheduler does have to wait for busy slots, and a
scheduler that ignores the busy flag fails the check at step 20.

Soft-output quality
-------------------

The LLRs are compared with a floating-point SOVA of the same algorithm on the
same sectors, quantized to the same grid. At and above each magnitude 1, 4, 8,
16 and 31, the RTL may have 1.3 times the floating-point detector's errors,
plus three standard deviations of that count, plus three. An error of large
magnitude misleads the LDPC decoder more than one near zero, so the accuracy
allowance applies at every magnitude. The mutual information between the
written bits and the LLRs may fall short of the floating-point detector's by
what that detector loses between the SNR of its 1e-3 BER and the SNR where its
BER is 1.3e-3 (0.00135 bits per bit at the DDNP operating point), so the soft
output gives away no more SNR than the hard decisions may.
