Seaward-RC interface
====================

The block has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``. Every input is synchronous to ``clk``. The reset is applied
asynchronously and released through a two-flop synchronizer, so the logic leaves
reset on the second rising edge after ``rst_n`` rises.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - 480 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``adc_valid``
     - in
     - 1
     - ``adc_data`` holds eight new samples
   * - ``adc_data``
     - in
     - 48
     - sample i in bits ``6i+5:6i``, two's complement, sample 0 oldest
   * - ``fmt_read_gate``
     - in
     - 1
     - read gate from the formatter
   * - ``fmt_servo_gate``
     - in
     - 1
     - servo gate from the formatter
   * - ``fmt_head``
     - in
     - 4
     - head select, sampled at the sector start
   * - ``fmt_zone``
     - in
     - 6
     - zone select, sampled at the sector start
   * - ``fmt_sync_found``
     - out
     - 1
     - one-cycle pulse when the sector's sync mark is found
   * - ``fmt_sector_done``
     - out
     - 1
     - one-cycle pulse when a sector's record is written
   * - ``fmt_sector_status``
     - out
     - 8
     - status of that sector, valid with ``fmt_sector_done``
   * - ``fmt_sector_seq``
     - out
     - 8
     - sequence number of that sector, valid with ``fmt_sector_done``
   * - ``m_axis_tvalid``
     - out
     - 1
     - AXI4-Stream beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - LDPC decoder accepts the beat
   * - ``m_axis_tdata``
     - out
     - 64
     - LLRs and hard bits, see the beat format
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a sector
   * - ``m_axis_tuser``
     - out
     - 17
     - sector start, status and sequence number
   * - ``psel``
     - in
     - 1
     - APB4 select
   * - ``penable``
     - in
     - 1
     - APB4 enable
   * - ``pwrite``
     - in
     - 1
     - APB4 write
   * - ``paddr``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - write byte strobes
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     - read data
   * - ``pready``
     - out
     - 1
     - transfer completes
   * - ``pslverr``
     - out
     - 1
     - transfer refused
   * - ``irq``
     - out
     - 1
     - level interrupt, any enabled status bit set

The top has two build parameters, ``SWR_TAD_EN`` and ``SWR_MON_EN``, both 1 by
default. The reduced build sets both to 0.

Beat format
-----------

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - LLR of bit i
     - ``tdata[6i+5:6i]``
     - two's complement, positive for bit value 1, bit 0 is the oldest
   * - hard bit i
     - ``tdata[48+i]``
     - detector decision
   * - reserved
     - ``tdata[63:56]``
     - zero
   * - sector start
     - ``tuser[0]``
     - first beat of a sector
   * - status
     - ``tuser[8:1]``
     - sector status on the ``tlast`` beat, zero elsewhere
   * - sequence number
     - ``tuser[16:9]``
     - the sector's sequence number, on every beat

Sector status
-------------

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - meaning
   * - 0
     - no_sync
     - sync mark not found in the search window, no data
   * - 1
     - abort_rg
     - read gate fell before the last tail bit
   * - 2
     - abort_sg
     - servo gate rose during data
   * - 3
     - overflow
     - output buffer full, beats discarded
   * - 4
     - itr_overrun
     - more than one bit instant carried over
   * - 5
     - bank_miss
     - no bank matched the head and zone, the active bank was used
   * - 6
     - erasures
     - at least one bit of the sector was erased
   * - 7
     - record_lost
     - the record FIFO was full, the sector's beats were discarded
