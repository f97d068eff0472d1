Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was worked as a concrete case,
the plan was changed, and the change is now part of the specification or the
microarchitecture. A second reading of the plan added cases S1 to S3. The
change to exact residual metrics, the threshold floor, slot announcement and
merge payloads was reviewed the same way and added DR14 to DR16. The last
column says which test or run covers each row and whether it has run.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A two-layer context on the large build computed the threshold fraction
       from the build's eight levels, so the last level kept only 0.65 C and
       dropped the Babai path. Nearly every vector fell back.
     - high
     - The fraction is ``i/2n`` with ``i`` the active depth, from a table
       indexed by depth and layers and exact at ``i = 2n``.
     - Top-level ``case`` tests with fewer layers than the build at 30 dB
       with pruning on, bit-exact against the model, which fail above 1 %
       fallbacks or on any hard-bit error. None fell back.
   * - DR2
     - A 256-QAM parent at K = 16 with children -11, -13 and -15 saturated.
       The two-head compare emitted them as -11, -13, -15 against the tie
       rule's -15, -13, -11, so ranks at the next level differed from the
       model.
     - medium
     - Each parent switches to a symbol counter once both remaining heads
       are saturated and emits the rest in ascending symbol order.
     - Merge testbench saturated-children cases, and the top-level test
       ``saturated_order`` at the build's K max. A 256-QAM top level at
       K = 16 cannot show this order at the ports, because the first
       parent's children fill the next list, so the test checks it on lower
       rows.
   * - DR3
     - A plain reflected Gray code over ascending points is the complement of
       the NR labels, so every LLR sign would have been inverted.
     - medium
     - Labels are the complement of the reflected Gray code of the ascending
       index, sign bit first, with I and Q bits alternating.
     - Model self-test against the label table, and every top-level test
       compares LLR bytes and hard bits with the model.
   * - DR4
     - The literal threshold with the Babai C and the first alpha set drops
       every top-level child whenever the first squared error exceeds 0.2 C,
       for about a quarter of vectors at any SNR.
     - high
     - The threshold is floored halfway between the Babai path's own
       partial distance and C, so the top level can never empty. Deeper
       levels still can.
     - The top-level test ``deep_fallback`` on both builds, where pruned
       contexts empty a deeper level and fall back bit-exact. The floor
       study of ``make perf-floors`` (model) gives 63.6 % fallbacks with no
       floor, 0.39 dB loss with the floor at the partial distance and
       0.07 dB with the chosen floor. ``make perf-prune`` measures the RTL.
   * - DR5
     - Binding by the oldest open slot with the vector's tag waits forever
       after a lost context packet, and after a lost vector TLAST binds every
       later vector one context off.
     - high
     - Vectors bind in allocation order with the tag as a check. Stale slots
       close on a younger match, and a vector with no match leaves as an
       error vector.
     - Directed tests on both builds, bit-exact against the model: a lost
       context packet, a lost vector TLAST, tag mismatches with and without
       a younger match, and vectors before any context.
   * - DR6
     - An LLR clip of 0 leaves the range ``[1, 0]`` empty, and a clip of 200
       leaves the 8-bit field with the wrong sign.
     - medium
     - A clip outside 1 to 127 is a header fault and poisons the context.
     - Directed header-fault test on both builds with clip 0, 128 and 255.
   * - DR7
     - A two-layer context on the large build carries zero inactive
       diagonals, which the non-positive diagonal check poisoned.
     - high
     - Only active diagonals are checked. A negative one is a fault, and
       one below 16, zero included, is raised to 16.
     - Top-level tests with fewer layers than the build, and the directed
       header-fault test with zero active and negative inactive diagonals.
   * - DR8
     - With R_kk near full scale, ``8 R_kk^2`` saturated at 24 bits and the
       lower side's first difference came out small, so a far child ranked
       as near.
     - high
     - ``8 r^2`` is exact in the tables, differences are formed at full
       width before any clamp, and only sums of non-negative terms saturate
       (see also DR15).
     - The top-level test ``full_scale_diagonal`` with K up to the build's
       K max, with b one LSB above a point, on both builds.
   * - DR9
     - The ring tables were missing from the storage budget, and four expand
       engines, cancel and Babai read one level's tables in the same cycle.
     - medium
     - Tables per row in flip-flops. Every pipeline stage latches its
       vector's slice from a slot announcement one cycle before the vector's
       first slot, and no stage reads a table on a slot's path.
     - The ``throughput`` and ``churn_throughput`` tests at the build's K
       max with contexts changing every 12 vectors, ``context_churn`` with
       contexts changing every 1, 2, 3 and 12 vectors and at random timing,
       the announcement and latch assertions in every top-level test, and
       ``make synth`` of the large build.
   * - DR10
     - With a two-cycle Babai level, level 1's bank held the root for 33
       cycles against a 32-cycle reuse period, so vector n+8 overwrote it.
     - high
     - Level 1 has a one-entry frontier per bank and takes its token from
       the Babai unit after the root.
     - Merge testbench with the late token, and back-to-back top-level
       traffic with assertions on.
   * - DR11
     - Expand's first stage as compare, select, mux and subtract took about
       2.65 ns against 2.08 ns.
     - medium
     - Sixteen subtractors form every difference, and sixteen comparators
       built from 4-bit group compares split the two sides in parallel, so
       the head select does not wait on a carry chain.
     - ``make synth`` of the large build, whose expand paths meet the clock
       with ideal clocks before layout, and the expand assertions that the
       comparators agree with the subtractor signs in every top-level test.
   * - DR12
     - The finalizer's 32 multipliers were not counted, and five cycles were
       too few with shared ones.
     - medium
     - Eight multipliers shared over the four-cycle window, and a latency
       budget of 190 cycles.
     - Fixed-latency check on every top-level test (190 cycles in the large
       build), and ``make synth``, where the LLR unit meets the clock.
   * - DR13
     - A slot opening 35 cycles after its first beat costs 31 cycles per
       context when the host sends each context after the previous one's
       vectors.
     - medium
     - Multiples are built by shifted adds as beats arrive, and a slot opens
       soon after its last beat. Throughput is stated with contexts sent
       ahead.
     - The ``throughput`` test with contexts ahead, at K = 2 and at the
       build's K max, and with a serializing host, whose rate is reported
       only.
   * - S1
     - A slot closed as stale with no vector in flight is never freed, and
       the ring stops once allocation comes back to it.
     - high
     - A slot frees when it is closed, its packet has ended and no vector
       bound to it is in flight, including a slot closed with none.
     - Directed test on both builds with stale slots that never had a vector
       and whose vectors were all written, followed by twenty more contexts,
       among them a full ring that waits on a stale close.
   * - S2
     - Stale recovery could bind a vector to a younger slot that is still
       loading, so the search used the previous context's tables.
     - high
     - A vector binds at its handshake, also to a slot that is still
       loading, and waits in the input buffer until that slot is loaded.
     - Directed test on both builds with a lost TLAST followed by a slowly
       sent context whose vector waits at the head from its first, second or
       second-to-last beat.
   * - S3
     - When every child saturates, the Babai path as the nearest point and
       as the search's first child differ, and the LLR of a bit changes
       between the counter-hypothesis and the clip value.
     - medium
     - The Babai path is always the nearest point, with midpoints to the
       lower symbol, also under saturation.
     - Model self-test of the saturated QPSK case, and the top-level tests
       ``saturated_order`` and ``near_zero_diagonal``.
   * - DR14
     - 16-QAM with the diagonal raised to 1, b = 0 and K = 2: the squares
       1, 1, 9 and 9 all floor to metric 0, so the required order keeps -3
       and -1 where zig-zag keeps -1 and +1. QPSK with R_kk = 4 and b = 1
       flips its order the same way.
     - high
     - An active diagonal below 16, zero included, is raised to 16. Two
       different squares of one parent then differ by at least 64 and never
       share a metric.
     - The top-level test ``raised_diagonal`` on both builds (R_kk = 0, 1, 4,
       15 and 16 with b near zero and on a midpoint, and both cases above),
       bit-exact against the model, and the model self-test.
   * - DR15
     - 16-QAM, R_kk = 12,000 and z = -12,000: with ``8 R_kk^2`` saturated at
       30 bits the lower side's first difference is clamped, so -3 swaps
       rank with +1. At R_kk = 16,000 and b = -15,999 the third child gets
       778,216 instead of 16,001,000 and ranks as near.
     - high
     - ``8 R_kk^2`` is exact in the tables, first differences are formed at
       full signed width from unsaturated squares and clamped only after,
       and saturation applies only to sums of non-negative terms.
     - The top-level test ``large_diagonal`` on both builds (R_kk = 12,000,
       16,000 and 16,383 with b on and beside a point), the merge testbench
       at the same values, and the model self-test.
   * - DR16
     - 64-QAM, R_kk = 100 and b = -97: the lower side has e = 3, 203 and 403,
       so metrics 0, 643 and 2,537, but adding ``floor(difference / 64)`` to
       the previous metric gives 2,536 for the third child.
     - high
     - Each side carries the wide sum ``parent * 64 + e^2`` and the child's
       metric is that sum shifted down, so no floor is ever added.
     - The top-level test ``side_residual`` on both builds, which also checks
       the LLR against the metric 2,537, the merge testbench case with the
       same numbers, and random full-K tests at 16-QAM and above.

Preprocessing engine
--------------------

The plan of the preprocessing engine was given, with the requirements and the
detector's interface specification, to one reviewer, who worked concrete
cases through the engine and into the detector. The plan was fixed for each
finding. The protocol check of the two rings, run before the ring and output
RTL was written, added P6.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PR1
     - Slot A (tag 5) is open in the engine. The first channel beat of
       context C (tag 7) and vector v (tag 7) are accepted at the same edge,
       so the engine does not see C and sends v as unmatched. C overtakes v
       while the detector's vector input is held, the detector closes A as
       stale and detects v against C, and a TLAST on v closes C too.
     - high
     - A context whose first beat was accepted in the same cycle as an
       unmatched vector's handshake, or later, leaves after that vector.
     - ``make model`` (counterexamples ``no-hold`` and ``hold-later-only``
       without the rule, no error with it), the engine's ``same_cycle`` and
       ``bind_churn`` tests, and the chain's ``same_cycle`` tests with the
       detector's vector input held, both builds.
   * - PR2
     - The engine alone is reset with eight detector slots open. The
       restarted tag-0 context waits for a detector slot that only a vector
       can free, and its vectors wait for it. With fewer slots open, new
       vectors bind to the detector's old tag-0 slot with no error.
     - high
     - The engine and the detector share one reset, as the engine's
       specification states.
     - The chain's ``reset_traffic`` tests: both blocks reset in mid-traffic,
       then traffic bit-exact against freshly reset models.
   * - PR3
     - One 16-QAM layer, h = 1, N0 = 0.1 and y on the inner and outer
       boundary: exact max-log gives 0 for the amplitude bit, but the MMSE
       metric gives 0.8 nat towards the inner point, because it adds
       ``N0 |x|^2``.
     - medium
     - The specification states that MMSE mode gives max-log LLRs of the
       regularized metric, and zero forcing remains a mode.
     - ``make perf-qrd-llr``: LLR error of both modes against exact max-log
       on 4x4 16-QAM.
   * - PR4
     - At a 300-cycle context latency a slot lives about 385 cycles, but eight
       slots at one context every 48 cycles cover 384, so every context
       stalls and the chain misses four cycles a vector.
     - medium
     - Context latency at most 250 cycles and twelve slots.
     - The engine's ``latency`` tests (178 cycles large, 93 small) and
       ``rate`` tests, and the chain's ``rate`` tests at 12 vectors a
       context.
   * - PR5
     - Context credits returned only when both the packet and the order beat
       had left. An LLR consumer that takes order beat k at context k's first
       LLR holds each credit about 200 cycles longer, and four credits give
       about 8.9 cycles a vector.
     - medium
     - The order beat has its own 32-entry buffer outside the context
       credits.
     - The engine's ``order_hold`` tests and the chain's ``order_hold`` tests,
       whose order consumer takes each beat at its context's first LLR, at
       full rate.
   * - P6
     - Eight contexts are open in the detector, none closed by a vector, and
       a ninth is open in the engine, which has twelve slots. A vector with
       the ninth tag binds to it in the engine and closes the eight as
       stale, but the detector cannot take the ninth context, so the vector
       and everything behind it wait forever.
     - high
     - The first beat of a channel packet also waits while eight engine
       slots are open, so the vector is unmatched in both blocks.
     - ``make model`` (counterexample ``no-open-limit`` without the rule, no
       error with it at three engine slots against two), the engine's and
       the chain's ``nine_open`` tests.

Channel and noise estimator
---------------------------

The plan of the channel and noise estimator was given, with the requirements
and the engine's channel-port specification, to a reviewer who worked jobs
through the units and into the engine's port. The DMRS rules, the integer
widths and the packet format were found to agree. The plan was fixed for the
five findings below before the specification was written. The tests named
are in the estimator's test list and ran on both builds under Verilator and
the simulator of record.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - ER1
     - One-block jobs A to D (tags 10 to 13), and A's sample packet misses
       TLAST. Pairing by order discards B's packet as A's tail, B takes C's
       packet, every later job is poisoned, and the last job waits for a
       packet forever. An early TLAST in block 5 also left block 4 filtered
       with block 5's partial sums.
     - high
     - Sample packets are paired by TUSER and end at the job's beat count.
       Later beats with the same tag are discarded, a first beat that matches
       a younger waiting job closes the older ones as framing-faulty, and one
       that matches none is an orphan. The last complete block before a
       framing fault is the job's last for the filter and the N0 window.
     - ``scenario`` tests ``sample_last_missing`` (the case itself first),
       ``sample_last_early`` (block 5 of 8 with the filter and the window),
       ``sample_skipped``, ``orphans``, ``tag_change`` and ``fault_mix``,
       each followed by good jobs, bit-exact against the model.
   * - ER2
     - Three-tap smoothing, a two-block job and then a one-block job at full
       rate. Both packets of the first job became formable in one window, and
       moving one collided with the next job's packet, so every later packet
       slipped.
     - high
     - Residuals are formed in the admission window and every packet two
       windows after admission, one packet per window, and windows follow
       every 24 cycles while work is in flight.
     - ``scenario`` tests ``short_jobs_rate`` and ``job_sizes`` (1, 2 and
       275 blocks mixing smoothing and N0 modes), ``rate`` tests that
       require every packet to follow the previous one by exactly 24 cycles,
       and ``latency`` tests that require the same latency for every block.
   * - ER3
     - Type 1 single-symbol DMRS at one beat a cycle: blocks arrive every 12
       cycles and wait up to 33 cycles for admission, so a latency of 64
       cycles from the last beat could not hold and was not fixed.
     - high
     - Latency is stated from admission (at most 80 cycles, fixed), with a
       separate admission delay of at most 8 cycles when the previous
       admission is 24 cycles back.
     - ``latency`` tests with input paced at one block per 24 cycles (77
       cycles large, 71 small, the same for every block) and at full input
       rate (packets still 24 cycles apart).
   * - ER4
     - A 273-block carrier 4 blocks above point A, allocation of its top 10
       blocks: first common block 267, and ``start + count = 277 > 275``
       gave a header fault, though common block indices run to 2473.
     - high
     - First block 0 to 2473, count 1 to 275, ``start + count <= 2474``, and
       jump matrices for twelve bits of block offset.
     - ``scenario`` test ``common_blocks`` (blocks 0, 274, 2199 and 2464 to
       2473) bit-exact against the model, the model selftest's check of its
       sequence against a bit-serial generator at the same blocks, and the
       sequence unit's testbench against its own bit-serial generator.
   * - ER5
     - Report port held, channel port ready, one-block jobs back to back.
       Once the report buffer was full the next report had nowhere to go,
       since admission checked only channel credits, and header-faulted jobs
       need report entries too.
     - high
     - A job's first block is admitted, and a header-faulted job's token,
       only against a free report entry, reserved like a channel credit.
     - ``hold`` tests with the report port held for long stretches under
       one-block and header-faulted jobs, and ``scenario`` test
       ``report_hold``: no report lost, at most eight owed, admission
       resumes.
