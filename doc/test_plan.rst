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
     - bit-exact output with loops frozen, acquisition at +1,000 and -1,000 ppm
       at tau 1.001, 1.2, 1.45 and 1.99, tau 1.000 with phase steps both ways,
       longest run and densest pattern at maximum offset, servo gate in the
       preamble, sync mark at the error limit and one beyond it, loop ranges
       over many sectors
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
   * - ``top_accuracy``
     - ``swr_top``
     - BER of the plain Viterbi and of the DDNP configuration with the LTS loop
       on, the first sector after a head switch from the head's snapshot, LLR
       quality against the floating-point DDNP SOVA, a stall longer than the
       buffer
   * - ``top_lts``
     - ``swr_top``
     - LTS tracking over three 40,000-bit sectors with every loop on, on one
       class, on several and with a common offset, on the default and on the
       low-jitter channel, under front-end drift, and the sync mark at 0.15 T
       on every class
   * - ``top_lock``
     - ``swr_top``
     - timing lock at the operating point with a low-noise least-squares
       target, and with the sync mark anywhere in the search window past PB, at
       tau 1.001 and inside the bank's range, +1,000 and -1,000 ppm, and
       noiseless sectors with every loop on
   * - ``top_pullin``
     - ``swr_top``
     - timing pull-in from the feed-forward frequency at the operating noise,
       at tau 1.2 and 1.45, with the FIR and target fitted at low noise and at
       the operating noise, at 0, +1,000 and -1,000 ppm
   * - ``top_accuracy_all``
     - ``swr_top``
     - BER with every DDNP adaptation on against the floating-point reference
       with the same enables on the same sectors
   * - ``top_hazard``
     - ``swr_top``
     - a bank write and a commit in the first cycle after a drained bank turns
       idle, a write one cycle early, save-buffer entries after read-gate gaps
       of 0 to 24 cycles, all against the model, and sectors with no active
       bank on bank 0 holding any contents (tau outside [1.0, 2.0), data
       lengths of 0 to 8,191 words, fields at their limits, bank 0 written
       while such sectors run), each closing once with ``bank_miss`` and
       followed by a committed sector that must match the model, monitor
       figures included
   * - ``top_tad``
     - ``swr_top`` with the defect detector
     - 200 saturated samples in the data, a baseline jump, asperities in the
       preamble and over the sync mark, a 2,000-bit 50 % dropout, ADC bubbles,
       a reset inside an asperity, against the chain and detector models
   * - ``top_monitor``
     - ``swr_top`` with the monitor
     - every monitor register against the model at two SNRs, across bank
       switches, with the read set held while sectors close, for a no-sync
       sector and with erased bits
   * - ``top_reduced``
     - ``swr_top`` without the optional units
     - the ``top`` tests on the reduced build, its registers after reset, and
       no erasure under an asperity and a dropout

The designers' smoke suites ``tad_smoke``, ``top_mon`` and their reduced-build
twins, and ``top_accuracy_reduced`` (the accuracy tests on the reduced build),
also run in CI.

Unit bring-up suites (``*_unit``) belong to the designers and are kept in CI.
``ddnp_unit`` also holds the tests of the DDNP adaptation rule against the copy
model: votes of several bits of one pattern in a word, saturation at ``ivar`` 1
and 255, a loaded ``ivar`` of 0, closed gates, erased bits, the next sector's
first word in the cycle after a close, a load with steps in flight, a
fraction-only change, requests around a table swap and a load around a swap.
``itr_unit`` holds sectors with no active bank on bank 0 at tau 0, 0.5, 0.995,
2.0 to 3.5 and with tau written while they run, each followed by a sector on a
legal bank that must be bit-exact, and a bank-miss sector on an active bank,
which the timing recovery checker must check in full.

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
* Four sectors of 3 to 20 random ADC words with no bank committed, which run on
  bank 0 at its reset value (tau zero), after the power-on reset, with read
  gate high as a reset ends, and after a reset in mid-traffic. Each closes once
  with ``bank_miss`` on the port and at the formatter, and a sector on a bank
  committed afterwards must decode bit-exact. The ``top`` and ``top_reduced``
  suites bind the timing recovery checker for these.
* A sync position in the same cycle as the close word, and a close right after
  a window with history samples but no data bits, followed with no gap by the
  next sector (``det``).
* A reload of a bank exactly when it may first be written after its last
  close, with the sector's adaptation, its snapshot and the new load checked.
* Every read-gate gap from 0 to 24 cycles, with each unit's save-buffer entry
  against the model.
* A gain step between the two acquisition blocks at +1,000 and -1,000 ppm, on
  the earlier and on the default channel.
* Acquisition at tau 1.2, 1.45 and 1.99, each at +1,000 and -1,000 ppm, on the
  earlier channel, and at tau 1.45 on the default channel (``fe``).
* DDNP adaptation and the LTS loop holding over a 200-sample saturation and a
  2,000-bit dropout, the defect records' ``LOST`` bit when the store is full,
  and a record cut at a done before read gate falls (``top_tad``).
* The LTS step shift at and beyond both ends of its range, and alternating
  data at the clamp (``cfg``, ``lts_unit``).
* Timing lock at the operating point: three 40,000-bit sectors with the FIR
  and target fitted at 0.3 code of white noise, at tau 1.001 and +1,000 ppm
  (``top_lock``).
* The same at tau 1.001 and -1,000 ppm.
* The same at tau 1.002 and +1,000 ppm, the lowest tau for a zone taking
  +1,000 ppm.
* The same at tau 1.3 and +1,000 ppm.
* The same at tau 1.3 and -1,000 ppm.
* Timing lock with the sync mark past PB: 128 sectors of 2,048 data bits with
  a written preamble drawn per sector from 194 to 271 bits, so that the mark
  starts anywhere from 2 to 79 bits past PB. The mark then ends inside the
  search window at every channel phase, because the unit's bit count can run
  one bit ahead of the written bits. The NRZ level is 18 codes, the
  mark is 0xB38F with ``sync_max_err`` 2, the noise is 0.5 code RMS, the jitter
  0.02 T and LMS is on, at tau 1.001 and +1,000 ppm (``top_lock``).
* The same at tau 1.001 and -1,000 ppm.
* The same at tau 1.421 and +1,000 ppm.
* The same at tau 1.421 and -1,000 ppm.
* Eight noiseless sectors of 3,200 data bits with a 208-bit preamble, an NRZ
  level of 18 codes and the mark 0xB38F, channel gain 0.9 to 1.1, a DC offset
  within half a code and every loop on, at tau
  1.442 with -867 and -287 ppm among them. Each decodes error-free with status
  0 (``top_lock``).
* Timing pull-in at the operating point: 48 sectors back to back on bank 0,
  each written as a 208-bit preamble, the mark 0xB38F, random data and 80
  random tail bits, with a random phase per sector. The NRZ level is 18 codes,
  the noise 1.65 codes RMS (20.76 dB) and the jitter 0.08 T. The bank has the
  gain and baseline loops on (``GAIN_SHIFT`` 6, ``BASE_SHIFT`` 4,
  ``GAIN_SHIFT_DATA`` and ``BASE_SHIFT_DATA`` 3), acquisition shifts (2, 8),
  tracking shifts (7, 12), ``SYNC_MAX_ERR`` 2 and ``SYNC_WINDOW`` 96, with LMS,
  target, DDNP and LTS adaptation held. Its FIR and target are fitted by least squares on the same
  channel without jitter, at 0.3 code of noise (target near (1, 1.50, 0.65))
  or at 1.65 codes (near (1, 1.18, 0.47) at tau 1.2 and (1, 1.22, 0.52) at
  tau 1.45). Each fit runs at tau 1.2 and 1.45, at 0, +1,000 and -1,000 ppm,
  which makes 12 tests (``top_pullin``).
* The deliberate test bug ``l001`` of ``mutants/llr_bugs.tsv`` (one loser per
  state) fails the LLR quality test.

In the timing-lock tests every sector must close with status 0. The errors
over all sectors of a test may be at most 1.3 times those of a floating-point
Euclidean detector on the same ADC codes, interpolated at the channel's true bit
centres and equalized with the floating-point FIR and target that the bank's
codes were rounded from. Where that reference makes no error, none is allowed.
The FIR and target of the operating-point tests are fitted to the default
channel without jitter, which gives a target near (1, 1.57, 0.68). Those of the
other tests are fitted to their own channel (NRZ level 18 codes, 0.5 code noise
and 0.02 T jitter).

The pull-in tests apply the same rule, with the fits given in their case
above, and also fail on a lost sector. A
sector is lost when any 256-bit block of its data, counted from data bit 0,
has more than 20 % of its bits wrong, which is what a slip of the timing loop
leaves behind. Every sector's status, errors, reference errors, first lost
block and saved ``freq`` against the true rate are recorded in
``build/results/top.json``.

In CI a pull-in sector carries 2,048 data bits (``DATA_WORDS`` 256). A sector
that loses lock does so within its first 1,000 data bits, and 48 sectors of
40,000 bits take about half an hour of simulation a test.
``make pullin-long`` runs the same tests with 40,000-bit sectors
(``DATA_WORDS`` 5000) and is not part of CI.

The DDNP figures are measured at 20.75 dB. There the floating-point DDNP SOVA in
the shipped configuration (variances adapting on every bit in steps of 1/64,
means and predictors held at zero, LTS loop on) reads 1.02e-3 on the default
channel, and plain Viterbi 1.03e-3 on the same samples. Over the grid from
20.2 to 21.2 dB the DDNP reader has 4 % to 15 % fewer errors than plain
Viterbi. ``dv/model/gen/ddnp_point.py`` measured that grid with three settling
and five measured sectors per point and left out the sectors whose timing loop
slipped. Its result is kept as constants. Three settling sectors are needed
because from the recommended start values the median inverse variance reads
6.9, 8.4 and 8.8 after sectors 1 to 3 and then stays between 8.8 and 9.4. The
LLR quality limit is in the detector chapter of the specification.

``top_accuracy_all`` measures the RTL with means, predictors and variances all
adapting against the floating-point reference with the same enables, on the
same sectors at the same SNR. That configuration loses to plain Viterbi, so the
suite checks the ratio and not a gain.

Gate-level tests
----------------

The synthesized netlist of the default build runs two tests in ``dv/tests/gate``
(``make gatesim``). The testbench ``tb_gate`` connects ``swr_top`` by its ports
alone and replays a program that ``gate_tests.py`` prepares from the top-level
environment: APB transfers, the ADC and formatter rows of ``topenv`` and a
``tready`` pattern. It logs what the ports show, and the same script checks the
log. Each test starts a simulator of its own, with every register and memory
word unknown. Before the reset, with the clock stopped, the testbench logs the
control outputs, and a test fails if none of them is unknown, because the start
would then not be unknown. ``rst_n`` then falls with the clock running.

* ``reset_from_unknown``: a reset of one clock cycle, then a read of ``ID`` set
  up as ``rst_n`` rises, 1,000 idle cycles, and a read of every register, every
  bank word and every save-buffer word. Every read must return the reset value
  of the register map (banks and save buffers zero) without ``pslverr``. The
  first read has three wait states, because its first access cycle ends on the
  release edge while the block is still in reset, and every other read has
  one.
* ``sector_end_to_end``: a reset of four cycles, bank 0 written and committed
  over APB, and one noiseless 4,096-bit sector with loops frozen, as in the
  ``top`` suite's ``test_noiseless_sector_bit_exact``, with ``tready`` high in
  80 % of the cycles. The sector must decode error-free and every beat must
  match the chain model bit for bit. It must close with status 0, one sync pulse
  and one sector done with sequence number 0, and every write must complete
  without a wait state or ``pslverr``.

In both tests every control output must be known at every falling clock edge
from the first one in reset on, and ``pready``, ``m_axis_tvalid``,
``fmt_sync_found``, ``fmt_sector_done`` and ``irq`` must be low in reset. Data
outputs must be known while they are qualified. Unknown data outputs outside
that are listed in the report and do not fail a test.

.. list-table::
   :header-rows: 1

   * - output
     - class
     - reason
   * - ``m_axis_tvalid``, ``pready``, ``fmt_sync_found``, ``fmt_sector_done``,
       ``irq``
     - control
     - handshakes, pulses and the interrupt, acted on in every cycle
   * - ``pslverr``
     - control
     - the APB interconnect may route it without looking at ``pready``
   * - ``m_axis_tlast``, ``m_axis_tuser[0]``
     - control
     - sector markers, which the decoder's framer may register without
       ``tvalid``
   * - ``m_axis_tdata``, ``m_axis_tuser[16:1]``
     - data
     - qualified by ``m_axis_tvalid``
   * - ``fmt_sector_status``, ``fmt_sector_seq``
     - data
     - qualified by ``fmt_sector_done``
   * - ``prdata``
     - data
     - qualified by the completion of a read

On the netlist at 32b2123 both tests pass, and no data output was unknown
outside its qualifier either.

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
     - 0.08 T rms
   * - class shifts
     - 0
   * - nominal tau
     - 1.001
   * - A at the ADC
     - 20 codes of the 6-bit two's complement range
   * - asymmetry, baseline offset
     - 0

The jitter is 0.08 T because the data-dependent variances that the DDNP
detector models only differ enough at about that figure (see the DDNP chapter).
Until the DDNP change the default was 0.02 T. Tests that passed on that channel
keep it and say so (the four acquisition tests of ``fe``, the feed-forward
tests of ``itr_unit`` and the sectors of ``top_tad``), and the acquisition
tests run on the default channel beside them.

The four LTS tracking cases run on the default channel and again on a
low-jitter channel, whose settings are below where they differ from the
default. Every sector draws its phase at random, and on the low-jitter channel
also its bit-rate offset. The bank's tau is the channel's, and its FIR, target
and kernel correction come from the floating-point calibration of that channel
(``flt.calibrate``). ``top_lts`` runs each case once on the default channel
and once on the low-jitter channel at tau 1.3.

The seed runs (``make lts-seeds``, suite ``top_lts/seeds``) repeat the cases on
seeds of their own, one test per run, so that a bias of the loop can be told
from the scatter between runs:

* default channel at tau 1.001: eight seeds per case, and eight runs with no
  shift on any class;
* default channel in a zone at tau 1.3, with that zone's own calibration: four
  seeds per case;
* low-jitter channel: each case once at each of tau 1.05, 1.1, 1.2, 1.25, 1.35,
  1.4, 1.45 and 1.5, the run-4+ case also at tau 1.372, and four more seeds
  each for the run-1 case at tau 1.334, the run-4+ case at tau 1.372, the
  several-class case at tau 1.2 and the common-offset case at tau 1.45;
* the shipped DDNP configuration (only the inverse variances adapt): eight
  seeds per case and eight no-shift runs on the default channel at tau 1.001,
  and on the low-jitter channel four seeds per case at those four taus.

Each run records its figure in ``build/results/top.json``. The summary
(``dv/tests/top_lts/seeds/summary.py``) groups the runs by channel, DDNP
configuration and case, with the default channel's two taus apart and the
low-jitter taus pooled. For each group it prints the runs, those over 0.02 T
and the worst error with its class, and for each class the mean and standard
deviation of the signed error over the runs. It fails when a declared run left
no record. A run takes about a minute, and the seed runs are not part of CI.

.. list-table::
   :header-rows: 1

   * - setting
     - low-jitter channel
   * - position jitter
     - 0.02 T rms
   * - A at the ADC
     - 18 codes
   * - noise
     - 0.5 code rms (SNR 31.13 dB)
   * - nominal tau, channel and bank
     - 1.3 (``top_lts``), 1.05, 1.1, 1.2, 1.25, 1.35, 1.4, 1.45 and 1.5, and
       1.334 and 1.372 (seed runs)
   * - bit-rate offset
     - uniform within +-200 ppm, per sector

The accuracy figure needs the SNR at which the floating-point chain (front end,
timing recovery, LMS equalizer and a windowed SOVA with Euclidean metrics) reads
the default channel at a BER of 1e-3. We search it by bisection with 2 x 10^5
bits per point, in sectors of 40,000 bits, on fixed seeds
(``flt.snr_for_ber(low=16, high=24, steps=8)``).

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - 20.0
     - 20.5
     - 20.75
     - 20.8125
     - 20.844
     - 20.875
     - 21.0
     - 22.0
   * - floating-point BER
     - 2.01e-3
     - 1.34e-3
     - 1.195e-3
     - 1.05e-3
     - 1.005e-3
     - 0.995e-3
     - 0.935e-3
     - 0.41e-3

The crossing lies between 20.84 and 20.88 dB. The tests use 20.83 dB
(``channel.OPERATING_SNR_DB``), where the chain reads slightly more than 1e-3,
so the accuracy limit taken there is the stricter one. The acquisition figure is measured there with
+1,000 and -1,000 ppm and a random phase per sector. Without the tracking
screen (``trk_screen`` of None) the floating-point chain's timing loop slips
bits in some sectors at 0 ppm (1 of 40 at 20.83 dB, and 5 of 80 on the earlier
channel at 18.5 dB), never at +1,000 or -1,000 ppm in 80 sectors. These counts
have not been taken with the screen.

Every acquisition test runs the bank at the channel's nominal tau, which is
1.001 unless the row names another. We also run the RTL at taus across the
bank's range of [1.0, 2.0), because block B moves with tau and holds six to ten
words.

.. list-table::
   :header-rows: 1

   * - acquisition, RMS phase error at preamble bit 160, 20.83 dB, 0.08 T
     - +1,000 ppm
     - -1,000 ppm
   * - floating-point model, 150 sectors (``flt.acquisition_error``)
     - 0.039 T
     - 0.042 T
   * - RTL through the front-end chain, 16 sectors (``make test SUITE=fe``)
     - 0.0295 T
     - 0.0398 T
   * - the same with a gain step of 0.8 (+1,000 ppm) and 1.2 (-1,000 ppm)
       between the blocks
     - 0.0438 T
     - 0.0299 T
   * - RTL at tau 1.45, 16 sectors (``make test SUITE=fe``)
     - 0.0415 T
     - 0.0382 T

On the earlier channel (18.5 dB, 0.02 T) the same tests read:

.. list-table::
   :header-rows: 1

   * - acquisition, RMS phase error at preamble bit 160, 18.5 dB, 0.02 T
     - +1,000 ppm
     - -1,000 ppm
   * - floating-point model, 150 sectors
     - 0.046 T
     - 0.047 T
   * - RTL through the front-end chain, 16 sectors (``make test SUITE=fe``)
     - 0.0373 T
     - 0.0374 T
   * - the same with a gain step of 0.8 (+1,000 ppm) and 1.2 (-1,000 ppm)
       between the blocks
     - 0.0423 T
     - 0.0400 T
   * - RTL at tau 1.2, 16 sectors (``make test SUITE=fe``)
     - 0.0453 T
     - 0.0531 T (missed)
   * - RTL at tau 1.45, 16 sectors
     - 0.0314 T
     - 0.0492 T
   * - RTL at tau 1.99, 16 sectors
     - 0.0317 T
     - 0.0351 T

An earlier acquisition with 32-bit blocks 60 bits apart on the interpolated
samples read 0.10 T at 18.5 dB, because its frequency estimate had an RMS error
of about 860 ppm. Moving both blocks onto the sample words ahead of the
interpolators, 104 samples apart, brought the figure under the 0.05 T target.
