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

A decision ``ahat`` is the bit value. Its level is ``s = +1`` for bit 1 and
``s = -1`` for bit 0.

Word flow
---------

The FIR looks three bits ahead, so a word with samples waits in a holding
register until the next word arrives and lends its first three samples. A
control-only word or a word with ``close`` never waits. A word leaves the holding
register, which we call its emit cycle E, as follows:

* a waiting word is emitted in the cycle in which the next word arrives. Its
  look-ahead is that word's samples 0 to 2, or zero if that word is control-only
  or has ``sos`` set,
* a control-only word or a close word is emitted in the cycle after it arrived,
  with a zero look-ahead.

Every arriving word enters the holding register, so at most one word is emitted
per cycle and words leave in order. With one word per cycle a word is emitted in
the cycle after it arrived, and ``eq_det_word`` carries it four cycles later,
which is the unit's latency of 5 cycles.

The FIR history is the last six samples of the last emitted word with samples.
It reads as zero for a word with ``sos`` set, and a control-only word leaves it
unchanged. The decision history, the last six decisions, is cleared to bit 0 by
a word with ``sos`` and advances only on words with samples.

Filter
------

For lane n of a word (n = 0 oldest), let ``z_m`` be the sample m positions after
it, so ``z_1`` to ``z_3`` may come from the look-ahead and ``z_-1`` to ``z_-6``
from the history. Then

``y_n = sat(round(F_0*z_3 + F_1*z_2 + ... + F_9*z_-6, 8), 8)``

which is ``y_n = sum of F_j * z_(3-j)``. Tap 0 takes the newest sample and tap 3
the lane's own. The products are registered at the end of E. Each lane's ten
products are added as tap groups 0-3, 4-7 and 8-9, registered at the end of E+1,
and ``y`` is registered at the end of E+2. A control-only word has ``y = 0``.

Tentative decisions
-------------------

The slicer decides lane n from y and the two decisions before it:

``ahat_n = 1`` when ``16*y_n >= g1*s_(n-1) + g2*s_(n-2)``, else 0.

The four thresholds of every lane are compared in parallel and the decisions of
the eight lanes are then resolved in order, lane 0 from the last two decisions of
the previous word with samples. The decisions and y are registered at the end of
E+3 and go out on ``eq_det_word`` in cycle E+4, with ``ahat`` held for
``eq_loop_fb``. A control-only word has all decisions zero and does not advance
the history.

Expected sample and error
-------------------------

The expected sample is the target on the decisions plus the LTS correction:

``v_n = round(256*s_n + g1*s_(n-1) + g2*s_(n-2), 4) + L_n``, and
``e_n = sat(y_n - v_n, 9)``.

A transition sits at bit m when ``ahat_m`` differs from ``ahat_(m-1)``. Its sign
``b_m`` is +1 for a 0 to 1 transition and -1 for 1 to 0. Its run r is the number
of equal bits that end at bit m-1, counted back to at most 4 (the bits
``ahat_(m-1)`` ... ``ahat_(m-4)``). Its class index is ``k = 4*p + (r - 1)`` with
``p = 1`` for a 0 to 1 transition, so class 7 is a rising transition after four
or more zeros. The LTS loop uses the same classes.

A transition that sits late by ``D_k`` moves the target's step response by about
``D_k`` times its derivative, which for a monic 3-tap target we take as the
target taps themselves. The correction table, rebuilt from the current estimates
and target, is

* ``T_k0 = round(256*D_k, 11)``,
* ``T_k1 = round(g1*D_k, 11)``,
* ``T_k2 = round(g2*D_k, 11)``,

and the correction of lane n sums the three transitions nearest before it:

``L_n = -(b_n*T_(k_n)0 + b_(n-1)*T_(k_(n-1))1 + b_(n-2)*T_(k_(n-2))2)``

with ``b_m = 0`` where there is no transition. ``L_n`` and the target part of
``v_n`` are registered at the end of E+4, and ``e`` at the end of E+5, so
``eq_loop_fb`` carries the word in cycle E+6. A control-only word has ``e = 0``.

The target ``g1``, ``g2`` used for a word's slicer and expected sample, and the
estimates ``D`` used for its table, are the values in force in its emit cycle E.
A later change does not reach a word that is already past E.

Adaptation
----------

A word adapts the taps and target when ``ctl.valid`` is set, ``ctl.empty``,
``ctl.servo``, ``ctl.preamble`` and every ``ctl.erase`` bit are clear, and its
``ctl.seq`` is the sequence number of the last word emitted with ``sos``, checked
in cycle E+9. The preamble's periodic pattern would pull the taps toward a
single frequency, so it is left out. LMS needs ``lms_en`` and the target needs
``tgt_en``, both read in E+9.

Each adapted tap j (0, 1, 2, 5, 6, 7, 8, 9) has a 22-bit accumulator with
``F_j = acc_j >>> 12``. Each target tap has a 20-bit accumulator with
``g_i = acc_gi >>> 10``. The gradients of a word are

* ``R_j = sum over n of e_n * z_(n, 3-j)`` (s20), the sample that met tap j for lane n,
* ``S_i = sum over n of e_n * s_(n-i)`` (s12), for i = 1, 2.

The products and signed errors are registered at the end of E+6, the sums of
four lanes at E+7 and the totals at E+8. At the end of E+9

* ``acc_j = sat(acc_j - (R_j >>> lms_shift), 22)``,
* ``acc_gi = sat(acc_gi + (S_i >>> tgt_shift), 20)``.

A word emitted in cycle E' sees the result when ``E' >= E + 10``.

Whenever an update changes ``g1`` or ``g2``, ``eq_ddnp_tgt`` is valid for one
cycle (the cycle after the update) with the new target and the bank tag of the
last sector emitted. An update ``lts_eq_est`` whose ``bank`` equals that tag sets
``D`` at the end of its cycle.

Parameters
----------

When a word with ``bank_load`` is emitted, its own products already use
``cfg_banks[bank].eq.fir``, and its slicer, expected sample and table use
``cfg_banks[bank].eq.tgt`` and ``cfg_banks[bank].lts.est``. At the end of E the
accumulators are loaded with ``acc_j = F_j << 12`` for every tap and
``acc_gi = g_i << 10``, ``D`` is loaded, and ``lms_en``, ``tgt_en``,
``lms_shift`` and ``tgt_shift`` are taken. A load takes priority over an update
at the same clock edge. Taps 3 and 4 keep the loaded value until the next load.
The state is not reloaded on a sector of the same bank.

Snapshot
--------

When a word with ``close`` and ``snap_en`` is emitted in cycle E,
``eq_cfg_snap_hdr`` is valid in cycle E+1 with the word's ``seq`` and ``bank``,
and ``eq_cfg_snap`` holds the ten taps and the target in force in E. Updates
from the sector's last ten emitted words are not in the snapshot.
