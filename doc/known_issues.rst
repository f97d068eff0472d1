Known issues
============

Each entry is a missed target, a release check that was not met in full, or a
weakness found by review, a probe or reasoning, with its reason. No test in
the suite is known to fail.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 20 15 40

   * - Target
     - Requirement
     - Best figure
     - Reason and attempts
   * - Equivalence of the routed netlist (``make eqcheck``)
     - each routed netlist proven equal to its RTL
     - every module of both builds proven, on a netlist synthesized module
       by module
     - The check of the whole flat small-build netlist (about 300,000 cells)
       gave no answer within one hour and 8 GB on an earlier revision. A
       netlist that keeps every module as written was the second attempt:
       51 of 52 large-build modules were proven, but one cancel module was
       still undecided after 24 minutes, and that netlist was 66 % larger
       and missed setup by 385 ps. ``make eqcheck`` therefore synthesizes
       each module alone, with the same libraries and rules as ``make
       synth``, and proves it against its RTL. The flat netlist of ``make
       synth``, which is laid out and run in the gate-level test, and the
       routed netlist are not proven.
   * - Layout of the large build (``make pnr-large``)
     - every net routed, no DRC violation, no negative setup or hold slack
     - stopped in global placement
     - Tried once with the small build's settings on a 1.73 million-cell
       netlist of an earlier revision. Floorplan, macro placement, the power
       grid and pin placement completed (die 581,379 um², 45 % utilization).
       Global placement was stopped after 11 minutes by a 9 GB memory bound,
       set because other runs shared the 23 GB machine. No timing after the
       clock tree, no DRC and no power figure exist. The large build is
       synthesized and timed (``make synth-large``), and the small build is
       laid out.

Checks run in part
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Mutants
     - CI runs the 13 rows of ``dv/mutants/ci_rows.txt``, a control and a
       data row of each unit where the unit has both, and ``make full`` runs
       all 30. Top-level rows run against a reduced small-build test list
       (``dv/mutants/top_tests.list``), so a fault that only the large build
       or another test shows is not caught there. Two rows are waived
       (``dv/mutants/waivers.tsv``) because their lines cannot reach a port,
       and no equivalence proof has been run for them.
   * - No mutant in expand
     - The expand unit's only row lost its line when the table slices moved
       to the announced latch, and the two rows drawn in its place fell on
       the context loader and the LLR unit. Expand faults are caught by the
       bit-exact top-level tests and its own assertions, but no drawn fault
       measures that.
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
   * - Setup margin before layout
     - The large build meets 480 MHz before layout by 4.8 ps, on the squarer
       of the level-1 expand stage 2. Synthesis trades spare time for area,
       and the worst slack of one path moved by 50 to 100 ps between
       revisions of unrelated logic, so a small change elsewhere can open a
       negative slack again. The worst path of each other unit in the large
       build has 12.4 ps (Babai), 14.9 ps (LLR finalizer) and 15.5 ps (merge
       bank head register).
   * - Hold before layout
     - With ideal clocks at the fast corner, hold misses by 1.5 ps on the
       write data pins of the output buffer macro (300 endpoints large, 283
       small). Layout repairs them in the small build.
   * - Pruning loss margin
     - The first alpha set loses 0.07 dB against the 0.1 dB limit, measured
       on 20,000 vectors a point. The margin is of the order of the
       measurement's own spread (0.03 dB on a second case set). The
       aggressive set loses 0.13 dB with the same floor, for which the
       requirement sets no limit.
   * - Merge storage
     - The merge banks hold 294,890 flip-flops of the large build's 376,552
       (78 %). Payloads keep only the symbols decided so far and the rows
       still ahead, and the row step and constellation size are kept once
       per bank, but each entry's walk state (172 bits) is not reduced.
   * - Throughput with short contexts
     - A slot is held from its header until its last vector is written
       out, and the ring has eight slots. With a new context on every
       vector the large build takes one vector every 25.1 cycles (10.0
       small), and with one every two vectors 12.9 (5.3 small). The
       specification allows this, and the requirement's rate holds from 12
       vectors a context.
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
       ``(b - r s)^2`` skip a side's difference once its sum is saturated,
       and the slicer's one-hot checks skip parents that are not live.
   * - Gate-level test
     - The gate-level test runs the netlist before layout, without timing.
       Registers that synthesis made constant (about 15,600 bits of the
       small build) start known. The first reset has idle streams, and no
       framing fault, stale context, CTRL disable or large build is run.
       The LLR payload is unknown while ``llr_tvalid`` is low until the
       first beat, which the stream rules allow.
   * - Equivalence settings
     - The module checks treat unknown values of the RTL as free, so the
       netlist must agree whatever they hold. The form of the clock and
       reset logic is not checked, and with one clock nothing crosses.
