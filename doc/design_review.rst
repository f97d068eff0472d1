Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was worked as a concrete case,
the plan was changed, and the change is now part of the specification or the
microarchitecture. A second reading of the plan added cases S1 to S3. The
last column says which test or run covers each row and whether it has run.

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
     - The threshold is floored at the Babai path's own partial distance, so
       the top level can never empty. Deeper levels still can.
     - Model self-test with a list emptied at a deeper level, and the
       top-level ``case`` test with aggressive pruning, which falls back
       bit-exact. ``make perf-prune`` measured a fallback rate of 0 % with
       the floor and 63.6 % without it. The BER loss target of the first
       alpha set is missed (see the known issues).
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
     - Only active diagonals are checked. A negative one is a fault and a
       zero one is raised to one grid step.
     - Top-level tests with fewer layers than the build, and the directed
       header-fault test with zero active and negative inactive diagonals.
   * - DR8
     - With R_kk near full scale, ``8 R_kk^2`` saturated at 24 bits and the
       lower side's first difference came out small, so a far child ranked
       as near.
     - high
     - Squares, ``8 rg^2`` and differences are held at one above the metric
       maximum instead of being cut to 24 bits, and only metric sums
       saturate.
     - Expand unit checks at full-scale rg, and the top-level test
       ``full_scale_diagonal`` with K up to the build's K max.
   * - DR9
     - The ring tables were missing from the storage budget, and four expand
       engines, cancel and Babai read one level's tables in the same cycle.
     - medium
     - Tables per row in flip-flops, and every stage latches its vector's
       slice when the vector starts.
     - The ``throughput`` test at the build's K max, with contexts changing
       every 12 vectors, and ``make synth`` of the large build.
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
     - Sixteen subtractors form every difference and their signs split the
       two sides.
     - ``make synth`` of the large build. The expand paths meet the clock
       with ideal clocks before layout.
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
     - After closing stale slots the binding rules are applied again, so the
       vector waits while the match is loading.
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
