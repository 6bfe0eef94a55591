Timing recovery
===============

Timing recovery resamples the front end's sample stream onto the bit grid. An
NCO places the bit instants, eight interpolators compute the samples at the
oldest eight pending instants of each sample word, and a packer forms 8-bit words
for the equalizer. A second-order loop with a Mueller-Muller detector keeps the
instants on the bit centres. On the preamble the unit acquires phase and
frequency from the incoming samples, and after the preamble it tracks on the error
that the equalizer returns. The unit also finds the sync mark in the returned
tentative decisions and places the preamble, data-end and close markers.

With every loop gain at zero the unit runs at the bank's tau from a zero phase,
and its output depends only on the input words. The rules below are written so
that a model reproduces it exactly in that mode.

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
   * - ``fe_itr_word``
     - in
     - ``swr_x_word_t``
     - corrected samples on the sample grid
   * - ``eq_loop_fb``
     - in
     - ``swr_fb_word_t``
     - returned y, tentative decisions and error
   * - ``cfg_banks``
     - in
     - ``swr_banks_t``
     - the three parameter banks
   * - ``itr_eq_word``
     - out
     - ``swr_z_word_t``
     - bit-grid samples, at most one word a cycle
   * - ``itr_det_sync``
     - out
     - ``swr_sync_pos_t``
     - data-start position, valid for one cycle
   * - ``itr_fmt_sync_found``
     - out
     - ``logic``
     - one-cycle pulse, in the cycle of ``itr_det_sync.valid``
   * - ``itr_cfg_snap_hdr``
     - out
     - ``swr_snap_hdr_t``
     - save-buffer write, one cycle
   * - ``itr_cfg_snap``
     - out
     - ``swr_itr_snap_t``
     - loop integrator for that write

Every value below is a two's complement integer unless it is called unsigned.
``>>>`` is an arithmetic shift right (floor), ``sat(v, w)`` clips to the signed
range of ``w`` bits, and ``rha(v)`` rounds a real number half away from zero.
Cycle numbers count clock edges. "At the end of cycle c" means the register is
written at the edge that closes cycle c.

Parameters
----------

A word with ``sos`` and ``bank_load`` loads the parameter registers from
``cfg_banks[bank]`` at the end of its input cycle. Nothing is reloaded on a
sector without ``bank_load``.

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - ``itr.tau``
     - nominal T/Ts, unsigned, 2^-30 (``tau30``). Must lie in [1.0, 2.0). A bit
       rate 1,000 ppm above nominal needs tau of 1.002 or more (see Lock at the
       operating point).
   * - ``itr.acq_kp_shift``, ``itr.acq_ki_shift``
     - preamble loop gains. A nonzero ``acq_kp_shift`` also enables the
       feed-forward load and the frequency refinement.
   * - ``itr.trk_kp_shift``, ``itr.trk_ki_shift``
     - tracking loop gains
   * - ``itr.sync_pattern``, ``itr.sync_len``, ``itr.sync_max_err``,
       ``itr.sync_window``
     - sync-mark search, ``sync_len`` from 1 to 32
   * - ``eq.tgt``
     - target (g1, g2) of the sync-mark slicer
   * - ``det.data_words``
     - data length L = 8 * ``data_words`` bits, from 16 to 5,120 words

A shift of zero switches its loop path off. The loops are frozen when all four
shifts are zero.

Interpolation table
-------------------

The table has 64 phases of 6 taps. Phase p stands for the fraction
``mu_p = (p + 0.5) / 64``, and tap i (0 to 5) multiplies the sample at offset
``i - 2`` from the instant's base sample. We start from a Kaiser-windowed sinc
with beta = 3 and a half width of 3 samples,

``k(x) = sinc(x) * I0(3 * sqrt(1 - (x/3)^2)) / I0(3)`` for ``|x| < 3``, else 0,

with ``sinc(x) = sin(pi x) / (pi x)`` and I0 the modified Bessel function of
order zero. For phase p:

1. ``h_i = k(i - 2 - mu_p)`` for i = 0 to 5, computed in double precision.
2. ``h_i = h_i / (h_0 + ... + h_5)``, so the row sums to one.
3. ``c_i = rha(1024 * h_i)``, a signed 12-bit code (2^-10).
4. The tap with the largest ``h_i`` (tap 2 for p < 32, tap 3 otherwise) gets
   ``1024 - (c_0 + ... + c_5)`` added, so that every row sums to exactly 1024.

No product ``1024 * h_i`` lies within 10^-6 of a rounding boundary, so any
double-precision implementation gives the same codes. The table is generated
into ``rtl/swr_itr_taps.sv`` by ``rtl/gen/swr_itr_taps.py``.

Samples and history
-------------------

Only sample words of the sector enter the datapath: words with ``valid`` set and
``empty``, ``servo`` and ``abort`` clear, from the sector's ``sos`` word on, while
the sector is open. The sample history holds the three newest of these words, W-2,
W-1 and W (W newest), with their erasure flags. Index n of the history runs from
-8 to 15, where index 0 is sample 0 of W-1. At a zero-phase start the history is
cleared to zero, so the first instants read zero samples before the sector's
first sample.

NCO
---

Positions are in units of 2^-24 sample (NCO units), relative to sample 0 of
W-1. The NCO state is

* ``P``, the position of the oldest pending instant, s30,
* ``D``, the phase correction waiting for the next decision, s27, saturated,
* ``freq``, the loop integrator, s24 in 2^-30 sample per bit, held by
  ``fsat`` in [max(-2^23, 2^30 - tau30), 2^23 - 1]. The lower bound keeps
  tau + freq at one sample per bit or more, which every zone's true tau is,
  so a frequency error can never make the carry grow on its own. From the
  cycle after a ``bank_load`` word the bound is that of the newly loaded
  ``tau30``, whatever tau the sector before ran on,
* ``tau_n = (tau30 + freq) >>> 6``, the step in NCO units, and ``J_j = j * tau_n``
  for j = 0 to 8.

A word on ``fe_itr_word`` in cycle c enters the history at the end of c, and
the decision for W-1 is made in cycle c+1. For j = 0 to 8,

``t_j = P + D + J_j``.

Instant j is due when ``t_j < 8 * 2^24``. With ``n`` the number of due instants,
``count = min(n, 8)`` instants are computed, j = 0 to count-1. Instant j has the
base sample ``b_j = t_j >>> 24`` (-1 to 7, except in an overrunning decision,
whose bits are undefined and close the sector with ``itr_overrun``) and the
phase ``p_j = (t_j >>> 18) & 63``. At the end of the decision cycle

* ``P = t_count - 8 * 2^24``,
* ``D`` takes the corrections that arrive in that cycle, or zero (see Loop),
* ``tau_n`` and ``J_j`` are written as defined above, from the ``freq`` held in
  that cycle and the ``tau_n`` held in that cycle respectively.

``tau_n`` and ``J_j`` change only at decisions, so a change of ``freq`` reaches
``J_j`` at the second decision after it and is used from the third. A due
instant that is not computed (n = 9) carries over: ``P`` is then negative and the
instant is computed at the next decision from W-2 of that decision's history. If
``P < -2^24`` after a decision, the carry has grown beyond one instant. That is
an ITR overrun (see Close).

A zero-phase start sets ``P = 0``, ``D = 0``, ``freq = 0``, ``tau_n = tau30 >>> 6``,
``J_j = j * tau_n``, and clears the history and the bit counters. It takes place
on the sector's ``sos`` word and on the first sample word after a servo gate in
the preamble (see Servo gate). The first decision is then made when the second
sample word arrives.

Interpolators
-------------

Interpolator j computes instant j of a decision from the history of that
decision:

``acc_j = c_0(p_j) * x(b_j - 2) + ... + c_5(p_j) * x(b_j + 3)`` (s21),

``z_j = sat((acc_j + 512) >>> 10, 8)``.

The erasure flag of instant j is the OR of the flags of samples ``b_j`` and
``b_j + 1``. For a decision in cycle d the samples and codes are selected in
d+1, the products registered at the end of d+2, the sums of taps 0-2 and 3-5 at
the end of d+3, and z at the end of d+4.

Packer
------

The packer holds up to 15 bits. In cycle d+5 the computed instants of the
decision of cycle d are appended in order, and if 8 or more bits are held, the
oldest 8 form a word, lane 0 oldest. Each formed word enters a three-entry output
queue, which puts one word a cycle on ``itr_eq_word``. A word formed in cycle
d+5 is on the port in cycle d+6 when the queue is empty, which it always is
outside the close rules below. From a sample word at the input to its last bit
on the port the latency is 8 cycles, counting the look-ahead word.

Bits of a sector are numbered from 0 in the order they enter the packer. Word w
(0-based, counting only words with samples) holds bits 8w to 8w+7. A sector's
first word on ``itr_eq_word`` is a control-only word with ``sos`` and the
sector's ``bank_load``. It goes through the decision pipeline like a decision,
so for an ``sos`` word at the input in cycle c it enters the queue in cycle c+6,
behind every word of the previous sector. The ``sos`` word's own samples, if it
has any, are the sector's first sample word.

Output control
--------------

Every word of a sector carries the sector's ``bank``, ``seq``, ``snap_en``, and
a status that holds ``bank_miss`` and the status bits of earlier close events.
A close event's own bit first appears on its close word, so the status is
complete there, and a full word formed in the same flush cycle does not carry
it. ``servo`` and ``abort`` are
clear on every output word, and ``erase`` holds the instants' erasure flags
(zero for padding and control-only words).

* ``preamble`` is set on every word with samples that is on ``itr_eq_word`` no
  later than the cycle in which ``itr_det_sync.valid`` is set, and clear after
  it. It is clear on control-only words. The sync decision trails the
  word that holds data bit 0 by about 13 words at one word a cycle, so those
  data words are still marked.
* ``dend`` is set on the word that holds data bit L-1, with its lane in
  ``lane``.
* ``close`` is set on exactly one word of the sector (see Close).

Acquisition
-----------

Acquisition measures the phase of the 2T preamble on the sample words as they
enter the unit, ahead of the history and the interpolators, in two blocks. Block
A is fixed in samples, and block B is placed by bits so that it ends shortly
before the load at every tau. It turns block B's correlation back by block A's and takes the
ratio of the quadrature part to the in-phase part, which is the tangent of the
phase difference of the blocks. A gain change between the blocks scales both
parts alike and drops out of the ratio. From the phase difference it forms a
frequency estimate and the phase error of bit 160, and it loads both into the
NCO before the decision that computes bit 160. Because the samples are on the
ADC grid, the reference follows the nominal tau of the bank.

We chose the in-phase normalization over a CORDIC angle of block B because of
the load's deadline. The load can come two cycles after the word that follows
block B enters (see Load), and a block angle takes about ten cycles after the block's last word.
Block B would then have to end about eight words earlier, which at tau 1.0 by a
two-block noise estimate roughly triples the RMS error at bit 160. The ratio costs one cycle, a
small table and one multiply per result.

Sample word u counts the sample words that enter the history since the last
zero-phase start. The start word itself is word 0 if it has samples. The zero
word of a flush is not a sample word. Lane j of word u is sample
``n = 8u + j``, and bit k of the NCO sits at ``k * tau`` samples before the
load, so a reference that advances by ``1 / (4 tau)`` cycle per sample is on
the bit grid of the NCO.

**Reference frequency.** F is ``1 / (4 tau)`` in 2^-24 cycle per sample (u23),
formed from ``tau30`` with one Newton step:

* ``tau16 = tau30 >> 14``,
* ``R0 = RT7[(tau30 >> 23) & 127]`` with ``RT7[i] = rha(2^16 * 128 / (128 + i + 0.5))``,
* ``E = (tau16 * R0) >> 14``,
* ``R1 = (R0 * (2^19 - E)) >> 17``,
* ``F = R1 << 5``.

For every tau30 from 2^30 to 2^31 - 1, E lies within 1,020 of 2^18.

The unit recomputes F for each of the three banks in every cycle, in reset as
well, with a latency of five cycles, and takes the value of the word's own bank
at a ``bank_load``. The tau of a bank therefore must not change in the five
cycles before a word with ``sos`` and ``bank_load`` for that bank enters the
unit. This holds in the chain for every bank that is complete or active,
because only idle banks can be written and the front end alone takes five
cycles. A sector that starts with no active bank runs on bank 0, which firmware
may still write, and its data are not used.

**Reference.** Sample n has the reference phase
``ph(n) = (n * F - 2^21 + 2^15) mod 2^24`` (2^-24 cycle) and the table index
``p = ph(n) >> 16``. The tables hold ``COS[p] = rha(127 * cos(2 pi p / 256))``
and ``SIN[p] = rha(127 * sin(2 pi p / 256))`` (s8). The offset of 2^21 (1/8
cycle) places the bit centres of the NCO at the centres of the fold quadrants
below, and the 2^15 rounds the index to the nearest table entry. A truncated
index would read half an entry behind, a bias of about 0.008 T at bit 160.

**Block B's words.** Block B ends at word ``BL = ((152 * tau16) >> 19) - 1`` and
starts at word ``BF = max(13, BL - 9)``. BL runs from 18 to 36 over the range of
tau, and below tau16 = 68,986 (tau 1.0526) block B holds words 13 to 18 as it
does at tau 1.0. The amplitude ratio is taken over the words from BL - 5 to
BL - 2 that lie in block B, which for a tau in range are all four. BL,
BF and the gain K below are formed from the tau of the word's own bank and taken
with F at a ``bank_load``, so the rule on tau's settling covers them too.

**Blocks.**

.. list-table::
   :header-rows: 1

   * - block
     - words
     - samples
     - use
   * - A
     - 2 to 4
     - 16 to 39
     - phase reference, alignment and amplitude
   * - B
     - BF to BL (13 to 18 at tau 1.0)
     - 8 BF to 8 BL + 7
     - quadrature sums for frequency and step
   * - ratio words
     - BL - 5 to BL - 2 (13 to 16 at tau 1.0)
     - 8 BL - 40 to 8 BL - 9
     - in-phase sum for the amplitude ratio

Words 0 and 1 are left out because the reference of a new epoch is not ready
for them. Block A gives

* ``RA = sum x_n * COS[p]`` and ``IA = - sum x_n * SIN[p]`` (s21).

**Phase of block A.** The first of these conditions that holds gives the
pattern alignment q and the folded vector (x0, y0):

.. list-table::
   :header-rows: 1

   * - condition
     - q
     - (x0, y0)
   * - ``RA >= |IA|``
     - 0
     - (RA, IA)
   * - ``IA >= |RA|``
     - 1
     - (IA, -RA)
   * - ``-RA >= |IA|``
     - 2
     - (-RA, -IA)
   * - otherwise
     - 3
     - (-IA, RA)

The expected preamble level of bit k is ``a_k = r_((k + q) mod 4)`` with
``r = (+1, +1, -1, -1)``. A vectoring CORDIC of 10 iterations (i = 0 to 9)
starts from ``x = x0``, ``y = y0`` (s22) and ``th = 0`` (s18, 2^-16 T). With
``s = +1`` when ``y >= 0`` and -1 otherwise, each iteration takes

* ``x' = x + s * (y >>> i)``, ``y' = y - s * (x >>> i)``,
* ``th' = th + s * A_i``, with ``A_i = rha(2^16 * (2/pi) * atan(2^-i))``.

The table of ``A_i`` is 32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163,
81. ``thA = th`` is the timing error of the NCO at the centre of block A
(sample 27.5) in T, positive when the instants are late.

**Coefficients.** From block A and tau:

* ``ra = RA >>> 7`` and ``ia = IA >>> 7`` (s14),
* ``M2 = ra^2 + ia^2`` (u28). Feed-forward needs ``M2 >= 2^13``.
* With L the position of the leading one of M2, ``RT = rha(2^21 / (32 + idx +
  0.5))`` (u16) for ``idx = (M2 >> (L - 5)) & 31``,
* ``TT = (tau16 * tau16) >> 16`` (u18) and
  ``TE = 160 * TT - ((55 * tau16) >> 1)`` (u26),
* ``GF = (TT * K) >> 20`` (u14) and ``GS = (TE * K) >> 26`` (u15), with
  ``K = KB[BL - 18]`` and
  ``KB[i] = rha(2^24 * (2/pi) * (24 / (8 * len)) / span)`` (u16) for the block
  length ``len = BL - BF + 1`` words and the distance of the block centres
  ``span = 4 * (BF + BL) - 24`` samples. The 19 entries are 53404, 44014,
  37086, 31788, 27623, 25840, 24274, 22887, 21650, 20540, 19538, 18629, 17801,
  17044, 16348, 15707, 15114, 14565 and 14054. The first holds block B of words
  13 to 18, 100 samples from block A.
* the scaled components of block A, for the frequency

  ``rF = (((ra * GF) >>> 4) * RT) >>> 12`` and
  ``iF = (((ia * GF) >>> 4) * RT) >>> 12`` (s28),

  for the step

  ``rS = (((ra * GS) >>> 4) * RT) >>> 12`` and
  ``iS = (((ia * GS) >>> 4) * RT) >>> 12`` (s30),

  and for the amplitude ratio

  ``rR = (ra * RT) >>> 4`` and ``iR = (ia * RT) >>> 4`` (s26),
* ``tht = (thA * tau16) >>> 8`` (s30), the phase of block A in NCO units.

**Block B.** Each sample of block B has its own weights, formed from block A
before the sample arrives. With p the sample's table index,

* ``gF = -(SIN[p] * rF + COS[p] * iF) >>> (L - 3)`` (s19),
* ``gS = -(SIN[p] * rS + COS[p] * iS) >>> (L - 3)`` (s20),
* ``gR = (COS[p] * rR - SIN[p] * iR) >>> (L - 7)`` (s21).

With ``WF(u) = sum x_n * gF`` and ``WS(u) = sum x_n * gS`` over the eight
samples of word u, the sums are

* ``SF = sum (WF(u) >>> 4)`` over the words of block B (s27),
* ``SS = sum (WS(u) >>> 4)`` over the words of block B (s28),
* ``SR = sum x_n * gR`` over the samples of the ratio words (s33).

With ``M2 >= 2^13`` the weights and the sums fit these widths, and the sums are
exact apart from the floor of each word's share. SF and SS are the quadrature
part of block B's correlation turned back by block A's, over ``|A|^2``, with
the gains of the frequency and of the step. SR is the in-phase part of the
same product for the four ratio words, so ``SR / 2^26`` is 4/3 times the ratio
of block B's sample amplitude to block A's, times the cosine of their phase
difference.

**Normalization.** The amplitude ratio selects

* ``v = min(max(SR >>> 21, 21), 85)``,
* ``NR = NT[v - 21]`` with ``NT[k] = rha(2^17 / (6 * (k + 21) + 3))`` (u10,
  65 entries from 1016 down to 256).

``NR`` is 2^9 over the ratio, for ratios from 0.5 to 2. ``(NR * SF) >>> 5`` is
then ``tau^2 * (2/pi) * tan(dth) / span`` in 2^-30 sample per bit, with dth the
phase difference of the blocks in T, and ``(NR * SS) >>> 5`` extrapolates the
phase from the centre of block A to bit 160, ``(160 tau - 27.5) / span`` times
dth on, in NCO units. The ratio comes from the ratio words only, so a gain
change inside the other words of block B is not removed from their share of the
sums. The ratio words are the latest that the normalization's cycle allows.
Ratios outside 0.5 to 2 are clipped to the nearest end.

**Load.** The load takes place at the end of the first cycle after which the
next decision's first bit is 153 or later. At that edge

* ``freq = fsat((-NR * SF) >>> 5)``,
* ``D = sat(((-NR * SS) >>> 5) - tht, 27)``,

in place of any loop update (none can land there, because the preamble loop
starts with the load decision and the returned error after bit 192). The load
decision then holds bit 160 or an earlier bit, and the new frequency is used
from the third decision after the load (see NCO). The load is skipped when
``acq_kp_shift`` is zero, when ``M2 < 2^13``, or when any sample of a word of
block A or B carries an erasure flag, and block B's sums then do not matter.
Block A's alignment is kept in every case.

Until the load, D and ``freq`` are zero and no instant carries over, so the
word of every decision depends on tau30 alone. The load closes the decision of
word ``(152 * tau_n) >> 27``, which is BL + 1 or a later word, so the load comes
at least two cycles after word BL + 1 enters and three after word BL. The RTL
multiplies each sample of block B by its weights in the cycle it enters, sums
the word in the next, and multiplies the accumulated sums and the last word's
sum by NR in the third. The load adds those products. SR is complete two cycles
after word BL - 2 enters and NR one cycle later, in time for word BL's products.
Block B cannot end later than BL for this reason. The weights of a word are
formed while the three words before it enter (table, products with the scaled
components, sum and shift). The scaled components are ready seven cycles after
word 4 enters, and the products of word 13's weights need them when word 11
enters. This sets the earliest start of block B.

Frequency refinement
--------------------

The feed-forward load measures the frequency over the span between blocks A
and B, 100 to 114 bits, and from 72 to 104 samples only. A second, frequency-only load, the refinement,
measures it again over nearly the whole preamble and lands after bit 192, before
the first returned update. It fits a straight line to the phases of the sample
words against the reference of block A (a first-moment estimate), so a gain
change inside the window scales both of its sums alike and drops out.

**Window.** The window holds sample words 2 to U with

``U = ((184 * tau16) >> 19) - 1``,

so its last sample lies before ``184 * tau`` and the window ends before preamble
bit 184. U runs from 22 to 44 over the range of tau, and the window holds
``N = U - 1`` words.

**Sums.** Word u of the window has the correlation

``cr_u = sum x_n * COS[p]`` and ``ci_u = - sum x_n * SIN[p]`` (s18)

with the reference of block A. After word u the unit holds

* ``S = sum c_v`` over v = 2 to u (s24, each part),
* ``T = sum S_v`` over v = 2 to u, where ``S_v`` is S after word v (s28).

After word U, ``C = (N + 1) * S - 2 * T`` (s28, the product may wrap because C
fits), which is ``sum 2 (v - (U + 2) / 2) * c_v``, the first moment of the
window about its centre.

**Estimate.** From S and C:

* ``m = max(|S.re|, |S.im|)``. The refinement needs ``m >= 2^14``.
* ``r = max(L - 15, 0)``, with L the position of the leading one of m,
* ``s = S >>> r`` (s17) and ``c = sat(C >>> r, 20)`` (s20), for each part,
* ``Q = c.im * s.re - c.re * s.im`` (s38) and ``M = s.re^2 + s.im^2`` (u34),
* ``RM = RECIP[(M >> (LM - 5)) & 31]``, with LM the position of the leading one
  of M and ``RECIP[i] = rha(2^21 / (32 + i + 0.5))``, the table of RT,
* ``P = sat((Q * RM) >>> (LM - 4), 26)``, which is Q/M in 2^-20,
* ``KN[N] = rha(2^16 * 6 * 1024 / (4 pi (N^2 - 1)))`` for N = 21 to 43 (u17),
* ``f2 = fsat(-((((P * KN[N]) >>> 16) * TT) >>> 16))``, with TT of block A.

For word phases that advance by w radians a word, Q/M is ``w (N^2 - 1) / 6``,
and f2 is the ``freq`` that matches them.

**Landing.** With c_U the input cycle of word U, the refinement lands at the end
of cycle c_U + 13. Let f1 be the value that the feed-forward load wrote into
``freq``, ``dF = f2 - f1`` (s25), and B the first bit of the next decision after
the edge at the end of c_U + 12. At the landing edge the refinement adds

* ``dF`` to ``freq``,
* ``sat((dF * max(B - 168, 0)) >>> 6, 27)`` to ``D``,

in the sums of the updates that land there (see Loop). The D term moves the
instants by the drift that the loaded frequency built up after the preamble
loop's last bit, up to the decision that first uses the new frequency.

The refinement is skipped when the feed-forward load was skipped or any sample
of words 2 to U carries an erasure flag, and when ``m < 2^14``. It is an update in
flight from the end of c_U on, so a zero-phase start drops it and a close does
not (see Loop). The first returned update lands at c_U + 24 or later, after the
refinement.

Acquisition accuracy
--------------------

``make acq-study`` (``dv/model/acq_study.py``) runs the fixed-point model of
this chapter on the synthetic channel with PW50 of 2 T and 0.02 T position
jitter, with the ADC codes scaled by 4 to the front end's output format. Each
case is 300 sectors at each offset (seeds 1000 to 1299) from a random initial
phase, with ``acq_kp_shift`` = 3 and the other shifts zero. The phase error of a
sector is the median over bits 160 to 167 of the interpolated instant (phase
quantization included) against the bit's true centre. The frequency error is
that of the value the load writes into ``freq``, against the channel's true
rate, in ppm of the nominal bit period. Over 300 sectors an RMS figure carries
about 4 % of sampling error.

At 18.5 dB, where the floating-point detector reaches a BER of 1e-3:

.. list-table::
   :header-rows: 1

   * - tau
     - block B
     - RMS phase error at bit 160, +1,000 ppm
     - RMS phase error at bit 160, -1,000 ppm
     - largest phase error
     - RMS frequency error, +1,000 ppm
     - RMS frequency error, -1,000 ppm
   * - 1.001
     - 13 to 18
     - 0.0467 T
     - 0.0469 T
     - 0.144 T
     - 326 ppm
     - 542 ppm
   * - 1.1
     - 13 to 19
     - 0.0514 T
     - 0.0496 T
     - 0.164 T
     - 605 ppm
     - 591 ppm
   * - 1.2
     - 13 to 21
     - 0.0448 T
     - 0.0452 T
     - 0.148 T
     - 570 ppm
     - 567 ppm
   * - 1.45
     - 17 to 26
     - 0.0443 T
     - 0.0418 T
     - 0.170 T
     - 545 ppm
     - 511 ppm
   * - 1.7
     - 22 to 31
     - 0.0355 T
     - 0.0363 T
     - 0.110 T
     - 438 ppm
     - 434 ppm
   * - 1.99
     - 27 to 36
     - 0.0357 T
     - 0.0355 T
     - 0.134 T
     - 432 ppm
     - 441 ppm

At tau 1.001 and lower noise:

.. list-table::
   :header-rows: 1

   * - SNR
     - RMS phase error at bit 160, +1,000 ppm
     - RMS phase error at bit 160, -1,000 ppm
     - largest phase error
     - RMS frequency error, +1,000 ppm
     - RMS frequency error, -1,000 ppm
   * - jitter only, no AWGN
     - 0.0091 T
     - 0.0099 T
     - 0.029 T
     - 50 ppm
     - 101 ppm
   * - 28 dB
     - 0.0171 T
     - 0.0184 T
     - 0.052 T
     - 116 ppm
     - 207 ppm
   * - 24 dB
     - 0.0259 T
     - 0.0266 T
     - 0.073 T
     - 184 ppm
     - 304 ppm
   * - 20 dB
     - 0.0393 T
     - 0.0398 T
     - 0.119 T
     - 277 ppm
     - 455 ppm

With a gain step ahead of the ADC at 18.5 dB:

.. list-table::
   :header-rows: 1

   * - tau
     - gain
     - RMS phase error at bit 160, +1,000 ppm
     - RMS phase error at bit 160, -1,000 ppm
     - largest phase error
   * - 1.001
     - 0.8 from word 10, between the blocks
     - 0.0465 T
     - 0.0481 T
     - 0.156 T
   * - 1.001
     - 1.2 from word 10, between the blocks
     - 0.0459 T
     - 0.0471 T
     - 0.150 T
   * - 1.2
     - 1.2 from word 20, after the ratio words
     - 0.0491 T
     - 0.0477 T
     - 0.171 T
   * - 1.45
     - 0.8 from word 25, after the ratio words
     - 0.0396 T
     - 0.0415 T
     - 0.160 T

The target of 0.05 T RMS is met at every tau and offset except tau 1.1 at
+1,000 ppm. Over 2,000 sectors an offset (``make acq-study SECTORS=2000``) tau
1.1 gives 0.0509 T and 0.0482 T, so that miss is not sampling noise, while tau
1.001 gives 0.0439 T and 0.0441 T and tau 1.2 gives 0.0437 T and 0.0438 T.

Below tau 1.21 block B cannot start before word 13 (see Load), so it holds
only six to nine words. The phase error also has a mean that depends on tau.
Over the 2,000 sectors it is -0.011 T at tau 1.1 and -0.010 T at tau 1.45, and
no more than 0.003 T in size at the other four. Block A's 24 samples hold a
whole number of half periods of the 2T tone (2 tau samples) only where 12/tau
is an integer (tau 1.0, 1.2, 1.71 and 2.0), and the same kind of condition
holds for block B's length. Between those points the tone's image leaks into
the block correlations. The floating-point estimator has the same mean error on
noiseless preambles at tau 1.1, and blocks cut to whole half periods remove it
(``test_float_bias_at_tau_1_1_comes_from_part_half_periods`` in the model
tests).

At tau 1.001 most of the noise comes from block B, because the extrapolation to
bit 160 scales its phase by 1.33 and block A's by 0.33. From tau 1.21 up block B
holds ten words, and it lies further from block A as tau grows, so the error
falls to about 0.036 T at tau 1.7 and 1.99.

At tau 1.001 and +1,000 ppm the true tau is 1.000, which is the lower bound of
``freq``. Every estimate of a faster rate is clipped to the true rate, so the
frequency error there is smaller than at -1,000 ppm. The refinement measures the
frequency again after the preamble loop (see Frequency refinement).

A gain step between the blocks leaves the figures unchanged within sampling
error, because the amplitude ratio removes it. A step inside block B after the
ratio words stays in SF and SS (see Normalization). At tau 1.2 a gain of 1.2
from word 20 raises the RMS error by 5 to 10 %.

The front-end chain testbench (front end, timing recovery and equalizer, with
the phase measured from the chain's outputs against the channel's true bit
centres) gave the following on the same channel at 18.5 dB over 16 sectors each
(``make sim-test SUITE=fe``, the acquisition tests, with the simulator). The
gain step scales the signal ahead of the ADC from word 10 on. Over 16 sectors
an RMS figure carries about 18 % of sampling error, which covers the
difference between the chain's figure at tau 1.2 and -1,000 ppm, above the
target, and the model's in the first table.

.. list-table::
   :header-rows: 1

   * - tau
     - offset
     - gain from word 10
     - RMS phase error at bit 160
     - largest phase error
   * - 1.001
     - +1,000 ppm
     - 1.0
     - 0.0373 T
     - 0.097 T
   * - 1.001
     - -1,000 ppm
     - 1.0
     - 0.0374 T
     - 0.081 T
   * - 1.001
     - +1,000 ppm
     - 0.8
     - 0.0423 T
     - 0.075 T
   * - 1.001
     - -1,000 ppm
     - 1.2
     - 0.0400 T
     - 0.096 T
   * - 1.2
     - +1,000 ppm
     - 1.0
     - 0.0453 T
     - 0.088 T
   * - 1.2
     - -1,000 ppm
     - 1.0
     - 0.0531 T
     - 0.101 T
   * - 1.45
     - +1,000 ppm
     - 1.0
     - 0.0314 T
     - 0.057 T
   * - 1.45
     - -1,000 ppm
     - 1.0
     - 0.0492 T
     - 0.160 T
   * - 1.99
     - +1,000 ppm
     - 1.0
     - 0.0317 T
     - 0.052 T
   * - 1.99
     - -1,000 ppm
     - 1.0
     - 0.0351 T
     - 0.068 T

Loop
----

The Mueller-Muller timing error of bit k is positive when the instants are late.

* In the preamble, on the unit's own samples of the decisions whose first bit is
  153 or later, for bits up to 191: ``e_k = z_(k-1) * a_k - z_k * a_(k-1)``.
  The first decision of that kind is the load decision. A decision with an
  erased instant makes no update.
* After the preamble, on the returned words: ``e_k = err_(k-1) * v_k - err_k *
  v_(k-1)``, where ``v = y - err`` (s10) is the equalizer's expected sample and
  k is a position in the read sequence (below). ``e_k`` is zero unless every
  ``err`` of positions k-2 to k+1 lies in -16 to 15. See Lock at the operating
  point.

For the preamble error, a decision's terms are added in two groups of four lanes
at the end of d+5. For the returned error, the products of two errors cancel, so
the loop forms ``err_(k-1) * y_k - err_k * y_(k-1)``, which is the same value.
The loop reads the counted words whose ``ctl.erase`` bits are all clear (see
below), and the lanes of these words form one sequence, in which lane 0 of a
read word follows lane 7 of the previous read word. The term of position k is
formed with the read word that holds position k+1, because its screen reads
``err_(k+1)``. A read word therefore carries the term of the previous read
word's lane 7 in its lane 0 and the terms of its own lanes 0 to 6 in its lanes 1
to 7, and the loop holds lanes 5 to 7 of the previous read word. These are kept
across sectors, and reset clears them. A word read in cycle f is registered at
the end of f, its terms at f+1 and their sum at f+2. The total ``m`` and its
updates are registered at the end of d+6 or f+3 and land at the end of d+7 or
f+4. With the acquisition shifts in the preamble and the tracking shifts after
it, the updates are

* the phase update ``-((m <<< GP) >>> kp_shift)``, or zero when ``kp_shift``
  is zero,
* the frequency update ``-((m <<< GI) >>> ki_shift)``, or zero when
  ``ki_shift`` is zero,

with GP = 14 and GI = 16 in both. At every edge, with ``dp`` and ``df`` the
sums of the updates that land there (a preamble and a returned update can land
together),

* ``D = sat((decision ? 0 : D) + dp, 27)``,
* ``freq = fsat(freq + df)``,

where ``decision`` is set when the cycle made a decision, which then used the old
D. The feed-forward load replaces both at its edge, and the frequency refinement
adds its two terms to ``dp`` and ``df`` at its own edge. Updates still in flight
when the sector closes land as usual, and a zero-phase start drops every update
still in flight, so none reaches a newer epoch or sector.

The gains are the bank's. We ran the front-end chain testbench (front end,
timing recovery and equalizer, with its chain model brought to the rules of this
chapter) with acquisition shifts (2, 8). With tracking shifts (6, 12) or (8, 14)
its corner tests at +1,000 and -1,000 ppm and its six-sector range test at
600 ppm and 20 dB passed. With (4, 10) or (2, 6) the loop is too fast for its
delay, and every sector of the range test closed with ``itr_overrun``. A
reference-only study at 18.5 dB showed why the lower bound on ``freq`` is
needed: without it two of twelve sectors overran, because a feed-forward
frequency far off pulled tau + freq below one. The refinement leaves a
frequency error of about 300 ppm RMS, so the tracking loop finishes the pull-in.

Returned words are counted from the returned ``sos`` word of the open sector,
so word w of ``eq_loop_fb`` holds bits 8w to 8w+7. A returned word counts when
``ctl.valid`` is set, ``ctl.empty`` is clear, its ``ctl.seq`` is the open
sector's and the sector has not closed at the input. The sync search reads every
counted word, and the loop reads those whose ``ctl.erase`` bits are all clear.
The term that read word w carries in lane l counts when 8w + l > PB + 1, where PB
is the bit index of preamble bit 192 after the last zero-phase start. When the
previous read word is w-1, that term is the one of bit 8w-1+l, so the returned
error runs from bit PB+1. The loop delay is 8 cycles in the preamble and about
21 after it.

Lock at the operating point
---------------------------

A wrong tentative decision makes the returned errors of the bits it reaches
through the target large, and the terms that read it have a mean of one sign.
The decision-feedback slicer makes its wrong decisions in bursts, and once the
instants are early by a tenth of a bit or more, the decisions follow the
samples' own signs. Without the screen the mean term then says late at every
phase, so the loop moves the instants further early, and a loop that has lost
its phase runs to the lower bound of ``freq`` instead of slipping and locking
again. On the default channel at 20.83 dB this happened in every sector with a
target fitted at 0.3 code of noise without jitter, about (1, 1.58, 0.69), and in
a few sectors with the target fitted at the operating noise, whose feed-forward
frequency was about 1,000 ppm off.

A wrong decision leaves errors of about one target unit (16) or more in the bits
that it reaches, and a right decision rarely does at this noise, so the screen
keeps nearly every term of a locked loop. It needs ``err_(k+1)`` and
``err_(k-2)`` as well as the term's own two errors, because a wrong decision
reaches the neighbouring bits through g1 and g2.

The floating-point chain holds the same rule (``trk_screen``). For the figures
below, ``make loop-study`` fits the FIR and target without jitter at 0.3 code of
noise and at 20.83 dB, and runs the chain on the default channel at 20.83 dB
with LMS and target adaptation held. With the loop frozen at a fixed
sampling offset it gives the mean term per bit over 6,000 bits in target units
squared, without and with the screen, and the fraction of terms that the screen
keeps:

.. list-table::
   :header-rows: 1

   * - offset (T)
     - fit at 0.3 code, without
     - fit at 0.3 code, with
     - kept
     - fit at 20.83 dB, without
     - fit at 20.83 dB, with
     - kept
   * - -0.4
     - +1.696
     - -0.087
     - 0.285
     - +0.411
     - -0.200
     - 0.654
   * - -0.3
     - +1.224
     - -0.261
     - 0.408
     - -0.012
     - -0.377
     - 0.778
   * - -0.2
     - +0.524
     - -0.365
     - 0.619
     - -0.253
     - -0.386
     - 0.907
   * - -0.1
     - +0.100
     - -0.279
     - 0.813
     - -0.196
     - -0.228
     - 0.972
   * - 0.0
     - +0.125
     - +0.000
     - 0.913
     - +0.011
     - +0.006
     - 0.990
   * - +0.1
     - +0.466
     - +0.334
     - 0.906
     - +0.264
     - +0.246
     - 0.983
   * - +0.2
     - +0.862
     - +0.478
     - 0.783
     - +0.517
     - +0.432
     - 0.939
   * - +0.3
     - +1.252
     - +0.382
     - 0.582
     - +0.731
     - +0.460
     - 0.834
   * - +0.4
     - +1.577
     - +0.177
     - 0.391
     - +0.870
     - +0.319
     - 0.685

Positive is late. Without the screen the low-noise fit's term is positive at
every offset, and the other fit's turns positive beyond about -0.3 T. With it
both curves cross zero at zero offset and again near 0.45 T either side.

With the fit at 0.3 code the loop then tracks sectors of 40,000 bits from a
random phase, three per case, and the Euclidean detector reads them beside a
reference that reads the same ADC codes interpolated at the true bit centres. A
sector slips when any data bit's instant lands on a neighbouring bit:

.. list-table::
   :header-rows: 1

   * - tau
     - offset
     - sectors that slip, without
     - sectors that slip, with
     - errors with the screen
     - reference errors
   * - 1.001
     - +1,000 ppm
     - 3
     - 0
     - 297
     - 152
   * - 1.001
     - -1,000 ppm
     - 3
     - 0
     - 207
     - 146
   * - 1.3
     - +1,000 ppm
     - 3
     - 0
     - 134
     - 88
   * - 1.3
     - -1,000 ppm
     - 3
     - 0
     - 143
     - 75

With the screen no sector of the study slips, and the refinement leaves no
sector of it more than 1,000 ppm off when the tracking loop starts (table
below). A loop whose step is that far short would slip, because the screened
curve's early side peaks at -0.365, which cannot hold that drift during the
pull-in. The late side is stronger than the early side (the mean over the
offsets is +0.04), so a loop that slips through whole cycles moves ``freq``
toward a shorter step. A loop whose step was too long therefore drifts toward
its true rate and locks again after a few slips. A loop whose step was too
short does not: it keeps slipping and runs to the lower bound of ``freq``, as
the unscreened loop did, only more slowly, and the sector closes with status 0
and its bits wrong from the first slip on. On this channel, with 0.08 T of
jitter, the feed-forward frequency is more often that far off at tau 1.3 than at
tau 1.001 (``make loop-study``, 40 short sectors a case):

.. list-table::
   :header-rows: 1

   * - tau
     - offset
     - RMS error of the feed-forward frequency
     - sectors more than 1,000 ppm off
     - RMS error after the refinement
     - sectors more than 1,000 ppm off
   * - 1.001
     - +1,000 ppm
     - 496 ppm
     - 1
     - 315 ppm
     - 0
   * - 1.001
     - -1,000 ppm
     - 432 ppm
     - 0
     - 299 ppm
     - 0
   * - 1.3
     - +1,000 ppm
     - 623 ppm
     - 4
     - 304 ppm
     - 0
   * - 1.3
     - -1,000 ppm
     - 660 ppm
     - 5
     - 284 ppm
     - 0

With the low-noise fit more tentative decisions are wrong even in a locked loop
(the screen drops 9 % of the terms at zero offset), and its phase wanders more
than with a target fitted at the operating noise, so the errors stay above the
reference's.

The lower bound of ``freq`` sets the lowest tau that takes the largest offset.
At tau 1.001 and +1,000 ppm the true rate is the bound itself. The bound clips
the integrator's noise on one side, so ``freq`` stays above the true rate on
average and the instants run late. The loop holds lock there, but the detector
reads more errors than at tau 1.002. Below tau 1.001 the true rate lies under
the bound, the proportional path must then supply a phase step on every word,
and a long sector slips and overruns. A zone that must take 1,000 ppm above its
nominal rate therefore needs tau of 1.002 or more.

The screen also holds the loop on a preamble written past PB, which the sync
window allows. On the 2T pattern the slicer has a second self-consistent state,
one bit late, whenever g2 > 1/2, and the phase at the start of the sector
decides which state it takes. In that state the returned errors are 2 g1 and
2 (1 - g2) in alternate bits, so with g1 above 1/2 every window of four bits
holds two errors outside -16 to 15, and the loop takes no term until the mark
ends the state. Without the screen these terms have a large mean of one sign,
and a run-on of two words moves D and ``freq`` far enough to lose a sector whose
feed-forward frequency is already low. A target with g2 above 1/2 and g1 below
1/2 would escape the screen.

Sync mark
---------

The search runs on the returned samples ``y`` of bits PB to PB + ``sync_window`` - 1.
The pattern's bit ``sync_len`` - 1 is sent first and bit 0 last. For a bit k,
each of the last ``sync_len`` samples ending at k is sliced as if the pattern
had been written there, with the pattern's own two earlier bits as the decision
feedback. Pattern bit m meets the sample of bit ``k - m``, and reads as 1 when

.. code-block:: text

   16 y[k-m] >= g1 s(P[m+1]) + g2 s(P[m+2])

where ``s`` is +1 for a 1 and -1 for a 0, g1 and g2 are the bank's ``eq.tgt``
loaded with the other parameters, and the bits before the first pattern bit
(``m+1`` or ``m+2`` of ``sync_len`` and above) are 0, the last two bits of the
preamble. k matches when these bits differ from the pattern in at most
``sync_max_err`` places and ``k >= PB + sync_len - 1``. A sample whose erasure
flag is set counts as a place where they differ, whatever its value. The first
matching k gives data bit 0 at ``k0 = k + 1``.

The search does not read the equalizer's tentative decisions, because a single
wrong decision there feeds back through g1 (about 1) and often takes several
more bits with it. At 18.5 dB the tentative decisions missed the default mark
by more than two bits in 3 % of sectors with no transition shift, and in 11 to
14 % with 0.15 T on a run-1 class or with the shifts of the several-class LTS
test, which closed those sectors with ``no_sync``. Sliced on its own bits the
mark had at most two errors in every one of 200 sectors in each case (see the
accuracy study in the LTS chapter). Each returned sample is compared once with
the four thresholds, and each candidate takes the comparison that its pattern
bits select.

Three limits of this search are known and not yet measured. The target is the
bank's and does not follow the equalizer's adaptation, so a target that has
moved by ``dg1`` and ``dg2`` costs each mark bit about ``|dg1| + |dg2|`` of its
unit margin. A preamble that does not end in two 0 bits costs one error of
``sync_max_err`` on a mark that starts with 0. A candidate sliced with its own
bits as feedback tends to confirm itself, so the rate of false matches at
candidates after a missed true position is higher than with plain decisions.

For a returned word in cycle f the mismatch counts of all eight lanes are
registered at the end of f+1 and the match flags and the first matching lane at
the end of f+2. ``itr_det_sync`` is then valid in cycle f+3 with
``word = k0 >> 3``, ``lane = k0 & 7`` and the sector's ``seq``, and
``itr_fmt_sync_found`` pulses in the same cycle. If bit PB + ``sync_window`` - 1
passes without a match, the sector closes with ``no_sync`` (see Close). A
sector has at most one sync decision.

The data-end and close words must be formed after the sync decision. With the
equalizer's loop delay this holds for the shortest data length (128 bits) with
three words of margin at one word a cycle.

Servo gate
----------

A servo word before the cycle in which ``itr_det_sync.valid`` is set suspends
the sector. Sample words with
``servo`` set are dropped and the pending decision is abandoned. Bits already
decided still leave the packer. The first sample word after the gate falls makes
a zero-phase start, and block A, block B, the load, PB and the sync search start
again from it. Words formed during the suspension keep ``preamble`` set.

A servo word from that cycle on closes the sector with ``abort_sg``.

Close
-----

Every sector has exactly one close, the first of these to reach the packer.

.. list-table::
   :header-rows: 1

   * - event
     - close word
     - status bit
   * - bit k0 + L + 31 (the last tail bit) enters the packer
     - the word that holds it
     - none
   * - ``abort`` word
     - last word of the flush
     - ``abort_rg``
   * - servo word in or after the cycle of ``itr_det_sync.valid``
     - last word of the flush
     - ``abort_sg``
   * - overrun at a decision
     - last word of the flush
     - ``itr_overrun``
   * - bit PB + ``sync_window`` - 1 searched without a match
     - a control-only word
     - ``no_sync``

An ``abort`` word that is also a servo word closes the sector with
``abort_rg`` alone.

A flush decides the newest sample word, which still waits for its look-ahead,
with a zero word in place of the look-ahead. If no word waits, it decides
nothing. On overrun the flush is the overrunning decision itself. The samples
of an ``abort`` or servo word never enter the history. In its packer cycle the
held bits form a full word if there are 8, then the rest
form a word padded with zero samples in the upper lanes, and the last word
formed carries the close. If no bit is held, the close is a control-only word. A
flush therefore puts up to two words into the queue in one cycle. If the word
that holds the last tail bit is formed in a flush cycle, the normal close takes
that word and the rest of the flush is dropped.

A no-sync close is placed in the queue in cycle f+3 of the returned word that
ended the search, after the word formed in that cycle if there is one. Decided
bits that have not yet entered the packer are dropped.

After the close, every input word of the sector up to the next ``sos`` is
dropped, ``abort`` and servo words included, and returned words are ignored. A
sector start while a sector is open is not expected (the front end always sends
the ``abort`` word first) and is flagged by the checker.

Snapshot
--------

When the close word of a sector with ``snap_en`` is on ``itr_eq_word`` in cycle
o, ``itr_cfg_snap_hdr`` is valid in cycle o+1 with the sector's ``seq`` and
``bank``, and ``itr_cfg_snap.freq`` holds the sector's ``freq`` at its close,
sign-extended:

* the ``freq`` of cycle o, if no later sector's ``sos`` has been on
  ``fe_itr_word`` before cycle o,
* otherwise the ``freq`` of the cycle in which the next sector's ``sos`` was on
  ``fe_itr_word``.

The second rule covers a short read-gate gap. The next sector's zero-phase start
clears ``freq`` at the end of its ``sos`` cycle, which can come before the older
sector's close has left the packer, so the value of that cycle is the last one
the older sector's loop held. The unit keeps one such value per save buffer,
taken at the ``sos`` that follows a sector with ``snap_en`` and tagged with that
sector's number. No later sector can be given the same buffer while it is busy,
so the value is never overwritten before its close leaves.

Reset
-----

Reset clears every register. The unit leaves reset with no open sector and an
empty queue, and drops words until the first ``sos``.
