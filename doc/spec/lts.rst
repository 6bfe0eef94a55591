Transition-shift loop
=====================

``swr_lts`` estimates the laser-induced transition shift of eight transition
classes from the detector's final decisions and the equalized samples returned
with them. It corrects its own expected samples with the current estimates, so
the integrator stops when an estimate is right. The estimates go as tagged
updates to the DDNP unit, which builds them into the mean table, and to the
equalizer, which uses them for the expected sample of its loop errors. They are
readable at all times for write-precompensation calibration.

The correction and the correlation both use a shift kernel, the change of the
equalized samples around a transition per T of shift. It is the central
difference of the target plus a per-bank correction that calibration measures
on the equalized channel, because the central difference alone is about 6 %
too small and the wrong shape (see the accuracy study at the end of this
chapter).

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
   * - ``lts_cfg_done``
     - out
     - ``swr_close_t``
     - a close has passed the loop, with its bank, for the register block's
       open-sector count (see the register chapter)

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
   * - ``k[n]``
     - signed 6
     - 1/64
   * - ``h[n]``
     - signed 12
     - 1/256
   * - ``z``
     - signed 25
     - 2^-14
   * - ``S[c]``
     - signed 32, cannot overflow within a window
     - 2^-14

Error and correlation
---------------------

A transition shifted by ``delta`` moves the NRZ level of each of the two bits next
to it by ``-s delta``, which is the central difference of the target's
transition response. The bank's kernel correction ``k[0]`` to ``k[3]`` is added
for bits ``i-1`` to ``i+2``. For every bit ``i`` of a sector:

.. code-block:: text

   a[i]   = 2 b[i] - 1
   E[i]   = s est[c] for a transition into bit i of class c, else 0
   v[i]   = 256 a[i] - E[i] - E[i+1]
   K[i]   = k[0] E[i+1] + k[1] E[i] + k[2] E[i-1] + k[3] E[i-2]
   X[i]   = 256 v[i] + g1 v[i-1] + g2 v[i-2] - 4 K[i]               LSB 2^-16
   err[i] = 4 y[i] - floor((X[i] + 512) / 1024)                       LSB 1/64

The kernel over the bits ``i-1`` to ``i+2`` is

.. code-block:: text

   h[0] = 256 + 4 k[0]
   h[1] = 256 + g1 + 4 k[1]
   h[2] = g1 + g2 + 4 k[2]
   h[3] = g2 + 4 k[3]

and for a transition into bit ``i`` of class ``c`` and sign ``s``:

.. code-block:: text

   z[i]  = h[0] err[i-1] + h[1] err[i] + h[2] err[i+1] + h[3] err[i+2]
   S[c] += -s z[i]

``-s z`` is the gradient of the squared error with respect to the class shift, so
a positive ``S`` means the transition is later than the estimate. With ``k`` at
zero this is the plain central difference.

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
the accumulator update stays a single add. When ``EN`` is clear the estimates
stay as loaded and nothing is reported.

The step is ``2^-SHIFT`` per unit of gradient, and the time constant of a class
is about ``2^SHIFT / |h|^2`` transitions of that class, where ``|h|^2`` is about
8.4 for the calibrated kernel of the default channel. ``SHIFT`` = 12 gives about
490 transitions, which is 3,900 bits for a run-1 class and 15,600 bits for a
run-4+ class (one bit in 32). Three 40,000-bit sectors then hold more than seven
time constants of the rarest class, and the estimate jitter is about 0.003 T RMS
per class at an error of 0.3 target units. This is the setting for the tracking
target.

The loop is stable while ``2^SHIFT`` exceeds half the largest loop gain of one
window. The worst window is dense data. A 128-bit window of alternating bits
holds 64 run-1 transitions of each polarity, and the mode in which the rising
and falling run-1 classes move apart has a window gain of ``64 H^2``, where
``H = h[0] + h[1] + h[2] + h[3]`` is about ``2 (1 + g1 + g2)``. The condition is
therefore ``2^SHIFT > 32 H^2``. For the default target (H about 4.9) that is
``SHIFT`` of 10 or more, and ``SHIFT`` = 11 holds up to H = 8, which covers every
target with ``1 + g1 + g2`` below 4. Random data alone is stable from 7 (at 6 it
diverges, and at 7 the estimates were still 0.15 T off after a 20,000-bit
sector at 18.5 dB). The bank register clamps a written ``SHIFT`` below 11 to 11
(see the bank fields in the interface description), so the stable range is 11
to 15. The loop itself computes every value of the field as given.

After every update the loop sends ``lts_ddnp_est`` with the new estimates and the
sector's bank, 9 cycles after the word that ended the window, and
``lts_cfg_est`` takes the same values. ``lts_cfg_est`` reads zero with ``valid``
clear from reset until the first update. Words that arrive 9 or more cycles
after the word that ended a window are evaluated with the new estimates, and
earlier words with the previous ones. The decision stream has no backpressure,
so a test that needs exact values leaves 9 idle cycles after each word that
ends a window or loads a bank.

Loading and target updates
--------------------------

The loop follows the bank of the sector in the decision stream. On a decision
word with ``valid`` and ``bank_load`` set it loads ``EN``, ``SHIFT``, the kernel
correction ``k`` and the estimates from ``cfg_banks[tag].lts``, clears ``S`` and
``p`` and starts on the new bank. This happens before the word's own bits are used. With ``EN`` set the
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
     - target products ``g1 v`` and ``g2 v``, each tap split in halves, and the
       kernel terms ``K`` for eleven bits as two pair sums
   * - 2
     - corrected errors, one copy for each kernel tap, and each lane's kernel
       with the sign of its transition
   * - 3
     - kernel products ``h[n] err`` for the eight transitions of the evaluated
       word, each error split in halves
   * - 4
     - gradient of each transition, zero when it is not used
   * - 5
     - partial sums per class over lanes 0 to 3 and 4 to 7
   * - 6
     - window sums scaled by ``1024 / 2^SHIFT``, and the marker of a window end
       or load passes on
   * - 7, 8
     - step of each class, then the accumulators

``K`` needs no multiply in the stream. A table of ``4 k[n] est[c]`` for the four
taps and eight classes is registered one cycle after the estimates in use
change, and stage 1 reads it, so every word sees products of the estimates it
was classified with. The kernel ``h`` is formed with the target in use.

The unit is split by job: the error stages 0 to 2 (``swr_lts_err``), the
correlation stages 3 to 6 (``swr_lts_corr``) and the integrator with its
reports and snapshot (``swr_lts_int``). ``swr_lts`` holds the stream position,
the per-bank targets, the estimates in use and the kernel table.

Loads, window ends and snapshots travel with their word, so the integrator
takes them in stream order. The step is formed without the accumulators, which
leaves a single add in the recursion, and back-to-back window ends need no
bypass. The reported estimates are held in their own register, because a load of
the next bank changes the accumulators before that bank reports.

Stage 6 scales the window sums by the ``SHIFT`` that will be in force when the
word reaches stage 7. It follows that value from the load markers, as the
integrator does. The step is registered as its low 24 bits and a class of the
bits above them (zero, minus one, above, below). With the accumulator in its
range, the class decides whether the update saturates, so stage 8 adds 24 bits
only.

The sums of stages 4 to 8 are reduced to two words and added in halves or
segments of up to 16 bits, each upper part formed for both carries in. The
parts are kept nets, because synthesis otherwise folds the selects back into
one long carry chain and then misses the clock with ideal clocks.

We synthesized the loop alone at the slow corner (``make synth`` with
``SYNTH_TOP=swr_lts``): 55,276 cells, 7,694 um2 and 7,497 registers. The
layout estimate meets the 2,083 ps clock with 70 ps to spare. With ideal
clocks the levels of stage 0 miss it by 56 ps, on the path from the decision
port, which the unit run drives at 30 % of the period. Every other endpoint
group has 156 ps or more. In the whole design (``make synth``) the loop's worst
endpoint has 117 ps.

The DDNP unit keeps the central difference for the shift part of its means.
The kernel correction changes a mean by at most 0.04 target units at 0.15 T,
which its residual means take up.

Loop time scales
----------------

Every loop that adapts in the data works on the fully corrected error, and
the loops are set apart in time so that none chases another. The table gives
the time constants at the settings of the LTS figure tests on the default
channel.

.. list-table::
   :header-rows: 1

   * - loop
     - setting
     - time constant
   * - timing tracking
     - shifts (7, 12)
     - a few hundred bits
   * - LTS, run-1 classes
     - ``SHIFT`` 12
     - 3,900 bits
   * - LTS, run-4+ classes
     - ``SHIFT`` 12
     - 15,600 bits
   * - gain in the data
     - ``gain_shift_data`` 3
     - 9,000 bits
   * - baseline in the data
     - ``base_shift_data`` 3
     - 11,000 bits
   * - LMS
     - ``lms_shift`` 8
     - about 50,000 bits
   * - target
     - ``tgt_shift`` 2
     - about 65,000 bits

The LMS and the target must stay at least three times slower than the slowest
class, so they settle on the error that the estimates have already corrected.
The gain and baseline loops see no transition shift at all in the data (see
the front-end chapter), so their speed is set by the drift they must follow.

Expected sample for the equalizer
---------------------------------

The equalizer's timing and LMS errors use the same corrected expected sample,
``floor((X[i] + 512) / 1024)`` in units of 1/64, computed from its tentative
decisions with the estimates of the last ``lts_ddnp_est`` update for its bank.
Without the correction the timing loop and the FIR would absorb part of every
shift as phase or delay, and this loop would not see it. Note that ``v[i]`` and
``K[i]`` need the class of the transition into bit ``i+1``, so the correction
of a bit is available one bit after its decision.

Accuracy study
--------------

We measure the floating-point chain on the four tracking cases (one class at
+0.15 T on a run-1 class, -0.15 T on a run-4+ class, every class shifted, and
the same with a common offset), each over three
40,000-bit sectors at 18.5 dB with every adapted value carried from sector to
sector as a bank does. The loop reads the written bits in place of the
detector's decisions, whose BER is 1e-3 there. The measurement is
``make lts-study``, and its model test runs a short version of each part.
The figures of the estimator-gain and shared-directions subsections were taken
on a channel with 0.02 T of jitter, before the timing loop screened its
tracking terms, and have not been rerun. Those of the design subsection are on
the default channel, which has 0.08 T of jitter, at 20.83 dB.

Estimator gain
~~~~~~~~~~~~~~

At the true bit centres and with no noise, a late shift of a rising transition
into bit ``i`` changes the equalized samples as below, per T of shift. The
central difference of the target has the right sign and rough shape but is
6 % too small in its own direction, and 1.8 % of the response energy lies
outside it. The precursor at ``i-2`` and the tail at ``i+3`` are the largest
parts that the four-tap kernel leaves out.

.. list-table::
   :header-rows: 1

   * - bit
     - i-3
     - i-2
     - i-1
     - i
     - i+1
     - i+2
     - i+3
   * - equalized channel
     - -0.058
     - -0.245
     - 0.923
     - 2.288
     - 1.498
     - 0.218
     - -0.081
   * - central difference
     - 0
     - 0
     - 1.000
     - 2.037
     - 1.441
     - 0.404
     - 0

The estimator's own gain is the estimate over the injected shift, with the
estimate at no shift taken off, for one class at a time with fixed FIR and
target. It was the same within 0.003 at 0.02 T and at 0.15 T, so the loop is
linear over the range.

.. list-table::
   :header-rows: 1

   * - kernel
     - estimator gain, classes 0, 2, 3, 4, 6, 7
     - estimate at no shift
   * - central difference
     - 1.050 to 1.078
     - -0.005 T to +0.002 T
   * - calibrated kernel
     - 1.011 to 1.020
     - -0.006 T to 0 T

The regressor mismatch is therefore real, but it is a 6 % scale error plus a
shape error, not the 20 % that would explain 0.03 T on its own. At 0.15 T it
accounts for 0.008 T to 0.012 T directly, and more through the neighbouring
classes, whose kernels overlap with the wrong shape.

Shared directions
~~~~~~~~~~~~~~~~~

Each loop was then held, one at a time, at the value it converged to over
three sectors of the same channel with no shift, so that it could not take
any part of a shift, while every other loop ran. The timing loop was held at
the channel's own frequency, and its phase from data bit 4,000 on.

With the gain and baseline loops on the preamble only, holding any one loop
still moved the worst class by no more than about 0.01 T. Those two loops
do share directions in the data. Run on every data bit they run away together
with the estimates (the baseline reached 66 ADC LSB and the gain a third of its
value within three sectors). Run only on the quiet bits, where no transition
reaches the sample, they leave the figure where the preamble-only loops had
it. The timing loop cannot be held, because it owns the common phase that the
estimates are measured against.

The decisions also matter. The other loops use the equalizer's tentative
decisions, which are wrong far more often than the detector's, and most often
next to a shifted run-1 transition. Giving them the written bits as well took
the several-class case from 0.023 T to 0.016 T. The timing loop's phase wander
(0.03 T RMS) costs about as much, because the estimates see it on every
transition. Holding the frequency at the channel's own and quartering the
phase gain took the same case to 0.018 T, but a tracking loop slow enough for
that which still follows a frequency offset (shifts 8 and 14) slipped bits in
two of the four cases.

Design
~~~~~~

The design takes the calibrated kernel, runs the gain and baseline loops on
the quiet bits of the data with their own steps, and sets ``SHIFT`` to 12.

We measure it in the floating-point chain with every loop on, over twelve
seeds per case (401 to 412, the same seeds in every case and variant), with
``make lts-study PART=seeds``. Each case runs with the LMS step unbiased, as
the chain has it, and with the drift of the equalizer's floored step added
(``lms_drift``, half an accumulator LSB on every word, as on the low-jitter
channel below). The loop reads the written bits. The table gives the mean
error of each class over the seeds, with its standard deviation over the seeds
in parentheses. No run slipped a bit.

.. list-table:: Class error after three sectors (T), default channel, twelve seeds
   :header-rows: 1

   * - case
     - LMS step
     - runs over 0.02 T
     - worst (class)
     - class 0
     - class 1
     - class 2
     - class 3
     - class 4
     - class 5
     - class 6
     - class 7
   * - single rise run 1
     - unbiased
     - 1 of 12
     - 0.0234 (7)
     - +0.0024 (0.0043)
     - +0.0005 (0.0038)
     - -0.0104 (0.0045)
     - -0.0123 (0.0041)
     - -0.0076 (0.0061)
     - -0.0005 (0.0038)
     - -0.0048 (0.0044)
     - -0.0071 (0.0070)
   * - single rise run 1
     - floored
     - 11 of 12
     - 0.0300 (7)
     - +0.0051 (0.0042)
     - +0.0020 (0.0037)
     - +0.0001 (0.0045)
     - +0.0184 (0.0043)
     - -0.0027 (0.0058)
     - -0.0020 (0.0037)
     - +0.0034 (0.0044)
     - +0.0223 (0.0069)
   * - single fall run 4+
     - unbiased
     - 4 of 12
     - 0.0347 (7)
     - -0.0080 (0.0044)
     - +0.0030 (0.0040)
     - -0.0063 (0.0047)
     - -0.0093 (0.0039)
     - -0.0104 (0.0058)
     - -0.0030 (0.0040)
     - -0.0085 (0.0044)
     - -0.0195 (0.0067)
   * - single fall run 4+
     - floored
     - 8 of 12
     - 0.0261 (3)
     - -0.0030 (0.0041)
     - +0.0029 (0.0038)
     - +0.0025 (0.0045)
     - +0.0193 (0.0041)
     - -0.0055 (0.0054)
     - -0.0029 (0.0038)
     - +0.0012 (0.0046)
     - +0.0133 (0.0065)
   * - several classes
     - unbiased
     - 2 of 12
     - 0.0221 (7)
     - +0.0007 (0.0046)
     - +0.0027 (0.0036)
     - -0.0106 (0.0049)
     - +0.0075 (0.0039)
     - -0.0113 (0.0064)
     - -0.0027 (0.0036)
     - -0.0001 (0.0046)
     - -0.0037 (0.0084)
   * - several classes
     - floored
     - 12 of 12
     - 0.0443 (3)
     - +0.0040 (0.0044)
     - +0.0046 (0.0044)
     - +0.0036 (0.0043)
     - +0.0367 (0.0040)
     - -0.0055 (0.0062)
     - -0.0046 (0.0044)
     - +0.0059 (0.0049)
     - +0.0306 (0.0079)
   * - common offset
     - unbiased
     - 1 of 12
     - 0.0263 (7)
     - -0.0019 (0.0047)
     - +0.0004 (0.0038)
     - -0.0112 (0.0046)
     - -0.0040 (0.0041)
     - -0.0107 (0.0059)
     - -0.0004 (0.0038)
     - -0.0018 (0.0047)
     - -0.0096 (0.0068)
   * - common offset
     - floored
     - 12 of 12
     - 0.0315 (7)
     - +0.0018 (0.0043)
     - +0.0018 (0.0040)
     - -0.0000 (0.0042)
     - +0.0233 (0.0040)
     - -0.0048 (0.0061)
     - -0.0018 (0.0040)
     - +0.0056 (0.0048)
     - +0.0225 (0.0068)

With the unbiased step, 1 to 4 of the 12 runs of each case miss the target,
and the worst run of every case is seed 408 on class 7. No class mean reaches
0.02 T. Classes 2, 4 and 7 read early in every case, by 0.004 T to
0.020 T on average, and class 3 in three of the four.

With the floored step's drift, 8 to 12 of the 12 runs of each case miss, 43
of the 48 in all. The run-4+ classes read late in every case, class 3 by
0.018 T to 0.037 T and class 7 by 0.013 T to 0.031 T on average. On the same
seeds the drift moves classes 3 and 7 by +0.027 T to +0.034 T against the
unbiased step, the run-3 classes by +0.006 T to +0.014 T and the others by
less than 0.006 T.

The standard deviation over the seeds is 0.004 T to 0.008 T for every class
with either step. The misses therefore come from a bias, not from estimator
noise. The default channel misses the target for the same reason as the
low-jitter channel. The floored step's drift reads as a late shift of the
run-4+ classes, about 0.03 T on this channel, and it carries their mean error
past 0.02 T in three of the four cases. Without the drift the same classes
read early by up to 0.020 T on average, and runs still miss.

The variants below test the other explanations on the same seeds. Each cell
gives the runs over 0.02 T and the worst class error after three sectors.

.. list-table:: Runs over 0.02 T of twelve, and the worst class error (T), variants
   :header-rows: 1

   * - variant
     - single rise run 1
     - single fall run 4+
     - several classes
     - common offset
   * - detector's decisions, unbiased
     - 1, 0.0252 (7)
     - 4, 0.0357 (7)
     - 2, 0.0246 (7)
     - 2, 0.0275 (7)
   * - detector's decisions, floored
     - 10, 0.0289 (7)
     - 6, 0.0247 (3)
     - 12, 0.0444 (3)
     - 12, 0.0305 (3)
   * - timing held, floored
     - 10, 0.0341 (3)
     - 6, 0.0335 (3)
     - 12, 0.0526 (3)
     - 12, 0.0390 (3)
   * - LMS held
     - 1, 0.0253 (7)
     - 4, 0.0358 (7)
     - 7, 0.0368 (7)
     - 4, 0.0307 (7)
   * - ``SHIFT`` 13, floored
     - 10, 0.0272 (7)
     - 5, 0.0248 (3)
     - 12, 0.0367 (7)
     - 11, 0.0277 (7)
   * - other loops on the written bits, floored
     - 12, 0.0314 (7)
     - 8, 0.0266 (3)
     - 9, 0.0267 (7)
     - 8, 0.0262 (7)

* Detector's decisions. Each sector is run twice, and the second run's loop
  reads the decisions of the floating-point DDNP detector on the first run's
  samples. The detector adapts its means, predictors and variances as the
  top-level bank does, and its means carry the estimates of the sector's
  start. Against the written bits no class mean moves by more than 0.0012 T
  with either step, and the decision errors are not the cause. The loop as built
  also drops a transition next to a zero LLR, which the detector gives to
  bits whose metric difference is below ``2^llr_shift``. That one-sided
  selection can pull every class towards zero, and it is not modelled here.
* Timing held at the channel's own frequency, and its phase from data bit
  4,000 on. No class mean moves by more than 0.0021 T, so the phase wander of
  the timing loop is not the cause.
* LMS held at the FIR that it converged to over three unshifted sectors,
  which also removes the drift. The class means stay within 0.002 T of the
  unbiased step in the single-class cases and within 0.005 T with a common
  offset. With several classes shifted they read up to 0.016 T earlier
  (classes 3 and 7). The early reading without the drift does not come from
  the LMS taking up the shifts.
* ``SHIFT`` 13 with the floored step. The standard deviation falls to
  0.003 T to 0.006 T, and 5 to 12 of the 12 runs still miss. Every class
  mean that carries less than 0.08 T of shift stays within 0.0021 T. The
  run-4+ classes that carry 0.10 T or more move by up to 0.010 T (class 3
  reads 0.010 T less late with several classes shifted).
* Gain, baseline, timing, LMS and target on the written bits with the floored
  step. With several classes shifted, classes 3 and 7 read 0.018 T and
  0.012 T less late, and with a common offset 0.005 T and 0.004 T. In the
  single-class cases no class moves by more than 0.0031 T. The tentative
  decisions add to the bias where several classes are shifted, and the runs
  still miss.

The design part of ``make lts-study`` holds one loop at a time at the value it
converged to over three unshifted sectors, with the unbiased step and one seed
per case (301 to 304). With one seed per case, its rows carry the spread over
seeds of the first table (0.004 T to 0.008 T per class).

.. list-table:: Worst class error after three sectors (T), design, one seed
   :header-rows: 1

   * - variant
     - single rise run 1
     - single fall run 4+
     - several classes
     - common offset
   * - every loop on
     - 0.0108
     - 0.0172
     - 0.0126
     - 0.0146
   * - LMS held
     - 0.0117
     - 0.0190
     - 0.0267
     - 0.0170
   * - target held
     - 0.0068
     - 0.0158
     - 0.0170
     - 0.0121
   * - gain held
     - 0.0104
     - 0.0168
     - 0.0174
     - 0.0153
   * - baseline held
     - 0.0119
     - 0.0231
     - 0.0210
     - 0.0211
   * - timing frequency held
     - 0.0110
     - 0.0172
     - 0.0126
     - 0.0156
   * - timing held
     - 0.0145
     - 0.0103
     - 0.0141
     - 0.0196
   * - quiet bits from i-1 to i+2
     - 0.0173
     - 0.0178
     - 0.0238
     - 0.0206
   * - ``SHIFT`` 11
     - 0.0163
     - 0.0171
     - 0.0140
     - 0.0165

With the amplitude drifting 5 % and the baseline 0.05 A per sector, running on
across the three sectors, the worst class rose as below
(``make lts-study PART=drift``, unbiased step, the seeds of the table above).
The gain and baseline loops lag by about their time constant times the drift
rate, and the run-1 and run-4+ classes take up the DC and gain error that is
left, as a running mean of the quiet-lane error would not. The drift costs
0.007 T to 0.019 T against the every-loop-on row above, and the figure under
drift is missed in every case.

.. list-table:: Worst class error after three sectors (T), drifting, one seed
   :header-rows: 1

   * - variant
     - single rise run 1
     - single fall run 4+
     - several classes
     - common offset
   * - design
     - 0.0262
     - 0.0245
     - 0.0265
     - 0.0335
   * - gain and baseline on the preamble only
     - 0.1576
     - 0.1630
     - 0.1386
     - 0.1581

At the top level the loop as built misses the tracking target in all four
cases on both channels. The seed runs (``make lts-seeds``) repeat each case
over several seeds, on the default channel at tau 1.001 with every DDNP
adaptation on and in the shipped DDNP configuration, and in a zone at tau 1.3
with every adaptation on, and the README's measured results give their worst
figures. With no shift injected the run-4+ classes read about 0.012 T late,
the sign that the chain's run-4+ classes take with the floored step when
shifts are injected, and the run-1 classes 0.012 T to 0.015 T early.

Low-jitter channel
~~~~~~~~~~~~~~~~~~

With little jitter and noise the estimates are limited by how closely the
equalized response follows the target. We measure the loop on a low-jitter
channel, whose settings are in the test plan, with each zone at its own tau
and calibration.

The equalizer floors its LMS step, which adds half an accumulator LSB to
every adapted tap on every word. In the floating-point chain the same bias
(``lms_drift``) leaves the worst class at 0.028 T to 0.034 T in the four
cases, always on class 7, where an unbiased step leaves it under 0.009 T. The
table gives the worst of four runs, one seed at each of tau 1.05, 1.2, 1.35
and 1.5 (``make lts-study PART=low_jitter``). A run-4+ class reads a tail of
the equalized response at bit ``i-3`` and older as a shift, because every bit
of its run has the same level. The taps themselves were not measured, so it is
not shown that the drift acts through such a tail.

.. list-table:: Worst class error after three sectors (T), low-jitter channel, floating-point chain
   :header-rows: 1

   * - LMS step
     - single rise run 1
     - single fall run 4+
     - several classes
     - common offset
   * - unbiased
     - 0.0087
     - 0.0077
     - 0.0077
     - 0.0078
   * - floored, as in the design
     - 0.0277 (class 7)
     - 0.0285 (class 7)
     - 0.0339 (class 7)
     - 0.0302 (class 7)

The design misses the tracking target on this channel in all four cases, and
class 7 reads late in every case. The README's measured results give the worst
figures of the seed runs (``make lts-seeds``), whose taus the test plan lists.

A rounded step removes the drift but is not a mend on its own. In a copy of
the RTL with the step rounded, which the project does not keep, the top-level
tests met the target on this
channel, but on the default channel they read the run-4+ classes early by more
than 0.02 T, and the front-end drift test missed its gain bound. The chain
points the same way, because with an unbiased step the default channel's
classes 2, 4 and 7 read early (see Design above). The step stays floored.

Sync mark
~~~~~~~~~

A sync search on the equalizer's tentative decisions closes some sectors with
``no_sync`` at 0.15 T, because one slicer error there spreads through the
decision feedback (g1 is about 1).
Of 200 sectors at 18.5 dB, the tentative decisions missed the mark by more
than two bits in 6 with no shift, 23 with +0.15 T and 22 with -0.15 T on
class 0, and 28 with the several-class shifts. Sliced with the mark's own bits
as the feedback, no sector had more than two errors, so the timing recovery
chapter specifies that search. In the top-level LTS runs it finds the mark in
every sector.
