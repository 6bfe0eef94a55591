Transition-shift loop
=====================

``swr_lts`` estimates the laser-induced transition shift of eight transition
classes from the detector's final decisions and the equalized samples returned
with them. It corrects its own expected samples with the current estimates, so
the integrator stops when an estimate is right. The estimates go as tagged
updates to the DDNP unit, which builds them into the mean table, and to the
equalizer, which uses them for the expected sample of its loop errors. They are
readable at all times for write-precompensation calibration.

Classes
-------

A transition into bit ``i`` is a change between ``b[i-1]`` and ``b[i]``. Its class
is

.. code-block:: text

   c = 4 pol + min(run, 4) - 1

where ``pol`` is 0 for a rising transition (0 to 1) and 1 for a falling one, and
``run`` is the length of the run of equal bits that ends at ``b[i-1]``, counted
over ``b[i-1]`` to ``b[i-4]``. The sign ``s`` is +1 for a rising and -1 for a
falling transition. A positive estimate means the transition is late.

.. list-table::
   :header-rows: 1

   * - class
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - polarity
     - rise
     - rise
     - rise
     - rise
     - fall
     - fall
     - fall
     - fall
   * - run
     - 1
     - 2
     - 3
     - 4+
     - 1
     - 2
     - 3
     - 4+

A shift common to every class is a sampling-phase offset, which the timing loop
owns, so it cannot be observed here. The estimates are relative to the
preamble's transitions (run 2, both polarities), and the loop holds the mean of
classes 1 and 5 at zero.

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
   * - ``eq_det_ctl``
     - in
     - ``swr_ctl_t``
     - control of the equalized stream into the detector (``eq_det_word.ctl``)
   * - ``eq_lts_tgt``
     - in
     - ``swr_tgt_upd_t``
     - tagged target update, the same bus as ``eq_ddnp_tgt``
   * - ``det_dec_word``
     - in
     - ``swr_dec_word_t``
     - decisions, LLRs and the bits' equalized samples, in bit order
   * - ``lts_ddnp_est``
     - out
     - ``swr_lts_upd_t``
     - tagged estimates after each update, ``valid`` for one cycle, to the DDNP
       unit and the equalizer
   * - ``lts_cfg_est``
     - out
     - ``swr_lts_upd_t``
     - the estimates of the last update and their bank, held, ``valid`` set from
       the first update after reset
   * - ``lts_cfg_snap_hdr``
     - out
     - ``swr_snap_hdr_t``
     - save-buffer write, ``valid`` for one cycle
   * - ``lts_cfg_snap``
     - out
     - ``swr_lts_snap_t``
     - the estimates written, valid with the header

Formats
-------

Values are integer codes. Rounding and shifts are as in the DDNP chapter.

.. list-table::
   :header-rows: 1

   * - quantity
     - code
     - LSB
   * - ``y``
     - signed 8
     - 1/16 target unit
   * - ``g1``, ``g2``
     - signed 10
     - 1/256
   * - ``est[c]``
     - signed 8
     - 1/256 T
   * - ``acc[c]``
     - signed 24
     - 2^-24 T
   * - ``v``
     - signed 11
     - 1/256
   * - ``err``
     - signed 12
     - 1/64 target unit
   * - ``z``
     - signed 23
     - 2^-14
   * - ``S[c]``
     - signed 32, cannot overflow within a window
     - 2^-14

Error and correlation
---------------------

A transition shifted by ``delta`` moves the NRZ level of each of the two bits next
to it by ``-s delta``. This is the central difference of the target's transition
response. Applying the target to the shifted levels gives the expected sample
with the LTS correction. For every bit ``i`` of a sector:

.. code-block:: text

   a[i]   = 2 b[i] - 1
   E[i]   = s est[c] for a transition into bit i of class c, else 0
   v[i]   = 256 a[i] - E[i] - E[i+1]
   X[i]   = 256 v[i] + g1 v[i-1] + g2 v[i-2]                    LSB 2^-16
   err[i] = 4 y[i] - floor((X[i] + 512) / 1024)                   LSB 1/64

The transition's derivative kernel is ``h = (g0, g0 + g1, g1 + g2, g2)`` over the
bits ``i-1`` to ``i+2``, with ``g0`` = 256. For a transition into bit ``i`` of class
``c`` and sign ``s``:

.. code-block:: text

   z[i]  = 256 err[i-1] + (256 + g1) err[i] + (g1 + g2) err[i+1] + g2 err[i+2]
   S[c] += -s z[i]

``-s z`` is the gradient of the squared error with respect to the class shift, so
a positive ``S`` means the transition is later than the estimate.

A transition into bit ``i`` is used when all of these hold:

* it lies in data word 1 or later of its sector, so that the classes of every
  transition in ``E[i-3]`` to ``E[i+3]`` come from the sector's own decisions,
* the word after it has arrived in the same sector, which supplies bits up to
  ``i+3``,
* the LLRs of bits ``i-1`` to ``i+2`` are nonzero, because a zero LLR marks a bit
  that may have been decided without its sample.

The transitions of word ``W`` are evaluated when word ``W+1`` arrives, with the
estimates and target in force in that cycle. The transitions of a sector's last
data word are never used.

Integration
-----------

The loop integrates once per window of the decision stream. A window ends with a
decision word that is either the sector's close or the 16th data word (``valid``
set, ``empty`` clear) since the last window ended, the same rule as in the DDNP
unit. ``S`` holds the transitions evaluated since the previous window ended,
including those evaluated when the window's last word arrived. At the end of a
window, when ``EN`` is set:

.. code-block:: text

   D[c]   = floor(S[c] 1024 / 2^SHIFT)                            every c
   m      = floor((D[1] + D[5] + p) / 2)
   acc[c] = sat24(acc[c] + D[c] - m)                              every c
   est[c] = floor(acc[c] / 65536)

and ``S`` is cleared. ``p`` is a bit that is cleared at a load and inverted after
every update in which ``D[1] + D[5]`` is odd. Taking the run-2 mean out of the
step keeps ``acc[1] + acc[5]`` at 0 or 1 for as long as no class saturates, and
the accumulator update stays a single add. The step is ``2^-SHIFT`` per unit of
gradient. With a target of about (1, 0.8, 0.2) the time constant of a class is
about ``2^SHIFT / 5.3`` transitions of that class, so ``SHIFT`` = 11 settles the
rarest class (run 4+, about 1/16 of all transitions) well within one 40,000-bit
sector, with a jitter of about 0.005 T at an error of 0.3 target units RMS. When
``EN`` is clear the estimates stay as loaded and nothing is reported.

After every update the loop sends ``lts_ddnp_est`` with the new estimates and the
sector's bank, 9 cycles after the word that ended the window, and
``lts_cfg_est`` takes the same values. ``lts_cfg_est`` reads zero with ``valid``
clear from reset until the first update. Words that arrive 9 or more cycles after
the word that ended a window are evaluated with the new estimates, and earlier
words with the previous ones. The decision stream has no backpressure, so a test
that needs exact values leaves 9 idle cycles after each word that ends a window
or loads a bank.

Loading and target updates
--------------------------

The loop follows the bank of the sector in the decision stream. On a decision
word with ``valid`` and ``bank_load`` set it loads ``EN``, ``SHIFT`` and the
estimates from ``cfg_banks[tag].lts``, clears ``S`` and ``p`` and starts on the new
bank. This happens before the word's own bits are used. With ``EN`` set the
run-2 mean is removed at the load,

.. code-block:: text

   acc[c] = sat24(65536 est[c] - 32768 (est[1] + est[5]))

and with ``EN`` clear ``acc[c] = 65536 est[c]``. The words that arrive in the next 8
cycles are evaluated with the estimates as loaded, and later words with
``floor(acc[c] / 65536)``.

The target comes from a register per bank. Each is loaded from
``cfg_banks[tag].eq.tgt`` when a word with ``valid`` and ``bank_load`` appears on
``eq_det_ctl``, and takes every ``eq_lts_tgt`` update tagged with its bank. The
target in use is copied from the register of the current bank in the cycle after
a word that ends a window, and at a load word. The equalizer must not send an update for a bank before
the load word of that bank has left it, which holds because the update is made
from the sector's own samples.

Snapshot
--------

When the decision word that closes a sector has ``snap_en`` set, the loop writes
its estimates to ``lts_cfg_snap`` after that window's update, with
``lts_cfg_snap_hdr`` valid for one cycle 9 cycles after the close word. The header
carries ``ctl.seq`` and the bank.

Reset
-----

Reset clears the pipeline, the window count, the bit history, the accumulators
and the reported estimates, so ``lts_cfg_est`` reads zero with ``valid`` clear
until the first update. The per-bank target registers are not reset. They are
loaded by the first sector of each bank after reset, which carries
``bank_load``. A decision word is taken in the first cycle after reset.

Pipeline and area
-----------------

Each word goes through the stages below, and every multiply is registered on its
own:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - classes and shifted levels of the three words in the history
   * - 1
     - target products ``g1 v`` and ``g2 v`` for eleven bits
   * - 2
     - corrected errors
   * - 3
     - kernel products for the eight transitions of the evaluated word
   * - 4
     - gradient of each transition, zero when it is not used
   * - 5
     - partial sums per class over lanes 0 to 3 and 4 to 7
   * - 6
     - window sums, and the marker of a window end or load passes on
   * - 7, 8
     - step of each class, then the accumulators

Loads, window ends and snapshots travel with their word, so the integrator
takes them in stream order. The step is formed without the accumulators, which
leaves a single add in the recursion, and back-to-back window ends need no
bypass. The reported estimates are held in their own register, because a load of
the next bank changes the accumulators before that bank reports.

We synthesized the loop alone at the slow corner: 34,540 cells, 4,752 um2 and
4,533 registers. The layout estimate meets the 2,083 ps clock with 24 ps to
spare, on the kernel products of stage 3.

Expected sample for the equalizer
---------------------------------

The equalizer's timing and LMS errors use the same corrected expected sample,
``floor((X[i] + 512) / 1024)`` in units of 1/64, computed from its tentative
decisions with the estimates of the last ``lts_ddnp_est`` update for its bank.
Without the correction the timing loop and the FIR would absorb part of every
shift as phase or delay, and this loop would not see it. Note that ``v[i]`` needs
the class of the transition into bit ``i+1``, so the correction of a bit is
available one bit after its decision.
