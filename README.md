# Seaward-RC

Seaward-RC is an 8-sample-parallel read channel for heat-assisted magnetic
recording. It takes 6-bit ADC samples at 3.84 GS/s (eight per cycle of one
480 MHz clock) and delivers 6-bit LLRs and hard decisions to an LDPC decoder on
AXI4-Stream. Per-head, per-zone parameter banks switch between sectors without
losing a sample.

```
          +----------- swr_cfg (APB4, 3 banks, 2 save buffers, commit, irq) -----------+
          |  bank view                       snapshots, status, open-sector counts      |
          v                                                                             |
ADC -+-> swr_fe -> swr_itr -> swr_eq ------------------> swr_det -----------------> swr_out -> AXI4-Stream
     |     ^        ^  |       |  y, a_hat, error     (framer, scheduler,        |   |
     |     |        |  +-------|-- data start ------>  6 SOVA engines, merge)    |   +-> sector done, status
     |     +--------+----------+                        |  ^         | decisions
     |                                                  |  | metrics v
     +-> [swr_tad] erasures to swr_fe                swr_ddnp <--- swr_lts
                                                        [swr_mon] equalizer error, reliabilities
```

Units in brackets are optional at build time.

## Features

- Front end with baseline restore, quadratic MR-asymmetry correction and a
  digital gain loop. Gain and baseline adapt in the preamble and, with their
  own per-bank steps, on the quiet bits of the data.
- Interpolated timing recovery with eight 6-tap, 64-phase interpolators, a
  second-order Mueller-Muller loop, zero-phase start and two-block feed-forward
  acquisition on the 192-bit preamble, normalized so that a gain change between
  the blocks is not taken as a frequency error, with the second block placed by
  bits at every tau. A frequency refinement fits a line to the phases of the
  preamble's words up to bit 184 and corrects the frequency and phase after bit
  192, before tracking starts. The tracking
  loop drops every term next to a large equalizer error, so bursts of wrong
  tentative decisions do not pull it off lock. A bank's tau must be 1.002 or
  more to take a bit rate 1,000 ppm above nominal. Sync-mark
  detection slices each mark bit with the mark's own bits as feedback and
  tolerates a programmed number of bit errors.
- 10-tap, 8-parallel FIR with 10-bit coefficients, LMS toward a 3-tap monic GPR
  target and a decision-feedback slicer for the loops.
- Six-engine, 16-state radix-4 SOVA on 128-bit windows with 32-bit warm-up and
  tail, two interleaved windows per engine and modulo path metrics. Decision rows
  keep two losers per state.
- DDNP branch metrics from 2-tap noise predictors, means, inverse variance and
  log-variance per 5-bit pattern, one table copy per bank, adapted from the
  detector's decisions. The inverse variances adapt on every decided bit with a
  3-bit fraction, means and predictors on one bit a word. The recommended
  start values enable only the variance adaptation.
- LTS loop estimating transition shift for 8 classes (polarity and preceding run
  of 1, 2, 3 or 4 and more) with a per-bank calibrated shift kernel and a
  clamped step.
- APB4 registers with three banks (idle, complete, active, draining), commit at
  sector starts, two save buffers and interrupts. A bank stays draining until
  every unit that acts on its state has passed its last close.
- Output buffer for two sectors of 40,960 bits, sector records, status-only
  beats and overflow reporting.
- Optional thermal-asperity and media-defect detector (`swr_tad`), which marks
  samples as erased and reports events per sector, and optional per-sector SNR
  and margin monitor (`swr_mon`). The top's `SWR_TAD_EN` and `SWR_MON_EN` select
  them. The default build has both, and `rtl/swr_reduced.f` builds the block
  without them.

The specification starts at `doc/specification.rst`, and the ports and registers
are in `doc/interface.rst`. The register header is `sw/swr_regs.h`.

## Building and testing

`.ci/run` installs the Python packages it needs and runs `make ci`, which is the
project's test command. The steps are:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and the reduced build |
| `make test` | model self-tests, then every cocotb suite in `dv/tests` on the simulator |
| `make test SIM=verilator` | the same suites on Verilator |
| `make elab` | synthesis reads both builds and refuses latches, loops and bad drivers |
| `make mutants` | the deliberate test bugs of the landed units, each against its test |
| `make coverage` | line and branch coverage on Verilator |
| `make formal` | the SymbiYosys proofs |
| `make synth` | full-size synthesis and timing at 480 MHz |
| `make pnr` | after `make synth`: layout of every unit, equivalence of each routed netlist, and the gate-level tests (not part of CI) |
| `make gatesim` | the gate-level tests alone, on the netlist of `make synth` |

The block is past the 40,000 cells at which the requirements let a layout go
by units, so `make pnr` lays out each of the twelve modules that `swr_top`
instantiates alone and whole, from one configuration (`pnr/config.mk`) and the
constraints of synthesis (`syn/swr_top.sdc`). The top holds only those
instances, so every cell of the block lies in one of the layouts, and the
reduced build's units are among them. `doc/layout.rst` gives the flow, the
settings and the checks, which are run outside CI.

Which tool runs each step, and the tool versions, are in `tools/README.rst`.

## Measured results

Each figure was measured on main by the make target named beside it. The
default synthetic channel has 0.08 T of position jitter. The SNR of the plain
Viterbi figures is the one at which the floating-point model's Euclidean
detector reads a BER of 1e-3 on it (20.83 dB), and that of the DDNP figures the
one at which the floating-point DDNP SOVA in the shipped configuration
(variances adapting on every bit, means and predictors held, LTS loop on)
reads 1e-3 (20.75 dB, where plain Viterbi reads 1.03e-3 on the same samples).
The test plan gives both searches. The LTS figures are measured on the default
channel and on a low-jitter channel, each zone with its own calibration, as the
test plan describes.

| figure | target | measured | make target |
|---|---|---|---|
| BER, plain Viterbi configuration, five sectors on one bank, 2 x 10^5 bits | at most 1.3 x 1e-3 | 1.22 x (1.22e-3; the floating-point chain reads 1.25e-3 on the same sectors); every sector the first after a switch 1.09 x | `make test SUITE=top_accuracy` |
| BER, shipped DDNP configuration and LTS loop on, three settling sectors, then 204,800 measured bits | at most 1.3 x 1e-3 | 1.05 x (1.05e-3; on the same sectors the floating-point DDNP SOVA reads 8.25e-4 and floating-point plain Viterbi 1.25e-3) | `make test SUITE=top_accuracy` |
| BER, the same, every sector the first after a head switch, bank loaded from that head's snapshot | at most 1.3 x 1e-3 | 1.18 x (1.18e-3; floating-point DDNP 1.13e-3, plain Viterbi 1.64e-3 on the same sectors) | `make test SUITE=top_accuracy` |
| BER with means, predictors and variances all adapting, against the floating-point reference with the same enables on the same sectors | at most 1.3 x | 1.07 x (1.70e-3 against 1.59e-3; plain Viterbi 1.24e-3) | `make test SUITE=top_accuracy_all` |
| LLR quality against the floating-point DDNP SOVA, loss of mutual information | at most 0.000975 | 0.00116, missed | `make test SUITE=top_accuracy` |
| the DDNP figures on the reduced build | as above | the same figures | `make test SUITE=top_accuracy_reduced` |
| ADC-to-LLR latency over every bit of a 40,960-bit sector, both builds | at most 320 cycles | 305 cycles | `make test SUITE=top`, `SUITE=top_reduced` |
| acquisition at TAU 1.001, RMS phase error at preamble bit 160, +1,000 / -1,000 ppm, 16 sectors | below 0.05 T | 0.030 T / 0.040 T (0.037 T / 0.037 T on the earlier 0.02 T channel) | `make test SUITE=fe` |
| the same with a 0.8 / 1.2 gain step between the two acquisition blocks | below 0.05 T | 0.044 T / 0.030 T (0.042 T / 0.040 T on the earlier channel) | `make test SUITE=fe` |
| acquisition at TAU 1.2 / 1.45 / 1.99, +1,000 / -1,000 ppm, 18.5 dB, 0.02 T jitter, 16 sectors | below 0.05 T | 0.045 T / 0.053 T (missed at -1,000 ppm); 0.031 T / 0.049 T; 0.032 T / 0.035 T | `make test SUITE=fe` |
| acquisition at TAU 1.45 on the 0.08 T channel, +1,000 / -1,000 ppm, 16 sectors | below 0.05 T | 0.042 T / 0.038 T | `make test SUITE=fe` |
| acquisition of the timing recovery reference alone, 300 sectors, 18.5 dB, 0.02 T jitter, +1,000 / -1,000 ppm, at TAU 1.001 / 1.1 / 1.2 / 1.45 / 1.7 / 1.99 | below 0.05 T | 0.047 / 0.047 T, 0.051 / 0.050 T (missed at +1,000 ppm), 0.045 / 0.045 T, 0.044 / 0.042 T, 0.036 / 0.036 T, 0.036 / 0.036 T | `make acq-study` |
| timing lock at the operating point with a target fitted at low noise, three 40,000-bit sectors, errors against an ideally timed detector on the same ADC codes: tau 1.001 at +1,000 / -1,000 ppm, tau 1.002 at +1,000 ppm, tau 1.3 at +1,000 / -1,000 ppm | every sector locked, at most 1.3 x | all locked; 1.67 x (missed), 1.33 x (missed), 1.29 x, 1.18 x, 1.04 x | `make test SUITE=top_lock` |
| timing pull-in at the operating point, 0.08 T jitter, 1.65 codes of noise, 48 sectors of 2,048 data bits per case: tau 1.2 and 1.45, targets fitted at low noise and at the operating noise, 0 / +1,000 / -1,000 ppm | every sector locked, at most 1.3 x | every sector locked and closed normally; 1.04 x to 1.46 x, three cases over 1.3 x (missed), 1.21 x over all twelve | `make test SUITE=top_pullin` |
| the same with 48 sectors of 40,000 data bits per case, as filed | every sector locked, at most 1.3 x | every sector locked and closed normally; 1.09 x to 1.21 x, 1.15 x over all twelve (19,380 reference errors) | `make pullin-long` (not part of CI) |
| timing lock with the written preamble running 2 to 79 bits past bit 192, 0.5 code of noise, 128 sectors at each of tau 1.001 and 1.421, +1,000 and -1,000 ppm; eight noiseless sectors with every loop on | every sector locked and error-free | every sector error-free | `make test SUITE=top_lock` |
| LTS tracking after three 40,000-bit sectors with every loop on, worst class over the seed runs, default channel (tau 1.001 in the shipped DDNP configuration and with every DDNP adaptation on, tau 1.3 with every adaptation on): one run-1 class, one run-4+ class, several classes, common offset | within 0.02 T | 0.0312 T, 0.0273 T, 0.0328 T, 0.0328 T (missed in all four, 34 of 80 runs) | `make lts-seeds` (not part of CI) |
| the same on the low-jitter channel, tau 1.05 to 1.5 | within 0.02 T | 0.0273 T, 0.0289 T, 0.0367 T, 0.0297 T (missed in all four, 51 of 65 runs) | `make lts-seeds` (not part of CI) |
| full-size synthesis at 2,083 ps, slow corner, layout estimate / ideal clocks | no negative slack | +89.0 ps / -85.4 ps (missed with ideal clocks) | `make synth` |
| cells and area of the default build | | 1,241,595 cells, 217,763 um2 | `make synth` |
| layout of every unit at 2,083 ps: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, routed netlist proved equal to its RTL | all twelve units | 11 of 12 pass; `swr_ddnp` misses setup at WC by 36.9 ps (routed clean, hold met, proved equal); worst slacks of the others +75.9 ps setup (`swr_det`, WC) and +5.9 ps hold (`swr_itr`, BC) | `make pnr` (not part of CI) |
| the synthesized netlist from unknown: every control output known after reset; one sector end to end against the chain model | both pass | both pass | `make pnr`, `make gatesim` |

On a clean clone of main at e3ba1e1 with 8 cores and an empty HOME, `.ci/run`
(lint, test, elab, formal and the landed mutants with their equivalence
proofs) took about 25 minutes and ended with 884 passed, 0 failed, with the
thirteen tests of CI's suites listed in `dv/tests/known_failures.txt` reported
as known failures (the list also holds the 89 seed runs of `make lts-seeds`
that miss, which CI does not run). The commit after it changes only this
paragraph.

## Known issues

- The DDNP detector gains little over plain Viterbi on the default channel.
  With only the variances adapting, the floating-point reader has 4 % to 15 %
  fewer errors than plain Viterbi over 20.2 to 21.2 dB (26 % fewer in one run
  of 819,200 bits), and at the operating point 1.02e-3 against 1.03e-3 over
  five sectors. With means and predictors adapting as well it loses (1.51e-3
  against 1.20e-3 at 20.75 dB), because the pattern means cannot model the
  equalizer's leftover intersymbol interference and the adapted target already
  takes the predictors' gain. The recommended start values therefore leave
  mean and predictor adaptation off, so the shipped detector does not use its
  noise predictors. The DDNP chapter gives the study.
- On the 0.08 T channel the LLR quality test misses (loss of mutual
  information 0.00116 against 0.000975) in both builds. The RTL's DDNP figures
  read 1.04 to 1.27 times the floating-point reference on the same sectors.
  The LLR limit comes from one five-sector measurement of the point at 1.3e-3,
  which read 1.19e-3, so it may be tighter than meant; it is kept as it
  stands. While the LLR test fails on the design, the deliberate test bug
  `l001` shows nothing.
- The operating points (20.83 dB plain, 20.75 dB DDNP) were searched with the
  floating-point chain before its tracking loop screened its terms. With the
  screen the plain crossing reads 20.86 dB, and the DDNP search has not been
  rerun. The figures above keep the earlier points, where the limit is slightly
  stricter.
- Between tau of about 1.1 and 1.22 the acquisition sits at the 0.05 T
  target. There block B must end by word 19 to 21 and cannot start before word
  13, so bit 160 lies about 40 samples past its centre, and the phase also has
  a bias of about -0.01 T from the 2T tone's leakage where the blocks are not
  whole half periods. The reference alone reads 0.051 T at tau 1.1 and
  +1,000 ppm over 300 sectors (0.0509 T over 2,000, `make acq-study`), and the
  front-end chain reads 0.053 T at tau 1.2 and -1,000 ppm over 16 sectors
  (`fe`: `test_acquisition_tau_1_2_minus_1000_ppm`, a known failure).
- A gain change inside block B outside its four ratio words is not removed,
  amplitude ratios outside 0.5 to 2 are clipped, and a bank's tau must be
  settled five cycles before its first word reaches timing recovery.
- The LTS tracking target (within 0.02 T after three 40,000-bit sectors) is
  missed in all four cases on both channels. Over the seed runs
  (`make lts-seeds`, not part of CI) the worst class reads 0.0312 T with one
  run-1 class, 0.0273 T with one run-4+ class, 0.0328 T with several classes
  and 0.0328 T with a common offset on the default channel (34 of 80 runs
  miss), and 0.0273 T, 0.0289 T, 0.0367 T and 0.0297 T on the low-jitter
  channel (51 of 65). These seeds are no bound. Runs of the same setups on
  other seeds have been reported at up to 0.0289 T with one run-4+ class and
  0.0379 T with several classes on the default channel, and 0.0328 T with one
  run-4+ class at tau 1.372 on the low-jitter channel, which the seeds of
  `make lts-seeds` do not reproduce. In CI the two common-offset tests miss (`top_lts`,
  known failures), and the other cases pass on their own seeds only.
- The LTS miss is a bias, not estimator noise. With no shift injected
  (`make lts-seeds`, sixteen runs), the default channel's run-1 classes read
  0.012 T to 0.015 T early and its run-4+ classes about 0.012 T late on
  average, with a spread of 0.005 T to 0.008 T over the runs, and 4 of the 16
  runs read more than 0.02 T off. On the low-jitter channel class 7 reads
  0.02 T to 0.03 T late on average in every case of the seed runs. In the floating-point chain with the loop on
  the written bits (`make lts-study PART=seeds`, twelve seeds per case), the
  drift of the equalizer's floored LMS step reads as a late shift of the
  run-4+ classes of about 0.03 T on the default channel, and 43 of 48 runs
  miss. With an unbiased step 8 of 48 still miss, with classes 2, 4 and 7
  early. Holding the timing loop, or feeding the loop the floating-point
  detector's decisions, moves no class mean by more than 0.0021 T. On the
  low-jitter channel the chain meets the target with an unbiased step
  (`make lts-study PART=low_jitter`). Removing the drift alone therefore does
  not meet the target on the default channel, and no mend is designed.
- The kernel correction calibrated for the low-jitter channel has 35/64 on
  tap 1, which the signed 6-bit field cannot hold, so its bank carries 31/64.
- The timing loop keeps lock at tau 1.001 and +1,000 ppm, but the true rate
  then lies on the lower bound of `freq`, so the loop's frequency noise is
  clipped on one side and the instants run late. The lock test there reads
  1.67 times the errors of the ideally timed detector against 1.3 (`top_lock`:
  `test_lock_operating_point_tau_1001_plus_1000_ppm`, a known failure). Below
  tau 1.001 a bit rate 1,000 ppm above nominal lies beyond the bound and the
  sector overruns.
- A tracking loop that starts with its step more than about 1,100 ppm short
  slips during the pull-in and does not lock again. It drifts to the lower
  bound of `freq`, and the sector closes with status 0 and its bits wrong from
  the first slip. The frequency refinement leaves an error of about 300 ppm
  RMS, and no sector of `make loop-study` or `top_pullin` starts that far off,
  but the tail beyond 1,000 ppm is not measured below one in a thousand
  sectors. No lock indicator flags such a sector.
- The lock tests at the operating point with the low-noise fit sit at their
  1.3 x limit near tau 1.0. At tau 1.001 and -1,000 ppm the test reads 1.33 x
  on its seed (`top_lock`: `test_lock_operating_point_tau_1001_minus_1000_ppm`,
  a known failure), where three other seeds read 0.92 x, 1.10 x and 1.19 x; at
  tau 1.002 and +1,000 ppm four seeds read 1.16 x to 1.33 x, its own 1.29 x.
  Every sector keeps lock and the errors are spread over the sectors, so the
  figure follows the loop's own noise path, which each change of acquisition
  moves.
- The pull-in tests lose no sector, but three of the twelve cases read more
  than 1.3 times the ideally timed detector's errors over their 98,304 bits
  of short sectors: 1.46 x at tau 1.2 with the low-noise fit and 0 ppm, 1.38 x
  at tau 1.2 with the operating-noise fit and -1,000 ppm, 1.32 x at tau 1.45
  with the operating-noise fit and +1,000 ppm (`top_pullin`, known failures).
  Each case has 41 to 110 reference errors, so its ratio moves by about 0.15
  with the noise alone, and the twelve cases together read 1.21 x. With
  40,000-bit sectors every case meets 1.3 x (`make pullin-long`, 1.09 x to
  1.21 x).
- The screen holds the loop on a written preamble that runs past bit 192 only
  while the slicer's late state leaves large errors, which needs g1 of about
  1/2 or more. A target with g2 above 1/2 and g1 below 1/2 would let that
  state through. This was found by reasoning and is not measured.
- The sync search needs read gate to rise at least 194 bits before the mark.
  With exactly 192 preamble bits after the rise, some noiseless sectors close
  with `no_sync`, because the settled bit grid can sit one bit behind the
  written bits.
- The timing recovery checker checks the acquisition's placement, the load and
  the refinement only while the loaded tau lies in [1.0, 2.0), and the order of
  the packer's marks only while the loaded data length lies in 16 to 5,120
  words, which a sector with no active bank need not have. It does not check the tau-settled rule for
  a bank-miss load of bank 0, and its one-sync-per-sector property does not
  follow a sector once the next one has started. A sync decision that lands
  after its sector closed takes its data length from the bank loaded at that
  time, which the abort's flush always makes unseen; no test reaches it. The
  unit test of a last tail bit formed in the flush never hit the case of a
  bit decided before the flush.
- LTS estimates that a sector with no active bank reports after bank 0 has been
  committed and loaded for the next sector reach that sector's DDNP copy, so
  its LLRs differ from the chain model's (98 of 512 in
  `top_hazard`: `test_commit_bank0_behind_no_bank_sector_with_lts_loop`, 108
  in `test_no_bank_sectors_back_to_back_then_commit`). Its hard bits and
  save-buffer entries are right. The DDNP chapter states the same for that
  sector's adaptation steps, which also contradicts the rule that its data is
  not used.
- Open findings of the review of the LTS redesign (L2, L6 to L14 in the review
  table): the study does not model the exclusion of transitions next to a zero
  LLR, preamble-flagged words adapt at the
  preamble steps until the sync decision, dense data holds gain and baseline,
  the data steps are not clamped, the sync slicer uses the bank's target and
  assumes the preamble ends in two 0 bits, false early sync matches are not
  measured, the kernel calibration is not specified, and the bit-slip rate is
  not measured. No directed test loads a different LTS step shift right before
  a window end.
- Synthesis meets 480 MHz by its layout estimate (+89.0 ps at `make synth`)
  but misses with ideal clocks (-85.4 ps). The ten worst endpoint groups all
  lie in timing recovery, led by the refinement's `power_q` (-85.4 ps) and
  `rate_q` (-83.2 ps) and the NCO's `delta_q` (-65.2 ps). Laid out alone,
  `swr_itr` meets setup with +197.6 ps at WC. Ideal-clock figures of
  unchanged RTL move by up to about 300 ps between runs, the build aims at
  90 % of the period, and the LTS loop's split adders and the refinement's
  kept step nets rely on kept nets that another synthesis tool might fold
  back. `doc/synthesis.rst` has the list of the earlier round.
- Mutants: m008 (the equalizer's hold flag reset value) holds the second of
  the two waivers, with the holding register proved and the equalizer part
  undecided after 900 s. m035 and m039 are proved equal by a miter of the
  original and the mutated module from a shared reset under SymbiYosys, which
  is mcy's formal test run without mcy. m031 and m032 are caught only by
  white-box checker assertions. Rows m003, m012, m016, m021, m022, m024 and
  m038 left the table because their lines are gone, so it holds 31 rows.
  `make mutants` now needs SymbiYosys, Bitwuzla and ABC for the proof rows.
- `make coverage` and `make pnr` are not part of CI.
- Layout: `swr_ddnp` misses setup at WC by 36.9 ps, from the port
  `eq_det_ctl[2]` through the table copies' load select into `copies[4393]`.
  Its table copies take the bank contents from the ports, whose 40 ps minimum
  delay stands against about 430 ps of clock tree at WC, so hold repair puts
  about 1,000 ps of hold cells on that register's data input, which the late
  control path shares. Three layouts were tried: 40 % utilization with
  buffers alone (840 router violations), 30 % (global route did not finish,
  99,452 tracks of overflow) and 40 % with the platform's hold cells (routed
  clean, -36.9 ps). A mend would register the bank contents or the load
  select inside the unit, which changes the RTL; it was not started, so
  `make pnr` fails.
- Layout covers the units, not the top's nets between them. Each unit's ports
  carry 625 ps of maximum and 40 ps of minimum delay, and each half of a path
  across units is timed against the 625 ps port delay on the other side. The
  layouts do not bound the sum of the two halves, so they do not show that a
  path across units meets 480 MHz, and `make synth` times such paths whole
  only by its layout estimate. The largest net between units is the bank
  contents, which fan out from `swr_cfg` to nine units. `make pnr` was last
  run whole at 0a51b3e; `swr_lts`, `swr_out`, `swr_ddnp` and `swr_det` were
  laid out again alone after later settings changes (`doc/layout.rst`). A run
  needs about 40 GB of free disk.
- The same port hold pattern (40 ps minimum input delay against the clock
  tree) pads every port-fed register of every unit, which a chip-level clock
  tree shared with the driving unit would not need; the layouts carry those
  hold cells.
- The monitor's histogram sees the reliabilities after the LLR shift and the
  saturation at 31, because the decision memory holds scaled differences, so
  it is the histogram before scaling only at an LLR shift of 0. Its error sums
  start at the sync decision, about 100 bits into the data.
- The defect detector flags at most two cycles (16 samples) ahead of an event,
  flags a defect 5 to 20 words after it begins, and finds a baseline jump only
  from about 24 ADC codes. Its margin against false defects on clean sectors
  is thin (0.605 of the envelope against a threshold of 0.625). A preamble
  asperity over acquisition block B skips the feed-forward load, and such a
  sector may close with `no_sync`. The defect tests run on the earlier 0.02 T
  channel. The chapter does not say which comes first when a record's
  completion and a done fall in the same cycle, and no test reaches it.
- Since the DDNP adaptation change, `top_tad`'s
  `test_adaptation_holds_over_saturation` fails before its hold check: in the
  asperity sector 3 decided bits (data bits 2499, 3297 and 3298) differ from
  the chain model's detector, whose adapted state then does not apply. It
  passed before the DDNP branches merged; the cause is not found (a known
  failure).
- DDNP adaptation and the LTS loop are shown to hold over erased bits at the
  top level only for noiseless sectors with the error loops frozen (`top_tad`),
  because the chain model is exact only there, and the exact DDNP checks have
  variance adaptation off. In the dropout test the model's loops take the
  port's decisions next to the span. An erased span is decided as one run, so
  the LTS hold shows only at its edges. The acquisition figure is measured on
  the front-end chain only, not at the top of either build.
- After reset, later decision words of bank-miss sectors on bank 0 step a
  freshly loaded bank 0 copy (only their steps in flight at the load are
  dropped), as the DDNP chapter states. The DDNP unit bench leaves
  `ddnp_cfg_done` unconnected, and a reset's clearing of the adaptation
  pipeline is not visible at the ports.
- The chain model's decision stream is exact only for noiseless sectors with
  the error loops off where the LTS loop runs, so the DDNP and LTS save-buffer
  entries are checked at the top level only in that case.
- The LLR quality test does not catch a detector that drops only the newer
  loser (the bit-exact detector tests do).
- The detector framer assumes the cycle after a close that came with the sync
  position brings neither a close nor a sync position, and a register-file
  read of the address being written is undefined. Checker assertions enforce
  both. The bank-retirement proof is bounded (depth 20).
- With the sliced sync search, one wrong mark bit can cost up to three
  mismatches against the tolerated count. Kernel tap 0 shares byte 0 of its
  bank word with the LTS step shift, so firmware must read, modify and write
  that word.
- swr_ddnp grew to 80,112 um2 and swr_lts to 7,776 um2 in this round of
  timing and adaptation work.
