nks_qrd test plan
=================

The engine is verified at the top level by its C++ harness, which drives the
channel, receive and APB ports with random valid and ready and compares every
beat of the context, vector and order outputs bit for bit with the reference
model. The model is written from the nks_qrd interface specification and is
checked on its own by its selftest. Two units have testbenches of their own:
``nks_qrd_rsqrt`` is compared with the model on every mantissa at both
exponent parities, the small and power-of-two inputs and random inputs, and
``nks_qrd_step`` runs one step per layer position against the model's steps.
Concurrent assertions in the RTL check the handshakes, the ring, the credits,
the fixed schedules and the value ranges in every run. The protocol between
the engine's ring and the detector's ring is model-checked outside CI
(``make model``).

The top-level tests are listed in ``dv/qrd/tests/tests.list``, one line per
build, test, seed and options. Both builds run every test under Verilator,
and a subset also runs under the simulator of record.

Every test ends once its traffic has drained. The harness then compares ERR,
the counters and ``irq`` with the model and reads STATUS. A context that no
vector closed stays open and keeps its slot, which is a normal end state, and
the open contexts are always the youngest ones. With N of them open, STATUS
must read 0x0010400C with N fewer free slots and with ``busy`` set when N is
above zero. The harness then sends one vector with TLAST and the tag of each
open context, oldest first. Each must bind to its own context without a stale
or unmatched bind, and STATUS must then read 0x0010400C. With
``+open_at_end=N`` the last N contexts of traffic and reset_traffic get no
vector, for N from 0 to 8.

reset_stopped_clock holds ``rst_n`` low while ``clk`` stays low with no
rising edge for three periods (``+stopped_periods``), and releases it while
``clk`` is still low. The first reset starts at time zero. The later ones
alternate between a reset with beats in flight and one a few idle cycles after
every output has drained. At time zero the harness takes ``rst_n`` from high to
low before any time has passed, because a two-state model runs an
asynchronous reset only on an edge of ``rst_n``.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Test or check
     - Cover points
   * - Register reset values, access, strobes, ``pslverr``, ERR, IRQ_MASK
       and the counters with their clear
     - regs_reset, regs_access, counter_saturation
     - apb_at_release, counter_at_limit
   * - Channel packet loading, block shift and noise terms
     - traffic with every channel and noise style, case, shape (identity,
       diagonal, extreme, n0_zero, n0_max), rsqrt testbench
     - block_shift_zero, block_shift_max, mmse_d0_zero, noise_exponent_min,
       noise_exponent_max
   * - Sorted Gram-Schmidt, pivot order and rank-deficient pivots
     - shape (rank, zero_column, ties, sort_off, fewer, mmse_wide), case on
       zero-forcing and unsorted channels, step testbench
     - pivot_tie, sort_off, deficient_position0 to deficient_position3
   * - Output exponent, detector packet and LLR scale
     - traffic with ``+llr_frac``, shape (clamp, n0_zero, n0_max), case
     - output_exponent_zero, nvr_noise_zero, shift_clamped_low,
       shift_clamped_high
   * - Vector path, rounding and saturation of z
     - traffic with ``+style=full``, case, counter_saturation
     - z_saturated_high, z_saturated_low
   * - Binding in allocation order, stale and unmatched vectors
     - bind_churn, traffic with contexts without vectors (``+vpc=0:2``),
       ring assertions
     - bind_oldest, stale_several_closed, unmatched_bind
   * - Contexts still open at the end of a test, STATUS with allocated slots
     - traffic and reset_traffic with ``+open_at_end``, up to eight open
     - eight_open
   * - Allocation in ring order and the limit of eight open slots
     - nine_open, traffic with contexts without vectors under a slow context
       port
     - eight_open, next_slot_busy
   * - Output order, with contexts held behind unmatched vectors
     - same_cycle, bind_churn, the harness's order checks, output assertions
     - unmatched_with_allocation, barrier_holds_context
   * - Header and framing faults
     - err_header, err_framing, latency with ``+faults``
     - header_fault, tlast_early, tlast_missing, framing_discard,
       faulty_context_vector
   * - Admission, credits and buffers under backpressure
     - traffic with ``+ctx_ready``, ``+vec_ready``, ``+ord_ready`` and
       ``+ready_burst``, order_hold, bind_churn under each output's
       backpressure
     - loader_full_waits, admit_held_by_spacing,
       admit_held_by_context_credits, admit_held_by_order_credits,
       receive_full, context_stalled_full, vector_stalled_full,
       order_stalled_full
   * - Rate and fixed latency
     - rate, latency
     - none
   * - Reset in mid-traffic and the first cycle after reset
     - reset_traffic, first_cycle, regs_reset
     - reset_with_received, reset_with_loaded, reset_with_contexts,
       reset_with_vectors, reset_with_orders, apb_at_release
   * - Reset held with the clock stopped, from time zero and in mid-traffic
       with beats in flight or after the outputs have drained, released while
       ``clk`` is low, then an APB access set up at E0 and checked traffic
     - reset_stopped_clock
     - none
   * - Reset held with the clock stopped, from time zero, after about twenty
       idle edges and after an output transfer at the last edge before it (the
       last beat of a context packet, a vector beat or an order beat), run in
       the event-driven simulator with the RTL's assertions and the bound
       properties. ``pready`` is low at E0 and high after it, a read set up at
       E0 returns its reset value, and the traffic after each reset is
       compared with the model
     - ``dv/qrd/reset/nks_qrd_reset_tb.sv`` (``qrd-reset-event-large``,
       ``qrd-reset-event-small``)
     - none
   * - Enable cleared under traffic
     - traffic and reset_traffic with ``+enable_toggles``
     - none

Cover points
------------

The cover points are ``cover property`` statements in the bind modules
``dv/coverage/nks_qrd_cover_*.sv``, so the RTL carries none of them. They are
bound into the Verilator models of the top-level testbench only. Every point
must be hit at least once in each build in which it exists. A point counts
once per cycle in which it holds, summed over the instances of its unit.
"Formed" below means that the former starts the detector packet of a context
without a fault.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Point
     - Bound to
     - Condition
   * - reset_with_received
     - nks_qrd_top
     - ``rst_n`` is asserted while the receive buffer holds a vector
   * - reset_with_loaded
     - nks_qrd_top
     - ``rst_n`` is asserted while the loader holds a context
   * - reset_with_contexts, reset_with_vectors, reset_with_orders
     - nks_qrd_top
     - ``rst_n`` is asserted while that output buffer or its port holds a
       beat
   * - apb_at_release
     - nks_qrd_top
     - an APB access phase spans the first edge after reset
   * - counter_at_limit
     - nks_qrd_top
     - an event meets its counter at 0xFFFF
   * - loader_full_waits
     - nks_qrd_load
     - a first header beat waits because both context buffers of the loader
       are full
   * - admit_held_by_spacing
     - nks_qrd_load
     - a complete context waits for the 48-cycle spacing
   * - admit_held_by_context_credits
     - nks_qrd_load
     - a complete context waits, after the spacing, for room for its detector
       packet (large build only)
   * - admit_held_by_order_credits
     - nks_qrd_load
     - a complete context waits, after the spacing, for an order buffer entry
   * - header_fault
     - nks_qrd_load
     - a header fault is shown at header beat 0
   * - tlast_early, tlast_missing
     - nks_qrd_load
     - TLAST comes before the last beat, or is missing on it
   * - framing_discard
     - nks_qrd_load
     - a beat after a missing TLAST is discarded
   * - block_shift_zero, block_shift_max
     - nks_qrd_load
     - a sound context gets the block shift 0, or 15
   * - mmse_d0_zero
     - nks_qrd_load
     - a sound context with mmse set gets ``d0 = 0``
   * - noise_exponent_min, noise_exponent_max
     - nks_qrd_load
     - a nonzero N0 code gives the noise exponent 1, or 16
   * - pivot_tie
     - nks_qrd_step
     - with sort set, another remaining column has the pivot's norm
   * - deficient_position0 to deficient_position3
     - nks_qrd_form
     - a formed context has a rank-deficient pivot at that position, for
       every position of the build
   * - sort_off
     - nks_qrd_form
     - a formed context has sort clear and more than one layer
   * - output_exponent_zero
     - nks_qrd_form
     - a formed context has the output exponent 0
   * - nvr_noise_zero
     - nks_qrd_form
     - a formed context has N0 = 0, so nvr is 65535 and shift 0
   * - shift_clamped_low, shift_clamped_high
     - nks_qrd_form
     - a formed context with N0 above zero has an LLR shift below 0, or
       above 63
   * - bind_oldest
     - nks_qrd_ring
     - a vector binds to the oldest open slot (binding rule 2)
   * - stale_several_closed
     - nks_qrd_ring
     - one vector closes two or more slots as stale (binding rule 3)
   * - unmatched_bind
     - nks_qrd_ring
     - a vector is unmatched (binding rule 4)
   * - unmatched_with_allocation
     - nks_qrd_ring
     - an unmatched vector's handshake meets a first header beat's
       allocation
   * - eight_open
     - nks_qrd_ring
     - eight allocated slots are open
   * - next_slot_busy
     - nks_qrd_ring
     - the next slot in ring order is not FREE (small build only)
   * - receive_full
     - nks_qrd_ring
     - a vector is offered while the receive buffer is full
   * - z_saturated_high, z_saturated_low
     - nks_qrd_apply
     - an entry of a vector saturates at 32767, or at -32768
   * - faulty_context_vector
     - nks_qrd_apply
     - a vector bound to a faulty context is started
   * - barrier_holds_context
     - nks_qrd_out
     - a detector packet waits behind an unmatched vector (output rule 3)
   * - context_stalled_full
     - nks_qrd_out
     - the context port is stalled while its buffer has no room for another
       packet (large build only)
   * - vector_stalled_full, order_stalled_full
     - nks_qrd_out
     - that port is stalled while its buffer is full

Three points exist in one build only. The small build's context buffer holds
a detector packet for every slot, so its credits never hold admission and it
never fills. In the large build the context credits hold admission before
every slot is allocated, so its ring never waits on the next slot.

Coverage
--------

``make coverage`` reports the engine after the detector. It reuses the data
that the ``test`` run of the default test list leaves on the engine's
Verilator models, which carry line coverage, which includes its branch
points, and the cover points. Because that run leaves no stamp, the target
reads its logs: every Verilator line of the list for the build must have
passed after the model and the list last changed, and have left its data.
Otherwise the target runs the list again on that build. ``make coverage-qrd``
reports the engine alone.

Lines and branches are counted over ``rtl/nks_qrd_*.sv``, summed over the
instances, for each build and for both builds together. A branch is each
outcome of an ``if``, an ``else``, a ``case`` item or a conditional operator.
The target fails when line or branch coverage is below 90% in either build or
in both together, when a cover point is unhit in a build in which it exists
or missing from both builds, or when a tool is missing, a test has failed,
data are missing or a data line cannot be read.

Exclusions are kept with the detector's in ``dv/coverage/exclusions``, one
entry a line with the file, the lines, the kind (line, branch or all) and the
reason. Only code that no legal stimulus can reach, that is not part of the
design, or that the coverage tool cannot count may be excluded, and an entry
that matches nothing fails the target. The report, the unhit lines and
annotated sources are written to ``build/coverage/`` as ``qrd-report.txt``,
``qrd-missed.txt`` and ``qrd-annotated/``.
