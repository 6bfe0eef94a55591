Equalizer
=========

The equalizer filters the bit-grid samples with a 10-tap FIR toward a monic
3-tap target (1, g1, g2), takes tentative decisions with a decision-feedback
slicer on that target, and returns y, the decisions and the error to the loops.
LMS adapts eight of the ten taps. The main tap (tap 3) and its later neighbour
(tap 4) stay at their bank values, because the gain loop owns amplitude and the
timing loop owns delay. The target can adapt under the monic constraint.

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
   * - ``itr_eq_word``
     - in
     - ``swr_z_word_t``
     - bit-grid samples
   * - ``cfg_banks``
     - in
     - ``swr_banks_t``
     - the three parameter banks
   * - ``lts_eq_est``
     - in
     - ``swr_lts_upd_t``
     - class-estimate update, one cycle
   * - ``eq_det_word``
     - out
     - ``swr_y_word_t``
     - equalized samples
   * - ``eq_loop_fb``
     - out
     - ``swr_fb_word_t``
     - y, tentative decisions and error
   * - ``eq_ddnp_tgt``
     - out
     - ``swr_tgt_upd_t``
     - adapted target, one cycle
   * - ``eq_cfg_snap_hdr``
     - out
     - ``swr_snap_hdr_t``
     - save-buffer write, one cycle
   * - ``eq_cfg_snap``
     - out
     - ``swr_eq_snap_t``
     - taps and target for that write

The control struct of every word passes unchanged from ``itr_eq_word`` to both
outputs.

Formats
-------

``round(v, n)`` is ``(v + 2^(n-1)) >>> n`` (round half up), ``sat(v, w)`` clips
to the signed range of ``w`` bits, and ``>>>`` is an arithmetic shift (floor).

.. list-table::
   :header-rows: 1

   * - name
     - width
     - scale
   * - input sample ``z``
     - s8
     - 1/4 ADC LSB
   * - FIR tap ``F_j``
     - s10
     - 1/256
   * - target taps ``g1``, ``g2``
     - s10
     - 1/256
   * - output ``y`` and error ``e``
     - s8, s9
     - 1/16 target unit
   * - class estimate ``D_k``
     - s8
     - 1/256 T
   * - kernel correction ``k_j``
     - s6
     - 1/64 target unit per T

A decision ``ahat`` is the bit value. Its level is ``s = +1`` for bit 1 and
``s = -1`` for bit 0.

Word flow
---------

The FIR looks three bits ahead, so a word with samples waits in a holding
register until the next word arrives and lends its first three samples. A
control-only word or a word with ``close`` never waits. A word leaves the holding
register in its emit cycle E:

* a waiting word is emitted in the cycle in which the next word arrives. Its
  look-ahead is that word's samples 0 to 2, or zero if that word is control-only
  or has ``sos`` set,
* a control-only word or a close word is emitted in the cycle after it arrived,
  with a zero look-ahead.

Every arriving word enters the holding register, so at most one word is emitted
per cycle and words leave in order. With one word per cycle a word is emitted in
the cycle after it arrived, and ``eq_det_word`` carries it in cycle E+4, which is
the unit's latency of 5 cycles.

The expected sample of the last bit of a word needs the decision on the first
bit of the next word. A second holding register after the slicer works in the
same way on the words leaving the slicer, which reach it in cycle E+4, with the
next word's first decision as the look-ahead. A word leaves it in its release cycle R, which is E+5 with one
word per cycle, and ``eq_loop_fb`` carries the word in cycle R+3.

The FIR history is the last six samples of the last emitted word with samples.
The decision histories advance only on words with samples. A word with ``sos``
clears the FIR history to zero, the decision histories to bit 0 and ``v_-1`` and
``v_-2`` to -256, so the sector's first word with samples sees these values. Any
other control-only word leaves them unchanged.

Per-bank state
--------------

The FIR taps are held once, because they are used at a single point (the emit
cycle) and a bank load can switch them there. The target (g1, g2), the eight
class estimates ``D`` and the kernel correction are used at several later
stages, so they are held once per bank and every stage reads the copy of its
word's own bank tag. A bank cannot be
loaded again while words of its previous sector are still in the equalizer,
because it must first drain through the detector and be marked complete again
by firmware.

Filter
------

For lane n of a word (n = 0 oldest), let ``z_m`` be the sample m positions after
it, so ``z_1`` to ``z_3`` may come from the look-ahead and ``z_-1`` to ``z_-6``
from the history. Then

``y_n = sat(round(F_0*z_3 + F_1*z_2 + ... + F_9*z_-6, 8), 8)``

which is ``y_n = sum of F_j * z_(3-j)``. Tap 0 takes the newest sample and tap 3
the lane's own. The products are registered at the end of E. Each lane's ten
products are added as tap groups 0-3, 4-7 and 8-9, registered at the end of E+1,
and ``y`` is registered at the end of E+2. The six products of a look-ahead
sample (lanes 5 to 7 with taps 0 to 2) are the exception. They are formed in E+1
from the registered window and taps, because the look-ahead arrives with the
next word, and are added in E+2. A control-only word has ``y = 0``.

Tentative decisions
-------------------

The slicer decides lane n from y and the two decisions before it:

``ahat_n = 1`` when ``16*y_n >= g1*s_(n-1) + g2*s_(n-2)``, else 0.

The four thresholds of every lane are formed from the target copy of the word's
bank in cycle E+2 and compared in parallel in E+3. The decisions of the eight
lanes are then resolved in order, lane 0 from the last two decisions of the
previous word with samples. The decisions and y are registered at the end of E+3
and go out on ``eq_det_word`` in cycle E+4. A control-only word has all
decisions zero.

Expected sample and error
-------------------------

The expected sample is the target applied to the decisions, with the levels next
to each transition moved by that transition's class estimate and the bank's
kernel correction added. This is the same expected sample that the LTS loop
uses, so every loop of the equalizer works against the fully corrected sample.

A transition into bit i is a change between ``ahat_(i-1)`` and ``ahat_i``. Its
sign is ``s_i``, and its class is ``c = 4*pol + min(run, 4) - 1`` with ``pol = 0``
for a rising (0 to 1) and 1 for a falling transition, and ``run`` the number of
equal bits that end at bit i-1, counted over bits i-1 to i-4. With
``E_i = s_i * D_c`` for a transition into bit i and 0 otherwise,

* ``v_i = 256*s_i - E_i - E_(i+1)`` (s11),
* ``K_n = KE[0][c(n+1)] + KE[1][c(n)] + KE[2][c(n-1)] + KE[3][c(n-2)]``, where
  ``KE[j][c(i)]`` is ``s_i*KE[j][c]`` for a transition into bit i of class c and
  zero without one,
* ``X_n = 256*v_n + g1*v_(n-1) + g2*v_(n-2) - 4*K_n`` (s21, 2^-16 target unit),
* ``e_n = sat(y_n - round(X_n, 12), 9)``.

``KE[j][c] = k_j * D_c`` (s14), with ``k_0`` to ``k_3`` the kernel correction
(s6, 1/64) of ``cfg_banks[bank].lts.kernel``, and ``D`` and ``k`` are those of
the word's bank in release cycle R.

For lane 7, ``E_8`` comes from the next word's first decision, and it is zero
when the word was released with no look-ahead. ``v_-1`` and ``v_-2`` are the
values formed for the last two bits of the previous released word with samples,
unless a word with ``sos`` has set them since (see Word flow).

In release cycle R the classes and ``v`` are formed with ``D`` of the word's
bank, and registered with ``g1`` and ``g2`` of that bank and the class and sign
of every transition. The two target products and ``K`` are registered at the end
of R+1 and ``e`` at the end of R+2. A control-only word has ``e = 0``.

Each bank keeps the products ``KE`` in a table, registered from its ``D`` and
``k`` one cycle after they change, so ``K`` is formed in R+1 from table entries
that match the ``D`` of cycle R and the error path has no multiply by an
estimate.

Adaptation
----------

A word adapts the taps and target when ``ctl.valid`` is set, ``ctl.empty``,
``ctl.servo``, ``ctl.preamble`` and every ``ctl.erase`` bit are clear, and its
``ctl.seq`` is the sequence number of the last word emitted with ``sos``, checked
in cycle R+6. The preamble's periodic pattern would pull the taps toward a
single frequency, so it is left out. LMS needs ``lms_en`` and the target needs
``tgt_en``, both read in R+6.

Each adapted tap j (0, 1, 2, 5, 6, 7, 8, 9) has a 22-bit accumulator with
``F_j = acc_j >>> 12``. Each bank's target taps have 20-bit accumulators with
``g_i = acc_gi >>> 10``. The gradients of a word are

* ``G_j = sum over n of e_n * z_(n, 3-j)`` (s20), where ``z_(n, 3-j)`` is the
  sample that met tap j for lane n,
* ``S_i = sum over n of e_n * s_(n-i)`` (s13), for i = 1, 2.

The products and signed errors are registered at the end of R+3, the sums of
lanes 0-3 and 4-7 at R+4 and the totals at R+5. At the end of R+6

* ``acc_j = sat(acc_j - (G_j >>> lms_shift), 22)``,
* ``acc_gi = sat(acc_gi + (S_i >>> tgt_shift), 20)``, in the word's bank.

Note that the floored LMS step adds half an accumulator LSB to every adapted
tap on every word, on average. The transition-shift loop chapter (section
Low-jitter channel) gives what that drift does to the class estimates.

A word emitted in cycle E' uses the new taps when ``E' >= R + 7``.

When an update changes ``g1`` or ``g2`` of a bank, ``eq_ddnp_tgt`` is valid in
cycle R+7 with that bank's tag and new target. An ``lts_eq_est`` update sets ``D``
of its bank at the end of its cycle.

Parameters
----------

When a word with ``bank_load`` is emitted, its own products already use
``cfg_banks[bank].eq.fir``. At the end of E

* every tap accumulator is loaded with ``acc_j = F_j << 12``,
* the bank's target accumulators with ``acc_gi = g_i << 10`` from
  ``cfg_banks[bank].eq.tgt``,
* the bank's estimates ``D`` from ``cfg_banks[bank].lts.est`` and its kernel
  correction from ``cfg_banks[bank].lts.kernel``,
* ``lms_en``, ``tgt_en``, ``lms_shift`` and ``tgt_shift`` from
  ``cfg_banks[bank].eq``.

No tap or target update is made at the clock edge of a load, whichever bank the
update belongs to. Taps 3 and 4 keep
the loaded value until the next load. Nothing is reloaded on a sector of the same
bank, so the adapted state carries over.

Snapshot
--------

When a word with ``close`` and ``snap_en`` is emitted in cycle E,
``eq_cfg_snap_hdr`` is valid in cycle E+1 with the word's ``seq`` and ``bank``,
and ``eq_cfg_snap`` holds the ten taps and the target of that bank in force in
E. Updates from the sector's last few words are not in the snapshot.
