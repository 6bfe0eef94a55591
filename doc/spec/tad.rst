Thermal-asperity and media-defect detector
==========================================

The detector watches the raw ADC words beside the front end and flags stretches
of a sector that carry no usable signal. A thermal asperity heats the reader,
which throws the baseline toward one rail and often drives the ADC into
saturation. A media defect leaves a stretch whose amplitude has dropped well
below the rest of the sector. The unit decides per ADC word. A flagged word has
all eight ``erase`` bits set on the front end's output word, and from there the
flags travel with the samples. Every adapting loop holds over a flagged word,
the timing loop runs on at its frequency, and the detector gives a flagged bit
zero-information branch metrics and an LLR of 0.

The unit sits beside the front end and adds nothing to the main path's latency.
It is present when the top's ``SWR_TAD_EN`` is 1. In the reduced build
``tad_fe_erase`` is tied to zero, so no erasure flag is ever set, and the
detector's registers read zero.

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
     - registered ``adc_valid``, the signal the front end gets
   * - ``top_tad_adc_data``
     - in
     - ``swr_adc_t [7:0]``
     - registered ADC samples, index 0 oldest
   * - ``top_tad_read_gate``, ``top_tad_servo_gate``
     - in
     - ``logic``
     - registered formatter gates, the signals the front end gets
   * - ``cfg_tad_sector``
     - in
     - ``swr_sector_t``
     - the sector-start decision that the front end gets
   * - ``cfg_banks``
     - in
     - ``swr_banks_t``
     - the three parameter banks
   * - ``tad_fe_erase``
     - out
     - ``logic [7:0]``
     - erasure flags of the ADC word that was at the input four cycles earlier
   * - ``tad_cfg_report``
     - out
     - ``swr_tad_report_t``
     - record of the latest sector, held until the next one
   * - ``tad_cfg_event``
     - out
     - ``logic``
     - one-cycle pulse when an event begins

Words and parameters
--------------------

The unit reads the same sample words as the front end. It keeps an in-sector
flag, set by ``cfg_tad_sector.start`` and cleared in a cycle with read gate low
and no start. In cycle t the ADC word is a sector word when ``adc_valid`` is set,
the servo gate is low, and either ``start`` is set or the in-sector flag is set
with read gate high. Sector words are numbered w = 0, 1, 2 and so on from the
first one after the start. Servo-gate words are skipped without breaking the
numbering, and every other word is ignored and never flagged. We write t(w) for
the cycle in which word w is at the input. It is the cycle in which the front
end takes the same word.

On a start with ``bank_load`` the unit loads every field of
``cfg_banks[bank].tad`` (bank tag 3 reads bank 0). Reset clears them, which
switches every detector off. The fields and their positions are listed in the
interface document (Banks).

.. list-table::
   :header-rows: 1

   * - field
     - range
     - meaning
   * - ``sat_count``
     - 0 to 15
     - near-full-scale samples in two words that make a saturation hit, 0 off
   * - ``sat_margin``
     - 0 to 7
     - codes below full scale that still count as near full scale
   * - ``jump_thresh``
     - 0 to 31
     - baseline shift in ADC LSB that makes a jump hit, 0 off
   * - ``level_shift``
     - 0 to 7
     - time constant of the baseline and of the envelope's fall, 2^level_shift words
   * - ``md_shift``
     - 0 to 3
     - time constant of the short-term envelope and of the envelope's rise,
       2^md_shift words
   * - ``md_frac``
     - 0 to 7
     - defect level in eighths of the running envelope, 0 off
   * - ``md_len``
     - 0 to 15
     - low words in a row that make a defect event, 0 acts as 1
   * - ``ext_before``
     - 0 to 3
     - cycles flagged ahead of an event, 3 acts as 2
   * - ``ext_after``
     - 0 to 63
     - sector words flagged after an event

Detection
---------

For sector word w with samples ``a_0`` to ``a_7`` (ADC codes from -32 to 31)
the unit forms:

* ``n_w``, the number of samples with ``a_i >= 31 - sat_margin`` or
  ``a_i <= sat_margin - 32``,
* ``S_w = a_0 + ... + a_7``,
* ``E_w = max |a_i|``, from 0 to 32,
* ``N_w = n_(w-1) + n_w`` and ``T_w = S_(w-1) + S_w``, where word 0 takes
  ``n_(-1) = 0`` and ``S_(-1) = S_0``.

Three running levels carry 7 fraction bits: the baseline ``B`` (s17), a
two-word sum, the envelope ``L`` (u13) and the short-term envelope ``A``
(u13), both on the scale of ``E``. Word 0 sets ``B = T_0 << 7`` and
``L = A = E_0 << 7`` and is tested for saturation only. Word w >= 1 first moves
the short-term envelope,

``A = A + (((E_w << 7) - A) >>> md_shift)``,

and is then tested against this ``A`` and against ``B`` and ``L`` as they stand
after word w-1:

* saturation hit: ``sat_count != 0`` and ``N_w >= sat_count``,
* jump hit: ``jump_thresh != 0`` and ``|T_w - (B >>> 7)| >= 16 * jump_thresh``,
* low word: ``md_frac != 0`` and ``8 * A < md_frac * L``, which is ``A``
  below ``md_frac/8`` of the envelope with no divide,
* run length ``r_w``, which is ``min(r_(w-1) + 1, 15)`` on a low word and 0
  otherwise, with ``r_0 = 0``,
* defect hit: a low word with ``r_w >= max(md_len, 1)``.

A word with no saturation hit, no jump hit and no low flag is clean, and only a
clean word w >= 1 moves the other two levels:

* ``B = B + (((T_w << 7) - B) >>> level_shift)``,
* ``L = L + (((E_w << 7) - L) >>> k)``, with ``k = md_shift`` when
  ``E_w << 7`` is above ``L`` and ``k = level_shift`` otherwise,

where ``>>>`` is an arithmetic shift (floor). Holding ``B`` and ``L`` over every
hit keeps them at the signal's level before the event, so an event lasts as
long as its cause, up to the end of the sector.

The envelope rises fast and falls slowly, so it settles on the data's level
within a few words after the preamble, whose 2T pattern has about half the
data's peak amplitude. The short-term envelope spreads a drop over about
``2^md_shift`` words. This keeps the 2T postamble (8 words in our formats) and
short runs of dense data above the defect level, while a dropout to half
amplitude is found 5 to 20 words after it begins.

With data peaks near 20 codes, as in our synthetic channel, we use
``sat_count`` 6, ``sat_margin`` 1, ``jump_thresh`` 24, ``level_shift`` 6,
``md_shift`` 3, ``md_frac`` 5 and ``md_len`` 4. A 16-bit run of one polarity
moves ``T`` by about 320, which stays below the jump threshold of 384.

A word with a saturation or jump hit is a thermal-asperity word, and a word with
a defect hit is a defect word. Either one is an event word. An event begins at a
thermal-asperity word whose previous sector word was not one, and the same for a
defect. Word 0 has no previous word.

Flagged span
------------

Word w is flagged when one of these holds:

* w is an event word,
* an event word v of the same sector has ``t(w) < t(v) <= t(w) + e``, with
  ``e = min(ext_before, 2)``,
* an event word v of the same sector has ``w - ext_after <= v < w``.

A flagged word has all eight bits of ``tad_fe_erase`` set in cycle t(w)+4, and
the front end puts them on the output word that it writes at the end of that
cycle. In every other cycle the output is zero.

The extension before an event is counted in cycles, because it is limited by
time. The unit decides a word's hits at the end of its second cycle, so in cycle
t(w)+4 it knows the hits of the words that arrived up to cycle t(w)+2. Reaching
further back would need the front end to hold its words longer, which would add
latency to the main path. With ``adc_valid`` high in every cycle an extension of
2 cycles is 2 words, or 16 samples, and a bubble shortens it. The extension
after an event is counted in sector words. Neither crosses a sector start.

The samples next to a flagged word are spread into the bits around it by the
interpolator (3 samples either side) and the FIR (3 bits ahead and 6 behind). We
set ``ext_before`` to 2 and ``ext_after`` to at least 2, so that every loop
error that uses a corrupted sample falls in a flagged word.

Erased samples downstream
-------------------------

The flags ride on ``ctl.erase`` from the front end on, and each unit handles
them as its chapter states. In short:

* the front end's gain and baseline loops, the timing loop, the LMS and the
  target adaptation skip every word with any erased bit,
* the timing loop's preamble updates skip a decision with any erased instant,
  and the feed-forward frequency load is skipped when any sample word of
  acquisition blocks A or B had an erased sample,
* between updates the NCO runs on with its phase and frequency held, so the bit
  instants keep their spacing across the erasure,
* the detector sends an erased position to its branch-metric lane as 0 with its
  ``zero_info`` bit set, so all its radix-2 metrics are 0,
* the LLR of an erased bit is 0 and its hard bit is the ML decision,
* the DDNP adaptation and the LTS loop skip every bit with an LLR of 0, and so
  every erased bit,
* the sector status has ``erasures`` set when any data bit of the sector was
  erased.

Events at special places
------------------------

**Preamble.** The flagged words are skipped by every preamble loop, and the
sector goes on with the updates it has. When the flags miss acquisition blocks
A and B (sample words 2 to 5 and 14 to 19 after the zero-phase start) and the
sync mark, the sector finds its mark and decodes normally, with its loops short
of the skipped updates.
When they cover a word of block A or B, the feed-forward load is skipped and
only the acquisition-gain loop, from bit 153 on, pulls the phase and frequency
in. Such a sector is outside the acquisition target. It may find its mark and
decode, or close with ``no_sync``, and in both cases it has one close and a
status. When the flags reach the sync mark, the next paragraph applies.

**Sync mark.** The sync search counts an erased decision as a mismatch,
whatever its value. The mark is found where it lies if its erased bits and the
decision errors on the rest come to at most ``sync_max_err``. Otherwise the
search runs to the end of its window and the sector closes with ``no_sync``
and no data. An erasure therefore never makes a false sync.

**Data.** The sector closes normally with its status, which has ``erasures``
set.

Every event ends at the next sector start at the latest, and a new sector
starts its levels from its own first word, so the next sector is unaffected.

Recovery span
-------------

The flagged span of an event is the run of data bits with an erasure flag.
The recovery span is the 8 bits before it and the 32 bits after it. For a
defect event it also covers every bit from the start of the defect to the
flagged span, because the detector flags a defect only once the short-term
envelope has crossed the defect level. The bits after the span are
decided without knowledge of the erased bits that precede them in the target
and the predictors, and the timing loop resumes from the state it held.

Outside the flagged span and the recovery span, the hard decisions match those
of the same sector without the event, provided that sector decodes without
errors around the span. With noise a marginal bit elsewhere can still differ,
because the loops skipped the updates that they would have made over the span.

Report and interrupt
--------------------

The unit counts, per sector, the thermal-asperity events (``TA``), the defect
events (``MD``) and the flagged words (``WORDS``). The counts saturate at 255,
255 and 65,535. When the in-sector flag clears, the sector's sequence number
and counts form a new ``tad_cfg_report`` with ``valid`` set, at most five
cycles later. The record is held until the next sector ends, and reset clears
it. The configuration unit shows it in ``TAD_SECTOR`` and ``TAD_WORDS``. Since a
sector's done comes after its last word has crossed the whole chain, the
registers already hold that sector's record when its done is seen.

``tad_cfg_event`` pulses once for each event that begins, and sets
``IRQ_STATUS.TAD_EVENT``.

Timing
------

The hit tests of word w are registered at the end of cycle t(w)+1. The flags
are formed in cycle t(w)+4 from registered state, and the front end registers
them at the end of that cycle. ``tad_cfg_event`` is high in cycle t(w)+2 for a
word that begins an event.
