Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second review of the plan followed with the same
brief. Each row below is a fault that held for the plan, the case that shows it,
its severity, the fix now in the design, and the test or run that covers it.
"Not yet built" means the covering test does not exist on main yet.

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
     - not yet built
   * - R2
     - A sector without sync has no data, so it never produces a closing beat or
       a sector done.
     - high
     - The close writes a sector record, and the output sends a status-only beat
       for a sector with no stored data. Sector done follows the record.
     - not yet built
   * - R3
     - The sink stalls for three sectors, the third finds the buffer full and
       loses even its closing beat.
     - high
     - Sector records live in their own FIFO. The last stored beat, or a
       status-only beat, carries status and sequence number.
     - not yet built
   * - R4
     - After reset every held bank tag is 0. Bank 0 committed first carries tag 0,
       no unit sees a change and the sector runs on reset values.
     - high
     - A bank-load flag on the first sector after reset and on every sector whose
       bank differs from the previous one.
     - not yet built
   * - R5
     - Two banks are complete for heads that are no longer read. Every write is
       refused and head switches fail until reset.
     - high
     - A cancel command returns a complete bank to idle. A cancel meeting the
       sector start that activates its bank loses with PSLVERR.
     - not yet built
   * - R6
     - A short sector's end overtakes the save of the previous sector in the late
       units, and firmware reads a mix of two heads.
     - high
     - Two save buffers by sector parity, each with bank, sector number and a
       sequence count that is odd while being written. The snapshot-enable flag
       keeps a buffer from mixing sectors.
     - not yet built
   * - R7
     - At a true tau of 1.000 a backward phase step puts nine bit instants into
       one ADC word.
     - high
     - The interpolators compute the oldest eight pending instants, one may carry
       over with one more word of history, and the packer holds 16 bits.
     - not yet built
   * - R8
     - A feedback loop with eight or more cycles of delay cannot pull a 1,000 ppm
       offset to 0.05 T by preamble bit 160.
     - high
     - Feed-forward frequency acquisition from two phase measurements on the
       sample words ahead of the interpolators, 104 samples apart, loaded with
       an extrapolated phase before preamble bit 160.
     - not yet built
   * - R9
     - The LTS error never contains the loop's own correction, so the integrator
       runs past the injected shift.
     - high
     - The LTS error subtracts the current correction.
     - not yet built
   * - R10
     - Timing and LMS absorb half of a run-1 shift as phase or delay, and a shift
       common to every class reads as zero.
     - high
     - Timing and LMS errors use the LTS-corrected expected sample. Estimates are
       relative to the preamble's run-2 transitions, whose mean is held at zero.
     - not yet built
   * - R11
     - A head switch deferred after a short sector leaves the next sector on the
       wrong bank.
     - high
     - One DDNP working copy per bank, so a switch never waits.
     - not yet built
   * - R12
     - Gain loop and FIR both own amplitude, timing loop and FIR both own delay,
       and the split wanders until something saturates.
     - medium
     - The FIR main tap and one neighbouring tap are fixed.
     - not yet built
   * - R13
     - A 5-bit pattern cannot tell the class of its older transition, so one mean
       entry cannot hold both corrections.
     - medium
     - The LTS part of an entry averages the classes the pattern cannot tell
       apart, with weights fixed in the specification.
     - not yet built
   * - R14
     - The latency budget missed the sync-alignment delay and the stages after
       the last backward row.
     - medium
     - The first window starts from the sync mark's known state, and the budget
       lists every stage (306 cycles).
     - not yet built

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
     - not yet built
   * - S2
     - The record FIFO is full when a sector with stored beats closes. Its
       record is dropped but its beats stay, and every later sector is shifted
       onto the wrong sequence number with good status.
     - high
     - A record entry is reserved before a sector's first beat is stored. With
       none free, every beat of the sector is discarded and its sector done
       reports overflow and a lost record.
     - not yet built
   * - S3
     - The AFE lowers ``adc_valid`` as read gate falls. The abort marker has no
       word to ride on, so the sector never closes and the formatter hangs.
     - high
     - The front end writes a control-only word for every gate edge, and the
       abort word flushes the interpolator's look-ahead and packer.
     - not yet built
   * - S4
     - Two phase measurements 32 bits apart estimate a 1,000 ppm offset with
       about 1,240 ppm of noise at a realistic preamble SNR.
     - high
     - The two phase measurements are taken on the sample words ahead of the
       interpolators, 104 samples apart, and the frequency and an extrapolated
       phase are loaded before preamble bit 160.
     - not yet built
   * - S5
     - Read gate drops early in a sector and returns on another head. The new
       bank becomes active before the first sector's load flag reaches the late
       units, which then load the wrong bank.
     - high
     - Each unit loads from the bank named by the word's tag. Active and draining
       banks are write-protected until their sectors close.
     - not yet built
   * - S6
     - The data-end marker closes the sector before its 32 tail bits. A read-gate
       fall in the tail then gives a second close, and zero-information padding
       after data end weakens the last bits of every good sector.
     - medium
     - Data end is a position marker only. The single close sits on the word
       with the last tail bit or on an earlier abort, and padding starts after
       it.
     - not yet built
