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
  frequency acquisition on the 192-bit preamble, normalized so that a gain
  change between the blocks is not taken as a frequency error. Sync-mark
  detection slices each mark bit with the mark's own bits as feedback and
  tolerates a programmed number of bit errors.
- 10-tap, 8-parallel FIR with 10-bit coefficients, LMS toward a 3-tap monic GPR
  target and a decision-feedback slicer for the loops.
- Six-engine, 16-state radix-4 SOVA on 128-bit windows with 32-bit warm-up and
  tail, two interleaved windows per engine and modulo path metrics. Decision rows
  keep two losers per state.
- DDNP branch metrics from 2-tap noise predictors, means, inverse variance and
  log-variance per 5-bit pattern, one table copy per bank, adapted from the
  detector's decisions.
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

Which tool runs each step, and the tool versions, are in `tools/README.rst`.

## Measured results

Each figure was measured on main by the make target named beside it. The SNR
of the plain Viterbi figures is the one at which the floating-point model's
Euclidean detector reads a BER of 1e-3 on the default synthetic channel
(18.5 dB), and that of the DDNP figures the one at which the floating-point
DDNP SOVA, adapting by the same rules with the LTS loop running, reads 1e-3
(18.834 dB). The test plan gives both searches.

| figure | target | measured | make target |
|---|---|---|---|
| BER, plain Viterbi configuration, five sectors on one bank, 2 x 10^5 bits | at most 1.3 x the floating-point BER | 1.07 x (BER 1.07e-3, floating-point 1.04e-3 on the same sectors); every sector the first after a switch 0.94 x | `make test SUITE=top_accuracy` |
| BER, DDNP adaptation and LTS loop on, two settling sectors, then 204,800 measured bits | at most 1.3 x 1e-3 | 1.14 x (1.14e-3; on the same sectors the floating-point DDNP SOVA reads 9.13e-4 and the floating-point plain Viterbi detector 4.49e-4) | `make test SUITE=top_accuracy` |
| BER, DDNP and LTS on, every sector the first after a head switch, bank loaded from that head's snapshot | at most 1.3 x 1e-3 | 1.13 x (1.13e-3; floating-point DDNP 9.42e-4, plain Viterbi 6.10e-4 on the same sectors) | `make test SUITE=top_accuracy` |
| LLR quality against the floating-point DDNP SOVA, loss of mutual information | at most 0.00135 | 0.00097, one error at \|LLR\| of 8 or more (three allowed) | `make test SUITE=top_accuracy` |
| ADC-to-LLR latency over every bit of a 40,960-bit sector, both builds | at most 320 cycles | 304 cycles | `make test SUITE=top`, `SUITE=top_reduced` |
| acquisition, RMS phase error at preamble bit 160, +1,000 / -1,000 ppm, 16 sectors | below 0.05 T | 0.039 T / 0.034 T | `make test SUITE=fe` |
| the same with a 0.8 / 1.2 gain step between the two acquisition blocks | below 0.05 T | 0.045 T / 0.039 T | `make test SUITE=fe` |
| LTS tracking after three 40,000-bit sectors with every loop on, worst class: one run-1 class, one run-4+ class, several classes, common offset | within 0.02 T | 0.027 T, 0.0195 T, 0.034 T, 0.022 T (three cases missed) | `make test SUITE=top_lts` |
| full-size synthesis at 2,083 ps, slow corner, layout estimate / ideal clocks | no negative slack | -199 ps / -397 ps (missed) | `make synth` |
| cells, area and memory macros of the default build | | 1,109,582 cells, 198,071 um2, 67 macros | `make synth` |

The synthesis figures are from the run before the LTS redesign merged. Unit
runs after it gave swr_fe +131 ps and swr_lts -65 ps with ideal clocks
(`make synth SYNTH_TOP=swr_lts`).

On a clean clone with 8 cores, `.ci/run` (lint, test, elab, formal and the
landed mutants) took about 33 minutes and ended with 548 passed, 0 failed,
with the four LTS tests above reported as known failures.

## Known issues

- LTS tracking misses its target after two attempts. With every loop on, the
  RTL ends 0.027 T (one run-1 class), 0.034 T (several classes) and 0.022 T
  (common offset) from the injected shift after three 40,000-bit sectors, and
  the floating-point chain
  misses the several-class case at 0.023 T. In floating point the loops'
  tentative decisions and the timing loop's phase wander bias the common shift
  of the two run-1 classes. In RTL both run-4+ classes also read about
  0.027 T late with no shift injected, and the cause is not found. The LTS
  chapter holds the study (`make lts-study`), and `dv/tests/known_failures.txt`
  lists the three tests.
- Under the drift the front-end chapter states, the RTL drift test fails (gain
  3.3 % and 8.3 % off, baseline 0.033 A, class 4 at 0.065 T), and in floating
  point the worst class reaches 0.020 T to 0.025 T
  (`top_lts`: `test_lts_with_front_end_drift`, a known failure).
- Open findings of the review of the LTS redesign (L2, L6 to L14 in the review
  table): the study uses the written bits, preamble-flagged words adapt at the
  preamble steps until the sync decision, dense data holds gain and baseline,
  the data steps are not clamped, the sync slicer uses the bank's target and
  assumes the preamble ends in two 0 bits, false early sync matches are not
  measured, the kernel calibration is not specified, and the bit-slip rate is
  not measured.
- The DDNP detector gains nothing over plain Viterbi. On the default channel
  the floating-point DDNP SOVA with every adaptation on reads about twice the
  plain Viterbi BER (9.8e-4 against 4.5e-4 at 18.834 dB). The pattern means
  cannot model the equalizer's leftover intersymbol interference, the adapted
  target already takes the predictors' gain, and one variance update a word is
  too noisy. The DDNP chapter gives the study (`dv/model/gen/ddnp_study.py`)
  and the proposed change, which is not built.
- The default channel's 0.02 T of jitter is too small for the data-dependent
  variances to matter (variance ratio 1.16), so the DDNP accuracy figure is
  not measured on a channel where they do. About 0.08 T would be needed.
- 480 MHz is missed: -199 ps by the layout estimate, -397 ps with ideal clocks
  in the DDNP lane's first stage, which needs one more branch-metric cycle to
  close. Other paths left with ideal clocks: the framer's slot-buffer writes
  (-211 ps), the equalizer's LMS gradient and FIR products (-195 and -134 ps),
  the LTS loop's stages 5 and 6 (-65 ps), the acquisition (-226 ps) and the DDNP
  adaptation and builder (about -200 ps). The report lists only the twenty
  worst endpoint groups.
- Three of the deliberate test bugs in `mutants/table.tsv` survive, each a
  reset value that no port can see: m008 (the equalizer's hold flag), m035 (the
  defect detector's open flag) and m039 (an acquisition correlator's clear
  flag). Their equivalence jobs have not finished or not proved them, and the
  table allows one more waiver (m027 holds the other), so the rows of the
  equalizer, the defect detector and timing recovery run only by hand. CI runs
  the rows of the front end, LTS loop, registers, output, DDNP unit, detector
  and monitor. Mutants m031 and m032 are caught only by white-box checker
  assertions. Rows m003, m012, m022 and m024 left the table because their
  lines are gone (the LTS split and an elaboration fix), and four rows were
  drawn in their place.
- `make coverage` is not part of CI, and `make pnr` (layout, equivalence of the
  routed netlist and the gate-level test) is not set up.
- The monitor's histogram sees the reliabilities after the LLR shift and the
  saturation at 31, because the decision memory holds scaled differences, so
  it is the histogram before scaling only at an LLR shift of 0. Its error sums
  start at the sync decision, about 100 bits into the data.
- The defect detector flags at most two cycles (16 samples) ahead of an event,
  flags a defect 5 to 20 words after it begins, and finds a baseline jump only
  from about 24 ADC codes. Its margin against false defects on clean sectors
  is thin (0.605 of the envelope against a threshold of 0.625). A preamble
  asperity over acquisition block B skips the feed-forward load, and such a
  sector may close with `no_sync`. The model does not cut a record at a done
  that comes before read gate falls, and no test reaches the record's `LOST`
  bit.
- DDNP adaptation and the LTS loop holding over erased samples are not tested
  at the top level, and the acquisition figure is measured on the front-end
  chain only, not at the top of either build.
- The acquisition's margin is thin at -1,000 ppm (0.049 T over 300 sectors of
  the reference). A gain change inside block B's last two words is not
  removed, amplitude ratios outside 0.5 to 2 are clipped, and a bank's tau must
  be settled five cycles before its first word reaches timing recovery.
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
- `top_accuracy_reduced` records its figures under the default build's names,
  so whichever accuracy suite runs last holds them in `build/results/top.json`.
