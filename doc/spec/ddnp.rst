DDNP branch metrics
===================

``swr_ddnp`` computes the detector's branch metrics from a data-dependent
noise-predictive table. Each of the six detector engines has its own lane, which
takes one radix-4 step per cycle and returns its 64 metrics exactly
``SWR_BM_LAT`` = 6 cycles later. The lanes read the table from flops. There is one
working copy of the table for each bank, and every request reads the copy named
by its own bank tag. The unit also adapts the residual means, the predictors and
the inverse variances from the detector's final decisions, and writes the table
to the save buffer at the end of a sector.

The bits of a branch are written as a 5-bit pattern ``p``. Bit 4 of ``p`` is the
oldest bit ``b[k-4]`` and bit 0 the newest ``b[k]``. A bit value of 1 is the NRZ
symbol +1 and a value of 0 is -1, so ``a[q] = 2 p[q] - 1``.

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
   * - ``det_ddnp_bm_req[e]``
     - in
     - ``swr_bm_req_t``
     - one radix-4 step of engine ``e``, ``e`` = 0 to 5
   * - ``ddnp_det_bm[e]``
     - out
     - ``swr_bm_set_t``
     - its 64 metrics, 6 cycles after the request
   * - ``det_dec_word``
     - in
     - ``swr_dec_word_t``
     - decisions, LLRs and the bits' equalized samples, in bit order
   * - ``eq_ddnp_tgt``
     - in
     - ``swr_tgt_upd_t``
     - tagged target update (``g1``, ``g2``)
   * - ``lts_ddnp_est``
     - in
     - ``swr_lts_upd_t``
     - tagged update of the eight LTS class estimates
   * - ``ddnp_cfg_snap_hdr``
     - out
     - ``swr_snap_hdr_t``
     - save-buffer write, ``valid`` for one cycle
   * - ``ddnp_cfg_snap``
     - out
     - ``swr_ddnp_snap_t``
     - the table written, valid with the header
   * - ``ddnp_cfg_done``
     - out
     - ``swr_close_t``
     - a close has passed the adaptation, with its bank, for the register
       block's open-sector count (see the register chapter)

The lane registers the request as it arrives and starts on it in the next
cycle. The metric set is defined only in the cycle 6 cycles after a request with
``valid`` set.

Formats
-------

All arithmetic is on two's complement integers. A value is given as its integer
code, and the table below gives the real value of one LSB. ``floor(x / 2^n)`` is
an arithmetic right shift, and "rounded" always means ``floor((x + 2^(n-1)) / 2^n)``.

.. list-table::
   :header-rows: 1

   * - quantity
     - code
     - LSB
     - source
   * - ``y``
     - signed 8
     - 1/16 target unit
     - equalized sample
   * - ``g1``, ``g2``
     - signed 10
     - 1/256
     - target taps as the equalizer holds them, ``g0`` = 1
   * - ``w1``, ``w2``
     - signed 8
     - 1/128
     - predictor taps, entry fields
   * - ``m0``, ``m1``, ``m2``
     - signed 8
     - 1/64 target unit
     - adapted residual means, entry fields
   * - ``ivar``
     - unsigned 8
     - 1/8 per target unit squared
     - inverse variance, entry field
   * - ``lvar``
     - unsigned 8
     - 1/16 metric unit
     - log-variance term, entry field
   * - ``est[c]``
     - signed 8
     - 1/256 T
     - LTS class estimates, positive is late
   * - ``M0``, ``M1``, ``M2``
     - signed 10
     - 1/64 target unit
     - effective means of ``y[k]``, ``y[k-1]``, ``y[k-2]``
   * - ``c``
     - signed 12
     - 1/64 target unit
     - whitened mean
   * - ``e``
     - -127 to 127
     - 1/16 target unit
     - whitened error
   * - radix-2 metric
     - unsigned 10
     - 1/16 metric unit
     - saturated at 1,023
   * - radix-4 metric
     - unsigned 11
     - 1/16 metric unit
     - sum of two radix-2 metrics

With ``ivar`` = 8 (1.0) and ``lvar`` = 0 the metric is the squared error in units
of 1/16 of a target unit squared, so a branch saturates at an error of 8.

Branch metric
-------------

The radix-2 metric of pattern ``p`` on the samples ``y0 = y[k]``, ``y1 = y[k-1]``
and ``y2 = y[k-2]`` is

.. code-block:: text

   E    = 128 y0 - w1(p) y1 - w2(p) y2 - 32 c(p)
   e    = min(127, max(-127, floor((E + 64) / 128)))
   bm2  = min(1023, floor((e^2 ivar(p) + 64) / 128) + lvar(p))

which is ``e(p) = (y0 - M0) - w1 (y1 - M1) - w2 (y2 - M2)`` and
``BM(p) = e(p)^2 ivar(p) + lvar(p)`` with the means folded into ``c(p)``. The
error is clamped to a symmetric range, so its magnitude fits 7 bits.

A request carries ``y[0]`` = ``y[k-2]`` up to ``y[3]`` = ``y[k+1]``. Metric ``i``
of the set (``i = {state, bit k, bit k+1}``, with ``i[5]`` the oldest state bit)
is

.. code-block:: text

   bm4[i] = (zero_info[0] ? 0 : bm2(p = i[5:1], y0 = y[2], y1 = y[1], y2 = y[0]))
          + (zero_info[1] ? 0 : bm2(p = i[4:0], y0 = y[3], y1 = y[2], y2 = y[1]))

Table construction
------------------

The lanes read five values per pattern from the working copy: ``w1``, ``w2``,
``c``, ``ivar`` and ``lvar``. ``w1``, ``w2``, ``ivar`` and ``lvar`` are the entry's
own fields. ``c`` is built from the effective means, and each mean is the sum of
three parts, each owned by one loop: the ideal mean from the target (equalizer),
the transition-shift correction (LTS loop) and the adapted residual (this unit).

Transition-shift part
~~~~~~~~~~~~~~~~~~~~~

A transition shifted by ``delta`` (in T, positive is late) changes the samples
around it by ``-s delta (g[n] + g[n+1])``, where ``s`` is +1 for a rising and -1
for a falling transition, ``n`` counts bits from the first bit after the
transition (``n`` = -1 to 2) and ``g[-1] = g[3] = 0``. This is the central
difference of the target's transition response. It is the same as moving the NRZ
level of each of the two bits next to the transition by ``-s delta``, so we apply
the shifts to the symbols and then the target.

Let ``E[q]`` be the signed shift of the transition into bit ``k-q``, between
pattern bits ``p[q+1]`` and ``p[q]``, for ``q`` = 0 to 3. It is zero when the two
bits are equal. Otherwise

.. code-block:: text

   s    = a[q]                          (+1 rising, -1 falling)
   pol  = 1 - p[q]                      (0 rising, 1 falling)
   E[q] = s * sum over r of W[r] est[4 pol + r - 1]       (LSB 1/2048 T)

with weights ``W[r]`` in eighths over the run classes ``r`` = 1, 2, 3 and 4+.
The run before the transition is counted from ``p[q+1]`` towards ``p[4]``. Let
``r0`` be the number of bits equal to ``p[q+1]`` in that run within the pattern.
If the run ends inside the pattern, or ``r0`` is 4, the class is known and
``W[min(r0, 4)]`` = 8. If the run reaches ``p[4]`` with ``r0`` below 4, the
pattern cannot tell the classes apart, and the weights are those of equiprobable
older bits:

.. list-table::
   :header-rows: 1

   * - run seen
     - W[1]
     - W[2]
     - W[3]
     - W[4+]
   * - 1, reaches ``p[4]`` (``q`` = 3)
     - 4
     - 2
     - 1
     - 1
   * - 2, reaches ``p[4]`` (``q`` = 2)
     - 0
     - 4
     - 2
     - 2
   * - 3, reaches ``p[4]`` (``q`` = 1)
     - 0
     - 0
     - 4
     - 4

For example, pattern 0,0,0,1,1 (oldest first) has a rising transition into bit
``k-1`` after at least three zeros, so ``E[1] = 4 est[2] + 4 est[3]``. The
transitions into ``b[k+1]`` and into ``b[k-4]`` need a bit outside the pattern to
exist at all, and are left out (``E[-1] = E[4] = 0``). The residual mean absorbs
what is left.

Effective means and whitened mean
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   v[q] = 2048 a[q] - E[q] - E[q-1]                       q = 0..4, LSB 1/2048
   X[j] = 256 v[j] + g1 v[j+1] + g2 v[j+2]                j = 0..2, LSB 2^-19
   M[j] = sat10(floor((X[j] + 4096) / 8192) + m_j(p))     LSB 1/64
   C    = 128 M[0] - w1(p) M[1] - w2(p) M[2]              LSB 2^-13
   c(p) = floor((C + 64) / 128)                           LSB 1/64

``sat10`` saturates to -512 and 511. ``c`` cannot overflow 12 bits, because each
mean is below 8 and each predictor tap at most 1 in magnitude. With ``est`` at
zero, ``M[j]`` is the ideal target output ``a[j] + g1 a[j+1] + g2 a[j+2]`` plus
the residual.

The working table also keeps ``M[0]`` to ``M[2]`` of every pattern for the
adaptation. The model builds the same table from the same inputs, and the unit
test compares the metrics of every pattern against it.

Working copies and updates
--------------------------

Each copy keeps its own inputs: the 32 entries, the target ``g1``, ``g2``, the
eight class estimates and the bank's DDNP control word. Each entry of a copy
also holds a 3-bit fraction below ``ivar`` for the adaptation, which the
builder does not read. A table builder turns the inputs of one copy into its
working table. It takes four patterns a cycle
through a five-stage pipeline into a shadow table. The target and the estimates
are taken once, as they stand at the start of the build's first cycle, and the
entries of four patterns are read in that cycle and in each of the next seven,
as they stand at the start of the cycle. A boundary during a build therefore
never gives a table built from two sets of estimates. It changes only the copy's
inputs, and the copy is built again. Twelve cycles after the build
starts, the shadow replaces the working table in two steps that follow the lane
pipeline: ``w1``, ``w2``, the means and ``c`` first, and ``ivar`` and ``lvar`` two
cycles later. A request issued 12 or more cycles after the build started sees
the new table in every field, and an earlier request sees the old table in every
field. A request never sees a mix. The builder is free again 16 cycles after a
start, so the next build starts 17 cycles after the one before it at the
earliest.

Loading
~~~~~~~

A copy is loaded when a word with ``valid`` and ``bank_load`` set appears on
``eq_det_ctl``, which is the word that enters the detector's framer. In that cycle
the copy of the word's tag takes the entries and control word from
``cfg_banks[tag].ddnp``, the target from ``cfg_banks[tag].eq.tgt`` and the
estimates from ``cfg_banks[tag].lts.est``, and the fraction of every entry is set
to 4. Updates still pending for that bank are dropped, and so are the adaptation
steps of that bank still in flight. For a load word in cycle ``L`` these are the
steps of the bank's decision words in cycles ``L-6`` to ``L``, which would land
at the end of cycles ``L`` to ``L+6``. The build of the copy starts in the next
cycle and aborts any build that has not reached its swap, which is queued again. A swap under way is finished
first, which delays the start by up to 3 cycles. Requests on that bank therefore
see the loaded table when they are issued 13 or more cycles after the load word,
and always from 16 cycles. The first data window of the sector cannot start
earlier, because the preamble alone puts 24 words between the load word and data
bit 0.

The loaded copy is normally idle at that point. A bank only becomes active
again after its previous sectors have closed at the merge, and the unit's
adaptation finishes a word 7 cycles after it leaves the merge. Bank 0 after
reset is the exception. A sector that starts with no active bank runs on bank 0
with ``bank_miss``, and the load word of a later sector on bank 0 can arrive
while such sectors are still in the detector. Their steps in flight at the load
are dropped, but their later decision words step the loaded copy, and their
requests read its table once the build has swapped.

Tagged updates
~~~~~~~~~~~~~~

``eq_ddnp_tgt`` and ``lts_ddnp_est`` are held as the latest pending update of each
bank. An update is pending from the cycle after it arrives, so one that arrives
in the cycle of a boundary waits for the next boundary. Adaptation writes its
bank's entries directly. It marks the copy as changed when a step changes the
integer ``ivar``, a mean or a tap of an entry, and not when it changes only
fractions or is held at a limit. None of these reach the working table before a
window boundary of the decision stream.

A window ends with a decision word that is either the sector's close or the 16th
data word (``valid`` set, ``empty`` clear) since the last window ended. Its
boundary is the cycle 7 cycles after that word, when the adaptation of the word
has landed. At a boundary the pending target and estimates of each bank move into
the copy's inputs, and every copy with a change is queued for a build. Queued
builds run one at a time, lowest bank first, and a build queued by a boundary
starts 9 cycles after the word that ended the window when the builder is free. A
copy that changes again during its build is queued again at the next boundary.

Adaptation
----------

The unit adapts the entries of a word's bank from every data word of the
decision stream. In word ``w`` of a sector (counted from 0 at the sector's first
data word), lane ``l`` = 0 to 7 carries bit ``k = 8w + l`` of the sector. The bits
``b[k-4]`` to ``b[k]`` form the bit's pattern, and its samples are the ``y``
returned with bits ``k``, ``k-1`` and ``k-2``. A bit is skipped when ``k`` is below
4, or when the LLR of bit ``k``, ``k-1`` or ``k-2`` is zero, because such a bit
may have been decided without its sample. Bits of an earlier word come from the
previous data word, which is cleared at every close.

Each bit computes its error from ``M[j]`` of its own pattern in the working table
of the word's bank, and from ``w1``, ``w2`` and ``ivar`` of that pattern's entry
in the copy:

.. code-block:: text

   n[j] = 4 y[k-j] - M[j]                         LSB 1/64
   e13  = 128 n[0] - w1 n[1] - w2 n[2]            LSB 2^-13
   e6   = sat12(floor((e13 + 64) / 128))          LSB 1/64
   q    = e6^2 ivar                               LSB 2^-15

``sign`` below is -1, 0 or +1, and 14,906 is 0.4549 in units of ``2^-15``, the
median of a squared unit Gaussian. ``ivar`` therefore settles at the inverse of
the error variance for Gaussian noise while no step needs a divide.

Inverse variance
~~~~~~~~~~~~~~~~

Every entry has a 3-bit fraction ``frac`` below ``ivar``, and the variance step
works on

.. code-block:: text

   ivar_fine = 8 ivar + frac                      11 bits, LSB 1/64 per target unit squared

The fraction is internal to the copy and is not in the bank, the save buffer or
the register map. A load sets it to 4 (half an ``ivar`` LSB), and a snapshot
writes ``ivar`` alone. The table's metric and ``lvar`` use the integer ``ivar`` only.

Every bit of the word votes. The vote ``v`` of a bit is +1 when ``q`` is below
14,906, -1 when it is above and 0 when the bit is skipped. ``q`` never equals
14,906, because 14,906 = 2 x 29 x 257 has no square factor and ``ivar`` is at
most 255. For each pattern ``p`` the votes of the word's bits with that pattern
are summed into ``S[p]``, from -8 to +8. When ``VAR_EN`` is set, the word's
variance gate is open and ``S[p]`` is not zero, the entry of ``p`` is written:

.. code-block:: text

   ivar_fine = min(2047, max(8, ivar_fine + S[p]))
   ivar      = floor(ivar_fine / 8)
   frac      = ivar_fine mod 8

If the integer ``ivar`` has changed, ``lvar`` is recomputed from it (see
Log-variance below). Otherwise only the fraction changes, and ``lvar`` keeps its
value. A word with the gate closed, or a pattern whose sum is zero, leaves the
entry as it is. A loaded ``ivar`` of 0 therefore gives ``ivar_fine`` = 4, which
stays until the first step writes the entry and moves it to at least 8.

Means and predictors
~~~~~~~~~~~~~~~~~~~~

Means and predictors take one bit of every data word, the bit of lane
``l = w mod 8``, under the same skip rule. When the mean gate opens, the bit's
entry takes sign-sign steps of one LSB:

* Means, when ``MEAN_EN`` is set: ``m_j += sign(n[j])`` for ``j`` = 0, 1 and 2.
* Predictors, when ``PRED_EN`` is set: ``w_i += sign(e13) sign(n[i])`` for ``i`` =
  1 and 2.

The means and taps saturate to their signed 8-bit range.

Gates
~~~~~

The gates come from a 32-bit Fibonacci LFSR with the taps 32, 22, 2 and 1, set to
1 at reset and shifted towards bit 31 once for every data word, skipped bits
included. A word's gates read the LFSR before its own shift. The mean gate opens
when the ``MEAN_SHIFT`` lowest bits of the LFSR are all zero, and the variance gate
when the ``VAR_SHIFT`` bits from bit 16 up are all zero. A shift of 0 always opens
the gate. The variance gate opens or closes all eight votes of a word together,
and the mean gate applies to the word's one mean and predictor bit.

Cycles
~~~~~~

For a decision word in cycle ``m``:

.. list-table::
   :header-rows: 1

   * - cycle
     - what is read or written
   * - ``m``
     - the LFSR and the copy's control word (enables and shifts)
   * - ``m+1``
     - ``M[j]`` from the working table, ``w1``, ``w2`` and ``ivar`` from the copy's
       entries, as they stand at the start of the cycle
   * - end of ``m+6``
     - every step of the word, added to the entry as it stands in cycle ``m+6``,
       and the copy's change mark

Every step of a word therefore lands at the end of the sixth cycle after it, and
the variance step and the mean and predictor step of one entry land together.
Because a step is added to the entry as it then stands, steps of one pattern
from words in quick succession all count, even though each read its inputs
before the other landed.

Rate
~~~~

With ``VAR_SHIFT`` at 0 a pattern casts a vote about once every 32 bits. A word
moves ``ivar_fine`` of an entry by at most 8, so ``ivar`` moves by at most one LSB
per word. The mean drift per bit is the same as that of one whole ``ivar`` step
every 256 bits, which is the rate of a rule that steps one bit per word, so
``ivar`` settles in about the same number of bits as under such a rule. The steps
are an eighth as large and eight times as frequent, so the variance of the walk
around the settled value is an eighth, and its spread about a third. Because
``q`` uses the integer ``ivar``, a settled table dithers between the two integers
next to the inverse variance.

With ``MEAN_SHIFT`` at 0 a pattern's means and taps are stepped about once every
256 bits, and need some 100,000 to 200,000 bits to settle from neutral values (on
first-order coloured noise with a tap of 0.5, ``w1`` reached 59 of 64 after
192,000 bits in the unit test). A shift of ``s`` divides both rates by ``2^s``.
The adapted table carries over between sectors of one bank, and firmware keeps
it across head and zone switches through the save buffer.

Log-variance
~~~~~~~~~~~~

The log-variance term is ``16 ln(256 / ivar)``, which is ``-16 ln(ivar)`` plus a
constant common to every pattern. It is computed from the leading one and a table
of eight values:

.. code-block:: text

   L    = position of the leading one of ivar (0 to 7)
   f    = the three bits below the leading one, zero-filled
   lvar = floor(((8 - L) * 355 - T[f] + 16) / 32)
   T    = 0, 60, 114, 163, 208, 249, 287, 322        (round(512 ln(1 + f/8)))

``ivar`` = 8 gives ``lvar`` = 55.

Gain on the HAMR channel
------------------------

The metric is the log-likelihood of a Gaussian autoregressive noise model for
each pattern, and it beats the Euclidean metric wherever the samples follow that
model. On the target's response with noise coloured by (1, 0.5, 0.25) at
sigma 0.3, a fitted table reads 17 errors against 228 for plain Viterbi in
204,800 bits. On the synthetic HAMR channel behind the adapted equalizer,
however, only the variances gain, and only at a jitter of about 0.08 T rms or
more. We measured the floating-point detector against plain Viterbi (target
means, zero predictors, unit variance) with ``python3 dv/model/gen/ddnp_study.py``
on five sectors of 40,960 bits per point. A fitted table takes the means,
predictors and variances of every pattern from the written bits by least
squares.

.. list-table:: Errors in 204,800 bits with fitted tables
   :header-rows: 1

   * - jitter (T rms)
     - SNR (dB)
     - plain Viterbi
     - all fields fitted
     - variances fitted
     - variance ratio
   * - 0.02
     - 18.5
     - 140
     - 252
     - 152
     - 1.16
   * - 0.05
     - 18.5
     - 388
     - 620
     - 376
     - 1.29
   * - 0.08
     - 19.5
     - 598
     - 752
     - 516
     - 1.59
   * - 0.08
     - 20.5
     - 281
     - 311
     - 204
     - 1.66
   * - 0.11
     - 20.5
     - 1,234
     - 1,249
     - 985
     - 2.00

The variance ratio is that of the largest to the smallest pattern variance with
the target's means. We found these reasons for the loss:

* The equalizer and the target are trained together for the least squared error.
  That leaves a precursor in the samples (about 0.12 of ``b[k+1]`` and -0.07 of
  ``b[k+2]`` in ``y[k]`` at 18.5 dB) and a weight of 0.89 instead of 1 on
  ``b[k]``. The pattern cannot see the later bits, and the residual means settle
  on the mean of ``y[k]`` over them, which reads worse than the target's own
  means (197 errors against 140 with the means alone at 0.02 T). Applying the
  pattern one bit later, so that it covers ``b[k+1]``, did not help.
* The adapted target already predicts the equalized noise from the two previous
  samples. The two taps fitted per pattern find little left to whiten and add
  errors (260 against 140 at 0.02 T around the target's means). With the
  equalizer trained at 30 dB and held, so that the target does not take that
  gain, the fitted table reads 602 errors against 1,333 for plain Viterbi at
  0.08 T and 19.5 dB.
* An adaptation that sees one bit of every word sees about 160 bits of each
  pattern per sector. One ``ivar`` step of 1/8 then leaves the settled inverse
  variances some 11 % apart from the fitted ones, which is as large as the
  spread that carries the gain.

The last point shows on the same samples at 0.08 T and 20.5 dB, with only the
variances adapting from a neutral table over two sectors before five are
measured:

.. list-table:: Errors in 204,800 bits, variances adapting
   :header-rows: 1

   * - adaptation
     - DDNP
     - plain Viterbi
   * - one bit per word, step 1/8 (the unit's earlier rule)
     - 266
     - 265
   * - one bit per word, step 1/64
     - 245
     - 265
   * - every bit, step 1/8
     - 234
     - 265
   * - every bit, step 1/64 (this unit)
     - 222
     - 267
   * - variances fitted on the same samples
     - 217
     - 272

At 0.02 T and 18.834 dB the same runs give 113 errors against 96 with the
earlier rule, 91 against 94 with every bit and a step of 1/64, and 95 against 103 with the
variances fitted. With means, predictors and variances adapting, the reader
loses at every jitter we tried (201 errors against 92 at 0.02 T and 18.834 dB,
and 420 against 267 at 0.08 T and 20.5 dB). Adapting every bit with the finer
step makes that worse (566 against 265), because the means then come closer to
the pattern means that lose.

The unit therefore adapts the variances on every bit with a step of 1/64, and
the shipped configuration (the recommended start values in the register
chapter) sets ``VAR_EN`` and clears ``MEAN_EN`` and ``PRED_EN``, with the
residual means and taps of every entry at zero. The transition-shift part of
each mean still follows the LTS loop. Mean and predictor adaptation stay in the
unit with their rules unchanged, but on this channel they cost errors for the
reasons above, so the shipped detector does not use its predictors. The
variances gain only at a jitter of about 0.08 T or more.

Runs of one study point are noisy, so we repeated the variance-only reader at
0.08 T and 20.5 dB on two seeds with ten measured sectors each
(``ddnp_study.py --adaptive --every-bit --jitter 0.08 --snr 20.5 --sectors 10``
with ``--ivar-step`` 0.125 or 0.015625 and ``--seed`` 41 or 42):

.. list-table:: Errors in 409,600 bits, variances adapting on every bit
   :header-rows: 1

   * - seed
     - step 1/8
     - step 1/64
     - plain Viterbi, same samples
   * - 41
     - 471
     - 450
     - 627 to 628
   * - 42
     - 1,735
     - 1,217
     - 1,356 to 2,004

The second seed has sectors where the chain's timing loop slipped, which moves
plain Viterbi by a third between runs. A longer run at 20.83 dB (three settling
and twenty measured sectors, 819,200 bits, seed 41) read 710 errors with the
step of 1/64 against 758 with the earlier one-lane rule and a step of 1/8, and
959 and 976 for plain Viterbi. The finer step therefore gains only a few
percent in errors. We keep it because it cuts the walk of a settled ``ivar``
around its value to about a third.

Snapshot
--------

When the decision word that closes a sector has ``snap_en`` set, the unit writes
the 32 entries of the word's bank to ``ddnp_cfg_snap``. For a close word in
cycle ``m``, ``ddnp_cfg_snap_hdr`` is valid for one cycle in cycle ``m+8``, and the
entries are those of the copy as they stand at the end of cycle ``m+6``. The
header carries the sector number from ``ctl.seq`` and the bank. Each entry
carries the integer ``ivar`` without its fraction, and its reserved byte is zero.

The close word carries no bits, so the sector's last data word is in cycle
``m-1`` at the latest, and its steps land at the end of ``m+5``. The next sector
on the same bank can start its word 0 in cycle ``m+1``. Its first steps land at
the end of ``m+7`` and are not in the snapshot.

Reset
-----

Reset clears the valid bits of the lanes, the build schedule and the builder,
the pending updates, the window count, the adaptation history and pipeline,
and the LFSR. The table copies, their inputs and the fractions are not reset, and a reset during a swap can leave
a copy half replaced. The stream rules put ``bank_load`` on the first sector
after reset, so every bank is loaded again before a request uses it. A load word
is taken in the first cycle after reset.

Pipeline and area
-----------------

Every multiply is registered on its own. The lane pipeline is:

.. list-table::
   :header-rows: 1

   * - stage
     - work
     - read from the working copy
   * - 1
     - request register
     -
   * - 2
     - digit products of ``w1 y1`` and ``w2 y2`` for all 64 terms, two for
       each product
     - ``w1``, ``w2``, and ``c`` registered for stage 3
   * - 3
     - six-operand sum, rounding and clamp to ``e``
     -
   * - 4
     - ``e^2`` on the 7-bit magnitude
     - ``ivar`` and ``lvar``, registered for stage 5
   * - 5
     - ``e^2 ivar``, 14 by 8 bits, with ``lvar`` and the rounding constant
       added in, left as a carry-save pair
     -
   * - 6
     - sum of the pair, saturation and the radix-4 sum, into the output
       register
     -

A lane has 64 radix-2 terms, 32 patterns for bit ``k`` and 32 for bit ``k+1``. We
share what does not depend on the pattern or the bit:

* The means and both predictor products of the means are folded into ``c`` once
  per build of a copy, instead of in each lane for each request.
* The products with ``y`` use radix-16 recoding of the 8-bit tap. The multiples
  1 to 8 of ``y[0]``, ``y[1]`` and ``y[2]`` and their negations are formed once
  per step and shared by the 32 patterns and by both bits, so each product is
  two multiple selects, whose add is left to the error sum of stage 3. The
  digits are decoded into sign and magnitude from the table of every bank, and
  the registered bank, also held one-hot, selects the decoded digits.
* The table fields are read once per copy for all six lanes.

The multiplies that remain per term are the 7-bit square and the 14 by 8 product
with ``ivar``. For the six lanes that is 384 squarers, 384 multipliers of 14 by 8
bits and 768 recoded products, with about 115 pipeline flops per term. The three
working copies, their inputs and the shadow table hold about 15,000 flops. The
builder forms 24 products of 10 by 14 bits as radix-4 digit rows and 8 products
of 8 by 10 bits.

We synthesized the unit alone at the slow corner with ``make synth
SYNTH_TOP=swr_ddnp``, which puts the top-level port delays on its ports:

.. list-table::
   :header-rows: 1

   * - part
     - cells
     - area (um2)
   * - six lanes
     - 490,434
     - 64,013.6
   * - table builder
     - 23,198
     - 3,504.4
   * - adaptation
     - 4,861
     - 704.0
   * - copies, schedule and snapshot
     - 52,124
     - 7,850.7
   * - whole unit (67,729 registers)
     - 570,617
     - 76,072.6

With ideal clocks the lanes meet the 2,083 ps clock by 130.0 ps (the radix-4
sum of stage 6) and the builder by 34.5 ps (the shifted levels of B0). By the
layout estimate the latest lane path, from the registered samples to the digit
products, meets it by 88.3 ps, and the builder's shifted levels by 2.1 ps. In
the same run the unit as a whole missed it in the adaptation (-163.8 ps with
ideal clocks, -122 ps by the estimate) and in the adaptation's write into the
copies (-73.2 ps with ideal clocks).

Settling
--------

A head's bank may start from the recommended start values of the register
chapter (predictors and residual means zero, ``ivar`` 8, ``lvar`` 55, only
``VAR_EN`` set) with the LTS loop on from zero estimates. The accuracy figure
then holds from the fourth 40,960-bit sector of that head on, so three sectors
may pass before the measured ones. From these values the floating-point
reference's median inverse variance reads about 6.9, 8.4 and 8.8 per target
unit squared after sectors 1 to 3, and then stays between 8.8 and 9.4 on the
default channel. The floating-point reference of that figure
adapts by the same rules from the same start, so the figure does not show how
far the table has settled by then. The first sector after a head or zone
switch meets it with no settling, when its bank holds the DDNP entries and LTS
estimates of that head's last save buffer.
