Thermal-asperity and media-defect detector
==========================================

The detector watches the raw ADC samples beside the front end and marks samples
that carry no usable signal. A thermal asperity heats the reader and throws the
samples toward a rail, often into ADC saturation, and a media defect leaves a
stretch with almost no signal. Marked samples get their ``erase`` flag set on the
front end's output word. From there the flags travel with the stream, every
adapting loop skips a word with any erasure, and the detector gives an erased
bit an LLR of zero. The unit is present when the top's ``SWR_TAD_EN`` is 1. In the
reduced build ``tad_fe_erase`` is tied to zero.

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
   * - ``top_tad_adc_valid``
     - in
     - ``logic``
     - registered ``adc_valid``, the same signal the front end gets
   * - ``top_tad_adc_data``
     - in
     - ``swr_adc_t [7:0]``
     - registered ADC samples, index 0 oldest
   * - ``cfg_tad_sector``
     - in
     - ``swr_sector_t``
     - the front end's sector start decision
   * - ``cfg_banks``
     - in
     - ``swr_banks_t``
     - the three parameter banks
   * - ``tad_fe_erase``
     - out
     - ``logic [7:0]``
     - erasure flags of the ADC word that was at the input four cycles earlier

Parameters
----------

On a sector start with ``bank_load``, the unit loads ``ta_thresh``,
``md_thresh`` and ``hold_samples`` from ``cfg_banks[bank].tad``. After reset all
three are zero, and a threshold of zero switches its detector off.

Detection
---------

Only ADC words with ``adc_valid`` set count. Samples are numbered k in arrival
order, eight per word, and the numbering runs on across sectors. Let
``|a_k|`` be the magnitude of sample k (0 to 32).

* Thermal asperity: sample k is hit when ``ta_thresh`` is not zero and
  ``|a_k| >= ta_thresh``.
* Media defect: every sample of a word is hit when ``md_thresh`` is not zero and
  the largest ``|a|`` over this word and the previous valid word is below
  ``md_thresh``.
* Sample k is erased when a hit lies at or before it by at most ``hold_samples``
  samples, that is at some j with ``k - hold_samples <= j <= k``.

A run of 200 saturated samples (codes 31 or -32) with ``ta_thresh`` at 31 or less
is therefore erased in full, plus ``hold_samples`` samples after it. The front of
an asperity is erased from its first hit only, because the front end does not
wait for a look-ahead.

Timing
------

The flags of the ADC word in cycle c are on ``tad_fe_erase`` in cycle c+4, where
the front end puts them on the word it writes in that cycle. For a cycle with
``adc_valid`` low the output is zero. The hold distance is carried from word to
word as a saturating count of samples since the last hit. Reset sets it beyond
any hold, so no sample is erased before the first hit.
