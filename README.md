# Nainsook-KBD

Nainsook-KBD is a soft-output K-best MIMO detector for 5G NR uplink
multi-user MIMO, written in SystemVerilog. It detects up to four spatial
layers per resource element with QPSK to 256-QAM chosen per layer, keeps up
to 16 survivors per tree level, and emits max-log LLRs. It accepts one
received vector every four cycles on one clock, with 480 MHz on ASAP7 as the
target. This is release 1.0, which the ID register reports as version 1.0.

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
- A fixed schedule at one vector every four cycles: every pipeline stage
  latches its context's tables from a slot announcement one cycle ahead, so
  a context can change between any two vectors.
- APB registers with a block identifier and version field, described in a C
  register header.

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
| `make formal-full` and `make mutants-full`, the parts of `make full` beyond CI | passed: the merge order proved to depth 20 in 158 s, 28 of 30 mutants killed and 2 waived | 2026-12-20 |
| `.ci/run` on 2 cores (`taskset -c 0,1`, empty HOME, a clean clone) | passed in 39.3 minutes (2,357 s), with other runs busy on the remaining six cores | 2026-12-20 |
| `.ci/run` on 8 cores, empty HOME, a clean clone | passed in 21.7 minutes (1,304 s) | 2026-12-20 |

`make synth` synthesizes both builds and times setup at the slow corner and
hold at the fast corner. `make pnr` lays out the small build, `make eqcheck`
proves each module's netlist equal to its RTL, and `make gls` runs the
small-build netlist from an unknown state through two resets, register
accesses and traffic. `make perf-ber`, `make perf-nmse` and `make perf-prune`
measure detection quality. All of these run outside CI. The tests are
described in [dv/tests/README.rst](dv/tests/README.rst) and the test plan in
[doc/test_plan.rst](doc/test_plan.rst).

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, large build | under 200 cycles | 190 cycles, fixed | `make test` (latency test) |
| Latency, small build | under 200 cycles | 74 cycles, fixed | `make test` (latency test) |
| Vector period, contexts sent ahead, 12 vectors a context, K max | 4 cycles | 4.000 cycles over 2,015 vectors, both builds | `make test` (throughput and churn_throughput tests) |
| Vector period, context sent after the previous context's vectors | reported | 4.398 cycles (large), 3.993 (small) | `make test` (throughput test) |
| BER gap to exhaustive ML at 1e-3, 4x4 16-QAM, K = 16, pruning off | at most 0.3 dB | 0.03 dB | `make perf-ber` |
| LLR NMSE, small build, 2x2 256-QAM, K = 8, 30 dB | at most -30 dB | -39.2 dB | `make perf-nmse` |
| LLR NMSE, large build, 4x4 64-QAM, K = 16, 24 dB | at most -30 dB | -41.0 dB | `make perf-nmse` |
| BER loss of the first alpha set at 1e-3 | at most 0.1 dB | 0.07 dB, no fallback | `make perf-prune` |
| Reduction in expansions, first alpha set | reported | 82.7 % | `make perf-prune` |
| Line and branch coverage | at least 90 % | 98.7 % of lines, 97.7 % of branches, every cover point hit | `make coverage` |
| Drawn one-line RTL faults caught | every one, at most two waived | 28 of 30 killed, 2 waived (one row killed only after the reduced test list gained 40 short resets in traffic) | `make mutants-full` |
| Worst setup slack at 480 MHz, slow corner, ideal clocks, large build | no negative slack | +4.8 ps (met, no failing endpoint) | `make synth-large` |
| Worst setup slack at 480 MHz, slow corner, ideal clocks, small build | no negative slack | +89.2 ps (met, no failing endpoint) | `make synth-small` |
| Worst hold slack, fast corner, ideal clocks, before layout | reported | -1.5 ps on the output buffer macro's write pins (300 endpoints large, 283 small) | `make synth` |
| Layout of the small build at 480 MHz | no negative setup or hold slack, no DRC violation | met after the clock tree and after routing (table below) | `make pnr` |
| Equivalence of RTL and netlist | each routed netlist proven | missed: every module's own netlist proven, both builds, but not the flat or routed netlist (below) | `make eqcheck` |
| Gate-level test of the small-build netlist | passes from an unknown state | passed, 14,828 beats over three seeds | `make gls` |

Flip-flops by unit, from `make synth`:

| Unit | Large build | Small build |
|---|---|---|
| nks_ctx | 21,939 | 9,927 |
| nks_babai | 6,322 | 2,790 |
| nks_expand | 32,555 | 6,393 |
| nks_merge | 294,890 | 30,556 |
| nks_cancel | 13,752 | 2,058 |
| nks_llr | 7,021 | 3,983 |
| nks_out | 73 | 73 |
| total | 376,552 | 55,780 |

Layout of the small build at 480 MHz with the output buffer macro
(`make pnr`):

| Figure | After clock tree synthesis | After routing |
|---|---|---|
| Worst setup slack, slow corner | +171.9 ps | +279.1 ps |
| Worst hold slack, fast corner | +11.2 ps | +11.7 ps |
| Router DRC violations, unrouted nets | | 0, 0 |
| Die area, utilization | | 89,766 um², 47.6 % |
| Standard cells, macros | | 283,466, 5 |
| Total power, slow corner, vectorless | | 70.3 mW |

The large build was laid out once with the same settings and stopped in
global placement at a 9 GB memory bound (`make pnr-large`, see the known
issues). `make eqcheck` synthesizes each module alone and proves it against
its RTL, with the output buffer macro compared at its pins: every point of
the small build's 32 modules (163 s) and of the large build's 52 modules
(302 s) was proven. The flat netlist that is laid out is not itself proven. The
gate-level test starts the small-build netlist from an unknown state, checks
every port through two resets, the second in mid-traffic, and matches the
reference model beat for beat with random valid and ready, header faults,
unmatched vectors and register accesses (`make gls`).

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
