# Nainsook-KBD

Nainsook-KBD is a soft-output K-best MIMO detector for 5G NR uplink
multi-user MIMO, written in SystemVerilog. It detects up to four spatial
layers per resource element with QPSK to 256-QAM chosen per layer, keeps up
to 16 survivors per tree level, and emits max-log LLRs. It accepts one
received vector every four cycles on one clock, with 480 MHz on ASAP7 as the
target.

```
 APB4 ──────► nks_ctx: registers, context loader, 8-slot ring, per-row tables
 context AXIS ─►  │            │                         │
 vector AXIS ──► admission ─► nks_babai ─┬─► lane 0 ─┐
                 (bind, credits)  (C, thr) ├─► ...    ├─► nks_llr ─► nks_out ─► LLR AXIS
                                          └─► lane E-1┘
                 each lane, per level: nks_expand ─► nks_merge ─► nks_cancel
```

## Features

- Two builds from one configuration struct: large (4 layers, 8 real levels,
  K up to 16, 4 engines) and small (2 layers, 4 levels, K up to 8, 2 engines),
  with the same ports.
- Real-valued breadth-first K-best search with Schnorr-Euchner enumeration,
  the R_kk-scaled constellation, a Babai pre-pass and the level-dependent
  threshold floored at the Babai partial distance.
- Bit-exact ordering rules (metric, parent rank, symbol) and saturating
  metrics, so the RTL matches the C++ reference model beat for beat.
- Cancellation spread over the levels by a fixed schedule, at most four
  product terms per survivor per level, each formed with shifted adds.
- Max-log LLRs with NR modulation-mapper labels, scaling by the
  noise-variance reciprocal, rounding and a per-context clip, with fallback
  and saturation flags.
- Eight-context ring with allocation-order binding, stale-context recovery,
  header and framing checks, and sticky error bits with an interrupt.
- Credit-based admission: vectors leave in order, one output per input,
  under any backpressure.

The ports, registers, formats, timing, errors and reset are specified in
[doc/interface.rst](doc/interface.rst). The microarchitecture is described in
[doc/architecture.rst](doc/architecture.rst), and the findings of the design
review in [doc/design_review.rst](doc/design_review.rst). A C register header
is in [include/nks_regs.h](include/nks_regs.h).

## Running

`.ci/run` installs the packages that the checks use and then runs `make ci`.
Every step takes its parallel jobs from `nproc`, and each fails when it cannot
run. `make full` runs the same targets with the whole mutant table and every
proof to the depth of its own file. The tools
behind each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

| Target | What it does | `make ci` | `make full` |
|---|---|---|---|
| `lint` | Verilator `-Wall` and slang on both builds | all | all |
| `elab` | the synthesis tool's lint with latch, loop and driver checks, both builds | all | all |
| `test` | model self-test, merge unit testbench, top-level tests of both builds under Verilator and the simulator of record, short performance runs | all | all |
| `coverage` | line and branch coverage of the RTL (at least 90 %) and every cover point of the test plan | all | all |
| `formal` | SymbiYosys proofs of ordering, ownership, credits and progress | all, the merge order to depth 16 | all, the merge order to depth 20 (`formal-full`) |
| `formal-sim` | the same properties as concurrent assertions, in the tests of `formal/sim_tests.list` under both simulators | all | all |
| `mutants` | drawn one-line RTL faults of `dv/mutants/mutants.tsv`, each applied to a copy | the rows of `dv/mutants/ci_rows.txt`, a control and a data row of each unit | every row (`mutants-full`) |

The Verilator model of each build carries the coverage counters, the cover
points and the bound properties, so one model serves `test`, `coverage` and
`formal-sim`. The simulator's model carries the bound properties. Generated
C++ is compiled through ccache when it is installed, so each mutant
recompiles only the files that its change touches.

| Run | Result | Date |
|---|---|---|
| last `make full` | not yet recorded | |
| `.ci/run` on 2 cores | not yet recorded | |
| `.ci/run` on 8 cores | not yet recorded | |

`make synth` synthesizes the large build at the slow corner, and
`make perf-ber`, `make perf-nmse` and `make perf-prune` measure detection
quality. They run outside CI. The tests are described in
[dv/tests/README.rst](dv/tests/README.rst) and the test plan in
[doc/test_plan.rst](doc/test_plan.rst).

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, large build | under 200 cycles | 190 cycles, fixed | `make test` (latency test) |
| Latency, small build | under 200 cycles | 74 cycles, fixed | `make test` (latency test) |
| Vector period, contexts sent ahead, K max | 4 cycles | 4.000 cycles over 2,015 vectors | `make test` (throughput test) |
| Vector period, context sent after the previous context's vectors | reported | 4.398 cycles (large) | `make test` (throughput test) |
| BER gap to exhaustive ML at 1e-3, 4x4 16-QAM, K = 16, pruning off | at most 0.3 dB | 0.04 dB | `make perf-ber` |
| LLR NMSE, small build, 2x2 256-QAM, K = 8, 30 dB | at most -30 dB | -26.3 dB (missed) | `make perf-nmse` |
| LLR NMSE, large build, 4x4 64-QAM, K = 16, 24 dB | at most -30 dB | -28.9 dB (missed) | `make perf-nmse` |
| BER loss of the first alpha set at 1e-3 | at most 0.1 dB | 0.39 dB (missed) | `make perf-prune` |
| Reduction in expansions, first alpha set | reported | 83.8 % | `make perf-prune` |
| Line and branch coverage | at least 90 % | 98.8 % of lines, 98.5 % of branches, every cover point hit | `make coverage` |
| Drawn one-line RTL faults caught | every one, at most two waived | 28 of 30 killed, 2 waived | `make mutants` |
| Worst setup slack at 480 MHz, slow corner, ideal clocks | no negative slack | -39.9 ps (missed, 99 failing endpoints) | `make synth` |

Layout (`make pnr`) and the netlist equivalence check have not been run.

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
