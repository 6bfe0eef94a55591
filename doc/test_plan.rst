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
bits per point, in sectors of 40,000 bits, on fixed seeds
(``flt.snr_for_ber(low=16, high=21, steps=7)``).

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - 17.25
     - 17.875
     - 18.1875
     - 18.34
     - 18.42
     - 18.461
     - 18.5
   * - floating-point BER
     - 8.8e-3
     - 2.4e-3
     - 1.6e-3
     - 1.29e-3
     - 1.11e-3
     - 1.08e-3
     - 0.99e-3

The crossing lies between 18.46 and 18.50 dB, inside the search's resolution,
so the tests use 18.5 dB. The acquisition figure is measured there with
+1,000 and -1,000 ppm and a random phase per sector.

.. list-table::
   :header-rows: 1

   * - acquisition, RMS phase error at preamble bit 160, 18.5 dB
     - +1,000 ppm
     - -1,000 ppm
   * - floating-point model, 150 sectors
     - 0.038 T
     - 0.040 T
   * - RTL through the front-end chain, 16 sectors (``make test SUITE=fe``)
     - 0.033 T
     - 0.038 T

An earlier acquisition with 32-bit blocks 60 bits apart on the interpolated
samples read 0.10 T at 18.5 dB, because its frequency estimate had an RMS error
of about 860 ppm. Moving both blocks onto the sample words ahead of the
interpolators, 104 samples apart, brought the figure under the 0.05 T target.
