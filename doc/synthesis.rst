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
     - maximum delay 625 ps, minimum delay 40 ps, then cut at the top (below)
   * - Slew limit
     - 320 ps on the whole design, the cell library's own limit

Synthesis does not time hold, so the minimum delays and the hold uncertainty
take effect in layout. Synthesis buffers nets only against a limit that is set
on the design, so the library's slew limit is repeated in the SDC.

We use two timing exceptions, and no multicycle path:

* A false path from the block's asynchronous reset, ``rst_n`` of the top and
  ``rst_async_n`` of the synchronizer when it is laid out alone. The port
  asserts asynchronously and is released through the two-flop reset
  synchronizer, so no path from it is timed. A unit laid out alone takes the
  synchronized reset on its ``rst_n``, whose paths, recovery and removal
  included, are timed like those of any input.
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

Figures from ``make synth NPROC=3`` on the default build at the end of the
fourth round of timing fixes below. The last column gives the worst slack of
the run at the start of that round, on the RTL with the frequency refinement
and block B placed by bits.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst slack, ideal clocks (ps)
     - Start of the round (ps)
   * - swr_fe
     - 11,595
     - 1,648.9
     - 111.8
     - 179.0
   * - swr_tad
     - 3,264
     - 479.4
     - 247.7
     - 162.7
   * - swr_itr
     - 153,999
     - 21,691.7
     - -34.0
     - -130.4
   * - swr_eq
     - 65,457
     - 9,644.5
     - 73.5
     - 73.8
   * - swr_det
     - 276,712
     - 54,840.9
     - 29.7
     - 25.7
   * - swr_ddnp
     - 607,487
     - 80,652.9
     - 71.0
     - 71.0
   * - swr_lts
     - 56,965
     - 7,802.5
     - 127.6
     - 133.6
   * - swr_mon
     - 9,510
     - 1,456.5
     - 395.5
     - 354.3
   * - swr_cfg
     - 43,897
     - 7,589.5
     - 537.5
     - 321.4
   * - swr_out
     - 10,689
     - 32,000.9
     - 298.3
     - 350.6
   * - swr_reset_sync
     - 3
     - 0.8
     - 1,880.7
     - 1,880.7
   * - swr_top, own logic
     - 7,549
     - 381.5
     - 478.8
     - 489.5
   * - Total
     - 1,247,127
     - 218,190.1
     - -34.0
     - -130.4

The design holds 174,725 register bits. Macros are counted as cells, and their
area is included. swr_itr grew by about 560 um2 (2.7 %) over the round. The
refinement grew from 1,254 to 2,003 um2, and block A's coefficients shrank by
95 um2. The other units did not change, and their cells and area moved between
the two runs by up to 68 um2 (swr_det).

By the layout estimate the clock is met with 148 ps to spare, against 53 ps at
the start of the round. The latest path is the refinement's ``M`` into its
reciprocal (``u_itr/u_acq/u_fine/power_q`` to ``recip_q``). The estimate's
module paths still give three register-to-border items less than their share
of the period: ``ddnp_det_bm`` out of the lanes (-51.8 ps), ``det_ddnp_bm_req``
out of the engines (-24.5 ps) and the framer's ``nbits_q`` to the engines
(-10.2 ps). Each is a register driving a module port with no logic behind it
on that side.

With ideal clocks five endpoint groups miss, all in the acquisition of swr_itr.
Three are the load's products (``u_load/acc_f_q`` -34.0, ``acc_s_q`` -23.3,
``word_s_q`` -6.1 ps), whose RTL the round did not change. The others are the
refinement's part of ``Q`` by the high bits of ``s`` (``u_fine/cross_high_q``
-14.3 ps) and a half product of block A's step component
(``u_coef/half_s_re_high_q`` -5.0 ps). The ideal-clock figures of unchanged
RTL move by up to about 300 ps between runs, so single groups near zero are
not settled by one run. Synthesis gives the same netlist for the same RTL, and
a repeated run of the last RTL gave the same figures, but ``u_load/acc_f_q``
read between +28.8 and -34.0 ps in the five runs of this round, which changed
only the acquisition's coefficients and refinement.

The build aims at 90 % of the period (see ``tools/README.rst``), because at
the full period synthesis spent the estimate's spare time on area and the
ideal-clock timing then missed by up to 300 ps more.

First round of timing fixes
---------------------------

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

Second round of timing fixes
----------------------------

Every change keeps the cycle behaviour of every port except the DDNP lane's,
which took a sixth cycle (``SWR_BM_LAT`` = 6, reviewed with the DDNP change).
Ideal-clock figures are from whole-design runs unless marked as a unit run.

.. list-table::
   :header-rows: 1

   * - Path
     - Change
     - Before (ps)
     - After (ps)
   * - DDNP lane request to the tap products (``pp1_s1``, ``pp2_s1``)
     - Request registered before the products, digit products registered
       apart, bank held one-hot, ``c`` picked a stage ahead
     - -397.2
     - 317.3
   * - DDNP lane ivar product (``prod_s4``) and builder target products
       (``gv_b2``), shifted levels (``level_b1``)
     - Carry-save products added in the next stage, target taps as radix-4
       digits, shift sums formed from the estimates and picked by a one-hot
       group
     - -239.2, -187.2, -41.9
     - 70.3, 302.9, 54.2
   * - DDNP adaptation variance product (``q_a6``)
     - The vote compares the clamped error with a per-``ivar`` limit table, so
       no product with ``ivar`` is left, and the step lands as a carry
     - -225.1
     - 157.1 (unit run)
   * - Acquisition reciprocal, coarse components, normalization products and
       static gains of tau (``rt_q``, ``coarse_*``, ``acc_*``, ``word_*``,
       ``tt_*``)
     - ``|A|^2`` summed with the squares, coarse components over two cycles,
       the step's products from +NR, tau copied locally and squared from byte
       products
     - -222.3 to -39.5
     - -48.0 to 25.6
   * - Timing loop products and filter, NCO restart and start multiples
     - Returned word registered as it arrives, eight terms in one stage,
       selects after saturation, multiples loaded the cycle after a start
     - -249.2 to -122.3 (unit run)
     - -12.7 to 37.6
   * - Equalizer LMS gradient, kernel terms and FIR products (``lms_g1``,
       ``kernel_t_q``, ``prod_p``)
     - Error and window copies per pair of taps, one-hot classes, history of
       the next emit cleared a cycle ahead
     - -211.7, -180.8, -170.5
     - 138.1, 344.8, 34.2
   * - LTS kernel products, class sums, step and accumulator (``he_l4``,
       ``psum_l6``, ``step_u2_value``)
     - Per-lane kernel copies, errors in halves, split adders kept as two
       nets, gain shift applied in stage 6
     - -207.9, -164.3, -32.6
     - 100.5 and better
   * - Detector framer slot writes and progress, scheduler and merge heads,
       engine issue (``sample_q``, ``nbits_q``, ``queue_q``)
     - Funnel shift and split registered ahead, progress in registers, queue
       heads in registers, next step and fill select one cycle ahead
     - -282.7 to -13.5 (unit run)
     - 148.1 and better (unit run), -7.9 in the whole design
   * - Defect detector level stage (``base_q``)
     - Pair sum in stage 1, split envelope and jump compares
     - -21.6
     - 102.7

Split adders in swr_lts carry a ``keep`` attribute on their halves. Without
it synthesis folded them back into one carry chain, and the class sums missed
by 93 ps in a unit run.

Third round of timing fixes
---------------------------

This round restructured the paths of swr_itr that led the ideal-clock timing.
Every change keeps the value and cycle of every port of the unit, including the
load's deadline and the NCO's decision arithmetic of the Timing recovery
chapter. The unit and front-end chain testbenches and the noiseless-sector
tests of the top-level testbench pass unchanged. Before is the run at the start of the round and after is the last
run, both ``make synth``. "Better than" again gives the least slack of the
twenty worst endpoint groups.

.. list-table::
   :header-rows: 1

   * - Path
     - Change
     - Before (ps)
     - After (ps)
   * - Normalization into the load products (``norm_pos_q``, ``norm_neg_q`` to
       ``acc_s_q``, ``word_s_q``, ``acc_f_q``, ``word_f_q``)
     - NR is registered as radix-4 digits, recoded from the table index in the
       cycle that writes it, with a kept copy for each third of the rows of each
       product. The rows go to two in a tree and a carry-select sum. The ones
       that complete negated rows sit in free low bits of the next row.
     - -68.9, -6.2, -10.1, -27.0
     - -0.5, -16.2, 18.6, better than 31.8
   * - NCO phase correction (``pos_q``, ``tht_q`` to ``delta_q``)
     - The count drives fewer loads (below). In the loaded step ``-(tht << 5)``
       is formed as ``(~tht << 5) + 32``, with the 32 in a second reduction
       level, so no carry chain negates the block-A phase.
     - -33.1
     - -17.6
   * - NCO bit counters (``pos_q`` to ``sector_bits_q``, ``acq_bits_q``)
     - The decision's count is registered, and the counters add it one cycle
       later. The load test, the slot's bit index and the preamble end add the
       waiting count from registers.
     - -61.3, -43.6
     - better than 31.8
   * - NCO position (``pos_q`` to ``pos_q``)
     - No RTL change. The count drives fewer loads since the counters left it.
     - -50.6
     - 31.8
   * - Packer word index (``interp`` slot to ``words_q``, ``queue_q``)
     - The next index and its compares with the data-end and close words are
       formed from the registers, and the full-word push only selects. The held
       bits and their total no longer test the live flag (fan-out 128).
     - -43.6, -5.9
     - better than 31.8
   * - Acquisition weight r (``r_cos_q`` to ``r_q``)
     - Both carry-select candidates of the r sum are shifted, and the low
       half's carry picks one after the shifter.
     - -43.4
     - 23.7

The digit registers of NR carry a ``keep`` attribute, because synthesis joins
registers that are equal from reset on, and the copies exist to split the
fan-out. The two products of the frequency (``acc_f_q``, ``word_f_q``) keep
a fourth reduction level. The top digit of -NR is negative, and the one that
completes its row has no free bit in the other rows. Their final add cannot
move into the load cycle either, because the load's sum feeds the NCO's
saturation in the same cycle, and the load's deadline fixes both cycles.

The ideal-clock slack of these paths moves by tens of ps with changes elsewhere
in swr_itr.
The NCO's path from ``pos_q`` through the count and the load test to
``delta_q`` and ``freq_q`` has the least margin in the NCO. The load select
drives 51 register inputs behind the count.

Fourth round of timing fixes
----------------------------

This round shortened the acquisition's once-a-sector chains, block A's
coefficients and the frequency refinement, which led the ideal-clock timing
after the refinement and block B placed by bits were added. The work moves
between stages, and no result moves to another cycle. The scaled components
are ready seven cycles after word 4, GF and GS six cycles after a bank load,
and the refinement lands at the end of c_U + 13, as the Timing recovery
chapter fixes them. The timing recovery unit, front-end chain and top-level
testbenches pass unchanged. Before is the run at the start of the round and
after is the last run, both ``make synth NPROC=3``. "Better than" gives the
least slack of the twenty worst endpoint groups, 33.7 ps in the last run.

.. list-table::
   :header-rows: 1

   * - Path
     - Change
     - Before (ps)
     - After (ps)
   * - Block A's scaled components (``rt_q`` to ``part_s_re_high_q``,
       ``part_f_re_high_q``, ``part_f_im_high_q``, ``part_s_im_high_q``,
       ``part_s_re_low_q``)
     - Each product with RT is registered as one carry-save pair instead of two
       byte products with their sums, and the next stage adds the pair.
     - -130.4, -127.3, -115.7, -48.9, -26.0
     - better than 33.7
   * - Gains of tau (``gain_b_q`` to ``te_k_low_q``, ``tt_q`` to
       ``tt_k_high_q``)
     - TE K and TT K are registered as carry-save pairs and added with the split
       adder in the GS and GF stage. tau^2 is registered the same way.
     - -62.8, -20.5
     - better than 33.7
   * - Refinement ``Q`` (``norm_q`` to ``cross_q``)
     - ``Q`` is registered in two parts, by the signed high bits of ``s``
       (``cross_high_q``) and by its low byte (``cross_low_q``), each with a
       short carry chain.
     - -77.5
     - -14.3, 33.7
   * - Refinement ``Q RM`` (``recip_q`` to ``prod_q``)
     - Both parts of ``Q`` are multiplied by RM in carry-save form, and the
       ratio's stage adds the pair before its shift and clip (``ratio_q``).
     - -42.9
     - 19.1
   * - Refinement ``M`` (``norm_q`` to ``power_q``)
     - ``M`` is registered in carry-save form from the two squares, and the
       reciprocal's stage adds it before the leading-one search.
     - -33.2
     - 20.0
   * - Refinement scale (``kn_q`` to ``scale_q``)
     - KN is held as radix-4 digits, recoded when KN is formed, with a kept
       copy for each third of the row bits. Nine rows go to two in four levels
       and a carry-select sum.
     - -43.3
     - 21.8

The acquisition's product module ends in carry-save form and takes up to
24 bits of its row operand, so a stage can register a product without a carry
chain. Where a product must be complete in its own cycle, a carry-select sum
follows it in that cycle.

The refinement's drift stage also registers the multiple of dF by the count of
its own decision (``before_q``), so the step stage adds registers only. The
nine steps are kept nets (``step_c``), because the decision's count reaches
the step stage late in the cycle from the NCO, and only its pick should follow
it on the way to ``loop_nco_phase_trk`` (8.9 ps in the last run). The KN digit
copies carry ``keep`` for the same reason as NR's.

The rate's product (``scale_q`` to ``rate_q``) stays as synthesis builds it. A
carry-save form from the rows of TT and a split sum was slower in the
whole-design runs, with or without a kept copy of TT.

Run time
--------

The last run of the full design took 377 s of wall time, 340 s of CPU time
and 1.9 GB of memory on the team machine (8 cores, shared with other work). The
step is a release step and does not run in CI.
