Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second review of the plan followed with the same
brief. Each row below is a fault that held for the plan, the case that shows it,
its severity, the fix now in the design, and the test or run that covers it.
The suites named are under ``dv/tests`` and run in ``make test``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Read gate falls while a window is in its forward pass. No more samples
       arrive, the window waits forever and the in-order merge stalls every later
       sector. The same holds for servo gate in data and a read-gate fall in the
       postamble.
     - high
     - Every sector ends with exactly one close. Open windows run on with
       zero-information metrics after the close, empty windows are not launched,
       and the close passes the merge in order.
     - ``top``: ``test_read_gate_drop_mid_window``, ``test_read_gate_drop_in_postamble``, ``test_read_gate_drop_after_tail``, ``test_servo_gate_in_data``, each followed by a sector that must decode. ``det``: ``aborted_sectors``. Passes.
   * - R2
     - A sector without sync has no data, so it never produces a closing beat or
       a sector done.
     - high
     - The close writes a sector record, and the output sends a status-only beat
       for a sector with no stored data. Sector done follows the record.
     - ``top``: ``test_no_sync``. ``out``: status-only beats against the model. Passes.
   * - R3
     - The sink stalls for three sectors, the third finds the buffer full and
       loses even its closing beat.
     - high
     - Sector records live in their own FIFO. The last stored beat, or a
       status-only beat, carries status and sequence number.
     - ``top_accuracy``: ``test_stall_longer_than_buffer``. ``out`` and ``out_unit``: stall past the buffer. Passes.
   * - R4
     - After reset every held bank tag is 0. Bank 0 committed first carries tag 0,
       no unit sees a change and the sector runs on reset values.
     - high
     - A bank-load flag on the first sector after reset and on every sector whose
       bank differs from the previous one.
     - ``top``: ``test_first_commit_after_reset_each_bank`` (banks 0, 1 and 2 each committed first) and ``test_bank_miss``. Passes.
   * - R5
     - Two banks are complete for heads that are no longer read. Every write is
       refused and head switches fail until reset.
     - high
     - A cancel command returns a complete bank to idle. A cancel meeting the
       sector start that activates its bank loses with PSLVERR.
     - ``cfg``: ``cancel_against_sector_start`` and ``commit_sequence``. ``make formal``: the commit-controller proof. Passes.
   * - R6
     - A short sector's end overtakes the save of the previous sector in the late
       units, and firmware reads a mix of two heads.
     - high
     - Two save buffers by sector parity, each with bank, sector number and a
       sequence count that is odd while being written. The snapshot-enable flag
       keeps a buffer from mixing sectors.
     - ``top``: ``test_back_to_back_short_sectors_save_buffers``. ``cfg``: ``save_buffer_sequence``. Passes.
   * - R7
     - At a true tau of 1.000 a backward phase step puts nine bit instants into
       one ADC word.
     - high
     - The interpolators compute the oldest eight pending instants, one may carry
       over with one more word of history, and the packer holds 16 bits.
     - ``fe``: ``test_tau_one_with_steps_both_ways``. ``itr_unit``: ``tau_one_phase_steps``. Passes.
   * - R8
     - A feedback loop with eight or more cycles of delay cannot pull a 1,000 ppm
       offset to 0.05 T by preamble bit 160.
     - high
     - Feed-forward frequency acquisition from two phase measurements on the
       sample words ahead of the interpolators, 104 samples apart, loaded with
       an extrapolated phase before preamble bit 160.
     - ``fe``: ``test_acquisition_plus_1000_ppm`` and ``test_acquisition_minus_1000_ppm`` (0.033 T and 0.038 T at 18.5 dB). Passes.
   * - R9
     - The LTS error never contains the loop's own correction, so the integrator
       runs past the injected shift.
     - high
     - The LTS error subtracts the current correction.
     - ``lts``: bit-exact against the model. ``lts_unit``: ``tracks_shifts_over_three_sectors``. Passes. The figure at the top (``top_lts``) misses, see the README's known issues.
   * - R10
     - Timing and LMS absorb half of a run-1 shift as phase or delay, and a shift
       common to every class reads as zero.
     - high
     - Timing and LMS errors use the LTS-corrected expected sample. Estimates are
       relative to the preamble's run-2 transitions, whose mean is held at zero.
     - ``top_lts``: single classes, several classes and a common offset, against the run-2 mean, on the default and the low-jitter channel. The common-offset case fails on both channels, and the seed runs (``make lts-seeds``) miss in all four cases on both channels, listed as known failures. With no shift injected the run-1 classes read 0.012 T to 0.015 T early and the run-4+ classes about 0.012 T late.
   * - R11
     - A head switch deferred after a short sector leaves the next sector on the
       wrong bank.
     - high
     - One DDNP working copy per bank, so a switch never waits.
     - ``top``: ``test_switch_abort_switch``. ``ddnp_unit``: ``load_aborts_build``. Passes.
   * - R12
     - Gain loop and FIR both own amplitude, timing loop and FIR both own delay,
       and the split wanders until something saturates.
     - medium
     - The FIR main tap and one neighbouring tap are fixed.
     - ``fe``: ``test_loops_stay_in_range_over_sectors``. ``top_accuracy``: ``test_accuracy_plain_viterbi`` over five sectors on one bank. Passes. In the data the gain and baseline loops adapt on quiet lanes only, because elsewhere they share directions with the LTS estimates.
   * - R13
     - A 5-bit pattern cannot tell the class of its older transition, so one mean
       entry cannot hold both corrections.
     - medium
     - The LTS part of an entry averages the classes the pattern cannot tell
       apart, with weights fixed in the specification.
     - ``ddnp_unit``: ``random_tables`` against the model's table construction. Passes.
   * - R14
     - The latency budget missed the sync-alignment delay and the stages after
       the last backward row.
     - medium
     - The first window starts from the sync mark's known state, and the budget
       lists every stage (307 cycles since the DDNP lane took a sixth cycle).
     - ``top``: ``test_latency_full_sector`` (305 cycles at most over a 40,960-bit sector). Passes.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A radix-4 step merges four paths. Keeping only the best loser loses the
       difference of a single-bit error in the other dropped bit, so that bit's
       LLR comes from a longer error event and is far too confident. Hard
       decisions and BER are unaffected.
     - high
     - Each decision row keeps, per state, the best loser that differs in the
       older dropped bit and the best that differs in the newer one, and the
       backward sweep injects both.
     - Model self-tests: the SOVA against brute-force max-log LLRs. ``det``: bit-exact LLRs at several SNRs. ``top``: bit-exact LLRs in noisy sectors. Passes.
   * - S2
     - The record FIFO is full when a sector with stored beats closes. Its
       record is dropped but its beats stay, and every later sector is shifted
       onto the wrong sequence number with good status.
     - high
     - A record entry is reserved before a sector's first beat is stored. With
       none free, every beat of the sector is discarded and its sector done
       reports overflow and a lost record.
     - ``out_unit``: ``record_reservation``. ``out``: record reservation against the model. ``top``: ``test_record_fifo_full``. Passes.
   * - S3
     - The AFE lowers ``adc_valid`` as read gate falls. The abort marker has no
       word to ride on, so the sector never closes and the formatter hangs.
     - high
     - The front end writes a control-only word for every gate edge, and the
       abort word flushes the interpolator's look-ahead and packer.
     - ``fe_eq_unit``: ``words_and_gate_edges``. ``top``: read-gate drops with ``adc_valid`` low from the same cycle. Passes.
   * - S4
     - Two phase measurements 32 bits apart estimate a 1,000 ppm offset with
       about 1,240 ppm of noise at a realistic preamble SNR.
     - high
     - The two phase measurements are taken on the sample words ahead of the
       interpolators, 104 samples apart, and the frequency and an extrapolated
       phase are loaded before preamble bit 160.
     - ``fe``: the two acquisition tests, as for R8. Passes.
   * - S5
     - Read gate drops early in a sector and returns on another head. The new
       bank becomes active before the first sector's load flag reaches the late
       units, which then load the wrong bank.
     - high
     - Each unit loads from the bank named by the word's tag. Active and draining
       banks are write-protected until their sectors close.
     - ``top``: ``test_switch_abort_switch`` and ``test_short_read_gate_gap``. Passes.
   * - S6
     - The data-end marker closes the sector before its 32 tail bits. A read-gate
       fall in the tail then gives a second close, and zero-information padding
       after data end weakens the last bits of every good sector.
     - medium
     - Data end is a position marker only. The single close sits on the word
       with the last tail bit or on an earlier abort, and padding starts after
       it.
     - ``top``: ``test_read_gate_drop_in_postamble`` (one close for a fall in the tail) and ``test_read_gate_drop_after_tail``. ``det`` and ``itr_unit``: close placement. Passes.

Review of the transition-shift redesign
---------------------------------------

The redesign of how the loops share the signal (calibrated shift kernel,
gain and baseline loops in the data on quiet lanes, step-shift clamp and the
mark-sliced sync search) was reviewed before its RTL by one reviewer who had
only the requirements and the revised chapters. The findings and what was done
with them:

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - L1
     - With every loop live, the several-class case ends 0.023 T from its
       shift after three sectors in the floating-point chain, over the 0.02 T
       figure.
     - high
     - None. Over twelve seeds per case in the floating-point chain the
       several-class case misses in 2 of 12 runs with an unbiased LMS step and
       in 12 of 12 with the floored step's drift (class 3 late by 0.037 T on
       average). The other loops' tentative decisions add 0.018 T to class 3
       there, and the timing loop's phase wander less than 0.002 T. It is
       listed as a missed target.
     - ``make lts-study PART=seeds``. The RTL seed runs (``make lts-seeds``) miss as well.
   * - L2
     - The study feeds the LTS loop the written bits, not the detector's
       decisions, and runs one three-sector case per row.
     - high
     - The seed part runs twelve seeds per case, and with the loop on the
       floating-point DDNP detector's decisions every class mean moves by at
       most 0.0012 T. The exclusion of transitions next to a zero LLR is not
       modelled there.
     - ``make lts-study PART=seeds``. The RTL figures use the detector's decisions.
   * - L3
     - A zero LLR marks a weak bit as well as a missing sample, so excluding
       transitions next to one biases the estimates.
     - medium
     - Measured in RTL: without the exclusion the worst class moved by less
       than 0.001 T. The rule is unchanged.
     - ``top_lts`` runs.
   * - L4
     - Alternating data diverges at a step shift of 8 or 9, because the
       rise-minus-fall mode has a window gain of about 1,550.
     - high
     - The stable range is 11 to 15, and the bank register clamps a lower
       value to 11. The chapter gives the stability condition.
     - ``cfg``: ``lts_step_shift_clamp``. ``lts_unit``: alternating data at the clamp.
   * - L5
     - A baseline lag under the stated drift is taken by the rise and fall
       classes (about 0.01 T), and a gain lag by the run-1 classes.
     - high
     - Measured and stated as a miss. The DC part is not taken out of the
       regressor.
     - ``make lts-study PART=drift`` misses the target under the drift in every case. ``top_lts``: ``test_lts_with_front_end_drift`` passes on its own seed (worst class 0.0172 T, gain and baseline within their bounds), which is no figure for the case.
   * - L6
     - Words flagged as preamble up to the sync decision adapt gain and
       baseline at the preamble steps on every lane.
     - medium
     - Stated in the front-end chapter, not changed.
     - Open.
   * - L7
     - Dense data has no quiet lanes, so gain and baseline hold for the whole
       sector.
     - medium
     - The chapter states the random-data assumption. No fallback is built.
     - Open.
   * - L8
     - No stable range is given for the data-phase gain step.
     - medium
     - The chapter gives 3 or more. The register does not clamp it.
     - Open.
   * - L9
     - The sync slicer uses the bank's programmed target while the equalizer
       adapts its own.
     - medium
     - Stated as a limit.
     - Open.
   * - L10
     - The slicer assumes the preamble ends in two 0 bits.
     - low
     - Stated as a limit.
     - Open.
   * - L11
     - Slicing with the mark's own bits lowers the mismatch count at positions
       before the mark, and false early matches were not measured.
     - low
     - Stated as a limit.
     - Open.
   * - L12
     - For the first window after a load, the LTS loop uses the estimates with
       the run-2 mean removed while the equalizer and DDNP unit use them as
       loaded.
     - low
     - Not addressed.
     - Open.
   * - L13
     - The procedure that gives the kernel correction is not specified, and
       it resets to zero.
     - medium
     - Not specified. The tests take the correction from the floating-point
       calibration of their channel. The effect of a zero correction on the
       design is not measured.
     - Open.
   * - L14
     - Bit slips in the several-class case were seen in two study variants,
       and their rate at the design settings is not known.
     - medium
     - Not measured.
     - Open.

Review of the DDNP adaptation change
------------------------------------

Variance votes on every bit with a fraction below ``ivar``, the shipped DDNP
configuration, the default channel's 0.08 T of jitter and the sixth
branch-metric cycle were reviewed before their RTL by one reviewer who had only
the requirements, the plan, the DDNP chapter and the proposed change.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - D1
     - At 0.08 T of jitter the frequency estimate from two phase measurements
       32 bits apart is off by about 900 ppm rms, as much as the offset it
       removes, so the acquisition target may be missed. The LTS estimates see
       the same jitter.
     - high
     - The acquisition tests keep the 0.02 T channel and run on the default
       channel as well. The LTS tests run on the default channel and on a
       low-jitter channel. A miss on either channel is listed, not hidden by a
       choice of channel.
     - ``fe``: the four acquisition tests and their ``_default_channel`` twins
       (0.030 and 0.040 T, and 0.044 and 0.030 T with the gain step). Floating
       point at 20.83 dB, 300 sectors: 0.039 and 0.042 T. ``top_lts`` and
       ``make lts-seeds`` on both channels.
   * - D2
     - The shipped banks hold the predictors and means at zero, so the
       accuracy target is never checked with those adaptations on.
     - medium
     - A second accuracy suite compares the RTL with the floating-point
       reference with every enable set. The loss of the full configuration
       against plain Viterbi is a known issue.
     - ``top_accuracy_all``: ``test_accuracy_every_adaptation``.
   * - D3
     - The gain of the finer step rests on single runs whose plain Viterbi
       counts differ by up to 7 errors.
     - medium
     - Runs repeated on two seeds and ten sectors, and one of 819,200 bits.
       The finer step gains little in errors (710 against 758) but cuts the
       settled spread of ``ivar`` to about a third, so it stays.
     - ``python3 dv/model/gen/ddnp_study.py --adaptive --every-bit`` with
       ``--ivar-step`` 0.125 and 0.015625, seeds 41 and 42, 10 sectors.
       ``python3 dv/model/gen/ddnp_point.py``.
   * - D4
     - With six cycles slot A's add falls on odd cycles, so a slot select
       from a parity flop would mix the two windows' path metrics.
     - medium
     - The engine already takes the slot from the delayed tag. Every cycle
       figure of the detector chapter moved by one is restated.
     - ``det_unit``: ``noiseless_sector`` (both slots of every engine). ``det``:
       ``slot_reuse_at_full_rate``. Passes.
   * - D5
     - The next sector's word 0 in the cycle after a close now votes, and its
       steps could land in the closing sector's snapshot.
     - low
     - The snapshot holds the entries as they stand at the end of the sixth
       cycle after the close word.
     - ``ddnp_unit``: ``next_sector_after_close``. Passes.
   * - D6
     - A loaded ``ivar`` of 0, a zero vote sum and a fraction-only change were
       left open, so a bit-exact model could not follow.
     - low
     - A step writes only when the gate is open and the sum is not zero. A
       load of 0 gives ``ivar_fine`` 4. Only a change of an integer field marks
       the copy for a build.
     - ``ddnp_unit``: ``loaded_ivar_zero``, ``fraction_only_change``,
       ``saturation_with_eight_votes``. Checker ``fine_step_in_range``. Passes.
   * - D7
     - After reset, bank-miss sectors run on bank 0 and their steps can land
       on a freshly loaded bank 0 copy.
     - low
     - Steps of a bank still in flight at its load are dropped, and the
       chapter says that later words of such sectors do step the loaded copy.
     - ``ddnp_unit``: ``load_with_steps_in_flight``. Passes.
   * - D8
     - The change relied on start values that the register chapter did not
       give, and the rate and settling text described the old rule.
     - low
     - The register chapter gives the recommended start values, and the DDNP
       chapter restates the rate and settling.
     - ``top_accuracy`` programs those start values.

Review of the timing-loop lock change
-------------------------------------

The screen on the returned tracking terms was reviewed before its RTL, together
with a proposal to hold the returned error until the sync decision, by one
reviewer who had only the requirements, the proposals and the timing recovery,
equalizer and stream chapters. Figures marked as top-level lock runs come from
the top-level lock tests at the operating point (low-noise fit, three
40,000-bit sectors) and with the mark 16 bits past PB.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - T1
     - Holding the returned error until the sync decision leaves the loop open
       for up to ``sync_window`` + 22 bits past PB. At tau 1.3, with a
       feed-forward step 1,000 ppm short and the mark at the window's end, the
       phase starts about 0.12 T further early. The screen already zeroes every
       term of the slicer's one-bit-late state on a run-on 2T preamble, because
       each window holds two errors of about 2 g1.
     - high
     - No hold. The returned error starts at PB+1 and the screen removes the
       late state's terms.
     - Top-level lock runs with the mark 16 bits past PB: tau 1.001 and 1.421
       at +1,000 and -1,000 ppm, 384 sectors each, no error (one sector at
       tau 1.421 slipped before the screen), and the noiseless test with every
       loop on. In the floating-point chain, moving the start 30 or 117 bits
       later left the same 7 of 24 sectors lost at tau 1.3. Model test
       ``test_itr_preamble_end`` and ``itr_unit``:
       ``tracking_screen_holds_on_a_late_run_on`` (a preamble read one bit
       late past PB makes no update, while its words unscreened sum to 6,396
       to 8,528). With the hold the top-level plain Viterbi accuracy test read
       279 errors in 204,800 bits, over its limit, against 258 before and 248
       with the screen alone.
   * - T2
     - Tau 1.0 at +1,000 ppm: the true rate lies below the lower bound of
       ``freq``, the proportional path must step the phase on every word, and
       a long sector slips and then overruns. At tau 1.001 the true rate is the
       bound itself.
     - medium
     - The Parameters table gives tau of 1.002 or more for a bit rate 1,000 ppm
       above nominal, and the design note explains the bound. Tau 1.001 at
       +1,000 ppm stays a known limit.
     - Top-level lock runs at +1,000 ppm: every sector locked, 1.67 and 1.29
       times the ideally timed detector's errors at tau 1.001 and 1.002
       (``top_lock``). The test at tau 1.001 misses its 1.3 limit.
   * - T3
     - A loop that slips with its step too short does not lock again: the
       screened term's mean over a cycle (+0.04) moves ``freq`` toward a
       shorter step, so the sector runs to the bound with status 0, more
       slowly than before.
     - medium
     - None in the design. The design note states that only a loop whose step
       was too long relocks. A lock indicator from the count of kept terms would
       need a change of its own.
     - None at present. With the frequency refinement no sector of
       ``make loop-study`` or ``top_pullin`` starts tracking far enough off to
       slip, so no run shows the case.
   * - T4
     - Word p read, word p+1 erased, word p+2 read. A rule written on bit
       indices puts the first terms of word p+2 on bits whose neighbours lie in
       the erased word, while the held registers hold word p's lanes.
     - low
     - The rule is written once on the read sequence, and the start test on the
       word that carries the term, as the RTL does it.
     - Model test ``test_erased_word_is_skipped_and_the_held_lanes_stay``.
       Passes.
   * - T5
     - The screen was stated both as "one target unit or more" and as
       ``err >>> 4`` in {0, -1}, which differ at -16.
     - low
     - Only the interval -16 to 15 is given.
     - ``itr_unit``: ``tracking_screen_keeps_errors_inside_the_range`` (15 and
       -16), ``tracking_screen_drops_terms_near_a_large_error`` (16 and -17).
       Checker ``large_error_drops_term``. Passes.
   * - T6
     - With the hold, a servo word between the match and the decision lets the
       loop track the restarted epoch's preamble from its first word.
     - low
     - No hold, so the start test uses PB of the last zero-phase start, as
       before.
     - None, the case needs the hold.
   * - T7
     - The two proposals rewrote the same paragraphs of the Loop section
       differently.
     - low
     - One text, with the read-sequence rule at its core.
     - The timing recovery chapter.

Review of the acquisition changes
---------------------------------

Two changes to timing recovery's acquisition were reviewed before their RTL,
each by one reviewer who had only the requirements, the architecture, the
proposal and the timing recovery and stream chapters: a frequency refinement
over the whole preamble (A1 to A5) and block B placed by bits (A6 to A8). Both
reviewers ran the proposals' arithmetic in copies of the unit's reference, on
the channel of the lock tests (PW50 2 T, NRZ 18 codes, 1.65 codes of noise,
0.08 T jitter) and on the acquisition accuracy case (18.5 dB, 0.02 T jitter).

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - A1
     - The acquisition target at bit 160 is missed above tau of about 1.1,
       because blocks A and B were fixed in samples: at tau 2 block B ended
       near bit 75 and the phase was extrapolated over 85 bits. The unit's
       reference read 0.043 T at tau 1.001, 0.061 T at 1.2, 0.084 T at 1.45
       and 0.129 T at 1.9999 (+1,000 ppm). The refinement lands after bit 192
       and does not change it.
     - high
     - Block B is placed by bits (A6 to A8). Between tau 1.1 and 1.22 the
       figure stays at the target (known issue).
     - ``fe``: ``test_acquisition_tau_1_2_*``, ``_1_45_*``, ``_1_99_*`` and
       the two at tau 1.45 on the 0.08 T channel, seven of eight below
       0.05 T (0.0531 T at tau 1.2 and -1,000 ppm, a known failure).
       ``make acq-study``.
   * - A2
     - The D term used the first bit of the decision after the landing edge,
       which the NCO knows only inside that cycle, so the term could not be
       added one cycle ahead as the NCO loop's timing needs.
     - medium
     - B is the first bit of the next decision after the edge before the
       landing, and the term uses ``B - 168``. The refinement lands at the end
       of c_U + 13, one stage a cycle.
     - ``itr_unit``: ``refinement_tau_1_00``, ``_1_20``, ``_1_45``, ``_1_99``.
       Model test ``test_landing_edge_and_terms``. Passes.
   * - A3
     - Lock at the filed level was not shown: over 1,000 sectors the refined
       error reached 1,113 ppm at tau 1.45 and +1,000 ppm, and the
       floating-point chain with the low-noise fit still lost 1 to 2 of 48
       sectors at tau 1.45.
     - medium
     - Measured at the top level with block B placed by bits: no sector is
       lost. With 2,048-bit sectors the ratio to the ideally timed detector is
       over 1.3 in three of twelve cases (known issue).
     - ``top_pullin``: 12 cases of 48 sectors, no sector lost or closed
       early; 1.32 to 1.46 times the reference in three cases.
       ``make pullin-long``, the same cases with 40,000-bit sectors: every
       case within 1.3 (1.09 to 1.21).
   * - A4
     - P overflowed s25 on random data that the feed-forward load accepts, M
       wrapped at s = (-2^16, -2^16), and the widths of f2, dF and the D term
       were not given.
     - low
     - P is saturated to s26, f2 goes through fsat, dF is s25, M is u34 and
       the D term is saturated to s27.
     - Model tests ``test_estimate_at_the_largest_window_sum`` and
       ``test_estimate_of_a_turning_tone``. Passes.
   * - A5
     - "A refinement of a sector that has closed does not land" could be read
       at the input or at the packer, and the snapshot's ``freq`` differs by
       dF between the two.
     - low
     - The refinement is an update in flight from c_U on, so a close lets it
       land and a zero-phase start drops it, as for the loop's updates.
     - ``itr_unit``: ``refinement_close_before_landing``,
       ``refinement_servo_before_word_u``, ``refinement_servo_after_word_u``.
       Model test ``test_close_before_the_landing``. Passes.
   * - A6
     - A longer block B leaves more words unprotected against a gain change:
       with the ratio on block B's first four words, a gain of 1.2 from word
       17 at tau 1.2103 read 0.0667 T against 0.0502 T without the step.
     - medium
     - The ratio is taken on words BL - 5 to BL - 2, the latest that the
       normalization's cycle allows (0.0592 T in the same case).
     - ``itr_unit``: ``acquisition_gain_step_after_the_ratio_words``. Passes.
   * - A7
     - The phase error had a fixed bias without noise (-0.016 T at tau
       1.2103, -0.020 T at 1.45), about 0.008 T of it from the reference's
       table index, which truncated.
     - medium
     - The reference phase carries an offset of 2^21 - 2^15, which rounds the
       index. The rest of the bias (about -0.01 T at tau 1.1 and 1.45) is the
       2T tone's leakage where the blocks are not whole half periods, and is
       not removed.
     - ``make acq-study``. Model test
       ``test_float_bias_at_tau_1_1_comes_from_part_half_periods``. Passes.
   * - A8
     - Chapter text that named words 13 to 18 would have gone stale, and the
       time at which BL, BF and K are taken was not given.
     - low
     - The chapter names BL, BF and the ratio words throughout, and they are
       taken with F at a ``bank_load``.
     - The timing recovery chapter. Model tests of BL, BF and the ratio words
       at every step of tau16. Checker ``block_b_words_in_range``.

Faults found in design and verification
---------------------------------------

These were found while the units were built and tested, not in a review of the
plan. They are kept here with the same columns so that each has its covering
test.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - A bank goes idle one cycle after its last close leaves the detector,
       while the DDNP adaptation, its snapshot and the LTS loop still act on
       that sector for up to nine cycles. Only the front end's latency keeps a
       reload from overwriting them.
     - medium
     - A close leaves its bank's open count only when the detector, the DDNP
       unit and the LTS loop have all reported it. The bank is idle from the
       tenth cycle after its sector done, and a write in the ninth is refused.
     - ``cfg``: ``close_reports_join``. ``top``: ``test_drained_bank_idle_ten_cycles_after_sector_done``. ``det``: ``reload_at_first_allowed_cycle``. ``top_hazard``: ``test_reload_in_first_idle_cycle``, ``test_write_one_cycle_early_is_refused``. Formal job ``swr_cfg_commit_join`` (depth 20). Passes.
   * - V2
     - The next sector starts before the close returns. The front end's save
       entry takes a later sector's gain and baseline, and timing recovery's
       takes the frequency already cleared by the next start.
     - medium
     - Each unit keeps one held value per save buffer, taken at its own
       sector's close.
     - ``fe_eq_unit``: ``snapshot_every_gap``. ``itr_unit``: ``snapshot_every_gap``. ``top_hazard``: ``test_snapshot_every_gap`` (gaps 0 to 24). Passes.
   * - V3
     - A gain step of 1.2 between the two acquisition blocks at +1,000 ppm
       scales the frequency estimate with the amplitude ratio, 0.060 T RMS at
       preamble bit 160.
     - medium
     - Block B's quadrature sums are normalized by its in-phase sum through a
       constant table, so the estimate is the tangent of the phase difference.
     - ``fe``: ``test_acquisition_gain_step_plus_1000_ppm``, ``test_acquisition_gain_step_minus_1000_ppm``. ``itr_unit``: ``acquisition_gain_step_between_blocks``, ``acquisition_ratio_clipped``. Passes.
   * - V4
     - The sync position arrives with the close word. Window 1 is never
       launched and its data bits are lost.
     - high
     - The framer holds the close for one cycle and sends it behind window 1.
       Window 1 is open from the sync position on.
     - ``det``: ``sync_position_with_the_close_word``. Passes.
   * - V5
     - Erased sync-mark bits match the pattern and give a false sync, and an
       erased preamble block loads a wrong frequency.
     - high
     - An erased decision counts as a mismatch, and the feed-forward load is
       skipped when a sample of either block is erased.
     - ``top_tad``: ``test_asperity_over_sync_mark``, ``test_asperity_in_preamble``. ``tad_smoke``: ``test_asperity_over_acquisition_block``. Passes.
   * - V6
     - A one-word peak against a running level flags the 2T postamble of every
       clean sector as a defect, and misses a half-amplitude dropout once the
       level follows it down.
     - high
     - A short-term envelope is compared with an envelope that rises fast and
       falls slowly, over a programmed length.
     - ``top_tad``: ``test_dropout_2000_bits_half_amplitude``, and the clean sectors of every defect test. Passes.
   * - V7
     - A sector shorter than the time from its end to its sector done, or a
       no-sync sector, shows another sector's defect record, or none, when its
       done is seen.
     - medium
     - Records wait in a store in sector order and are handed to the registers
       at each sector done.
     - ``top_tad``: ``test_asperity_in_preamble``, ``test_asperity_over_sync_mark``.
   * - V8
     - A long adapting sector with the LTS loop on: table builds drift into
       window boundaries, and one build mixes two sets of estimates.
     - medium
     - A build takes the target and estimates once, at its first group.
     - ``top_hazard``: ``test_complete_in_first_idle_cycle_and_start_next``.
   * - V9
     - Array reads indexed past their end, and unknown register-file data cast
       to two-state values, make simulation and the netlist disagree.
     - medium
     - In-range reads, padded arrays and four-state casts. Elaboration now
       fails on any such warning.
     - ``make elab``. Passes.
   * - V10
     - The output buffer maps onto 451 macros and each decision memory onto
       25, which no floorplan holds well.
     - medium
     - The wrappers choose the fewest macros (67 in all).
     - ``wrappers``: ``random_rf_decision``, ``random_sp_buffer``. ``make synth``. Passes.
   * - V11
     - A sector closes while firmware reads the monitor's results, and the
       words read come from two sectors.
     - medium
     - A read of ``MON_SEQ`` freezes the result set until the next read of it.
     - ``top_monitor``: ``test_monitor_read_set_held_while_sectors_close``. ``cfg``: freeze strobe in every test. Passes.
   * - V12
     - The DDNP detector with every adaptation on reads about twice the BER
       of the plain Viterbi configuration on the default channel, and still
       loses at 0.08 T of jitter.
     - high
     - The pattern means cannot model the equalizer's leftover intersymbol
       interference, the adapted target already takes the predictors' gain,
       and one variance update a word is too noisy. The shipped banks adapt
       the variances alone, on every bit with a finer step (reviewed as D1 to
       D8 above), and the default channel has 0.08 T of jitter. The full
       configuration still loses and is listed.
     - ``python3 dv/model/gen/ddnp_study.py``, ``python3 dv/model/gen/ddnp_point.py``.
       ``top_accuracy``, ``top_accuracy_all``. See the README's known issues.
   * - V13
     - A load of bank B eleven cycles after the start of bank A's build, so
       B's build would start in A's swap cycle. The model let A swap and held
       B for 4 cycles, the RTL aborts A.
     - low
     - The model aborts as the RTL does, within the chapter's 3-cycle bound.
     - ``ddnp_unit``: ``load_around_a_swap``. Passes.
   * - V14
     - Nine sectors close with their done before read gate falls. If each
       took a place in the defect detector's record store, the store would
       fill and drop every later record.
     - low
     - Such a sector keeps its running counts and the store keeps its place.
       The order of a completion and a done in the same cycle is not specified.
     - ``top_tad``: ``test_record_cut_at_early_done``, ``test_record_lost_when_store_full``. Passes.
   * - V15
     - A split adder in the LTS loop is folded back into one carry chain by
       synthesis, and the class sums miss the clock by 93 ps.
     - medium
     - The halves are kept nets. A tool that ignores the attribute loses the
       fix.
     - ``make synth``.
   * - V16
     - Read gate falls, or servo gate rises, just after the sample word with
       the last tail bit, and the flush forms that bit in its padded word.
       The sector closes with ``abort_rg`` or ``abort_sg`` although every
       data word is complete.
     - medium
     - The padded word of a flush is compared with the close position as
       the full word is, and a padded word with the last tail bit is a
       normal close.
     - ``itr_unit``: ``tail_bit_in_the_flush_word``. ``top``:
       ``test_gates_around_the_last_tail_bit``. Passes.
   * - V17
     - Read gate falls zero or one cycle after the returned word that ends
       the sync search. The decision is dropped, so a found mark gives no
       sync position and a window end closes with ``abort_rg`` in place of
       ``no_sync``.
     - medium
     - The decision of a word that counted stands. It carries its own
       sequence number and search limit, and the sequencer ignores a
       decision for another sector, so a sector started since keeps its own
       search. The model had the same fault and now follows the same rule.
     - ``itr_unit``: ``sync_decided_as_read_gate_falls``. ``top``:
       ``test_read_gate_falls_as_the_sync_search_ends``. Model:
       ``test_sync_decision_as_read_gate_falls``. Passes.
   * - V18
     - With no active bank, firmware writes bank 0's TAU word up to four
       cycles after a sector start. The checker stops the simulation on a
       legal input.
     - low
     - The tau-settled property leaves out a ``bank_miss`` load of bank 0,
       whose data is not used.
     - ``top_hazard``: ``test_bank0_tau_written_at_a_bank_miss_start``. Passes.
   * - V19
     - Right after reset no bank is active, and a sector runs on bank 0 with
       ``bank_miss`` while bank 0 holds its reset value, tau 0. The
       refinement's last word then reads 63, and the timing recovery checker's
       window property fails on a legal input. The top-level suites did not
       bind that checker, so only a bench with it bound saw the failure.
     - low
     - The acquisition's placement, load and refinement properties hold only
       while the loaded tau lies in [1.0, 2.0). No premise reads
       ``bank_miss``, so a bank-miss sector on an active bank stays checked.
       ``top`` and ``top_reduced`` bind the checker.
     - ``top``, ``top_reduced``: ``test_no_bank_short_sectors_after_reset``,
       ``test_no_bank_read_gate_high_as_reset_ends``,
       ``test_no_bank_after_reset_mid_traffic``, ``test_bank_miss``.
       ``itr_unit``: the ``no_bank_*`` tests and
       ``bank_miss_on_an_active_bank``. Passes.
   * - V20
     - After a no-active-bank sector on bank 0 at tau 0.995, the next sector
       on a legal bank starts with the old sector's positive lower bound of
       ``freq``. After one at tau 2.45, which the acquisition reads as 0.45,
       words 0 to 2 of the next sector enter its amplitude ratio.
     - medium
     - The lower bound of ``freq`` is registered from the tau being loaded,
       and the ratio words must also lie in block B, which starts at word 13
       or later. Neither changes a value for a tau in [1.0, 2.0).
     - ``itr_unit``: ``no_bank_tau_just_below_one``,
       ``no_bank_ratio_words_low``. ``top_hazard``:
       ``test_commit_after_no_bank_sector_at_tau_0_999``,
       ``test_commit_after_no_bank_sector_at_tau_0_9``. Passes.
   * - V21
     - A no-active-bank sector on bank 0 with a data length of 0 or 1 word.
       Its last data bit passes before the sync decision, so the packer's
       marks come after the data end's word, and the timing recovery
       checker's ``markers_before_their_words`` fails on a legal input. The
       sector closes when read gate falls.
     - low
     - The property holds only while the loaded data length lies in 16 to
       5,120 words.
     - ``top_hazard``: ``test_no_bank_data_length_at_limits``,
       ``test_commit_after_no_bank_sector_with_no_data_words``. Passes.
   * - V22
     - A no-active-bank sector with a data length of 0 has data lanes but no
       detector window. Its close reaches the monitor's capture before its
       sums are stored, the late entry stays at the head of the store, and
       every later sector reads no error samples until reset.
     - medium
     - Sums whose sequence number is at or up to 127 behind the latest
       capture, modulo 256, are discarded and not counted as dropped. The
       monitor chapter states it.
     - ``top_hazard``: ``test_commit_after_no_bank_sector_with_no_data_words``,
       ``test_no_bank_data_length_at_limits``. Model tests
       ``test_sums_at_or_behind_the_latest_capture_are_discarded_and_not_dropped``
       and ``test_first_sector_after_reset``. Passes.
   * - V23
     - A no-active-bank sector on bank 0 runs the LTS loop, and bank 0 is
       committed with its sector three cycles behind. Estimates that the
       old sector reports after the new sector's load reach the reloaded
       DDNP copy, so the committed sector's LLRs differ from the chain
       model's. The DDNP chapter states the same for that sector's
       adaptation steps.
     - medium
     - Open. A copy would have to drop the updates of sectors that started
       before its load, which for a committed bank never arrive because a
       bank is loaded only after its earlier sectors have closed.
     - ``top_hazard``: ``test_commit_bank0_behind_no_bank_sector_with_lts_loop``,
       ``test_no_bank_sectors_back_to_back_then_commit``. Known failures.
   * - V24
     - A lone no-active-bank sector with a data length of 0: the design
       captures one cycle after its detector close and would store its sums
       seven cycles after its equalizer close, so it reports zero sums, while
       the model compared the two closes and kept them. The same sector one
       cycle behind a 64-word sector keeps its sums, and a data length of 1
       with read gate high past its window reads zero, where the chapter gave
       the opposite. The chain model also put the close of that last sector on
       the decision stream before it had reached the detector.
     - low
     - The monitor chapter gives the store write in cycle t + 7 and the
       capture in cycle d + 1, capture first in a shared cycle, and the monitor
       model follows it. The chain model's detector passes a close that
       arrives after its sector's last window has left the merge as a lone
       close.
     - ``top_hazard``: ``test_no_bank_short_data_length_monitor_sums``. Model
       tests ``test_lone_data_length_0_sector_with_no_active_bank_reports_zero_sums``,
       ``test_data_length_0_sector_one_cycle_behind_a_64_word_sector_keeps_its_sums``,
       ``test_data_length_1_with_read_gate_high_past_its_window_reports_zero_sums``,
       ``test_legal_sector_keeps_its_sums``,
       ``test_close_after_its_last_window_has_left_the_merge_passes_alone``.
       Passes.
   * - V25
     - The constraints cut every path from ``rst_n``. A unit laid out alone
       takes the synchronized reset on its ``rst_n``, so the recovery and
       removal checks of its registers would have gone untimed in layout.
     - medium
     - The cut applies only to the block's asynchronous reset (``rst_n`` of
       the top, ``rst_async_n`` of the synchronizer alone). A unit's reset
       port has the port delays of every input and its paths are timed.
     - ``make pnr``: every unit's ``layout_checks.txt`` gives
       ``recovery_slack`` and ``removal_slack``, and the slacks of both
       corners include them.
