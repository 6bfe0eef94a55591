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
ADC -> swr_fe -> swr_itr -> swr_eq ------------------> swr_det -----------------> swr_out -> AXI4-Stream
         ^          ^  |       |  y, a_hat, error     (framer, scheduler,        |   |
         |          |  +-------|-- data start ------>  6 SOVA engines, merge)    |   +-> sector done, status
         +----------+----------+                        |  ^         | decisions
                                                        |  | metrics v
                                                     swr_ddnp <--- swr_lts
```

## Features

- Front end with baseline restore, quadratic MR-asymmetry correction and a
  digital gain loop.
- Interpolated timing recovery with eight 6-tap, 64-phase interpolators, a
  second-order Mueller-Muller loop, zero-phase start and two-block feed-forward
  frequency acquisition on the 192-bit preamble, and sync-mark detection that
  tolerates a programmed number of bit errors.
- 10-tap, 8-parallel FIR with 10-bit coefficients, LMS toward a 3-tap monic GPR
  target and a decision-feedback slicer for the loops.
- Six-engine, 16-state radix-4 SOVA on 128-bit windows with 32-bit warm-up and
  tail, two interleaved windows per engine and modulo path metrics. Decision rows
  keep two losers per state.
- DDNP branch metrics from 2-tap noise predictors, means, inverse variance and
  log-variance per 5-bit pattern, one table copy per bank.
- LTS loop estimating transition shift for 8 classes (polarity and preceding run
  of 1, 2, 3 or 4 and more).
- APB4 registers with three banks (idle, complete, active, draining), commit at
  sector starts, two save buffers and interrupts.
- Output buffer for two sectors of 40,960 bits, sector records, status-only
  beats and overflow reporting.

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
is the one at which the floating-point model's detector BER is 1e-3 on the
default synthetic channel (18.5 dB, see the test plan).

| figure | target | measured | make target |
|---|---|---|---|
| BER, five sectors on one bank, plain Viterbi configuration, 2 x 10^5 bits | at most 1.3 x the floating-point BER | 1.13 x (BER 1.13e-3, floating-point 0.99e-3 on the same sectors) | `make test SUITE=top_accuracy` |
| BER, every sector the first after a bank switch, 2 x 10^5 bits | at most 1.3 x the floating-point BER | 0.95 x (BER 0.95e-3) | `make test SUITE=top_accuracy` |
| ADC-to-LLR latency over every bit of a 40,960-bit sector | at most 320 cycles | 304 cycles | `make test SUITE=top` |
| acquisition, RMS phase error at preamble bit 160, +1,000 / -1,000 ppm | below 0.05 T | 0.033 T / 0.038 T | `make test SUITE=fe` |
| LTS tracking after three 40,000-bit sectors, worst class | within 0.02 T | 0.031 T to 0.045 T (missed) | `make test SUITE=top_lts` |
| full-size synthesis at 2,083 ps, slow corner | no negative slack | -131 ps by the layout estimate (missed) | `make synth` |
| cells and area of the default build | | 963,421 cells, 175,020 um2 | `make synth` |

On a clean clone with 8 cores, `.ci/run` (lint, test, elab, formal and the
landed mutants) took about 5 minutes and ended with 355 passed, 0 failed, with
the four LTS figure tests reported as known failures.

## Known issues

- LTS tracking misses its target. After three 40,000-bit sectors the worst
  class is 0.031 T to 0.045 T from the injected shift, against 0.02 T
  (`top_lts`, four tests listed in `dv/tests/known_failures.txt`). Two attempts
  were made. The second moved the gain and baseline loops onto the preamble,
  which took the figure from 0.066 T to 0.113 T down to these values. What is
  left is shared with the LMS (classes of run 4 and longer) and with the
  baseline (rising against falling run-2 and run-3 classes).
- Some sectors of the LTS runs at 18.5 dB with 0.15 T of shift close with
  `no_sync`, and the cause is not known.
- The gain and baseline loops adapt on preamble words only. Amplitude or offset
  drift inside a sector's data is not followed, and the state carries from
  sector to sector of a bank.
- Full-size synthesis misses 480 MHz by 131 ps on the layout estimate (ideal
  clocks -320 ps). Two attempts were made, and the best whole-design figure was
  -48 ps. The paths left are the detector's branch-metric request into the DDNP
  lanes and the acquisition's block-B products. `doc/synthesis.rst` lists them.
- Four of the 30 deliberate test bugs in `mutants/table.tsv` survive: m008
  (equalizer), m022 (timing recovery), m031 (DDNP) and m032 (detector). Each
  looks unobservable at its unit's ports under the stream rules, but no
  equivalence proof has finished for them, and the table allows two waived
  rows (m027 holds one). Until they are settled, the mutant rows of those four
  units run only by hand, and `make mutants` in CI runs the rows of the LTS
  loop, registers and output (the front end drew no row).
- `make coverage` is not part of CI. Its run over every suite takes about 20
  minutes, and on a loaded machine the top-level suite's coverage build did not
  finish inside the runner's 15-minute build limit. The other suites gave 97.2 %
  line and 98.1 % branch coverage of the RTL. `swr_top.sv` was not reached, and
  `swr_itr.sv`, which only connects its parts, has no coverage points and needs
  an exclusion with its reason.
- When the next sector starts within about 20 cycles of a close (a short
  read-gate gap), the front end's and timing recovery's save-buffer entries for
  the closing sector can hold the next sector's loop state, because both take
  their snapshot when the close comes back or leaves after that sector's
  start.
- Reloading a bank while a sector on it is still in the detector overwrites
  that sector's DDNP adaptation. The tests keep 330 cycles between a close and
  a reload of its bank.
- The LTS loop diverges with a step shift of 6 or less (estimates run to the
  limit). The LTS chapter does not yet state the stable range.
- Acquisition assumes a constant preamble amplitude between its two phase
  blocks. A gain loop still moving in the preamble scales the frequency
  estimate by the same factor.
- Two detector corner cases are untested: a sync position in the same cycle as
  the close word, and the cycle of a close after a window that has history
  samples but no data bits.
- `make elab` passes but lists 13 warnings for review: six reads that can pass
  the end of an array (the detector's framer, merge and scheduler, and timing
  recovery's sequencer, each indexed by a tag or slot number that stays in range
  in operation) and seven places where an unknown value could pass into
  two-state logic (front end and timing recovery). Simulation and a netlist can
  differ there, so they must be closed before an equivalence check.
- The accuracy figure is measured with the plain Viterbi configuration (DDNP
  predictors zero, unit variance, ideal means). Accuracy with the DDNP
  adaptation running is checked bit-exact in the detector testbench but not
  measured against the BER target at the top level.
- Layout, equivalence of a routed netlist and the gate-level test
  (`make pnr`) are not set up.
- The thermal-asperity and media-defect detector (`swr_tad`) and the SNR and
  margin monitor (`swr_mon`) are specified but not built. Both builds drive no
  erasure flags and read the monitor registers as zero, so the two shipped
  builds differ only in their version register.
- The output buffer maps onto 451 of the smallest single-port macros, which
  will be hard to place.
