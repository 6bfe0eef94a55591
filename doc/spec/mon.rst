Signal-quality monitor
======================

The monitor measures each sector's equalizer mean-square error and a histogram
of the detector's reliabilities, for margin tests and head screening. It listens
to the loop feedback bus and to the decision stream and drives nothing on the
main path. The unit is present when the top's ``SWR_MON_EN`` is 1. In the reduced
build its result registers read as zero.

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
   * - ``eq_loop_fb``
     - in
     - ``swr_fb_word_t``
     - errors of the equalizer
   * - ``det_dec_word``
     - in
     - ``swr_dec_word_t``
     - decisions and LLRs
   * - ``cfg_banks``
     - in
     - ``swr_banks_t``
     - the three parameter banks
   * - ``mon_cfg_mse``
     - out
     - ``logic [31:0]``
     - MSE of the latest monitored sector, shown in ``MON_MSE``
   * - ``mon_cfg_hist``
     - out
     - ``logic [3:0][7:0]``
     - histogram of the latest monitored sector, shown in ``MON_HIST``, bin 0 in
       the low field

The outputs change only when a sector's result is latched and hold it until the
next one.

Equalizer MSE
-------------

A word of ``eq_loop_fb`` counts when ``ctl.valid`` is set and ``ctl.empty``,
``ctl.servo``, ``ctl.preamble`` and every ``ctl.erase`` bit are clear. Its energy
is ``q = e_0^2 + ... + e_7^2`` (u20). The monitor keeps a running mean ``M``
(u32) of ``q * 4096``, so no divide is needed:

* the first counted word of a sector sets ``M = q << 12``,
* every later counted word sets ``M = M + (((q << 12) - M) >>> mse_shift)``.

``mse_shift`` is taken from ``cfg_banks[ctl.bank].mon`` on the sector's word
with ``sos``. On the word with ``close``, ``M`` is latched into ``mon_cfg_mse``.
With ``mse_shift`` well below the log2 of the sector's word count, ``M`` is the
sector's mean-square error, in target units squared per sample equal to
``M / 2^23`` (4,096 for the fraction, 8 samples and 256 for the 1/16 scale of
``e``).

Reliability histogram
---------------------

For every bit of a non-empty ``det_dec_word`` word, the bin is
``min(|llr| >> hist_shift, 3)`` with ``|llr|`` from 0 to 32, and that bin's 8-bit
counter rises by one, saturating at 255. An erased bit has an LLR of zero and
falls into bin 0. The first word of a sector (``sos``) clears the counters before
its own bits count and takes ``hist_shift`` from ``cfg_banks[ctl.bank].mon``, and
the word with ``close`` latches them into ``mon_cfg_hist`` after its own bits
count. The LLR is the sign of the decision on the saturated, scaled metric
difference, so the histogram is the metric-difference histogram at the LLR's
scale. Bins 0 to 2 count the weak bits, which is what a margin test looks at, and
bin 3 usually saturates.

Timing
------

Both results update their outputs two cycles after the close word is on the
monitor's input. Nothing the monitor does changes another unit, so the chain is
bit-exact with and without it.
