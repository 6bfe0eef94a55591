Configuration unit (swr_cfg)
============================

swr_cfg is the APB4 slave of the block. It holds the three parameter banks and the
two save buffers in flops, decides the bank of every sector at its start, counts
each bank's open sectors, and collects status, counters and interrupts. What
firmware sees is fixed in the interface document (Register map, Bank states and
commit, Save buffers). This chapter fixes the unit's structure and timing.

The unit is split into three modules:

* ``swr_cfg`` holds the APB slave, the bank registers, the control, interrupt and
  counter registers and the read multiplexer.
* ``swr_cfg_commit`` holds the gate registers, the bank states, the open-sector
  counts, the sequence number and the sector-start decision.
* ``swr_cfg_save`` holds the two save buffers.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - type
     - dir
     - meaning
   * - ``psel`` to ``pslverr``
     - APB4
     - in/out
     - as at the top level
   * - ``fmt_read_gate``, ``fmt_servo_gate``, ``fmt_head``, ``fmt_zone``
     - logic
     - in
     - formatter inputs, registered inside the unit
   * - ``cfg_fe_sector``
     - ``swr_sector_t``
     - out
     - sector-start decision
   * - ``cfg_banks``
     - ``swr_banks_t``
     - out
     - all three banks, straight from the bank flops
   * - ``det_cfg_close``
     - ``swr_close_t``
     - in
     - a sector's close has left the detector merge
   * - ``ddnp_cfg_done``
     - ``swr_close_t``
     - in
     - a close has passed the DDNP adaptation and snapshot
   * - ``lts_cfg_done``
     - ``swr_close_t``
     - in
     - a close has passed the LTS integrator, report and snapshot
   * - ``<unit>_cfg_snap_hdr``, ``<unit>_cfg_snap``
     - ``swr_snap_hdr_t`` and the unit's snapshot struct
     - in
     - save-buffer writes of fe, itr, eq, ddnp and lts
   * - ``lts_cfg_est``
     - ``swr_lts_upd_t``
     - in
     - current LTS estimates, taken whenever ``valid`` is set
   * - ``mon_cfg_mse``, ``mon_cfg_hist``
     - 32 bits each
     - in
     - monitor words, read live
   * - ``out_cfg_done``, ``out_cfg_status``, ``out_cfg_seq``
     - logic, ``swr_status_t``, 8 bits
     - in
     - one sector done
   * - ``out_cfg_discard``
     - logic
     - in
     - one beat discarded by the output buffer
   * - ``tad_cfg_report``
     - ``swr_tad_report_t``
     - in
     - defect-detector record of the latest sector, read live
   * - ``tad_cfg_event``
     - logic
     - in
     - an event of the defect detector began
   * - ``irq``
     - logic
     - out
     - registered interrupt

The parameters ``TAD_EN`` and ``MON_EN`` set ``VERSION`` and, with ``MON_EN`` at 0,
force the monitor registers to zero.
With ``TAD_EN`` at 0 the defect-detector registers read zero and
``IRQ_STATUS.TAD_EVENT`` is never set.

Sector start
------------

The gate registers load ``fmt_read_gate``, ``fmt_servo_gate``, ``fmt_head`` and
``fmt_zone`` on every clock edge. A flag ``in_sector`` is set at a sector start and
cleared in the first cycle in which the registered read gate is low. The sector
start is

``start = read_gate_q && !servo_gate_q && !in_sector``

and ``cfg_fe_sector`` is combinational from these registers, the bank states and
the bank IDs. It is valid in the cycle of ``start`` and all zero in every other
cycle. swr_fe registers the gates and the ADC word on the same edges as swr_cfg,
so the ADC word that swr_fe holds in the cycle of ``cfg_fe_sector.start`` is the
first word of the sector and gets its ``sos``.

The decision follows the order given in the interface document. The matching
compare is ten bits per bank, and the lowest-numbered match is taken with a
fixed priority chain, so the decision fits one cycle from the gate registers.

State updates
-------------

Every bank has a two-bit state and an eight-bit open-sector count. On each clock
edge a bank takes the first of these that applies:

#. it is the matched bank of a sector start: active,
#. it is active and a sector start activates another bank: draining,
#. it is draining with a count of zero: idle,
#. an accepted ``CMD.COMPLETE`` names it: complete,
#. an accepted ``CMD.CANCEL`` names it: idle.

The command checks in the interface document make the last two exclusive with
the first three. The count of a bank adds the sector start of its tag and
subtracts a retired close of its tag in the same cycle. The counts are not
saturated. A sector number has eight bits, so no more than 255 sectors can be in
flight, and the checker asserts that a count never wraps.

Closes and retirement
---------------------

The close of a sector reaches three places that still use its bank's state after
the equalizer, each of which reports it once with the close's tag:

.. list-table::
   :header-rows: 1

   * - input
     - raised when
     - cycle, for a close on ``det_dec_word`` in cycle c
   * - ``det_cfg_close``
     - the close leaves the merge, so no window of the sector reads the DDNP
       working copy any more
     - c
   * - ``ddnp_cfg_done``
     - the adaptation's last write for the sector has landed and the DDNP
       snapshot header is presented, in the same cycle as ``ddnp_cfg_snap_hdr``
     - c+8
   * - ``lts_cfg_done``
     - the close's integrator step has landed, with its report on
       ``lts_ddnp_est`` if the loop is enabled, and the LTS snapshot header is
       presented, in the same cycle as ``lts_cfg_snap_hdr``
     - c+9

The front end, timing recovery and the equalizer write their save-buffer
entries before the close leaves the detector, so these three cover the save
buffers too. Each unit raises its done for every close, with or without
``snap_en``, because the count does not depend on the snapshot.

Closes pass every unit in sector order, so the k-th report of a unit for a bank
belongs to the k-th close of that bank. The commit controller keeps, per bank
and per input, a four-bit count of reports not yet matched by the other inputs. A
close is retired, and its bank's open count falls by one, in the cycle in which
every input has an unmatched report for that bank, counting the reports of that
cycle. At most one close per bank is retired per cycle. With the latencies in
the table a close retires at c+9, but the join does not rely on them: a later
change of a unit's latency moves the retirement with it. At most one close leaves
the merge per cycle and the last report trails the first by nine cycles, so a
count stays below ten. The checker asserts that it never wraps.

The sequence number, the previous sector's bank and whether that sector had an
active bank are registered at each start. ``bank_load`` is set when the previous
sector had no active bank (or there was none since reset) or its bank differs.

Bank registers
--------------

A bank is stored as ``swr_bank_t`` with word ``k`` holding bits ``32k+31:32k``. A
write reaches a bank only through ``commit_bank_write_en``, which is the APB write
request ANDed with the bank's idle state, so the write protection sits in the
commit controller where the proof sees it. Reserved bits are masked on write by
a constant derived from the struct, so they stay zero and synthesis removes their
flops.

APB timing
----------

``addr_q`` loads ``paddr[15:2]`` in every cycle with ``psel`` high, so in the first
access cycle of a read it holds the address of the setup phase. The read
multiplexer (several thousand inputs) works from ``addr_q`` and is registered at
the end of the first access cycle. ``pready`` rises in the second. Writes are
decoded from ``paddr`` and complete in the first access cycle.

``alive_q`` is reset low and set on the first clock edge after reset. ``pready``
and every register write are gated with it, so no transfer completes while the
unit is in reset or in the first cycle after it.

Save buffers
------------

Each buffer keeps a busy flag, the sector number and bank it was granted to, a
five-bit mask of the units that have written, and the sixteen-bit ``SEQCNT``. A
write is accepted when the header is valid, bit 0 of its sector number selects
the buffer, the buffer is busy and the full sector number matches the grant.
With ``accepted`` the set of accepted writes in a cycle:

* ``first`` is ``mask == 0`` with any write accepted, and ``last`` is
  ``mask | accepted`` being all five units,
* ``SEQCNT`` advances by ``first + last``,
* the mask becomes zero on ``last`` and ``mask | accepted`` otherwise,
* ``SECTOR`` is loaded from the grant on ``first``,
* busy is set by a grant at a sector start and cleared by ``last``.

A grant needs the buffer not busy, and ``last`` needs it busy, so both never
meet on one buffer.

The snapshot headers go through the sequence compare, the mask update and the
sixteen-bit count in one cycle, so every unit must drive its header from a
register. Synthesized alone with the top-level input delay of 30 % of the
period, the unit meets 2,083 ps only by the layout estimate (ideal-clock WNS
about -180 ps, on ``SEQCNT``).

Interrupts and counters
-----------------------

The status bits collect the events listed in the interface document, and ``irq``
is the registered OR of status ANDed with enable. The seven sector counters are
sixteen bits and ``CNT_DISCARD`` is thirty-two, all saturating. Each counter
increments by a plain add with an all-ones test, which fits one cycle.

Verification
------------

* The testbench in ``dv/tests/cfg`` drives the unit through cocotbext-apb and a
  plain APB driver. A cycle model written from the interface document checks
  ``pready``, ``pslverr``, ``prdata``, ``irq`` and ``cfg_fe_sector`` in every
  cycle, for the default and the reduced build side by side.
* ``formal/swr_cfg_commit.sby`` checks the commit properties on
  ``swr_cfg_commit`` alone, with free formatter, command, write, close and done
  inputs. It proves them with PDR for every depth, so the proof is not bounded. The properties are: at most one active bank, no write
  enable for a bank that is not idle, no draining bank with open sectors turns
  idle, a complete bank leaves only by activation or an accepted cancel, every
  switch takes the lowest matching complete bank and makes it active, and a
  cancel meeting the start that activates its bank is refused. The job runs
  from ``formal/``.
* ``formal/swr_cfg_commit_join.sby`` checks the close retirement on the same
  harness. It counts, per bank and per report source, the closes that the source
  still owes, lets the sources report in any order as long as none trails
  another by more than nine closes of a bank, and asserts that a bank's open
  count never falls below what any source owes. This check is bounded at 20
  cycles from reset, because its PDR run had not finished after 15 minutes.
* The same properties, the APB wait-state rules, the save-buffer count rules and
  the report counts (a partly reported close keeps its bank open, and no pending
  count wraps) are concurrent assertions in ``dv/checkers/swr_cfg_chk.sv``. The
  DDNP and LTS checkers assert each done report's latency and that no bank is
  loaded while one of its closes is still inside the unit.
