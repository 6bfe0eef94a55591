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
     - 9,572
     - 1,383.3
     - -212.3
   * - swr_itr
     - 80,072
     - 11,557.6
     - -258.3
   * - swr_eq
     - 50,040
     - 7,182.1
     - -137.3
   * - swr_det
     - 274,092
     - 52,659.5
     - -3,378.8
   * - swr_ddnp
     - 450,826
     - 62,021.2
     - -321.4
   * - swr_lts
     - 34,745
     - 4,784.9
     - -314.4
   * - swr_cfg
     - 41,657
     - 7,352.5
     - 178.9
   * - swr_out
     - 15,019
     - 27,718.5
     - -7.1
   * - swr_reset_sync
     - 3
     - 0.8
     - 1,880.7
   * - swr_top, own logic
     - 7,395
     - 359.2
     - 158.4
   * - Total
     - 963,421
     - 175,019.5
     - -3,378.8

The design holds 138,926 register bits. Macros are counted as cells, and their
area is included (25,452 um2 of the output unit's area is macro area).

By the layout estimate the clock is missed by 80 ps (3.8 %). The latest path
runs in swr_itr from the last block-B group sums of the frequency acquisition
(``u_itr/u_acq/grp_bf_q``) to the NCO frequency register
(``u_itr/u_nco/freq_q``). The frequency estimate is the sum of the running
total and both group sums, and the NCO loads, saturates and selects it in the
same cycle. More synthesis effort is no cure. On the RTL before the latest
change to swr_itr, the highest effort missed by 121 ps where the default effort
missed by 48 ps, and took three times as long.

The estimate also lists the four latest paths of each kind in every module.
The misses among them are all in swr_det:

* The framer's slot write masks and data to the slot buffers of every engine
  (27.9 ps short at the engine border). The masks are decoded from the
  framer's word registers and fan out to 194 positions of 12 slots.
* Register outputs of the engines that cross module borders without logic
  (``engine_busy``, ``back_merge_nbits`` and the branch metric requests to
  swr_ddnp), which the estimate gives only a share of the period (up to
  19.9 ps short). These end at logic in the neighbouring unit and are timed
  whole in the figure above.

The front end, equalizer, configuration unit and output unit do not limit the
clock. Synthesized alone with the top-level port delays on every port, which
overstates the delay of their internal inputs, each meets 2,083 ps by the
estimate:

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
response (``pstrb`` to ``pslverr`` through the commit controller's error
decision). It met the estimate by 24.5 ps in the run above and by 1.5 ps in an
earlier run with the same constraints, so layout should watch it. It is a path
from port to port and uses both port budgets.

Run time
--------

One run of the full design took 6 min 18 s of wall time, 514 s of CPU time and
1.6 GB of memory on the team machine (8 cores, shared with other jobs). Up to
3 minutes of that is the per-unit and per-group path reporting. The highest
synthesis effort took 18 min 44 s and 2.7 GB. The step is a
release step and does not run in CI, but it would fit CI's half-hour budget.
