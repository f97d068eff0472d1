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
   * - LLR NMSE, small build, 2x2 256-QAM, K = 8, 30 dB (``make perf-nmse``)
     - at most -30 dB
     - -26.3 dB
     - The grid truncates R_kk and b by three bits. At 256-QAM a diagonal
       under about 200 gives a grid diagonal of 25 or less, and its rounding
       error is multiplied by symbols up to 15. Rounding the grid diagonal
       instead of truncating it was the first attempt. A two-bit grid was
       the second and did not run bit-exact against the model in the time
       available, so it was not kept.
   * - LLR NMSE, large build, 4x4 64-QAM, K = 16, 24 dB (``make perf-nmse``)
     - at most -30 dB
     - -28.9 dB
     - Most of the error comes from few vectors whose last list entries
       differ from the double-precision list, which moves an LLR by tens of
       units. Same attempts as above.
   * - BER loss of the first alpha set against pruning off at 1e-3
       (``make perf-prune``)
     - at most 0.1 dB
     - 0.39 dB
     - With C taken from the Babai path, the first alpha set gives a
       depth-1 threshold of 0.2 C. The floor keeps the Babai prefix, but the
       ML path is dropped in about 34 of 20,000 vectors at 17 dB, mostly at
       depth 1. Meeting the target needs a different alpha set or threshold
       rule, which the requirement fixes.
   * - Setup timing at 480 MHz, large build, slow corner (``make synth``)
     - no negative slack
     - -39.9 ps, 99 failing endpoints
     - Two attempts were made in the RTL. The first pipelined and
       precomputed paths in expand, Babai and merge (from -327 ps). The
       second split the merge bank's retire and fill comparators (from
       -53.6 ps). Of the remaining endpoints, 65 are in the merge bank's
       fill path, at most 16.2 ps short. A further merge change closed the
       merge bank entirely, but synthesis then sized other units worse
       (-267.9 ps on the Babai root token into the first expand stage), so
       it was not kept. That path needs the slot of each burst announced a
       cycle ahead, so that expand and cancel latch their table slice before
       slot 0. The figure is ``report_checks`` with ideal clocks before
       layout.

Not yet built or not yet run
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Layout and equivalence
     - ``make pnr``, the netlist equivalence check and the gate-level reset
       check have not been run.
   * - Top-level mutants
     - They run against a reduced small-build test list
       (``dv/mutants/top_tests.list``) to keep their run time within CI, so
       a fault that only the large build or another test shows is not
       caught there. Of the 30 rows, 28 are killed and two are waived
       (``dv/mutants/waivers.tsv``) because their lines cannot reach a port.
       No equivalence proof has been run for them.
   * - CI run time
     - ``make ci`` (through ``.ci/run``) took about 38 minutes on 8 cores, most of it in coverage,
       the bound properties in simulation and the mutants, which rebuild the
       small build once each. A 2-core machine takes several times as long.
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
   * - Merge storage
     - Every merge bank stores the whole parent payload, about 400 bits per
       entry and about 360 kbit over the large build, against about 250 kbit
       in the plan. Rows above the level's own row are not needed downstream.
   * - Babai schedule
     - The 12-cycle Babai budget closes with no spare cycle in the large
       build.
   * - Extra squarer in expand
     - The table's ``8 rg^2`` is held at the metric maximum plus one, so
       expand forms ``rg^2`` again with a small squarer per engine to keep the
       first differences exact.
   * - ``pready`` and ``credit`` paths
     - ``pready`` follows ``rst_n`` combinationally, and the credit return is
       ``llr_tvalid && llr_tready``, a path from an input port into the
       admission logic. Both need port constraints at layout.
   * - Output buffer macro
     - The behavioural model of the register-file macro assumes active-high
       enables and read data held while the read enable is low. The platform
       ships no simulation model to confirm either.
   * - Sign extension
     - One simulator zero-extended ``$signed`` casts of packed array elements.
       The Babai unit sign-extends explicitly.
   * - Binding timing in the model
     - The reference model binds vectors in handshake order, so it cannot
       predict a late context rescuing a vector that waits for a credit. The
       tests avoid that case.
