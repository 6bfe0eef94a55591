Test plan
=========

Every test is self-checking and runs on fixed seeds with assertions on. Expected
values come from the reference model in ``dv/model`` or from an independent
implementation, never from the design. The reference model is transaction-level
NumPy written from the specification. It is bit-exact for every datapath and,
with loops frozen, for the whole chain. The accuracy, acquisition and LTS figures
are measured against a floating-point model of the same algorithms on the
synthetic HAMR channel.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - suite
     - design under test
     - what it checks
   * - ``det``
     - ``swr_det`` with ``swr_ddnp``
     - bit-exact decisions and LLRs on random data at several SNRs, short last
       windows, aborted sectors, sectors with no data, ADC bubbles, back-to-back
       sectors on different banks, a noiseless sector, latency
   * - ``fe``
     - ``swr_fe``, ``swr_itr`` and ``swr_eq`` as a chain
     - bit-exact output with loops frozen, acquisition at +1,000 and -1,000 ppm,
       tau 1.000 with phase steps both ways, longest run and densest pattern at
       maximum offset, servo gate in the preamble, sync mark at the error limit
       and one beyond it, loop ranges over many sectors
   * - ``cfg``
     - ``swr_cfg``
     - reset values and access types, PSLVERR cases, cancel and its race with a
       sector start, commits in a servo gate and in a sector's last window,
       save-buffer sequence counts, reset during a transfer
   * - ``top``
     - ``swr_top``
     - the chain end to end, bank switching, errors and modes, output flow
       control, latency and the accuracy figure
   * - ``regmap``
     - register header against the register map
     - every register's address, reset value and access type agree

Unit bring-up suites (``*_unit``) belong to the designers and are kept in CI.

Top-level cases
---------------

* A noiseless sector decodes error-free with the path-metric spread inside the
  modulo range.
* Accuracy at the SNR where the floating-point model's BER is 1e-3, over
  2 x 10^5 bits, against 1.3 times that BER.
* Latency of every bit of a full sector against 320 cycles.
* Reset, then bank 0 committed first, then banks 1 and 2 first.
* Switches between all three banks with no sample lost.
* A switch, an early abort and an immediate second switch.
* A commit in a sector's last window and one during a servo gate.
* Back-to-back short sectors on different banks with save-buffer reads between
  them.
* Read gate dropping mid-window and in the postamble, with ``adc_valid`` low from
  the same cycle, followed by a sector that must decode.
* Servo gate inside the preamble and during data.
* No sync.
* A stall longer than the buffer, with every sector appearing once and in order.
* Record FIFO full while the data buffer has room.
* Reset in mid-traffic, with an APB access in the first cycle after reset.

Cover points
------------

The top-level tests record these with cocotb-coverage:

* sector status: each status bit seen at least once
* bank switch: every ordered pair of banks, and a sector without a switch
* output: buffer empty, half full and full, record FIFO full, status-only beat
* gates: servo gate in the preamble, in the sync search and in data; read gate
  falling in data, in the tail and in the postamble
* timing recovery: a word with nine instants, an overrun
* detector: a short last window, a sector with no data, an ADC bubble in a
  window's forward pass

Synthetic channel
-----------------

The channel model writes a sector as the 192-bit preamble (pattern 1100), the
sync mark (16 bits, 0xE35A, by default), the data and a 64-bit postamble of the
preamble pattern. Every transition is an erf step whose derivative has a full
width at half maximum of PW50, so an isolated transition swings from -A to +A.
Each transition is moved by Gaussian position jitter and by the shift of its
class, which is numbered as in the LTS chapter. The bit rate is offset by the
given ppm from the nominal tau, the first bit centre sits at a random or chosen
fraction of a sample, and white Gaussian noise is added to every ADC sample
before the 6-bit quantizer.

We define SNR once for every test as 20 log10(A / sigma), with A the peak
amplitude of the isolated transition response and sigma the standard deviation
of the noise on one ADC sample. In the ideal-target mode (target applied to the
bits, for detector tests) A is the amplitude of one NRZ symbol.

.. list-table::
   :header-rows: 1

   * - setting
     - default
   * - PW50
     - 2.0 T
   * - position jitter
     - 0.02 T rms
   * - class shifts
     - 0
   * - nominal tau
     - 1.001
   * - A at the ADC
     - 20 codes of the 6-bit two's complement range
   * - asymmetry, baseline offset
     - 0

The accuracy figure needs the SNR at which the floating-point chain (front end,
timing recovery, LMS equalizer and a windowed SOVA with Euclidean metrics) reads
the default channel at a BER of 1e-3. We search it by bisection with 2 x 10^5
bits per point, in sectors of 40,000 bits.

* With the acquisition and the tracking delay of the timing-recovery chapter the
  BER has no smooth 1e-3 point. A sector whose frequency estimate misses by more
  than the offset slips, so with the same seeds the BER is 2.5e-2 at 18.5 and
  19.5 dB and 4.5e-5 at 20.5 dB.
* With a variant that corrects the phase after the first block and measures
  40-bit blocks 96 bits apart, the BER is 1.0e-3 at 18.5 dB with the chain's
  tracking delay of 21 words.

The tests use 18.5 dB, which the channel and detector support, and measure the
acquisition figure there with +1,000 and -1,000 ppm and a random phase per
sector.

.. list-table::
   :header-rows: 1

   * - acquisition, RMS phase error at preamble bit 160
     - 18.5 dB
     - 22 dB
     - 30 dB
   * - floating-point model, specified blocks
     - 0.105 T
     - 0.071 T
     - 0.033 T
   * - bit-exact model, specified blocks
     - 0.097 T
     - 0.065 T
     - 0.034 T
   * - bit-exact model, 64-bit blocks at bits 4 and 80, result two cycles after the block
     - 0.048 T
     - 0.034 T
     - not run
   * - floating-point model, phase-first variant
     - 0.051 T
     - 0.037 T
     - 0.025 T

The floating-point rows come from 300 sectors each and the bit-exact rows from
200 (120 for the 64-bit blocks), with the timing loop as the only loop. The
specified frequency estimate has an RMS error of about 860 ppm at 18.5 dB, and
one sector in four misses by more than 1,000 ppm.
