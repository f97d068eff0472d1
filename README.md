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
  threshold, floored halfway between the Babai partial distance and C.
- Exact residuals with only the square quantized, bit-exact ordering rules
  (metric, parent rank, symbol) and saturating metrics, so the RTL matches
  the C++ reference model beat for beat.
- Cancellation spread over the levels by a fixed schedule, at most four
  product terms per survivor per level, each formed with shifted adds.
- Max-log LLRs with NR modulation-mapper labels, scaling by the
  noise-variance reciprocal, rounding and a per-context clip, with fallback
  and saturation flags.
- Eight-context ring with allocation-order binding at the vector handshake,
  stale-context recovery, header and framing checks, and sticky error bits
  with an interrupt.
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
| last `make full` | passed: 28 of 30 mutants killed and 2 waived, the merge order proved to depth 20 | 2026-12-20 |
| `.ci/run` on 2 cores (`taskset -c 0,1`, empty HOME) | passed in 29.4 minutes (1,765 s) | 2026-12-20 |
| `.ci/run` on 8 cores, empty HOME | passed in 11.1 minutes (667 s) | 2026-12-20 |

`make synth` synthesizes both builds and times setup at the slow corner and
hold at the fast corner. `make pnr` lays out the small build, `make eqcheck`
compares the RTL with the synthesized netlists, and `make gls` runs the
small-build netlist from an unknown state through reset and a traffic test.
`make perf-ber`, `make perf-nmse` and `make perf-prune` measure detection
quality. All of these run outside CI. The tests are described in
[dv/tests/README.rst](dv/tests/README.rst) and the test plan in
[doc/test_plan.rst](doc/test_plan.rst).

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, large build | under 200 cycles | 190 cycles, fixed | `make test` (latency test) |
| Latency, small build | under 200 cycles | 74 cycles, fixed | `make test` (latency test) |
| Vector period, contexts sent ahead, 12 vectors a context, K max | 4 cycles | 4.000 cycles over 2,015 vectors, both builds | `make test` (throughput test) |
| Vector period, context sent after the previous context's vectors | reported | 4.398 cycles (large) | `make test` (throughput test) |
| BER gap to exhaustive ML at 1e-3, 4x4 16-QAM, K = 16, pruning off | at most 0.3 dB | 0.03 dB | `make perf-ber` |
| LLR NMSE, small build, 2x2 256-QAM, K = 8, 30 dB | at most -30 dB | -39.2 dB | `make perf-nmse` |
| LLR NMSE, large build, 4x4 64-QAM, K = 16, 24 dB | at most -30 dB | -41.0 dB | `make perf-nmse` |
| BER loss of the first alpha set at 1e-3 | at most 0.1 dB | 0.07 dB | `make perf-prune` |
| Reduction in expansions, first alpha set | reported | 82.7 % | `make perf-prune` |
| Line and branch coverage | at least 90 % | 98.9 % of lines, 98.2 % of branches, every cover point hit | `make coverage` |
| Drawn one-line RTL faults caught | every one, at most two waived | 28 of 30 killed, 2 waived | `make mutants-full` |
| Worst setup slack at 480 MHz, slow corner, ideal clocks, large build | no negative slack | -116.3 ps (missed, 156 failing endpoints) | `make synth-large` |
| Worst setup slack at 480 MHz, slow corner, ideal clocks, small build | no negative slack | -158.3 ps (missed, 56 failing endpoints) | `make synth-small` |
| Layout of the small build at 480 MHz | no negative setup or hold slack, no DRC violation | met after routing (table below) | `make pnr` |

Layout of the small build at 480 MHz with the output buffer macro
(`make pnr`):

| Figure | After clock tree synthesis | After routing |
|---|---|---|
| Worst setup slack, slow corner | +300.1 ps | +308.2 ps |
| Worst hold slack, fast corner | +13.4 ps | +16.2 ps |
| Router DRC violations, unrouted nets | | 0, 0 |
| Die area, utilization | | 94,701 um², 47.4 % |
| Standard cells, macros | | 302,814, 5 |
| Total power, slow corner, vectorless | | 51.6 mW |

The small-build netlist passes the gate-level test (`make gls`): started from
an unknown state, it leaves reset with every port at the value the
specification gives and matches the reference model on 96 beats of traffic
with random valid and ready. The equivalence check (`make eqcheck`) gave no
verdict within one hour on the small build of the previous RTL revision and
has not been run on this one, and the large build has been neither checked
nor laid out.

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
