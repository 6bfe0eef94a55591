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
     - one-cycle pulse when the sector's sync mark is found, in the cycle of
       timing recovery's ``itr_det_sync.valid`` (no port register)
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

Reset
-----

The block has one clock domain, so a reset always covers all of it. While the
block is in reset, from ``rst_n`` falling until the synchronizer releases it:

* ``pready`` is low, so no APB transfer completes. It also stays low in the first
  cycle after the release.
* ``m_axis_tvalid`` is low.
* ADC words and the formatter inputs are ignored. A sector whose read gate is
  already high when the reset ends starts on the first cycle in which the gate
  registers show read gate high and servo gate low.
* ``fmt_sync_found``, ``fmt_sector_done`` and ``irq`` are low.

Every register takes the reset value given in the register map, the banks and
save buffers read zero, every bank is idle and no bank is active. Sectors,
beats and records that were in flight are lost without a sector done.

An APB transfer that is in progress when the reset is applied is dropped. If
``psel`` and ``penable`` are high when the reset ends, whether the transfer was
set up before or during the reset, it is taken as a new one once the reset has
ended and completes normally. The first access after the reset completes
normally as well. If its access phase falls in the first cycle after the
release, it gets one extra wait state.

APB access
----------

The slave follows APB4 with 32-bit data and a 16-bit byte address. Bits 1:0 of
``paddr`` and all of ``pprot`` are ignored.

* A write completes in its first access cycle, with no wait state.
* A read has exactly one wait state. ``pready`` is low in the first access cycle
  and high in the second. The data are the register contents during the first
  access cycle, so a change made by the hardware on the clock edge that ends
  that cycle is not seen.
* ``pstrb`` is honoured on every writable register. A byte whose strobe is low
  keeps its value, and in ``CMD`` and ``IRQ_STATUS`` it counts as written with
  zeros.
* ``pslverr`` is high with ``pready`` for a refused transfer. A refused write
  changes nothing, and a refused read returns zero.

A transfer is refused in these cases:

* the address is not in the register map (read or write),
* a write to a read-only register or to a save buffer,
* a write to a bank that is complete, active or draining, whatever the strobes,
* a ``CMD`` write that is refused by the bank state (see bank commands).

A write is judged on the state in its access cycle. Reads of ``CMD`` return zero
and are not refused.

Register map
------------

Access types are RW (read and write), RO (read only), W1C (write one to clear)
and WO (write-only command, reads zero). Reset values are given for the default
build. Bits that a field table does not list read zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - meaning
   * - 0x0000
     - ID
     - RO
     - 0x53575243
     - block identifier, the characters "SWRC"
   * - 0x0004
     - VERSION
     - RO
     - 0x00030100
     - version and build options
   * - 0x0008
     - CTRL
     - RW
     - 0x00000001
     - control
   * - 0x000C
     - CMD
     - WO
     - 0x00000000
     - bank and counter commands
   * - 0x0010
     - BANK_STATE
     - RO
     - 0x00000300
     - state of each bank and the active bank
   * - 0x0014
     - BANK_OPEN
     - RO
     - 0x00000000
     - open-sector count of each bank
   * - 0x0018
     - SECTOR_CUR
     - RO
     - 0x00000000
     - decision of the latest sector start
   * - 0x001C
     - SECTOR_LAST
     - RO
     - 0x00000000
     - status of the latest sector done
   * - 0x0020
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - interrupt status
   * - 0x0024
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - interrupt enable
   * - 0x0030
     - CNT_OVERFLOW
     - RO
     - 0x00000000
     - sectors done with ``overflow``
   * - 0x0034
     - CNT_DISCARD
     - RO
     - 0x00000000
     - beats discarded by the output buffer
   * - 0x0038
     - CNT_REC_LOST
     - RO
     - 0x00000000
     - sectors done with ``record_lost``
   * - 0x003C
     - CNT_SNAP_SKIP
     - RO
     - 0x00000000
     - sectors whose snapshot was skipped
   * - 0x0040
     - CNT_BANK_MISS
     - RO
     - 0x00000000
     - sectors done with ``bank_miss``
   * - 0x0044
     - CNT_NO_SYNC
     - RO
     - 0x00000000
     - sectors done with ``no_sync``
   * - 0x0048
     - CNT_ABORT_RG
     - RO
     - 0x00000000
     - sectors done with ``abort_rg``
   * - 0x004C
     - CNT_ABORT_SG
     - RO
     - 0x00000000
     - sectors done with ``abort_sg``
   * - 0x0050
     - LTS_EST_LO
     - RO
     - 0x00000000
     - LTS estimates of classes 0 to 3
   * - 0x0054
     - LTS_EST_HI
     - RO
     - 0x00000000
     - LTS estimates of classes 4 to 7
   * - 0x0058
     - LTS_BANK
     - RO
     - 0x00000000
     - bank of the LTS estimates
   * - 0x0060
     - MON_SEQ
     - RO
     - 0x00000000
     - sector of the monitor's live result set, a read freezes the set
   * - 0x0064
     - MON_SSE
     - RO
     - 0x00000000
     - sum of squared equalizer errors
   * - 0x0068
     - MON_COUNT
     - RO
     - 0x00000000
     - error samples and detector bits counted
   * - 0x006C
     - MON_SNR
     - RO
     - 0x00000000
     - SNR estimate
   * - 0x0070
     - MON_MARGIN
     - RO
     - 0x00000000
     - bits below the margin threshold
   * - 0x0074
     - MON_HIST0
     - RO
     - 0x00000000
     - reliability histogram, bins 0 and 1
   * - 0x0078
     - MON_HIST1
     - RO
     - 0x00000000
     - reliability histogram, bins 2 and 3
   * - 0x007C
     - MON_HIST2
     - RO
     - 0x00000000
     - reliability histogram, bins 4 and 5
   * - 0x0080
     - MON_HIST3
     - RO
     - 0x00000000
     - reliability histogram, bins 6 and 7
   * - 0x0084
     - TAD_SECTOR
     - RO
     - 0x00000000
     - defect-detector record of the sector of the latest done
   * - 0x0088
     - TAD_WORDS
     - RO
     - 0x00000000
     - flagged ADC words of that sector

The save buffers and banks are regions of whole words.

.. list-table::
   :header-rows: 1

   * - base
     - name
     - words
     - access
     - meaning
   * - 0x0200
     - SAVE0
     - 74
     - RO
     - save buffer 0, even sector numbers
   * - 0x0400
     - SAVE1
     - 74
     - RO
     - save buffer 1, odd sector numbers
   * - 0x1000
     - BANK0
     - 83
     - RW
     - parameter bank 0
   * - 0x1400
     - BANK1
     - 83
     - RW
     - parameter bank 1
   * - 0x1800
     - BANK2
     - 83
     - RW
     - parameter bank 2

Every other address is undefined. In the reduced build ``VERSION`` resets to
0x00000100 and every ``MON_`` register reads zero.
In the reduced build ``TAD_SECTOR`` and ``TAD_WORDS`` read zero as well, and
``IRQ_STATUS.TAD_EVENT`` is never set.

Register fields
---------------

.. list-table::
   :header-rows: 1

   * - register
     - field
     - bits
     - meaning
   * - VERSION
     - MINOR
     - 7:0
     - minor version, 0
   * - VERSION
     - MAJOR
     - 15:8
     - major version, 1
   * - VERSION
     - TAD
     - 16
     - defect detector present
   * - VERSION
     - MON
     - 17
     - SNR and margin monitor present
   * - CTRL
     - SNAP_EN
     - 0
     - sectors may take a save buffer
   * - CMD
     - BANK
     - 1:0
     - bank of the command, 3 is invalid
   * - CMD
     - COMPLETE
     - 4
     - mark the bank complete
   * - CMD
     - CANCEL
     - 5
     - return a complete bank to idle
   * - CMD
     - CNT_CLEAR
     - 8
     - clear every counter
   * - BANK_STATE
     - STATE0
     - 1:0
     - state of bank 0
   * - BANK_STATE
     - STATE1
     - 3:2
     - state of bank 1
   * - BANK_STATE
     - STATE2
     - 5:4
     - state of bank 2
   * - BANK_STATE
     - ACTIVE
     - 9:8
     - active bank, 3 when none is active
   * - BANK_OPEN
     - OPEN0
     - 7:0
     - sectors of bank 0 started and not yet taken off by their close
   * - BANK_OPEN
     - OPEN1
     - 15:8
     - the same for bank 1
   * - BANK_OPEN
     - OPEN2
     - 23:16
     - the same for bank 2
   * - SECTOR_CUR
     - SEQ
     - 7:0
     - sequence number of the latest sector start
   * - SECTOR_CUR
     - BANK
     - 9:8
     - its bank tag
   * - SECTOR_CUR
     - BANK_LOAD
     - 12
     - its bank-load flag
   * - SECTOR_CUR
     - BANK_MISS
     - 13
     - no bank matched its head and zone
   * - SECTOR_CUR
     - SNAP_EN
     - 14
     - it was given a save buffer
   * - SECTOR_CUR
     - IN_SECTOR
     - 16
     - read gate has stayed high since that start
   * - SECTOR_CUR
     - STARTED
     - 17
     - a sector has started since reset
   * - SECTOR_LAST
     - STATUS
     - 7:0
     - status of the latest sector done
   * - SECTOR_LAST
     - SEQ
     - 15:8
     - its sequence number
   * - SECTOR_LAST
     - VALID
     - 16
     - a sector done has occurred since reset
   * - IRQ_STATUS, IRQ_ENABLE
     - SECTOR_DONE
     - 0
     - a sector done was sent
   * - IRQ_STATUS, IRQ_ENABLE
     - SECTOR_ERR
     - 1
     - a sector done had a status bit other than ``erasures`` set
   * - IRQ_STATUS, IRQ_ENABLE
     - OVERFLOW
     - 2
     - a sector done had ``overflow`` set
   * - IRQ_STATUS, IRQ_ENABLE
     - RECORD_LOST
     - 3
     - a sector done had ``record_lost`` set
   * - IRQ_STATUS, IRQ_ENABLE
     - BANK_SWITCH
     - 4
     - a bank became active
   * - IRQ_STATUS, IRQ_ENABLE
     - BANK_IDLE
     - 5
     - a draining bank became idle
   * - IRQ_STATUS, IRQ_ENABLE
     - BANK_MISS
     - 6
     - a sector started with a bank miss
   * - IRQ_STATUS, IRQ_ENABLE
     - SNAP_DONE
     - 7
     - a save buffer's count became even
   * - IRQ_STATUS, IRQ_ENABLE
     - SNAP_SKIP
     - 8
     - a sector's snapshot was skipped
   * - IRQ_STATUS, IRQ_ENABLE
     - TAD_EVENT
     - 9
     - the defect detector found the start of an event
   * - CNT_DISCARD
     - COUNT
     - 31:0
     - saturating count
   * - CNT_OVERFLOW, CNT_REC_LOST, CNT_SNAP_SKIP, CNT_BANK_MISS, CNT_NO_SYNC, CNT_ABORT_RG, CNT_ABORT_SG
     - COUNT
     - 15:0
     - saturating count
   * - LTS_EST_LO
     - EST0 to EST3
     - 7:0, 15:8, 23:16, 31:24
     - class estimates 0 to 3, two's complement, 1/256 T per LSB
   * - LTS_EST_HI
     - EST4 to EST7
     - 7:0, 15:8, 23:16, 31:24
     - class estimates 4 to 7
   * - LTS_BANK
     - BANK
     - 1:0
     - bank whose estimates are shown
   * - LTS_BANK
     - VALID
     - 8
     - the LTS loop has reported since reset
   * - MON_SEQ
     - SEQ
     - 7:0
     - sequence number of the sector in the live result set
   * - MON_SEQ
     - BANK
     - 9:8
     - its bank tag
   * - MON_SEQ
     - VALID
     - 16
     - a result set has been captured since reset
   * - MON_SEQ
     - MSE_LOST
     - 17
     - error sums were dropped, so this sector's may be missing
   * - MON_SSE
     - SSE
     - 31:0
     - sum of the squared errors, 1/256 target unit squared per LSB
   * - MON_COUNT
     - ERRORS
     - 15:0
     - error samples in ``SSE``
   * - MON_COUNT
     - BITS
     - 31:16
     - detector bits in the histogram
   * - MON_SNR
     - SNR
     - 15:0
     - SNR estimate, two's complement, 1/16 dB per LSB
   * - MON_MARGIN
     - LOW
     - 15:0
     - bits whose reliability is below ``THRESH``
   * - MON_MARGIN
     - THRESH
     - 20:16
     - the margin threshold in use
   * - MON_HIST0
     - BIN0 to BIN1
     - 15:0, 31:16
     - bits in histogram bins 0 and 1
   * - MON_HIST1
     - BIN2 to BIN3
     - 15:0, 31:16
     - bits in histogram bins 2 and 3
   * - MON_HIST2
     - BIN4 to BIN5
     - 15:0, 31:16
     - bits in histogram bins 4 and 5
   * - MON_HIST3
     - BIN6 to BIN7
     - 15:0, 31:16
     - bits in histogram bins 6 and 7
   * - TAD_SECTOR
     - TA
     - 7:0
     - thermal-asperity events of the sector, saturating
   * - TAD_SECTOR
     - MD
     - 15:8
     - media-defect events of the sector, saturating
   * - TAD_SECTOR
     - SEQ
     - 23:16
     - the sector's sequence number
   * - TAD_SECTOR
     - VALID
     - 24
     - a sector done has come since reset
   * - TAD_SECTOR
     - LOST
     - 25
     - a record was dropped, so this sector's counts may be missing
   * - TAD_WORDS
     - COUNT
     - 15:0
     - flagged ADC words of the sector in ``TAD_SECTOR``, saturating

Bank states are coded 0 idle, 1 complete, 2 active and 3 draining. The LTS
classes are numbered as in the LTS chapter of the specification.

Interrupts
----------

An ``IRQ_STATUS`` bit is set by its event and cleared by writing one to it. An
event in the same cycle as the clearing write leaves the bit set. ``irq`` is high
one cycle after any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``, and low
one cycle after that is no longer so. Enabling a bit that is already set raises
``irq`` as well.

Counters
--------

Each counter advances by one per event and stops at its largest value. The
sector counters count sector dones whose status has the named bit set, so a
sector counts once in each counter that applies. ``CNT_DISCARD`` counts
discarded beats, including the beats of a sector whose record was lost.
``CNT_SNAP_SKIP`` counts sector starts refused a save buffer while
``CTRL.SNAP_EN`` was set. ``CMD.CNT_CLEAR`` sets every counter to zero. An event
in the same cycle as the clear is counted after it, so the counter reads one.

Banks
-----

Each bank holds one ``swr_bank_t`` from the shared package. Word ``k`` of a bank
holds bits ``32k+31:32k`` of the struct, so every unit block is a run of whole
words and its word 0 holds its least significant 32 bits. A field wider than 32
bits runs on through the following words. Reserved fields read zero and ignore
writes. Every bank resets to zero.

.. list-table::
   :header-rows: 1

   * - block
     - words
     - field
     - word
     - bits
   * - id
     - 0
     - HEAD
     - 0
     - 3:0
   * - id
     - 0
     - ZONE
     - 0
     - 9:4
   * - fe
     - 1-2
     - GAIN_SHIFT_DATA
     - 1
     - 3:0
   * - fe
     - 1-2
     - BASE_SHIFT_DATA
     - 1
     - 7:4
   * - fe
     - 1-2
     - GAIN_INIT
     - 1
     - 31:20
   * - fe
     - 1-2
     - BASE_INIT
     - 2
     - 11:0
   * - fe
     - 1-2
     - ASYM_ALPHA
     - 2
     - 19:12
   * - fe
     - 1-2
     - GAIN_SHIFT
     - 2
     - 23:20
   * - fe
     - 1-2
     - BASE_SHIFT
     - 2
     - 27:24
   * - fe
     - 1-2
     - GAIN_EN
     - 2
     - 28
   * - fe
     - 1-2
     - BASE_EN
     - 2
     - 29
   * - itr
     - 3-6
     - TAU
     - 3
     - 31:0
   * - itr
     - 3-6
     - ACQ_KP_SHIFT
     - 4
     - 19:16
   * - itr
     - 3-6
     - ACQ_KI_SHIFT
     - 4
     - 23:20
   * - itr
     - 3-6
     - TRK_KP_SHIFT
     - 4
     - 27:24
   * - itr
     - 3-6
     - TRK_KI_SHIFT
     - 4
     - 31:28
   * - itr
     - 3-6
     - SYNC_PATTERN
     - 5
     - 31:0
   * - itr
     - 3-6
     - SYNC_LEN
     - 6
     - 11:6
   * - itr
     - 3-6
     - SYNC_MAX_ERR
     - 6
     - 15:12
   * - itr
     - 3-6
     - SYNC_WINDOW
     - 6
     - 31:16
   * - eq
     - 7-11
     - FIR
     - 7
     - 100 bits, tap i in bits ``10i+9:10i`` counted from word 7 bit 0
   * - eq
     - 7-11
     - TGT
     - 11
     - 19:0, g1 in 9:0 and g2 in 19:10
   * - eq
     - 7-11
     - LMS_SHIFT
     - 11
     - 23:20
   * - eq
     - 7-11
     - TGT_SHIFT
     - 11
     - 27:24
   * - eq
     - 7-11
     - LMS_EN
     - 11
     - 28
   * - eq
     - 7-11
     - TGT_EN
     - 11
     - 29
   * - det
     - 12
     - DATA_WORDS
     - 12
     - 12:0
   * - det
     - 12
     - LLR_SHIFT
     - 12
     - 16:13
   * - ddnp
     - 13-77
     - MEAN_SHIFT
     - 13
     - 3:0
   * - ddnp
     - 13-77
     - VAR_SHIFT
     - 13
     - 7:4
   * - ddnp
     - 13-77
     - PRED_EN
     - 13
     - 8
   * - ddnp
     - 13-77
     - MEAN_EN
     - 13
     - 9
   * - ddnp
     - 13-77
     - VAR_EN
     - 13
     - 10
   * - ddnp
     - 13-77
     - TABLE
     - 14
     - 32 entries of 2 words, entry p in words ``14+2p`` and ``15+2p``
   * - lts
     - 78-80
     - EST
     - 78
     - 64 bits, class c in bits ``8c+7:8c`` counted from word 78 bit 0
   * - lts
     - 78-80
     - SHIFT
     - 80
     - 3:0
   * - lts
     - 78-80
     - EN
     - 80
     - 4
   * - lts
     - 78-80
     - KERNEL
     - 80
     - 28:5, tap n in bits ``6n+10:6n+5``
   * - tad
     - 81
     - SAT_COUNT
     - 81
     - 3:0
   * - tad
     - 81
     - SAT_MARGIN
     - 81
     - 6:4
   * - tad
     - 81
     - JUMP_THRESH
     - 81
     - 11:7
   * - tad
     - 81
     - LEVEL_SHIFT
     - 81
     - 14:12
   * - tad
     - 81
     - MD_SHIFT
     - 81
     - 16:15
   * - tad
     - 81
     - MD_FRAC
     - 81
     - 19:17
   * - tad
     - 81
     - MD_LEN
     - 81
     - 23:20
   * - tad
     - 81
     - EXT_BEFORE
     - 81
     - 25:24
   * - tad
     - 81
     - EXT_AFTER
     - 81
     - 31:26
   * - mon
     - 82
     - MARGIN_THRESH
     - 82
     - 4:0
   * - mon
     - 82
     - SIGNAL_DB
     - 82
     - 27:16

A DDNP table entry (``swr_ddnp_entry_t``) holds ``w1`` in bits 7:0, ``w2`` in
15:8, ``m0`` in 23:16 and ``m1`` in 31:24 of its first word, and ``m2`` in 7:0,
``ivar`` in 15:8 and ``lvar`` in 23:16 of its second word. The meaning and scale
of each field are given in the unit's chapter of the specification. The tad and
mon blocks are stored in both builds.

The DDNP block of a bank reads zero after reset. We recommend these start values
for a head that has no save buffer yet. Every one of the 32 entries is the same,
and the control word enables only the variance adaptation.

.. list-table::
   :header-rows: 1

   * - field
     - value
     - word value
   * - ``w1``, ``w2``, ``m0``, ``m1``, ``m2``
     - 0
     - entry first word ``0x00000000``
   * - ``ivar``, ``lvar``
     - 8 (1.0), 55
     - entry second word ``0x00370800``
   * - ``VAR_EN``, ``MEAN_EN``, ``PRED_EN``
     - 1, 0, 0
     - word 13 ``0x00000400``
   * - ``VAR_SHIFT``, ``MEAN_SHIFT``
     - 0, 0
     -

The DDNP chapter of the specification gives the reason for leaving mean and
predictor adaptation off, and the settling from these values.

The LTS step ``SHIFT`` is stable from 11 to 15. A write to word 80 of a bank with
byte 0 enabled and a ``SHIFT`` value below 11 stores 11 in the field, and the
rest of the write is taken as it is. The clamped value is what reads back.

Bank states and commit
----------------------

Firmware loads the parameters of the next head and zone into an idle bank and
marks it complete. The bank then waits for a sector start whose head and zone
match its ID, becomes active, and carries that sector and the following ones
until another bank takes over. It is then draining until its last sector has
passed every unit that uses the bank's state, and idle again after that.

.. list-table::
   :header-rows: 1

   * - state
     - entered by
     - left by
     - APB writes
   * - idle
     - reset, a cancel, or a draining bank with no open sector
     - ``CMD.COMPLETE``
     - accepted
   * - complete
     - ``CMD.COMPLETE`` of an idle bank
     - ``CMD.CANCEL``, or a sector start whose head and zone match its ID
     - refused
   * - active
     - a sector start whose head and zone match its ID
     - a sector start that activates another bank
     - refused
   * - draining
     - another bank became active
     - the cycle after the first cycle in which its open-sector count is zero
     - refused

A sector starts on the first cycle in which the gate registers show read gate
high and servo gate low, since read gate was last low. The gate registers load
``fmt_read_gate`` and ``fmt_servo_gate`` on every clock edge, and ``fmt_head``
and ``fmt_zone`` are taken from the same edge. A servo gate inside a sector
starts no new sector, and read gate rising during a servo gate starts the sector
when the servo gate falls. Every sector start takes the next sequence number,
which is 0 after reset and wraps at 256.

At a sector start the bank is chosen in this order:

#. If complete banks have an ID equal to the sampled head and zone, the lowest
   numbered of them becomes active and carries the sector. The bank that was
   active becomes draining. ``IRQ_STATUS.BANK_SWITCH`` is set.
#. Otherwise, if a bank is active, it carries the sector. If its ID differs from
   the sampled head and zone, the sector has ``bank_miss`` set.
#. Otherwise no bank is active, which is only the case after reset until the
   first switch. The sector is tagged with bank 0 and has ``bank_miss`` set. Bank 0
   stays in its state, so firmware may still write it, and the sector's data must
   not be used.

``bank_miss`` also sets ``IRQ_STATUS.BANK_MISS``. The sector carries
``bank_load`` if it is the first sector after reset, if the previous sector had
no active bank, or if its bank differs from the previous sector's.

Every sector start adds one to the open-sector count of its bank tag. A close
takes one from the count of its own tag once it has passed every unit that reads
or writes the bank's state after the equalizer: the detector, the DDNP
adaptation and snapshot, and the LTS loop with its estimate report and snapshot.
With the sector's ``fmt_sector_done`` in cycle D, this is at the end of cycle
D+8, so ``BANK_OPEN`` shows the lower count from cycle D+9. A start and a close
of one bank at the same clock edge cancel.

A draining bank becomes idle in the cycle after the first cycle in which its
count is zero, so a bank stays draining for at least one cycle.
``IRQ_STATUS.BANK_IDLE`` is set as it becomes idle. When the last sector of a
draining bank has its sector done in cycle D, the bank is idle, and
``BANK_STATE`` and ``IRQ_STATUS.BANK_IDLE`` show it, from cycle D+10.

Firmware may reload a bank from the first cycle in which it is idle. A bank write
or ``CMD.COMPLETE`` whose access cycle is D+10 or later is accepted, and one in
cycle D+9 or earlier is refused with ``pslverr``. A ``CMD.COMPLETE`` in cycle
D+10 makes the bank complete from D+11, and a sector that starts in D+11 can
activate it. Firmware learns that a bank is idle from ``BANK_STATE``, or from
``IRQ_STATUS.BANK_IDLE`` and ``irq``, and needs no wait of its own after that.

By then every unit has finished with the bank's last sector: its DDNP table
adaptation and LTS estimates are final, and its save-buffer entries are written.
A reload therefore changes neither that sector's adaptation nor its snapshot,
and the next sector on the bank starts from the reloaded values only. Because a
bank is write-protected from ``CMD.COMPLETE`` until it is idle again, the
parameters that a sector's units load cannot change while any of its words is in
the pipeline.

Bank commands
-------------

``CMD`` acts on the bank in ``CMD.BANK`` when exactly one of ``COMPLETE`` and
``CANCEL`` is written as one.

.. list-table::
   :header-rows: 1

   * - command
     - accepted when
     - effect
   * - COMPLETE
     - the bank is idle
     - the bank is complete from the next cycle
   * - CANCEL
     - the bank is complete and no sector start in the same cycle activates it
     - the bank is idle from the next cycle
   * - CNT_CLEAR
     - always, unless the same write is refused
     - every counter reads zero from the next cycle

A ``CMD`` write is refused with ``pslverr`` if both ``COMPLETE`` and ``CANCEL``
are one, if ``CMD.BANK`` is 3 with either of them, or if the bank is not in the
state the command needs. A refused write does nothing, including ``CNT_CLEAR``.
A ``CMD`` write with neither bit set is accepted and acts only through
``CNT_CLEAR``.

Save buffers
------------

Adapted state is saved at the end of sectors into two save buffers, chosen by bit
0 of the sector number. At each sector start, if ``CTRL.SNAP_EN`` is set, the
sector is given its buffer when that buffer is free, which means every unit has
written the sector that last held it. The sector then carries ``snap_en``.
Otherwise the snapshot is skipped, ``CNT_SNAP_SKIP`` advances and
``IRQ_STATUS.SNAP_SKIP`` is set. A buffer whose last unit writes in the cycle of
the sector start is still taken as busy.

Five units write a sector's buffer as its close passes them: the front end,
timing recovery, the equalizer, the DDNP unit and the LTS unit. The first of them
makes ``SEQCNT`` odd and sets ``SECTOR``, and the last makes ``SEQCNT`` even and
sets ``IRQ_STATUS.SNAP_DONE``. Writes in the same cycle count together, so five
writes in one cycle advance ``SEQCNT`` by two. A write whose sector number is
not the one the buffer was given to is ignored.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - words
     - contents
   * - 0x000
     - SEQCNT
     - 1
     - bits 15:0, sequence count, odd while the buffer is being written
   * - 0x004
     - SECTOR
     - 1
     - sector number in bits 7:0, bank tag in bits 9:8
   * - 0x008
     - FE
     - 1
     - ``swr_fe_snap_t``, ``G`` in bits 11:0 and ``B`` in bits 23:12, in the
       formats of ``GAIN_INIT`` and ``BASE_INIT``
   * - 0x00C
     - ITR
     - 1
     - ``swr_itr_snap_t``, ``freq``, sign-extended to 32 bits
   * - 0x010
     - EQ
     - 4
     - ``swr_eq_snap_t``, tap i in bits ``10i+9:10i``, g1 in 109:100 and g2 in
       119:110, counted from bit 0 of the block's first word
   * - 0x020
     - DDNP
     - 64
     - ``swr_ddnp_snap_t``, entry p in words ``2p`` and ``2p+1`` of the block
   * - 0x120
     - LTS
     - 2
     - ``swr_lts_snap_t``

Each snapshot struct is laid out as a bank block is, with word 0 holding its
least significant 32 bits and unused bits of its last word reading zero. To read
a consistent snapshot, firmware reads ``SEQCNT`` of both buffers, takes the
buffer with the newer even count, reads it, and reads ``SEQCNT`` again. If the
count has moved, it starts over.

The LTS estimates in ``LTS_EST_LO`` and ``LTS_EST_HI`` follow the LTS loop at all
times, independently of the save buffers. They are the estimates of the last
update that the loop reported, for the bank in ``LTS_BANK``.

Monitor results
---------------

The monitor captures one result set per sector, as the monitor chapter of the
specification states, and the set is live from the cycle after the sector's
``fmt_sector_done``. A read of ``MON_SEQ`` returns the live set's header and, in
its first access cycle, copies the whole live set into a read set. Every other
``MON_`` register reads the read set. Firmware reads ``MON_SEQ`` first and then
the others, which all belong to the sector in ``MON_SEQ.SEQ`` until the next
``MON_SEQ`` read, however many sectors close meanwhile. After reset both sets
are zero. In the reduced build every ``MON_`` register reads zero.

Defect-detector record
----------------------

``TAD_SECTOR`` and ``TAD_WORDS`` change only in the cycle after a
``fmt_sector_done``, and then hold the record of that done's sector, with
``TAD_SECTOR.SEQ`` equal to ``fmt_sector_seq``. The record's counts and the
``LOST`` bit are defined in the defect detector chapter of the specification. A
read whose first access cycle comes after a sector's done, and no later than the
next done, returns that sector's record. After reset both registers read zero.

Output buffer and sector records
--------------------------------

Beats leave in the order of their bits. The buffer between the detector and the
AXI4-Stream port holds 10,240 beats. A beat is held from the cycle it is taken in
until its transfer completes. A sector's beats are a prefix of its data: once a
beat of a sector has been discarded, every later beat of that sector is
discarded too.

* A data beat is discarded if 10,240 beats are held in the cycle it arrives,
  counting a beat whose transfer completes in that same cycle as held.
* The record FIFO holds 16 sector records. A record is taken when a sector's
  first beat arrives, or its close for a sector with no data, and freed when the
  sector's ``tlast`` beat has been transferred. If all 16 are taken in that
  cycle, counting a record whose ``tlast`` transfer completes in the same cycle
  as taken, every beat of the sector is discarded, and the sector has no beat on
  the port.

A sector with a record appears on the port as its stored beats, with
``tuser[0]`` on the first and ``tlast`` and the status on the last. If none was
stored, it appears as one beat with all LLRs and hard bits zero, ``tuser[0]``
and ``tlast`` set, and the status. The status of a sector is the status that its
close brings from the pipeline, with ``overflow`` added if any of its beats was
discarded and ``overflow`` and ``record_lost`` added if it had no record.

``fmt_sector_done`` pulses once for every sector, in the cycle after its close
leaves the detector, with ``fmt_sector_status`` and ``fmt_sector_seq``. Its
record is complete from the same cycle. A beat is held back on the port
until the next beat of its sector has arrived or the sector has closed, because
``tlast`` has to go on it if it is the last one.

Requests that meet
------------------

Where two requests meet on one register or resource in the same cycle, the
outcome is fixed as follows.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a bank write and a sector start
     - independent, a write reaches only an idle bank and a sector start changes
       only complete, active and draining banks
   * - ``CMD.COMPLETE`` and a sector start
     - the sector start sees the bank idle, and the bank waits for the next start
   * - ``CMD.CANCEL`` and a sector start that activates the bank
     - the switch is taken and the cancel is refused
   * - ``CMD.CANCEL`` and a sector start that does not activate the bank
     - the cancel is accepted
   * - ``CMD.COMPLETE`` during a servo gate or in a sector's last detector window
     - the bank is complete at once and activates at the next sector start
   * - a write to a draining bank in the cycle its count reaches zero
     - refused, the bank becomes idle one cycle later
   * - a sector start and a close of the same bank
     - the count is unchanged
   * - an APB read and a snapshot write of the same word
     - the read returns the value held during its first access cycle, and the
       ``SEQCNT`` retry catches a mixed snapshot
   * - a snapshot write completing a buffer and a sector start of that parity
     - the snapshot of the new sector is skipped
   * - an ``IRQ_STATUS`` clear and a new event of the same bit
     - the bit stays set
   * - ``CMD.CNT_CLEAR`` and a counted event
     - the counter reads one
   * - a ``MON_SEQ`` read and a monitor capture
     - the read returns and freezes the set held during its first access cycle,
       and the captured set is live from the next cycle
   * - read gate falls in the cycle in which timing recovery places the normal
       close
     - the close stands and the abort word is dropped, as the stream chapter of
       the specification states
   * - a sector's first beat when the buffer is full and a record is free
     - the record is taken and the sector appears as one status-only beat with
       ``overflow``
