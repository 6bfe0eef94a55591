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

.. list-table::
   :header-rows: 1

   * - Array
     - Wrapper
     - Macro
     - Macros
   * - Decision memories, 6 of 160 rows of 224 bits
     - ``swr_ram_1r1w``
     - ``fakeregfile_32x46``
     - 150
   * - Sample delay memory, 2 banks of 160 words of 72 bits
     - ``swr_ram_1r1w``
     - ``fakeregfile_32x46``
     - 20
   * - Output beat buffer, 2,576 rows of 226 bits
     - ``swr_ram_sp``
     - ``fakeram7_64x21``
     - 451

The single-port wrapper picks the tiling of least macro area. For the output
buffer that is 451 of the smallest macro, which layout will find hard to
place. Eleven ``fakeram7_256x256`` would hold the same buffer in about 19 %
more area.

Results
-------

Two timings are reported, and we read them differently:

* The layout estimate of synthesis adds placed wires, a clock tree, port
  buffers and the buffering that repair will do. It decides the step, because
  it is the closest we have to layout before layout is set up.
* The ideal-clock timing takes wires by fan-out and the netlist as written,
  with a few large nets still unbuffered (the decision-memory read addresses
  drive 25 macros each). In the units that we synthesized alone it ran 100 to
  450 ps below the estimate, so we use it to rank units and find paths, not
  to sign off.

Figures from ``make synth`` on the default build:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst slack, ideal clocks (ps)
   * - swr_fe
     - 9,527
     - 1,382.7
     - -196.5
   * - swr_itr
     - 79,363
     - 11,476.6
     - -260.6
   * - swr_eq
     - 50,001
     - 7,183.2
     - -109.0
   * - swr_det
     - 269,800
     - 52,221.4
     - -83.0
   * - swr_ddnp
     - 451,671
     - 62,027.1
     - -320.3
   * - swr_lts
     - 34,278
     - 4,733.5
     - -235.8
   * - swr_cfg
     - 40,504
     - 7,188.4
     - 169.0
   * - swr_out
     - 14,941
     - 27,720.0
     - 13.8
   * - swr_reset_sync
     - 3
     - 0.8
     - 1,880.7
   * - swr_top, own logic
     - 7,310
     - 354.6
     - 72.8
   * - Total
     - 957,398
     - 174,288.4
     - -320.3

The design holds 138,981 register bits. Macros are counted as cells, and their
area is included (25,452 um2 of the output unit's area is macro area).

By the layout estimate the clock is missed by 131 ps (6.3 %). The latest path
is a block-B product of the frequency acquisition in swr_itr
(``u_itr/u_acq/gain_s_q`` to ``u_itr/u_acq/prod_bs_q``), a 6 by 23 bit
multiply that is registered on its own. Synthesis builds its final adder as a
ripple chain of about 1.4 ns. The other acquisition products (``prod_bf_q``,
``prod_wf_q``, ``prod_ws_q``) and the reference step (``bank_r1_q``) are within
61 ps of it with ideal clocks.

These figures and the paths named below predate the acquisition that the
timing-recovery chapter now describes, which was restructured since (see
Timing recovery alone). The full run has not been repeated.

The estimate moves with changes far from its latest path. With the same
timing-recovery RTL, but an earlier detector and front end, it missed by only
22 ps, and its
latest path was the reference step (``bank_r0_late_q`` to ``bank_r1_q``). A
change in one unit can therefore shift the figure by about 100 ps, and a
single run does not rank two close paths reliably.

Timing fixes
------------

The paths below limited the clock before these changes. Every change keeps the
cycle behaviour of every port, and the detector and timing-recovery testbenches
pass unchanged.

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

The figures before come from the run of the first note, except for the
slot-buffer writes, which are from a run with only the first change in.
"Better than" gives the least slack of the twenty worst endpoint groups, below
which the path no longer appears. At the border to the detector engines, the
slot-buffer paths now miss the estimate's share of the period by 1.8 ps, down
from 27.9 ps.

Paths that still miss
---------------------

* The branch-metric request from the detector to the first-stage products of
  swr_ddnp (``det_ddnp_bm_req`` to ``pp1_s1`` and ``pp2_s1``), -320.3 ps with
  ideal clocks. The estimate meets it by 0.8 ps inside the lane. We tried
  folding the tap digits' negations into the final add. Synthesis then built
  the lane larger and the path 190 ps slower, so the lane was kept as it was.
* The acquisition in swr_itr, which still misses with ideal clocks when the
  unit is synthesized alone (see Timing recovery alone).
* Register outputs of the engines that cross module borders without logic
  (``engine_busy``, ``back_merge_nbits`` and the branch-metric requests to
  swr_ddnp), which the estimate gives only a share of the period (up to
  17.8 ps short). These end at logic in the neighbouring unit and are timed
  whole in the table above.

The front end, equalizer, configuration unit and output unit do not limit the
clock. In an earlier run, each of them met 2,083 ps by the estimate when
synthesized alone with the top-level port delays on every port, which
overstates the delay of their internal inputs:

.. list-table::
   :header-rows: 1

   * - Unit alone
     - Estimated slack (ps)
   * - swr_fe
     - 5
   * - swr_eq
     - 14
   * - swr_cfg
     - 21
   * - swr_out
     - 42

In the whole design the tightest path of these units is the APB write
response (``pwdata`` and ``pstrb`` to ``pslverr`` through the commit
controller's error decision). It met the estimate by 35.9 ps in the run above,
and by 1.5 ps in an earlier run with the same constraints, so layout should
watch it. It is a path from port to port and uses both port budgets.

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

One run of the full design took 4 min 55 s of wall time, 248 s of CPU time and
1.5 GB of memory on the team machine (8 cores, shared with other jobs). Up to
3 minutes of that is the per-unit and per-group path reporting. On earlier RTL,
the highest synthesis effort took 18 min 44 s and 2.7 GB, and missed the clock
by more than the default effort. The step is a release step and does not run
in CI, but it would fit CI's half-hour budget.
