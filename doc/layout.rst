Layout
======

We lay out the block unit by unit. The default build synthesizes to about
1.25 million cells, far past the 40,000 at which the requirements let a block
be laid out at reduced sizes or by units, so each module that ``swr_top``
instantiates is synthesized alone and laid out whole, at its full size, from
one configuration (``pnr/config.mk``) and the constraints of synthesis
(``syn/swr_top.sdc``). The top holds nothing but these instances and the nets
between them, because the input port registers sit in a unit of their own
(``swr_adc_reg``). Every register, gate and memory macro of the block is
therefore placed and routed in one of the twelve layouts. The reduced build
instantiates the same modules less ``swr_tad`` and ``swr_mon``, so the same
layouts cover it.

``make pnr`` runs the whole step after ``make synth`` and fails when any unit
misses any check below, when a report is missing or cannot be read, or when the
gate-level tests fail. The flow tool notes under ``tools/`` give the commands.

Steps
-----

For each unit, in the order of the top's text:

#. Synthesis of the unit alone at the slow corner, with hierarchy kept, every
   register holding the true value of its RTL signal, and the stages that the
   equivalence check reads.
#. The stock OpenROAD flow scripts on the router, from the unit's netlist to a
   routed, filled design and its GDS: floorplan, macro placement, power grid,
   placement, clock tree, repair, global and detailed route, and the final
   report at both corners.
#. The layout checks (``pnr/checks.tcl``), run at the end of the final report
   with the routed design, both corners and the extracted parasitics loaded.
#. Equivalence of the routed netlist (``6_final.v``) to the unit's RTL, with
   the memory macros compared at their pins.

Then the gate-level tests run on the netlist of ``make synth`` (the test plan
gives them).

Settings
--------

.. list-table::
   :header-rows: 1

   * - Item
     - Setting
   * - Platform
     - ASAP7, RVT cells, the platform's memory macros
   * - Corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C); setup is repaired at
       WC and hold at both
   * - Clock, port delays, limits
     - those of synthesis: 2,083 ps, input and output delays of 625 ps maximum
       and 40 ps minimum on every port but the clock
   * - Die
     - sized by utilization: 50 % by default, 40 % for ``swr_ddnp``, 35 % for
       ``swr_det``, and lower for the small units whose pins set the edge
       (``swr_fe`` and ``swr_mon`` 35 %, ``swr_tad`` 10 %, ``swr_adc_reg`` 10 %,
       ``swr_reset_sync`` 1 %)
   * - Pins
     - every track of M4 to M7 (horizontal M4 and M6, vertical M5 and M7)
   * - Macros
     - placed by the flow with a 2 um halo, then each register file is moved
       by less than one track so that its pin edge lies on an M5 track, and
       that track is blocked along it (``pnr/macro_tracks.tcl``); no GDS for
       the macro views
   * - Placement density
     - 0.60
   * - Hold repair
     - 30 ps kept in hand in ``swr_det``, 0 elsewhere; in ``swr_ddnp`` the
       platform's hold cells (``HB1xp67`` to ``HB4xp67``) may be used

Nine units take the bank contents whole from ``swr_cfg``, so each of these ten
units has 8,000 to 15,000 ports, most of them unread by the units that take
them. The pins must all fit on the die's edge, at about 35 a micron on four
layers, which sets the die of the small units.

The register files (``fakeregfile_128x64``) leave their M4 pin stubs outside
their own obstruction, with their M4 power rails 0.048 um inside the edge. A
via that the router drops onto a stub from an M5 track reaches past it towards
the rails, so the macros are put onto the M5 grid and entered on M4 from
outside. Without that step the detector ended with 6,000 to 7,400 violations
at those pins (utilization 50 % and 35 %, halo 2 um and 10 um). The output
buffer's macros cover their pins and are left where the flow puts them.

In ``swr_ddnp`` the DDNP table copies load the bank contents straight from the
ports. The ports' 40 ps minimum delay stands against a clock tree of some
430 ps at those registers (WC), so hold repair pads about 6,600 endpoints. With
buffers alone the chains crowded the die's edge beside those pins, and the unit
ended with 840 router violations at 40 % and did not finish global route at
30 %. The hold cells give fewer, slower cells.

The reset of a unit is the synchronized reset, so the flow buffers it after
placement like any other net, and its recovery and removal checks count in the
slacks. No timing exception is added for layout.

Checks
------

.. list-table::
   :header-rows: 1

   * - Requirement
     - What is read
   * - Every net routed
     - every signal net with two or more pins has wires (``layout_checks.txt``)
   * - No router DRC violation
     - the violation count of detailed route (``5_2_route.json``)
   * - No negative setup or hold slack at both corners
     - the worst setup and hold slack of each corner (``layout_checks.txt``)
   * - Equivalence of the routed netlist
     - a proof, and nothing else, by the equivalence checker
   * - Gate-level tests
     - both tests of the test plan passed on the netlist of ``make synth``

A flow that stops, a report that is missing or holds a line that cannot be
read, an equivalence check that ends with no answer, and a time-out all count
as failures. The summary is ``build/pnr/summary.txt``, with one
``result.json`` for each unit beside its flow folder.

Paths across units
------------------

A path from a register in one unit to a register in the next is timed in two
halves. Each half is timed against the 625 ps port delay on the other side.
The layouts do not bound the sum of the two halves, so they do not show that a
path across units meets 480 MHz, and ``make synth`` times such paths whole only
by its layout estimate. The top's own nets are not laid out, so the wire
delay between units is not measured. The largest such net is the bank
contents, which fan out from ``swr_cfg`` to nine units.

Results
-------

Cells are the placed standard cells without fill, and slacks are in ps. Every
unit has every net routed, no router DRC violation, and a routed netlist
proved equal to its RTL. Eleven units pass, and ``swr_ddnp`` misses setup at
WC.

The figures come from four runs on 8 cores, because the disk filled during the
first. ``make pnr`` at 0a51b3e gave the first eight rows and passed the
gate-level tests. The layout script then ran ``swr_lts``, ``swr_out`` and
``swr_ddnp`` at e3a261b, and ``swr_det`` at 1be07cd. The settings changed
between these commits only for ``swr_det`` and ``swr_ddnp`` (the macro step
acts on register files alone, which only ``swr_det`` holds), so every row holds
for the settings on main, but ``make pnr`` has not been run again from start to
end since.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Passes
   * - ``swr_reset_sync``
     - 78
     - 0
     - +1,247.1
     - +49.5
     - +1,328.9
     - +12.0
     - yes
   * - ``swr_adc_reg``
     - 372
     - 0
     - +1,222.4
     - +15.7
     - +1,312.3
     - +11.2
     - yes
   * - ``swr_mon``
     - 12,286
     - 0
     - +659.8
     - +51.6
     - +1,064.2
     - +14.1
     - yes
   * - ``swr_tad``
     - 4,554
     - 0
     - +336.2
     - +40.0
     - +891.7
     - +7.0
     - yes
   * - ``swr_cfg``
     - 83,181
     - 0
     - +180.3
     - +63.4
     - +490.0
     - +12.7
     - yes
   * - ``swr_fe``
     - 14,608
     - 0
     - +333.3
     - +39.6
     - +894.8
     - +6.7
     - yes
   * - ``swr_itr``
     - 178,431
     - 0
     - +197.6
     - +39.4
     - +835.2
     - +5.9
     - yes
   * - ``swr_eq``
     - 81,843
     - 0
     - +254.0
     - +41.9
     - +883.9
     - +8.4
     - yes
   * - ``swr_det``
     - 428,007
     - 56
     - +75.9
     - +52.0
     - +819.1
     - +17.6
     - yes
   * - ``swr_ddnp``
     - 754,437
     - 0
     - **-36.9**
     - +41.0
     - +728.8
     - +4.7
     - no, setup at WC
   * - ``swr_lts``
     - 63,717
     - 0
     - +372.1
     - +50.5
     - +923.6
     - +11.1
     - yes
   * - ``swr_out``
     - 22,933
     - 11
     - +552.0
     - +53.0
     - +1,008.0
     - +11.2
     - yes

``swr_ddnp`` misses setup at WC by 36.9 ps. Its worst path runs from the
input port ``eq_det_ctl[2]`` (625 ps of input delay) through the copies' load
select into ``copies[4393]``, and it carries about 1,000 ps of hold cells. The
same register takes the bank contents from the ports with 40 ps of minimum
delay against some 430 ps of clock tree at WC, so hold repair pads its data input,
and the padding also lies on the late control path. Three layouts were tried
(40 % with buffers alone, 30 %, and 40 % with the hold cells), and the third
is the one given. A mend would register the bank contents or the load select
inside the unit, which changes the RTL and its timing, and it was not started.
