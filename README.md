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

The test command, also run by CI, is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on both builds), `elab` (the
synthesis tool's lint with latch, loop and driver checks on both builds) and
`test` (the reference model self-test, the merge unit testbench, and the
top-level tests of both builds under Verilator and the simulator of record).
`.ci/run` installs what the tests need and then calls `make ci`. `make synth`
synthesizes the large build at the slow corner and runs outside CI. The tools
behind each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, large build | under 200 cycles | 190 cycles | `make test` (latency test) |
| Latency, small build | under 200 cycles | 74 cycles | `make test` (latency test) |
| Vector period, contexts sent ahead | 4 cycles | 4.000 cycles | `make test` (throughput test) |

Tests so far run at K = 1 and 2 only. The figures not listed here (BER
against ML, LLR NMSE, pruning loss, timing at 480 MHz) have not been
measured yet.

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
