Known issues
============

Each entry is a missed target, a feature not yet built, a check not yet run,
or a weakness found by review or reasoning, with its reason. No test in the
suite is known to fail.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 15 15 45

   * - Target
     - Requirement
     - Best figure
     - Reason and attempts
   * - Setup timing at 480 MHz, large build, slow corner (``make synth``)
     - no negative slack
     - -116.3 ps, 156 failing endpoints (-39.9 ps with the previous arithmetic)
     - Two attempts were made in the RTL before the metrics changed to exact
       residuals. The first pipelined and precomputed paths in expand, Babai
       and merge (from -327 ps). The second split the merge bank's retire and
       fill comparators (from -53.6 ps), which gave -39.9 ps. The exact
       residuals widened the side sums that the merge bank formed in its fill
       cycle, which then missed by 116.9 ps (-127.8 ps overall, 5,143 failing
       endpoints). A third attempt moved those sums into expand's third
       stage, which now gives each parent's second child and the sums of each
       side's child after the first two, and no merge endpoint fails. The
       worst paths are now the table read on the token's slot into the first
       expand stage and into cancel, which needs the slot announced a cycle
       ahead, not yet built. The figure is ``report_checks`` with ideal
       clocks before layout. The failing endpoints are 140 in expand (137 in
       its first stage), 8 in cancel, 6 in the LLR unit and 2 in Babai.
   * - Setup timing at 480 MHz, small build, slow corner (``make synth``)
     - no negative slack
     - -158.3 ps, 56 failing endpoints (-2.0 ps before the fill path moved
       into expand)
     - Every endpoint is the table read on the token's slot into the first
       expand stage, which the move did not change but which synthesis sized
       differently in the smaller netlist. It needs the slot announced a cycle
       ahead. The previous revision met setup and hold after layout
       (``make pnr``), where the netlist is sized again, and layout has not
       been run on this one. Before layout, hold
       at the fast corner misses by 1.5 ps on 283 write data pins of the
       output buffer macro, which layout repairs.

Not yet built or not yet run
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Slot announcement
     - Table slices are still read through a bypass on slot 0's path. This
       change has not been made yet.
   * - Layout of the large build
     - ``make pnr`` lays out the small build only. The large build is far past
       40,000 cells, and ``make pnr-large`` has not been run. Its synthesis
       alone used about 8 GB, and the layout did not fit beside the other runs
       on the machine used.
   * - Equivalence
     - ``make eqcheck-small`` gave no answer within one hour and 8 GB on the
       small build of the previous RTL revision, and no point was reported
       unproven before it was stopped. It has not been run on this revision.
       The large build has not been checked. The job treats X constants of
       the RTL as don't-care, which weakens a pass.
   * - Mutants
     - CI runs the 14 rows of ``dv/mutants/ci_rows.txt``, one control and one
       data row of each unit where the unit has both, and ``make full`` runs
       all 30. Top-level rows run against a reduced small-build test list
       (``dv/mutants/top_tests.list``), so a fault that only the large build
       or another test shows is not caught there. Two rows are waived
       (``dv/mutants/waivers.tsv``) because their lines cannot reach a port,
       and no equivalence proof has been run for them.
   * - Merge order proof depth
     - CI proves the merge order to depth 16 and ``make full`` to depth 20.
       The depth-20 run took about 300 s of its 600 s limit on a loaded
       machine.
   * - DR2 at the top level
     - The order of a top-level parent's own saturated children cannot be
       seen at the ports, because the first parent's children fill the next
       list. The top-level test checks the saturated order on lower rows, and
       the merge testbench checks it directly.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Pruning loss margin
     - The first alpha set loses 0.07 dB against the 0.1 dB limit, measured
       on 20,000 vectors a point. The margin is of the order of the
       measurement's own spread (0.03 dB on a second case set). The
       aggressive set loses 0.13 dB with the same floor, for which the
       requirement sets no limit.
   * - Babai schedule and timing
     - The 12-cycle Babai budget closes with no spare cycle in the large
       build. Synthesized alone, the Babai unit misses by 61 ps on the
       cancellation of the remaining rows after the first symbol decision,
       which the exact residuals did not change but which synthesis now
       builds as a ripple adder.
   * - Vector handshake path
     - Binding at the handshake runs from ``vec_tuser`` through eight tag
       compares and the ring's close and count logic into flip-flops. It
       meets the clock with the 20 % input delay of the constraints, and a
       larger input delay would need a register stage at the port.
   * - A vector waiting on its slot
     - A vector bound to a slot that is still loading holds the head of the
       input buffer until the slot is loaded, as the specification requires,
       so a slowly sent context stalls later vectors of other contexts.
   * - Output buffer macro
     - The behavioural model of the register-file macro assumes active-high
       enables and read data held while the read enable is low. The platform
       ships no simulation model to confirm either.
   * - Sign extension
     - One simulator zero-extended ``$signed`` casts of packed array elements.
       The Babai and expand units sign-extend explicitly.
   * - Expand reference assertions
     - The simulation assertions that recompute each side from
       ``(b - r s)^2`` skip a side's difference once its sum is saturated.
   * - Gate-level test
     - The gate-level test runs one seed of well-formed traffic with no
       register write, error or reset during traffic, because the C++
       harness is two-state and cannot show unknowns.
