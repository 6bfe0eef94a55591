Synthesis
=========

The block is synthesized whole at the slow corner of the ASAP7 PDK (SS, RVT
cells) against its one 480 MHz clock. The unit hierarchy is kept, with logic
optimized across unit borders, so cells and area can be given by unit. The RAM
wrappers map every array over 4,096 bits to the platform's macros, whose
Liberty views are read beside the cell libraries. ``make synth`` runs the step
on the default file list and the constraints in ``syn/swr_top.sdc``. The flow
tool notes under ``tools/`` describe the script and each of its reports.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Setting
   * - Clock ``clk``
     - 2,083 ps, setup uncertainty 60 ps, hold uncertainty 20 ps
   * - Inputs
     - driven by ``BUFx2_ASAP7_75t_R``, maximum delay 625 ps (30 % of the
       period), minimum delay 40 ps
   * - Outputs
     - 2 fF load, maximum delay 625 ps, minimum delay 40 ps
   * - ``rst_n``
     - maximum delay 625 ps, minimum delay 40 ps, then cut (below)
   * - Slew limit
     - 320 ps on the whole design, the cell library's own limit

Synthesis does not time hold, so the minimum delays and the hold uncertainty
take effect in layout. Synthesis buffers nets only against a limit that is set
on the design, so the library's slew limit is repeated in the SDC.

We use two timing exceptions, and no multicycle path:

* A false path from ``rst_n``. The port asserts asynchronously and is released
  through the two-flop reset synchronizer, so no path from it is timed.
* A false path to the asynchronous set and reset pins of every register, before
  layout only. Synthesis sees the synchronized reset as one unbuffered net to
  every register, so recovery and removal are timed after placement, where the
  net is buffered.

Memories
--------

Both RAM wrappers take their tiling from ``swr_ram_pkg``. Of the shapes of a
macro family, the one that needs the fewest macros wins, and the smaller total
area breaks a tie. We choose for placement rather than for area, because every
macro adds a halo, pins to route and a place in the floorplan. Every register
file shape has the same pin timing in its Liberty view, so the 1R1W arrays keep
their one-cycle read on the largest shape.

.. list-table::
   :header-rows: 1

   * - Array
     - Wrapper
     - Macro
     - Macros
     - Macro area (um2)
   * - Decision memories, 6 of 160 rows of 224 bits
     - ``swr_ram_1r1w``
     - ``fakeregfile_128x64``
     - 48
     - 13,209.0
   * - Sample delay memory, 2 banks of 160 words of 72 bits
     - ``swr_ram_1r1w``
     - ``fakeregfile_128x64``
     - 8
     - 2,201.5
   * - Output beat buffer, 2,576 rows of 226 bits
     - ``swr_ram_sp``
     - ``fakeram7_256x256``
     - 11
     - 30,270.7

The counts and areas are taken from the netlist of ``make synth``. A
least-area tiling would need 150, 20 and 451 macros of the smallest shapes
(12,362, 1,648 and 25,452 um2 by the Liberty areas), 621 in all. The
fewest-macro tiling needs 67 for about 6,219 um2 more, most of it in the
output buffer, where 81 % of the macro bits hold data.

Results
-------

Two timings are reported, and we read them differently:

* The layout estimate of synthesis adds placed wires, a clock tree, port
  buffers and the buffering that repair will do. It decides the step, because
  it is the closest we have to layout before layout is set up.
* The ideal-clock timing takes wires by fan-out and the netlist as written,
  with a few large nets still unbuffered. In the units that we synthesized alone it ran 100 to
  450 ps below the estimate, so we use it to rank units and find paths, not
  to sign off.

Figures from ``make synth`` on the default build, after the timing fixes
below. The column before gives the worst slack of the run before those fixes,
on RTL that still had the earlier acquisition and detector framer, so the
swr_itr and swr_det figures also move with those changes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst slack, ideal clocks (ps)
     - Before the fixes (ps)
   * - swr_fe
     - 9,602
     - 1,400.1
     - -207.1
     - -120.0
   * - swr_tad
     - 1,745
     - 260.7
     - -21.6
     - -46.2
   * - swr_itr
     - 131,590
     - 18,643.4
     - -225.7
     - -269.3
   * - swr_eq
     - 50,982
     - 7,411.6
     - -195.1
     - -259.2
   * - swr_det
     - 308,521
     - 57,751.8
     - -210.5
     - -211.8
   * - swr_ddnp
     - 498,988
     - 66,259.9
     - -397.2
     - -321.4
   * - swr_lts
     - 34,861
     - 4,829.0
     - -273.2
     - -277.8
   * - swr_mon
     - 9,435
     - 1,449.8
     - 290.5
     - 276.2
   * - swr_cfg
     - 46,572
     - 7,725.1
     - 300.6
     - 128.4
   * - swr_out
     - 10,569
     - 31,996.6
     - 317.8
     - -28.5
   * - swr_reset_sync
     - 3
     - 0.8
     - 1,880.7
     - 1,880.7
   * - swr_top, own logic
     - 6,714
     - 342.3
     - 426.5
     - 79.1
   * - Total
     - 1,109,582
     - 198,070.9
     - -397.2
     - -321.4

The design holds 149,101 register bits. Macros are counted as cells, and their
area is included (30,271 um2 of the output unit's area and 15,411 um2 of the
detector's is macro area).

By the layout estimate the clock is missed by 199 ps (9.6 %), against 81 ps in
the run before the fixes. The latest path is in the LTS loop
(``u_lts/loop_shift`` to ``u_lts/step_u2_value``), as it was before. The two
runs between them missed by 129 ps and 223 ps with the latest path in the
acquisition (``u_itr/u_acq/u_coef`` to ``rt_q``), so the figure is set by
units outside these fixes and moves by about 100 ps from run to run. Inside
the units below, the estimate's module paths give:

.. list-table::
   :header-rows: 1

   * - Path by the estimate
     - Before (ps)
     - After (ps)
   * - Branch-metric request to the first-stage products, inside swr_ddnp's
       lane
     - 0.8
     - 8.4
   * - Framer slot masks to the slot buffers, the engine's share of the period
     - -33.5
     - -10.1
   * - Engine registers to the engine's border (``back_merge_nbits``,
       ``engine_busy``)
     - -15.9
     - -15.1
   * - Branch-metric request across the border from swr_det to swr_ddnp
     - -7.0
     - -6.5

The ideal-clock figures of the same RTL move by up to 200 ps between runs where
large nets are left unbuffered. The DDNP lane's first stage showed -200.0 ps in
one run and -397.2 ps in the next, with the same lane RTL but for the width of
the decoded digits, while the estimate met it in both.

Timing fixes
------------

The paths below limited the clock before these changes. Every change keeps the
cycle behaviour of every port, and the testbenches of the changed units pass
unchanged.

.. list-table::
   :header-rows: 1

   * - Path
     - Change
     - Ideal clocks before (ps)
     - Ideal clocks after (ps)
   * - Acquisition group sums to the NCO frequency (``grp_bf_q`` to
       ``freq_q``)
     - The acquisition hands the NCO its two results negated and unclipped. The
       NCO's saturation gives the same value, because its range and its lower
       frequency bound lie inside the clip range, so the load cycle keeps one
       three-operand add and one saturation.
     - -209.6
     - better than -143
   * - Framer word register to the slot-buffer write enables
       (``word_ctl_q`` to ``sample_q``)
     - A register copy of the word's valid, not-empty and not-sos terms gives
       the live flag. The next window's mask is decided from registers. The
       history view and the slot data bus are selected without the sync
       decision.
     - -196.4
     - better than -143
   * - Backward unit to the decision-memory read address (``reading_q`` to
       ``raddr_in``)
     - The read enable and address are registers, loaded from the next cycle's
       issue. The job of the next cycle is taken from the engine's stage before
       its job register.
     - -3,378.8
     - better than -83
   * - Framer delay pointer to the window queue (``delay_ptr_q`` to
       ``queue_q``)
     - The sync delay address uses the sync's own word count instead of the
       count selected by the sync decision.
     - -221.7
     - better than -143
   * - Equalizer taps into the FIR products (``u_first_hold/ctl_q`` to
       ``prod_p``)
     - The taps of the next emit are selected a cycle ahead from the state's
       next value into ``coef_use_q``, and the look-ahead products are cleared
       after the multiply instead of gating its input.
     - -259.2
     - -141.3 and -134.2 in the two runs before the last, better than -181 in
       the last
   * - Equalizer target products (``target_x`` to ``first_t``, ``second_t``)
     - The target taps are split in halves whose products with the levels are
       registered apart and added in the error sum.
     - -157.9
     - better than -181
   * - Equalizer target update (``tgt_g3`` to ``tgt_out_q``) and class shifts
       (``u_second_hold/ctl_q`` to ``levels_x``)
     - The gradient shifts move into the sum stage. The target accumulators
       and the class estimates of the word's bank are selected a cycle ahead
       from their next values.
     - -88.4, -3.6 (unit alone)
     - 139.3, 204.0 (unit alone)
   * - Timing-loop products (``u_sync/cap_err_q`` to ``u_loop/term_q``)
     - The loop forms ``err_(k-1) y_k - err_k y_(k-1)``, the same value, and
       registers both products in the capture cycle, so the term stage only
       subtracts.
     - -233.8
     - better than -181
   * - NCO frequency and position (``freq_q``, ``pos_q``, ``nco_slot``,
       ``nco_overrun``)
     - The frequency bounds are tested as sums of their own beside the loop's
       sum. Every instant is also formed less one word, with its carry-limit
       test, so the due count only selects.
     - -228.5, -178.0
     - better than -181
   * - Scheduler launch into the branch-metric request (``u_sched/read_ptr_q``
       to ``det_ddnp_bm_req``, ``step_q``)
     - The request is formed for the running window and for a window launched
       in the cycle, and the launch only selects. A launch reads the slot
       buffer at its two fixed start steps.
     - -215.3 (unit alone)
     - better than -181
   * - Engine end metrics (``end_slot_q`` to ``best_pm_q``)
     - The best-end search reads the metrics that the ACS holds for its
       difference stage.
     - -206.0
     - better than -181
   * - Backward reliabilities into the reorder buffer (``ml_q`` to
       ``reorder_q``)
     - Both halves of the reliabilities are reduced as trees before the ML
       state picks one.
     - -227.2
     - better than -181
   * - Merge queue head to the delay pointer (``read_ptr_q`` to ``ptr_q``)
     - The window's bits are compared with eight times the word count, without
       the rounding add, and the next delay address is formed for both sources.
     - -285.9
     - better than -181
   * - DDNP lane request to the tap products (``det_ddnp_bm_req`` to
       ``pp1_s1``, ``pp2_s1``)
     - The tap digits of every bank are decoded from the table into sign and
       magnitude before the bank select, and the negated multiples of the
       sample are formed beside its multiples.
     - -321.4
     - -397.2 (-200.0 in the run before), estimate 8.4
   * - Save-buffer count (header to ``SEQCNT``)
     - Bit 0 is set exactly while the buffer is written, so ``first`` sets it
       and ``last`` carries into the bits above as toggles, without an adder.
     - -163.9 (unit alone)
     - 14.4 (unit alone)
   * - APB write response (``pwdata``, ``pstrb``, ``paddr`` to ``pslverr``)
     - Writes are decoded from the setup-phase address and command fields.
     - 79.1
     - 426.5
   * - Output held-beat count (store decision to ``held_q``)
     - The count steps by toggles that the store decision only gates.
     - -105.5 (unit alone)
     - 45.1 (unit alone)

The figures of the first four rows come from the run of the first note,
except for the slot-buffer writes, which are from a run with only the first
change in. In the later rows, "before" is the run before these fixes or a run
with only the equalizer, register-block, output and loop changes in, "unit
alone" is ``make synth SYNTH_TOP=<unit>`` with the top-level port delays, and
"after" is the last full run.
"Better than" gives the least slack of the twenty worst endpoint groups, below
which the path no longer appears. At the border to the detector engines, the
slot-buffer paths now miss the estimate's share of the period by 1.8 ps, down
from 27.9 ps.

Paths that still miss
---------------------

The last full run lists these endpoint groups below zero with ideal clocks in
the units of the fixes above. The flow reports only the worst twenty groups,
which ended at -181.2 ps, so groups of these units between that and zero are
not known from it.

* The DDNP lane's first stage (``det_ddnp_bm_req`` to ``pp2_s1`` and
  ``pp1_s1``), -397.2 and -390.3 ps. The estimate meets it by 8.4 ps. The
  request's bank still selects the decoded digits of 64 terms, and the selected
  multiples are added in the same cycle. A further stage in the lane would
  remove the path but adds a cycle to ``SWR_BM_LAT``, which the detector's
  budget line, its timing checks and the reference model all count, so it was
  not made.
* The framer's slot-buffer writes (``framer_slot_mask`` to ``sample_q``),
  -210.5 ps, of which the estimate gives the engine's side 10.1 ps too little.
  The decision is made in the framer.
* The equalizer's LMS gradient products (``fb_err`` and ``fb_window`` to
  ``u_state/lms_g1``), -195.1 ps in the last run and 113.6 to 161.9 ps in the
  earlier ones, and its FIR products (``coef_use_q`` to ``prod_p``), -134.2 ps
  in the run before. Both are single multiplies behind registers that drive
  eight lanes, where the ideal-clock timing leaves the nets unbuffered.
* The defect detector's baseline (``half_s1`` to ``base_q``), -21.6 ps.
* Register outputs that cross module borders without logic (``engine_busy``,
  ``back_merge_nbits``, the branch-metric requests), which the estimate gives
  only a share of the period (up to 15.1 ps short). These end at logic in the
  neighbouring unit.

Outside these units the DDNP lane's fourth stage (``prod_s4``, -239.2 ps), the
DDNP adaptation and table builder (-199.5 and -190.6 ps), the LTS loop
(-273.2 ps), the acquisition (-225.7 ps) and the front end (-207.1 ps) miss with
ideal clocks.

With the top-level port delays on every port, the units below met 2,083 ps by
the estimate when synthesized alone (``make synth SYNTH_TOP=<unit>``). The
equalizer's ideal-clock figure alone is set by the look-ahead samples, which
enter its products from an input port at 30 % of the period; in the whole
design they come from a register.

.. list-table::
   :header-rows: 1

   * - Unit alone
     - Estimated slack (ps)
     - Worst slack, ideal clocks (ps)
   * - swr_fe (an earlier run)
     - 5
     - not recorded
   * - swr_eq
     - 10
     - -247.2
   * - swr_cfg
     - 10
     - 14.4
   * - swr_out
     - 202
     - 45.1

The APB write response starts from the setup-phase registers (``addr_q`` to
``pslverr``) and meets the estimate by 93.8 ps in the last run. Before, it ran
from ``pwdata`` and ``pstrb`` through the commit controller's error decision
and met it by 1.5 to 35.9 ps, using both port budgets.

Timing recovery alone
---------------------

We synthesized swr_itr alone with ``make synth SYNTH_TOP=swr_itr``, with the
top-level port delays on its ports, before and after the acquisition was
normalized by block B's amplitude, split into modules and restructured:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area (um2)
     - Acquisition cells
     - Acquisition area (um2)
     - Worst slack, ideal clocks (ps)
     - Worst slack, layout estimate (ps)
   * - before
     - 80,669
     - 8,506
     - 11,624.2
     - 44,526
     - 6,315.0
     - -403.6
     - 56.0
   * - after
     - 130,502
     - 13,199
     - 18,591.6
     - 94,371
     - 13,285.7
     - -140.8
     - 17.0

The layout estimate meets the clock in both runs. With ideal clocks, the
latest path before was the sample word from the input port into the block-B
products, which now enter their registers in carry-save form. After the
change, 30 endpoint groups still miss with ideal clocks, 20 of them in the
acquisition:

* the reciprocal of ``|A|^2`` (``rt_q``), -137.3 ps,
* the load's products with the normalization (``acc_f_q``, ``word_f_q``,
  ``acc_s_q``, ``word_s_q``), -127.7 to -36.5 ps,
* the weight sums (``s_q``, ``r_q``), -94.5 and -67.2 ps,
* the reference step's product R0 e (``bank_corr_q``), -93.6 ps,
* block A's phase in NCO units (``tht_high_q``), -82.4 ps,
* the scaled components and their byte products (``coarse_f_re_q``,
  ``part_s_im_high_q``, ``coarse_s_re_q``, ``part_s_re_low_q``,
  ``coarse_f_im_q``, ``coarse_s_im_q``, ``part_s_im_low_q``), -76.0 to
  -2.4 ps,
* the word sum of block B (``u_corr_b/word_q``), -36.1 ps,
* the static gains of tau (``tt_cf_q``, ``tt_q``, ``te_cf_high_q``), -25.6 to
  -3.9 ps.

The other ten are in the NCO (``jt_q`` at -140.8 ps, ``freq_q``,
``delta_q``, ``sector_bits_q``, ``nco_overrun``, ``nco_slot``, ``pos_q``) and
the loop (``term_q``, ``loop_nco_phase_trk``, ``loop_nco_freq_trk``), in logic
that the acquisition change left as it was. Between runs of the same RTL in
these units, and after small changes elsewhere in the acquisition, single
groups moved by up to 150 ps, as the estimate does in the full design.
Synthesis builds most adders as ripple chains and re-forms carry-save trees
and carry-select adders written in the RTL, so the products of 14 to 32 bits
and the sums of 28 bits or more still take 2.0 to 2.2 ns with ideal clocks.

Run time
--------

The last run of the full design took 4 min 51 s of wall time, 273 s of CPU
time and 1.6 GB of memory on the team machine (8 cores, shared with other
jobs). Up to
3 minutes of that is the per-unit and per-group path reporting. On earlier RTL,
the highest synthesis effort took 18 min 44 s and 2.7 GB, and missed the clock
by more than the default effort. The step is a release step and does not run
in CI, but it would fit CI's half-hour budget.
