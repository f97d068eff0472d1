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
   * - CI time (``.ci/run``)
     - about half an hour once every unit runs at the top level
     - 33.6 minutes on two cores
     - Measured on a clean clone with an empty HOME and ``taskset -c 0,1``
       on the eight-core machine, while synthesis, layout, equivalence and
       gate-level runs used the other six cores for most of the run. The
       three blocks' suites under two simulators and the 31 mutant rows take
       most of it. No check is left out of CI. The eight-core time of the
       current CI was not measured, and its last figure is of release 1.1
       (16.3 minutes).

Checks run in part
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Equivalence of the detector's routed netlist
     - ``make eqcheck-routed-small`` proves the routed small-build netlist
       equal to its RTL in one job when both start from two cycles of reset
       (302 s). From any power-up state, as the engine's and the
       estimator's routed netlists are proven, the same job gave no answer
       after 1,597 s and 7.5 GB on an earlier revision and was not run
       again. The large build is not laid out, so only its module-by-module
       check exists (``make eqcheck-large``, every module proven).
   * - Mutants
     - CI runs the 31 rows of ``dv/mutants/ci_rows.txt``: a control and a
       data row of each detector unit where the unit has both, and one row of
       each engine and estimator unit and of expand, to keep CI within its
       time on two cores. ``make mutants-full`` runs every row of the 72,
       and has not run as a whole target on the current table (the rows
       were run one by one, as the README says). Top-level rows run against
       reduced test lists (``dv/mutants/top_tests.list``,
       ``dv/mutants/qrd_top_tests.list`` and ``dv/mutants/dmrs_top_tests.list``),
       mostly of the small build, so a fault that only the large build or
       another test shows is not caught there. M07, on a line that only the
       large build compiles, runs against a large-build line of the list. Two detector rows are
       waived (``dv/mutants/waivers.tsv``) because their lines cannot reach a
       port, and no equivalence proof has been run for them. Six rows are
       proved equivalent (``dv/mutants/equivalent.tsv``): M51, M61 and M69
       without assumptions, and M58, M65 and M81 under invariants that the
       RTL asserts (below).
   * - Proofs of mutants M58, M65 and M81
     - M81 drops the output unit's OR of a job's earlier layers into its
       report. SymbiYosys proves the report layers equal in both builds,
       assuming that every token of a job brings the same layers
       (``job_layers_held`` in the output unit), which holds because a job's
       tokens come from one queue record. M58 and M65 are engine rows. Both
       rows are proved equivalent (``dv/mutants/equivalent.tsv``), each
       under an invariant that the RTL asserts and simulation checks but no
       proof covers. M58 drops the former's own zeroing of unused Q entries.
       eqy proves the former equal to the unchanged one in the small build,
       with the record filtered to the invariant that the steps leave those
       entries at zero (``q_row_zero_off_context`` and
       ``q_entry_zero_off_antenna`` in the former). The large build is not
       compared. M65 keeps the loader and step terms of STATUS busy only when
       both are set. SymbiYosys proves busy equal to the unchanged one in both
       builds, assuming that the ring is busy while the loader or a step is
       (``context_held_with_slot`` in the top). The comparison stops in reset,
       where pready is low and STATUS cannot be read. The assertions run in
       every engine and chain test. Earlier attempts to prove the invariants
       gave no full answer: a property-directed proof on the whole small
       engine ran out of 15 and 30 minutes, and a proof unit by unit proved
       the former's part and step 1 of the small build, while the loader's
       part ran out of 600 s and step 0 did not close by induction.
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
     - The large build meets 480 MHz before layout by 32.2 ps (a Babai
       stage) and the small build by 87.4 ps. Synthesis trades spare time
       for area, and the worst slack of one path moved by 20 to 100 ps
       between revisions of unrelated logic, so a tight path can open a
       negative slack with any change elsewhere. Expand's tightest stage is
       its third, whose adders sum the two rows of each square (+79.8 ps in
       the large build, and from -10 to +74 ps when one expand unit was
       synthesized alone with filler for the rest of the design).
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
     - The merge banks hold 294,890 flip-flops of the large build's 377,736
       (78 %). Payloads keep only the symbols decided so far and the rows
       still ahead, and the row step and constellation size are kept once
       per bank, but each entry's walk state (172 bits) is not reduced.
   * - Throughput with short contexts
     - A slot is held from its header until its last vector is written
       out, and the ring has eight slots. With a new context on every
       vector the large build takes one vector every 25.1 cycles (10.0
       small), and with one every two vectors 12.9 (5.3 small). These
       figures come from the context_churn test with contexts sent ahead,
       so each header is offered as soon as the previous packet ends and
       waits only for a free slot. Each vector is offered once its
       context's last beat is accepted, the output is always ready, and the
       period is taken from the 25th vector handshake to the last (375
       intervals at one vector a context, 575 at two). The specification
       allows this, and the requirement's rate holds from 12 vectors a
       context.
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
   * - Cover points around reset
     - The cover properties of ``dv/coverage`` are disabled only while
       ``rst_n`` is low. One that compares with an earlier edge can count a
       hit at the first edge after a reset held while the clock is stopped,
       and one that watches ``rst_n`` fall or rise does not see such a
       reset. Cover properties cannot fail a test, and the assertions carry
       the full reset guard.
   * - Power figure
     - The layout's power (65.6 mW for the small build) is a vectorless
       estimate at the slow corner. No power from simulated switching has
       been measured.

Preprocessing engine
--------------------

No test of the engine's (nks_qrd) suite is known to fail. These entries are checks not yet run, limits of the
tests, and weaknesses found by the model, the reviews or reasoning.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Setup margin before layout
     - The engine meets 480 MHz before layout by 24.4 ps in the large build
       and 81.5 ps in the small one. Synthesis results move between
       revisions: the former's entry products went from +71 ps to -53.7 ps
       in the small build after an unrelated change, and were split into
       three partial products to meet the clock again.
   * - z saturation at low SNR
     - The output exponent leaves one eighth of the range for noise in z. At
       0 dB that is not always enough: the model saturated 55 of 240,000
       vectors of 4x4 MMSE, 11 of 8x4 MMSE and 380 of 8x4 zero forcing
       (``make perf-qrd``), and 128 of 2,400 vectors of 2x2 zero forcing in
       the model's own check. Saturated vectors are counted in ZSAT_COUNT.
       Without them the z error is below -75 dB at every point.
   * - LLRs in MMSE mode
     - With MMSE the detector's LLRs are max-log LLRs of the regularized
       metric, as the specification states. Against exact max-log LLRs of
       the channel their error is -4.2 dB at 10 dB and -25.6 dB at 25 dB on
       4x4 16-QAM (``make perf-qrd-llr``).
   * - Sorting gain at K = 16
     - With K = 16 and pruning off the detector's search is close to
       exhaustive in any layer order, so sorting gains only 0.020 dB (4x4)
       and 0.001 dB (8x4) at 1e-3. The order agreement with double
       precision (at most 3 in 20,000 contexts) is what shows the sort works.
   * - Detection figures from the models
     - The NMSE, BER and LLR figures of ``make perf-qrd``,
       ``make perf-qrd-ber`` and ``make perf-qrd-llr`` come from the engine's
       and the detector's bit-exact models. The RTL matches both models beat
       for beat in every top-level and chain test, but no volume run of these
       figures has been made on the RTL.
   * - Order consumer
     - An LLR consumer that holds each order beat until its context's first
       LLR must also release it on an LLR of a later context, because a
       context closed as stale, or one without vectors, has no LLR of its
       own. The specification states this.
   * - ALPHA writes in the chain
     - A context with ``prune`` 1 takes the detector's ALPHA registers when
       its second header beat crosses to the detector, which software cannot
       see. The chain tests write ALPHA only before traffic.
   * - Eight open contexts
     - The engine accepts a new context only while fewer than eight of its
       slots are open, to match the detector's ring (finding P6 of the design
       review). A host that keeps more than eight contexts open ahead of
       their vectors is held at the channel port.
   * - Elaboration warnings
     - The elaboration check warns that four reads can pass the end of their
       arrays: the seed table in the inverse square root, the entry source
       table in the former, the row reads of the step, and the 24-entry Q
       store of the small build. The schedules never give such an index, and
       each read is asserted in simulation while it is used. The inverse
       square root checks the seed index through its mantissa range, the
       former and the step check their own index, and the top checks the Q
       store read address, as the RAM wrapper does. None of these assertions
       fired in the engine's and the chain's tests on either build or
       simulator.
   * - Register corner cases
     - A fault meeting a write-one-to-clear of the same ERR bit in one cycle,
       and a counter clear meeting an event, cannot be placed from the ports
       and are not tested. RANK_COUNT and CLAMP_COUNT are not run to their
       limit (ZSAT_COUNT is).
   * - Cover points in one build
     - ``admit_held_by_context_credits`` and ``context_stalled_full`` exist
       in the large build only, because twelve small packets fit the context
       buffer. ``next_slot_busy`` is reached in the small build only: in the
       large build the credits and the eight-open limit keep allocation from
       reaching a busy slot in the tests, which was reasoned, not proved.
   * - Formal sizes
     - The ring is proved at six slots with an open limit of four, and the
       outputs at three slots with three-beat packets. At the package sizes
       the ring properties passed only at k = 4, which is too shallow to
       catch the planted faults, so that run is not part of the proofs.
   * - Unit testbenches
     - Only the step and the inverse square root have testbenches of their
       own. The loader, former and vector path are checked at the top level
       and in the chain.

Channel and noise estimator
---------------------------

No test of the estimator's (nks_dmrs) suite is known to fail. These entries
are checks not run in full, limits of the tests, and weaknesses found by the
model runs, the reviews or reasoning.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Formal depth
     - Every estimator proof is bounded. The despread harness queues at most
       two jobs of one to three single-symbol blocks with two-bit tags, and a
       job's second token is first admitted at step 28, so the order proof
       (depth 29 in CI, 30 in ``make formal-full``) covers two tokens of one
       job. ABC's property-directed engine gave no answer in about five
       minutes on each unit, and k-induction was not tried. The job and
       sequence units, noise and smoothing are in no proof. Packet order at
       the channel port after admission is checked in simulation only.
   * - Admission figures inside the block
     - The admission delay (4 cycles) and the latency from admission to the
       first channel beat (73 large, 67 small) follow from the units'
       schedules. The tests measure their sum at the ports (77 and 71 cycles,
       fixed) and do not observe the admission itself.
   * - Phase of an off-centre CDM group
     - The elements of type 2 CDM group 0 lie on subcarriers 0, 1, 6 and 7 of
       a block, two subcarriers below its centre. Under a timing offset the
       estimate of such a group is rotated against the block's mean channel,
       which is the likely reason for the 4.3 to 4.8 dB loss against perfect
       knowledge with a 130 ns offset (``make perf-dmrs-ber``). Delay
       compensation is outside the block.
   * - Reported BER figures
     - The losses against perfect knowledge on the frequency-selective
       channel were measured on 8x4 QPSK, not on the two target shapes,
       because 8x4 16-QAM with a 130 ns offset did not reach a BER of 1e-3
       even with perfect knowledge of the block's mean channel.
   * - Tag changes and closed jobs
     - A beat with another tag inside a packet costs one cycle of
       ``smp_tready`` low. Jobs closed by a younger job's tag are closed while
       that beat waits, so their framing bit, their reports and the counters
       can show before the beat's handshake, as the specification allows. A
       first beat also waits when four jobs already owe tokens, which only
       happens with faults while admission is held.
   * - Gate-level test
     - ``make gls-dmrs`` runs the small-build netlist before layout, without
       timing, over three seeds. It has no tag fault, no CTRL enable toggle,
       no counter at its limit and no job longer than five blocks, and reads
       ERR, STATUS and the counters only while the block is idle.
   * - Coverage exclusions
     - Four groups of RTL are excluded from line and branch coverage with
       their reasons (``dv/coverage/exclusions``): the sequence unit's
       functions that build the jump matrices at elaboration, two branches of
       the output unit that the fixed forming schedule cannot reach, the
       32-bit limit of the counters, and a counter-clear branch that
       Verilator cannot count. The small build takes one ``else`` of the
       noise unit's reduction never (97.7 % of its branches); the large
       build takes it.
   * - Chain testbench in CI
     - CI runs the estimator chain's small build under both simulators and
       its large build under the simulator of record. The large build under
       Verilator (``make dmrs-chain-full``, part of ``make full``) builds for
       about 13 minutes of CPU and is left out of CI.
   * - Signed squares in one simulator build
     - A Verilator build of the three-block chain squared a cast signed
       part-select of the output unit as unsigned, while the estimator's own
       Verilator build and the simulator of record did not. The output unit
       now widens each entry part into a signed variable before the square,
       and every chain line passes. The cause in the tool was not found, so
       other cast part-selects could meet it in a large model.
   * - Unit testbenches
     - Only the sequence unit (with the job unit ahead of it) has a
       testbench of its own. Despread, noise, smoothing and the output unit
       are checked at the top level, in the chain and in the proofs.
