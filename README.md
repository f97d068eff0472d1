# Nainsook-KBD

Nainsook-KBD is a soft-output K-best MIMO detector for 5G NR uplink
multi-user MIMO, written in SystemVerilog. It detects up to four spatial
layers per resource element with QPSK to 256-QAM chosen per layer, keeps up
to 16 survivors per tree level, and emits max-log LLRs. It accepts one
received vector every four cycles on one clock, with 480 MHz on ASAP7 as the
target. This is release 1.2, in which the ID registers of the detector and
of both companion blocks report version 1.2.

The repository also holds the detector's first companion block, nks_qrd, a
fixed-point sorted-QR and MMSE preprocessing engine. It takes the channel
matrix and noise variance of each resource block and the received vectors,
and feeds the detector's context and vector ports directly. Its own ID
register also reports version 1.2.

```
               ┌──────────────────────────── nks_qrd ──────────────────────────┐
 channel AXIS ►│ load ─► step 0 ─► ... ─► step n-1 ─► form ─┬─► context buffer ├─► context ─► nks_top ─► LLR AXIS
               │ (checks,        (sorted MMSE-QR)           ├─► Q store        │               ▲
               │  block shift)                              └─► order buffer   ├─► order       │
 receive AXIS ►│ ring (binding) ─► apply (z = Q1^H y) ─► vector buffer         ├─► vector ─────┘
 APB4 ────────►│ registers                                                     │
               └───────────────────────────────────────────────────────────────┘
```

The second companion block, nks_dmrs, is an uplink DMRS channel and noise
estimator. It takes the received DMRS resource elements of a PUSCH
allocation and sends the engine one channel packet per resource block, in
the engine's channel format, with a report per allocation. Its ID register
reports version 1.2, its first release. The three blocks form one receive
chain on one clock and one reset:

```
                ┌───────── nks_dmrs ─────────┐           ┌── nks_qrd ──┐  context    ┌── nks_top ──┐
 job AXIS ────► │ job ─► seq                 │  channel  │             ├────────────►│             ├─► LLR AXIS
 sample AXIS ─► │ despread ─► noise ─►       ├──────────►│             │  vector     │             │
 APB4 ────────► │ smooth ─► out, registers   ├─► report  │             ├────────────►│             │
                └────────────────────────────┘           │             ├─► order     │             │
 receive AXIS ──────────────────────────────────────────►│             │             │             │
                                                         └─────────────┘             └─────────────┘
```

Inside the detector:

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

## Preprocessing engine features

- Two builds from one configuration struct, selected with the detector's
  build macro: large (4 layers, 8 receive antennas, 4 steps) and small
  (2 layers, 4 antennas, 2 steps), with the same ports.
- Per context: MMSE or zero forcing, sorting on or off, 1 to the build's
  layers and antennas, any mix of QPSK to 256-QAM, and any N0, zero
  included.
- Sorted modified Gram-Schmidt with the weakest layer first, one step unit per
  layer position, the MMSE lower block carried as extra rows of each column,
  and one block shift per context that brings the largest input component
  near full scale.
- An inverse square root from a seed table and two Newton steps, with no
  divider, which also gives the noise terms and the LLR scale.
- Every rounding is stated, so the RTL matches the C++ reference model beat
  for beat on all three outputs.
- Output in the detector's own formats: the real-valued R in symbol units at
  one exponent per context, the detector header with the modulations
  permuted and the noise-variance reciprocal and shift set from N0, and
  z = Q1^H y one complex row a cycle. An order beat per context tells the LLR
  consumer which channel layer sits at each detector position.
- A twelve-slot ring that binds vectors with the detector's rules, and three
  output order rules under which the detector binds every vector the same
  way. The protocol between the two rings is model-checked.
- Header and framing faults are forwarded as a detector packet that the
  detector poisons, and unmatched vectors and vectors of faulty contexts leave
  with zero z and their own tag.
- One context every 48 cycles and one vector every four cycles sustained,
  with fixed latencies, steps that never stall and credit-based admission.
- APB registers with enable, LLR fraction bits, sticky errors with an
  interrupt, status counters, identifier and build fields, described in
  [include/nks_qrd_regs.h](include/nks_qrd_regs.h).

The engine is specified in [doc/qrd_interface.rst](doc/qrd_interface.rst),
its units in [doc/qrd_architecture.rst](doc/qrd_architecture.rst), the check
of the protocol between the rings in
[doc/qrd_protocol.rst](doc/qrd_protocol.rst), and its tests in
[doc/qrd_test_plan.rst](doc/qrd_test_plan.rst). The engine and the detector
must share one reset.

## Channel and noise estimator features

- Two builds from one configuration struct, selected with the detector's
  build macro: large (4 layers, 8 receive antennas) and small (2 layers, 4
  antennas), with the same ports. Their packets match the engine's builds.
- PUSCH DMRS of configuration types 1 and 2, single and double symbol, any
  antenna ports of those types, mixed CDM groups with their own scrambling
  identity, n_SCID and lambda term, and allocations of 1 to 275 blocks
  anywhere up to common resource block 2473.
- Gold sequences from jumped generators: seven 31-bit states per job are
  moved to bit 1600 and to the allocation's first block by constant jump
  matrices in seven cycles, while the previous job streams.
- Descrambling by sign changes and adds, cover-code despreading, exact
  per-block sums and group energies, and exact non-negative residuals.
- H per block from the sums, unsmoothed or with a three-tap filter inside
  the job, scaled by a constant of type, duration and CDM groups without
  data, in the engine's units. N0 per block, over a three-block window, or
  the job's own value, from reciprocal tables with no divider. Every
  rounding is stated, so the RTL matches the C++ reference model beat for
  beat.
- Sample packets are paired with jobs by tag, so a missing or early TLAST, a
  skipped or orphan packet, or a tag change costs only the jobs involved.
  Blocks that were not received leave as poisoned packets that the engine
  and the detector poison in turn.
- One block every 24 cycles with fixed latency: blocks are admitted against
  channel credits and report entries, and nothing stalls after admission.
- APB registers with enable, sticky errors with an interrupt, status,
  saturating job, block and saturation counters, identifier and build
  fields, described in [include/nks_dmrs_regs.h](include/nks_dmrs_regs.h).

The estimator is specified in [doc/dmrs_interface.rst](doc/dmrs_interface.rst)
and its units in [doc/dmrs_architecture.rst](doc/dmrs_architecture.rst). Its
testbench is described in [dv/dmrs/README.rst](dv/dmrs/README.rst). The
estimator, the engine and the detector must share one reset.

## Running

`.ci/run` installs the packages that the checks use and then runs `make ci`.
Every step takes its parallel jobs from `nproc`, and each fails when it cannot
run. `make full` runs the same targets with the whole mutant table and every
proof to the depth of its own file. The tools
behind each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

| Target | What it does | `make ci` | `make full` |
|---|---|---|---|
| `lint` | Verilator `-Wall` and slang on both builds of each block (detector, engine, estimator) | all | all |
| `elab` | the synthesis tool's lint with latch, loop and driver checks, both builds of each block | all | all |
| `test` | the detector's model self-test, merge unit testbench, top-level tests of both builds under Verilator and the simulator of record and short performance runs; the engine's model self-test, inverse square root and step testbenches and top-level tests of both builds under both simulators; the chain of the engine feeding the detector, both builds; the estimator's model selftest, sequence unit testbench and top-level tests of both builds under both simulators; the chain of the estimator feeding the engine and the detector; each block's top, both builds, run event-driven in the simulator of record through resets held while the clock is stopped | the chain's small build under both simulators and its large build under the simulator of record | all, and the chain's large build under Verilator (`dmrs-chain-full`) |
| `coverage` | line and branch coverage of each block's RTL (at least 90 %) and every cover point of each test plan (detector, engine, estimator) | all | all |
| `formal` | SymbiYosys proofs of ordering, ownership, credits and progress in each block | all, the merge order to depth 16 | all, the merge order to depth 20 (`formal-full`) |
| `formal-sim` | the same properties as concurrent assertions, in chosen tests of each block under both simulators | all | all |
| `mutants` | drawn one-line RTL faults of `dv/mutants/mutants.tsv`, each applied to a copy | the rows of `dv/mutants/ci_rows.txt`, a control and a data row of each detector unit and one row of each engine and estimator unit and of expand | every row (`mutants-full`) |

The Verilator model of each build carries the coverage counters, the cover
points and the bound properties, so one model serves `test`, `coverage` and
`formal-sim`. The simulator's model carries the bound properties. Generated
C++ is compiled through ccache when it is installed, so each mutant
recompiles only the files that its change touches.

| Run | Result | Date |
|---|---|---|
| `make formal-full`, the proofs of `make full` beyond CI | passed for the detector and the engine, the merge order to depth 20 in 120 s; the estimator's proofs passed one by one at the depths of their files, and the whole target has not run since they were added | 2026-12-21 |
| `make mutants-full`, every row of the table | not run in full since the estimator's rows were added; the 16 estimator rows were run one by one (14 killed, M69 and M81 proved equivalent), M58 and M65 were proved equivalent, the other 15 engine rows were last run in full for release 1.1 (13 killed, 2 proved); of the 41 detector rows, the nine that had been retired while their lines still stood and the six on the context loader and ring were run on the current RTL (15 killed, M07 by a large-build line), and the other 26 were last run for release 1.0 (24 killed, 2 waived); the four expand rows (M11, M12, M66, M67) ran again on the current expand unit and were killed | 2026-12-21 |
| `.ci/run` on 2 cores (`taskset -c 0,1`, empty HOME, a clean clone) | passed in 33.6 minutes (2,013 s), with synthesis, layout, equivalence and gate-level runs on the other six cores for most of it; the requirement aims at half an hour (see the known issues) | 2026-12-21 |
| `.ci/run` on 8 cores, empty HOME, a clean clone | passed in 16.3 minutes (977 s) for release 1.1, with no other run on the machine; not run for 1.2 | 2026-12-21 |

`make synth` synthesizes both builds of each block (detector, engine and
estimator) and times setup at the slow corner and hold at the fast corner. `make pnr` lays out the small build of
each block (`make pnr-qrd-large` and `make pnr-dmrs-large` the large builds of
the companion blocks), `make eqcheck` proves the netlists equal to their RTL,
and `make gls`, `make gls-qrd` and `make gls-dmrs` run
the small-build netlists from an unknown state through resets, register
accesses and traffic. `make perf-ber`, `make perf-nmse` and `make perf-prune`
measure the detector's detection quality, and `make perf-qrd`,
`make perf-qrd-ber` and `make perf-qrd-llr` the engine's, and `make perf-dmrs`
and `make perf-dmrs-ber` the estimator's. `make model` checks
the protocol between the engine's ring and the detector's ring with Rumur
(Debian package `rumur`). All of these run outside CI. The tests are described
in [dv/tests/README.rst](dv/tests/README.rst), [dv/chain/README.rst](dv/chain/README.rst)
and the test plans [doc/test_plan.rst](doc/test_plan.rst) and
[doc/qrd_test_plan.rst](doc/qrd_test_plan.rst).

## Measured results

### Detector

The detector's synthesis, layout, equivalence and gate-level figures were
measured on the current RTL.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, large build | under 200 cycles | 190 cycles, fixed | `make test` (latency test) |
| Latency, small build | under 200 cycles | 74 cycles, fixed | `make test` (latency test) |
| Vector period, contexts sent ahead, 12 vectors a context, K max | 4 cycles | 4.000 cycles over 2,015 vectors, both builds | `make test` (throughput and churn_throughput tests) |
| Vector period, each context's first beat offered two cycles after the handshake of the previous context's last vector, 12 vectors a context, K 16 (large) or 8 (small), pruning off, output always ready | reported | 4.417 cycles (53 for each context of 12 vectors) large, 4.000 (48 for each context) small, every context from the third to the thirty-ninth | `make test` (throughput test with a serializing host) |
| BER gap to exhaustive ML at 1e-3, 4x4 16-QAM, K = 16, pruning off | at most 0.3 dB | 0.03 dB | `make perf-ber` |
| LLR NMSE, small build, 2x2 256-QAM, K = 8, 30 dB | at most -30 dB | -39.2 dB | `make perf-nmse` |
| LLR NMSE, large build, 4x4 64-QAM, K = 16, 24 dB | at most -30 dB | -41.0 dB | `make perf-nmse` |
| BER loss of the first alpha set at 1e-3 | at most 0.1 dB | 0.07 dB, no fallback | `make perf-prune` |
| Reduction in expansions, first alpha set | reported | 82.7 % | `make perf-prune` |
| Line and branch coverage | at least 90 % | 98.8 % of lines, 97.8 % of branches, every cover point hit | `make coverage` |
| Drawn one-line RTL faults caught | every one, at most two waived | 39 of 41 detector rows killed, 2 waived (M20, M26) | `make mutants-full` (rows run one by one, see below) |
| Worst setup slack at 480 MHz, slow corner, ideal clocks, large build | no negative slack | +32.2 ps (met, no failing endpoint) | `make synth-large` |
| Worst setup slack at 480 MHz, slow corner, ideal clocks, small build | no negative slack | +87.4 ps (met, no failing endpoint) | `make synth-small` |
| Worst hold slack, fast corner, ideal clocks, before layout | reported | -1.5 ps on the output buffer macro's write pins (300 endpoints large, 283 small) | `make synth` |
| Layout of the small build at 480 MHz | no negative setup or hold slack, no DRC violation | met after the clock tree and after routing (table below) | `make pnr` |
| Equivalence of RTL and netlist | each routed netlist proven | small build: the routed netlist proven in one job from reset (302 s); large build, which is not laid out: every module's own netlist proven (below) | `make eqcheck-routed-small`, `make eqcheck` |
| Gate-level test of the small-build netlist | passes from an unknown state | passed, 14,828 beats over three seeds, 0 errors | `make gls` |

Flip-flops by unit, from `make synth`:

| Unit | Large build | Small build |
|---|---|---|
| nks_ctx | 21,939 | 9,927 |
| nks_babai | 6,322 | 2,790 |
| nks_expand | 33,739 | 6,689 |
| nks_merge | 294,890 | 30,556 |
| nks_cancel | 13,752 | 2,058 |
| nks_llr | 7,021 | 3,983 |
| nks_out | 73 | 73 |
| total | 377,736 | 56,076 |

Layout of the small build at 480 MHz with the output buffer macro
(`make pnr-small`, part of `make pnr`):

| Figure | After clock tree synthesis | After routing |
|---|---|---|
| Worst setup slack, slow corner | +326.3 ps | +340.4 ps |
| Worst hold slack, slow corner | +26.8 ps | +36.3 ps |
| Worst setup slack, fast corner | +998.1 ps | +961.3 ps |
| Worst hold slack, fast corner | +12.0 ps | +14.9 ps |
| Router DRC violations, unrouted nets | | 0, 0 |
| Die area, utilization | | 90,632 um², 47.6 % |
| Standard cells, macros | | 287,158, 5 |
| Total power, slow corner, vectorless | | 65.6 mW |

The large build was laid out once with the same settings and stopped in
global placement at a 9 GB memory bound (`make pnr-large`, see the known
issues). `make eqcheck-routed-small` proves the routed small-build netlist
equal to its RTL in one job, with the output buffer macros compared at their
pins and both designs started from two cycles of reset (302 s). From
any power-up state, as the engine and the estimator are checked, the same
job gave no answer after 1,597 s. `make eqcheck` synthesizes each module
alone and proves it against its RTL: every point of the small build's 32
modules (92 s) and of the large build's 52 modules (132 s) was proven. The
gate-level test starts the small-build netlist from an unknown state, checks
every port through two resets, the second in mid-traffic, and matches the
reference model beat for beat with random valid and ready, header faults,
unmatched vectors and register accesses (`make gls`).

### Preprocessing engine

The engine's synthesis, layout, equivalence and gate-level figures were
measured on the RTL of release 1.1. Release 1.2 changes only the version
constant of its ID register and adds simulation assertions.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Rate, contexts sent ahead, 12 vectors a context | one context every 48 cycles, one vector every 4 | 48.000 and 4.000 cycles, both builds | `make test` (engine `rate` test) |
| Context latency, last channel beat to first context beat | at most 250 cycles, fixed | 178 cycles (large), 93 (small), fixed | `make test` (engine `latency` test) |
| Vector latency, handshake to z TVALID | at most 16 cycles, fixed | 12 cycles (large), 10 (small), fixed | `make test` (engine `latency` test) |
| Chain rate, engine feeding the detector, 12 vectors a context | 4.000 cycles a vector | 4.000 over 2,015 vectors, both builds, also with an order consumer that takes each order beat at its context's first LLR | `make test` (chain `rate` and `order_hold` tests) |
| R' NMSE against double-precision MMSE-SQRD with the same order, 0 to 30 dB | at most -40 dB | worst -72.5 dB (4x4 16-QAM), -66.9 dB (8x4 64-QAM) | `make perf-qrd` |
| z NMSE, same conditions | at most -40 dB | worst -54.7 dB (4x4, 0 dB), -63.2 dB (8x4, 0 dB) | `make perf-qrd` |
| Chain BER loss at 1e-3 against double-precision preprocessing, K = 16 | at most 0.1 dB | 0.001 dB (4x4 16-QAM), 0.000 dB (8x4 64-QAM) | `make perf-qrd-ber` |
| Gain of sorting over unsorted QR at 1e-3, K = 16 | reported | 0.020 dB (4x4), 0.001 dB (8x4) | `make perf-qrd-ber` |
| Layer order differing from double precision | reported | at most 3 of 20,000 contexts a point | `make perf-qrd` |
| LLR NMSE against exact max-log, 4x4 16-QAM, 10, 15, 20, 25 dB | reported | MMSE -4.2, -13.8, -23.3, -25.6 dB; zero forcing -2.5, -15.7, -28.6, -35.4 dB | `make perf-qrd-llr` |
| Inverse square root against the model over its input range | bit-exact | 704,260 inputs, every mantissa at both exponent parities, both simulators | `make test` (`qrd-rsqrt-test`) |
| Protocol between the two rings | no lost, duplicated or differently bound vector, no deadlock | no error in 3,150,527 states (two slots each) and 3,999,279 (three engine slots, two detector slots); each order rule and the eight-open limit removed gives its counterexample | `make model`, `make model-counterexamples` |
| Line and branch coverage | at least 90 % | 100.0 % of lines and 100.0 % of branches over both builds, every cover point of the test plan hit | `make coverage` |
| Drawn one-line RTL faults caught | every one caught or proved equivalent | 11 of 15 engine rows killed, 2 proved equivalent, 2 surviving (M58 and M65, believed equivalent, see the known issues) | `make mutants-full` |
| Worst setup slack at 480 MHz, slow corner, ideal clocks | no negative slack | +24.4 ps (large), +81.5 ps (small), no failing endpoint | `make synth-qrd-large`, `make synth-qrd-small` |
| Worst hold slack, fast corner, ideal clocks, before layout | reported | +11.3 ps (large), +23.8 ps (small) | `make synth` |
| Layout at 480 MHz | no negative setup or hold slack, no DRC violation | met in both builds (table below) | `make pnr-qrd-small`, `make pnr-qrd-large` |
| Equivalence of the routed netlist and the RTL | each routed netlist proven | large: proven in one job in 123 s; small: proven in one job in 55 s | `make eqcheck-qrd-large`, `make eqcheck-qrd-small` |
| Gate-level test of the small-build netlist | passes from an unknown state | passed, 1,765 beats over three seeds, every control output known after reset | `make gls-qrd` |

Flip-flops and multipliers by unit, from `make synth` (multipliers are
products of two variable operands, one for each part of a product that the
RTL splits):

| Unit | Large build | Small build |
|---|---|---|
| nks_qrd_regs | 62, 0 | 62, 0 |
| nks_qrd_load | 4,834, 19 | 2,905, 19 |
| nks_qrd_step (position 0, 1, 2, 3) | 8,653, 8,815, 8,974, 6,955; 52, 40, 28, 16 | 3,767, 2,828; 28, 16 |
| nks_qrd_form | 1,232, 26 | 997, 20 |
| Q store | macros | 3,600 flip-flops |
| nks_qrd_ring | 747, 0 | 490, 0 |
| nks_qrd_apply | 3,047, 64 | 1,740, 32 |
| nks_qrd_out | 7,466, 0 | 6,194, 0 |
| total | 50,786, 245 | 22,583, 115 |

Layout of the engine at 480 MHz, whole, power vectorless at the flow's default
switching activity:

| Figure | Small build (`make pnr-qrd-small`) | Large build (`make pnr-qrd-large`) |
|---|---|---|
| Worst setup slack, slow corner, after the clock tree and after routing | +322.4 ps, +348.8 ps | +221.5 ps, +375.8 ps |
| Worst hold slack, fast corner, after the clock tree and after routing | +16.9 ps, +17.5 ps | +14.9 ps, +19.1 ps |
| Router DRC violations, unrouted nets | 0, 0 | 0, 0 |
| Die area, utilization | 37,084 um², 47.5 % | 88,497 um², 47.9 % |
| Standard cells, macros | 120,599, 0 | 283,605, 5 (the Q store) |
| Total power, slow corner | 16.6 mW | 47.0 mW |

### Channel and noise estimator

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Rate, headers sent ahead, outputs ready, single and double symbol, jobs of 1, 2, 60 and mixed sizes up to 275 blocks | one block every 24 cycles | 24.000 cycles, every packet 24 cycles after the previous, both builds | `make test` (estimator `rate` tests) |
| Admission delay, last sample beat to admission | at most 8 cycles, fixed | 4 cycles by design (the sums' pipeline), within the port figure below | `make test` (estimator `latency` tests) |
| Admission to the first channel beat | at most 80 cycles, fixed | 73 cycles (large), 67 (small), within the port figure below | `make test` (estimator `latency` tests) |
| Last sample beat to the first channel beat, blocks paced at one per 24 cycles | fixed, at most 88 cycles | 77 cycles (large), 71 (small), the same for every block | `make test` (estimator `latency` tests) |
| Reports owed with the report port held | no report lost | at most 8 owed, admission resumes | `make test` (estimator `hold` tests) |
| Model against the bit-serial Gold generator | equal | 430 runs, both types, start blocks 0, 274, 2199, 2464 to 2473 and random | `make test` (`dmrs-model-test`) |
| Sequence unit against its testbench's bit-serial generator | equal | about 285,000 chunk checks over two seeds per build | `make test` (`dmrs-seq-test`) |
| Top-level tests against the model | every channel and report beat equal | 81 lines per build under Verilator and 12 under the simulator of record, all passing | `make test` (`dmrs-test`) |
| Layout at 480 MHz, whole, both builds | no negative setup or hold slack at either corner, no DRC violation | met in both builds (table below) | `make pnr-dmrs-small`, `make pnr-dmrs-large` |
| Equivalence of the routed netlist and the RTL | each routed netlist proven | small: proven in one job in 111 s; large: proven in one job in 90 s, both from any power-up state | `make eqcheck-dmrs-small`, `make eqcheck-dmrs-large` |
| Gate-level test of the small-build netlist | passes from an unknown state | passed, 1,984 channel and 493 report beats over three seeds, every control output known after reset | `make gls-dmrs` |
| Formal proofs on small harnesses (two queued jobs of one to three blocks) | proved to their stated depth | despread pairing and credits to depth 40, token order to 30, progress (admission within 8 cycles) to 40; output order to 24, report order to 20, progress to 24; 15 planted faults caught | `make formal` (CI depths 28, 29 and 30 for despread) |
| Chain rate, estimator feeding the engine and the detector, one data symbol of 12 vectors a block | 4.000 cycles a vector | 4.000 over 2,303 vectors (large), 2,327 (small), single symbol; 4.000 with double symbol | `make test` and `make full` (estimator chain `rate` tests) |
| H NMSE against the double-precision model, 0 to 30 dB, both types and durations, smoothing on and off, 4 x 8 and 2 x 4 | at most -40 dB | worst -66.2 dB (4 x 8, smoothing on, 0 dB) | `make perf-dmrs` |
| N0 NMSE against the double-precision model, same conditions | at most -30 dB | worst -100.4 dB | `make perf-dmrs` |
| Mean N0 on channels constant over each block, 0 to 30 dB | within 0.2 dB of the true N0 | -0.006 to +0.005 dB | `make perf-dmrs` |
| Spread of the per-block N0 | reported | 0.54 to 1.11 dB per block, 0.32 to 0.64 dB with the three-block window | `make perf-dmrs` |
| Chain BER loss at 1e-3 against the double-precision estimator, K = 16 | at most 0.1 dB | 0.000 dB (4x4 16-QAM, type 1 single symbol), 0.000 dB (8x4 64-QAM, type 2 double symbol) | `make perf-dmrs-ber` |
| Chain BER loss at 1e-3 against perfect knowledge of each block's mean channel and N0, 100 ns rms delay spread, with and without a 130 ns offset | reported | 0.74 to 4.78 dB over type, duration and smoothing, on 8x4 QPSK (table in [dv/dmrs/perf/README.rst](dv/dmrs/perf/README.rst)) | `make perf-dmrs-ber` |
| Worst setup slack at 480 MHz, slow corner, ideal clocks | no negative slack | +136.2 ps (large), +139.9 ps (small), no failing endpoint | `make synth-dmrs-large`, `make synth-dmrs-small` |
| Worst hold slack, fast corner, ideal clocks, before layout | reported | +13.8 ps (large), +28.2 ps (small) | `make synth` |

Flip-flops and multipliers by unit, from `make synth` (multipliers are
products of two variable operands, one for each part of a product that the
RTL splits; products by a constant are not counted):

| Unit | Large build | Small build |
|---|---|---|
| nks_dmrs_regs | 106, 0 | 106, 0 |
| nks_dmrs_job | 2,182, 3 | 2,126, 3 |
| nks_dmrs_seq | 453, 0 | 453, 0 |
| nks_dmrs_despread | 6,982, 16 | 3,450, 8 |
| nks_dmrs_noise | 3,213, 8 | 1,535, 2 |
| nks_dmrs_smooth | 5,793, 11 | 2,763, 11 |
| nks_dmrs_out | 4,538, 4 (channel buffer in two macros) | 5,858, 4 |
| total | 23,267, 42 | 16,291, 28 |

Layout of the estimator at 480 MHz, whole, power vectorless at the flow's
default switching activity:

| Figure | Small build (`make pnr-dmrs-small`) | Large build (`make pnr-dmrs-large`) |
|---|---|---|
| Worst setup slack, slow corner, after the clock tree and after routing | +313.2 ps, +319.3 ps | +283.4 ps, +318.7 ps |
| Worst hold slack, slow corner, after the clock tree and after routing | +26.4 ps, +44.9 ps | +30.6 ps, +48.2 ps |
| Worst setup slack, fast corner, after the clock tree and after routing | +927.2 ps, +932.2 ps | +986.6 ps, +985.8 ps |
| Worst hold slack, fast corner, after the clock tree and after routing | +13.9 ps, +20.0 ps | +12.5 ps, +10.8 ps |
| Router DRC violations, unrouted nets | 0, 0 | 0, 0 |
| Die area, utilization | 27,462 um², 47.8 % | 39,510 um², 48.0 % |
| Standard cells, macros | 89,153, 0 | 127,402, 2 (the channel buffer) |
| Total power, slow corner | 11.0 mW | 24.9 mW |

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
