Test plan
=========

The detector is verified at the top level by the C++ harness, which drives
every port with random valid and ready and compares every LLR beat bit for
bit with the reference model, and at the unit level by the merge testbench.
Concurrent assertions in the RTL check handshakes, the ring, credits and the
frontier order in every run. The tests, their options and the test list are
described in ``dv/tests/README.rst``.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Test or check
     - Cover points
   * - Register reset values, access, strobes and ``pslverr``
     - regs_reset, regs_access
     - apb_at_release
   * - Context loading, per-row tables and the threshold coefficient
     - traffic (all styles), case, bit-exact against the model
     - pruning_on, fewer_layers, mixed_modulations, the modulation points
   * - Binding in allocation order, ring wrap and slot release
     - traffic with ``+random_vpc`` and slow context valid, status_discard,
       ring assertions
     - ring_full
   * - Stale and unmatched vectors, header and framing faults
     - err_header, err_framing, bind_lost_context, bind_lost_tlast,
       bind_mismatch, bind_early, stale_ring, stale_slow_context, regs_err
     - stale_closed, unmatched_vector, error_llr
   * - Admission spacing, credits and order under backpressure
     - traffic with ``+llr_ready`` and ``+ready_burst``, throughput, top-level
       scoreboard assertions
     - credits_exhausted, llr_stalled
   * - Babai pre-pass, thresholds and pruning
     - traffic with ``+prune``, case on the aggressive set, fallback rate
       limit in the fewer-layers case
     - threshold_cut, fallback_llr
   * - K-best selection, candidate order and ties
     - merge testbench (normal, ties, exhaust, sparse, pass-through, mixed),
       traffic at K from 1 to K max bit-exact against the model, ties,
       qpsk_full_k
     - tie_between_parents, the K classes, k_above_qpsk_children
   * - Saturating metrics and saturated order
     - merge testbench saturate scenario, traffic with ``+style=full`` and
       ``+style=tiny``, saturated_order, near_zero_diagonal,
       full_scale_diagonal
     - saturated_survivor, saturated_llr
   * - LLRs, labels, clip, fallback and saturation flags
     - traffic against the model, case with ``+max_ber=0`` for the labels
     - fallback_llr, saturated_llr
   * - Latency under 200 cycles and one vector every four cycles
     - latency, throughput, both also at K max
     - none
   * - Reset under traffic and the first edge after reset
     - reset_traffic, regs_reset, reset_stopped_clock
     - reset_in_traffic, apb_at_release
   * - Resets with the clock stopped, in an event-driven run with every
       RTL assertion and bound property on
     - reset-event-large and reset-event-small (``dv/reset``): at power-up,
       after idle edges and after an LLR beat taken at the last edge, low
       ready and valid outputs in reset, ``pready`` low at E0 and high
       after it, the ID read set up at E0, STATUS, and the beat before and
       after the reset against the specification and the symbols sent
     - none
   * - Context changes at full rate, contexts ahead, just in time, late and faulty
     - context_churn, churn_throughput
     - ring_full
   * - Enable cleared under traffic
     - enable_toggle
     - none

Cover points
------------

The cover points are ``cover property`` statements in bind modules under
``dv/coverage/``, so the RTL carries none of them. Every point must be hit at
least once in each run set in which it exists: the large build, the small
build and, for the merge points, the merge testbench. A point counts once per
cycle in which it holds.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Point
     - Bound to
     - Condition
   * - saturated_llr
     - nks_top
     - an LLR beat is accepted with the saturated flag
   * - fallback_llr
     - nks_top
     - an LLR beat is accepted with the fallback flag, so a list emptied
   * - error_llr
     - nks_top
     - an LLR beat is accepted with the error flag
   * - llr_stalled
     - nks_top
     - ``llr_tvalid`` is high while ``llr_tready`` is low
   * - reset_in_traffic
     - nks_top
     - ``rst_n`` is asserted while vectors are in flight
   * - apb_at_release
     - nks_top
     - an APB access phase falls on the first edge after reset
   * - ring_full
     - nks_ctx_load
     - a first header beat waits because the next slot in ring order is not
       FREE
   * - raised_diagonal
     - nks_ctx_load
     - an active diagonal from 0 to 15 is loaded and raised to 16
   * - credits_exhausted
     - nks_admit
     - a vector waits at the head of the input buffer with no credit left
   * - stale_closed
     - nks_admit
     - binding rule 3 closes older slots as stale
   * - unmatched_vector
     - nks_admit
     - a vector is admitted by binding rule 4
   * - k_one, k_two
     - nks_admit
     - a vector binds to a sound context with K = 1 or K = 2
   * - k_up_to_half, k_above_half, k_max
     - nks_admit
     - K from 3 to half of K max, above half and below K max, and K max
   * - k_above_qpsk_children
     - nks_admit
     - K is above 2 and an active layer is QPSK
   * - fewer_layers, mixed_modulations, pruning_on
     - nks_admit
     - fewer active layers than the build has, active layers of different
       modulations, pruning on
   * - layerL_qpsk to layerL_qam256
     - nks_admit
     - a vector binds with layer L active at that modulation, for every layer
       of the build
   * - tie_between_parents
     - nks_merge_bank
     - a survivor leaves while the next frontier entry, from another parent,
       has the same unsaturated metric
   * - saturated_survivor
     - nks_merge_bank
     - a survivor with a saturated metric leaves
   * - crosses_saturation
     - nks_merge_bank
     - a parent's retiring child is unsaturated and its next child on the
       frontier is saturated
   * - saturated_order
     - nks_merge_bank
     - a parent emits a child in saturated order, from its symbol counter
   * - threshold_cut
     - nks_merge_bank
     - a list position within K is left empty because the head metric
       exceeds the threshold

Coverage
--------

``make coverage`` builds both builds of the top-level testbench and the four
configurations of the merge testbench under Verilator with line coverage,
which includes its branch points, and with the cover points. It runs the
Verilator lines of the test list and the merge testbench seeds, merges the
data and reports each RTL file and the total. Lines and branches are counted
over the union of all runs, and a branch is each outcome of an ``if``, an
``else``, a ``case`` item or a conditional operator. The target fails when
line or branch coverage of the RTL is below 90%, when a cover point is unhit,
or when a tool is missing, a test fails or a data line cannot be read.

Exclusions are kept in ``dv/coverage/exclusions``, one entry a line with the
file, the lines, the kind (line, branch or all) and the reason. Only code that
no legal stimulus can reach, or that is not part of the design, may be
excluded. An entry that matches nothing fails the target. The report, the
unhit lines and annotated sources are written to ``build/coverage/``.
