Protocol between the engine and detector rings
==============================================

The engine and the detector each keep a ring of context slots, and each binds
every received vector to a slot on its own. The detector sees only the
engine's context and vector outputs, so the engine must send them in an order
in which the detector reaches the same binding for every vector, and the chain
must not hang while the engine holds a beat back. This protocol is checked on
a Murphi model of both rings and the links between them
(``formal/protocol/rings.m``), which Rumur explores exhaustively at small
sizes.

Engine rules
------------

The nks_qrd interface specification states these rules in its sections
Contexts and binding and Output order. With all of them in place the checker
finds no error. Without rule 5 or rule 6 it finds the counterexamples given
under Counterexamples.

#. The first header beat of a channel packet allocates the next engine slot
   in ring order, and waits while that slot is not FREE.
#. A vector binds at its receive handshake with the detector's binding rules,
   evaluated on the slot states at the start of the cycle. A channel beat
   accepted at the same edge is not seen. ``rx_tready`` is low while no
   allocated slot is open.
#. Detector packets leave in allocation order and vectors in handshake order,
   one output per input.
#. A vector bound to a context is started only after the last beat of that
   context's detector packet has been accepted.
#. A context whose first header beat was accepted in the same cycle as an
   unmatched vector's handshake, or later, holds its first detector beat until
   the detector has accepted that vector.
#. The first header beat of a channel packet also waits while as many engine
   slots are open as the detector has slots (eight). Open slots are counted at
   the start of the cycle.
#. An engine slot becomes FREE when it is closed, its detector packet has
   left, and every vector bound to it has been written into the vector output
   buffer.

Rule 5 is met as well when the held beat is accepted at the same edge as the
vector, because the detector does not see a context beat accepted at the edge
of a vector handshake.

Model
-----

Each Murphi rule is one handshake or one internal step, and the checker fires
the enabled rules in every order. A receiver that is ready can therefore wait
any number of steps, which gives both links and the LLR consumer arbitrary
backpressure, and every internal delay, such as processing or table loading,
is arbitrary but finite.

.. list-table::
   :header-rows: 1

   * - Murphi rule
     - Step
   * - ``channel packet``
     - first header beat of a channel packet, with any tag, allocates an
       engine slot
   * - ``received vector``
     - receive handshake with any tag and TLAST, bound in the engine
   * - ``channel packet and vector in one cycle``
     - both handshakes at one edge. The vector binds on the slots before the
       allocation, and the FREE check, rule 6 and ``rx_tready`` use the state
       at the start of the cycle.
   * - ``engine starts vector``
     - head of the receive buffer enters the vector output queue
   * - ``context beat``
     - one beat of the oldest detector packet is accepted by the detector, the
       first one allocating a detector slot
   * - ``detector takes vector``
     - vector handshake at the detector, which binds the vector and compares
       its binding with the engine's
   * - ``detector slot loaded``
     - the tables of a slot whose packet is complete are ready
   * - ``detector admits vector``
     - head of the detector's input buffer is admitted and takes an output
       credit
   * - ``consumer takes llr beat``
     - an LLR beat is accepted downstream
   * - ``chain idle``
     - enabled only when the chain is at rest, and changes nothing

Upstream sends up to ``CONTEXTS`` channel packets and up to ``VECTORS``
vectors, in any interleaving, each with any tag and each vector with or
without TLAST, and may stop at any point. The runs therefore include vectors
that arrive before their context, contexts that no vector follows, vectors
whose context never comes, tag mismatches, a missing TLAST and stale contexts.

Every vector carries the engine's binding to the detector as the context's
sequence number, or as unmatched, so contexts with equal tags are still told
apart.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - every vector bound to the same context in both blocks, or unmatched in
       both
     - assertion ``binding differs`` at the detector's vector handshake
   * - vectors in order, none lost or duplicated
     - assertions ``vector out of order`` and ``llr beat out of order``,
       invariant ``vectors conserved``, assertion ``vector lost`` at rest
   * - contexts in order, none lost or duplicated
     - assertion ``detector missed a context``, invariant ``contexts in
       order``
   * - rule 4 seen at the detector
     - assertion ``vector ahead of its context``
   * - consistent rings
     - invariants on the open slots of each ring, invariant ``detector closes
       no context the engine keeps open``, assertion ``rings disagree at
       rest``
   * - no deadlock
     - Rumur's ``stuck`` deadlock detection, which reports every reachable
       state in which no rule is enabled

The chain is at rest when no vector is anywhere in it, no detector packet is
partly sent, every allocated detector slot is open and loaded, every allocated
engine slot is open, and every context still in the engine waits for a
detector slot. Only a vector from upstream can then let anything move, so
such a state is the end of a complete run. Every other state in which no rule
can fire is reported as a deadlock.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Design
     - Model
   * - engine slots
     - 12
     - 2, or 3
   * - detector slots
     - 8
     - 2
   * - tags
     - 256
     - 2
   * - channel packet
     - three header beats and H
     - one beat
   * - detector packet
     - 11 beats (large build), 5 (small build)
     - 2 beats
   * - engine receive buffer
     - 2
     - 2
   * - engine vector output credits
     - 16
     - 2
   * - detector input buffer
     - 2
     - 2
   * - detector output credits
     - 64
     - 2
   * - channel packets and vectors per run
     - unbounded
     - 4 and 5

Rule 6 depends on the engine ring being larger than the detector's, so it is
checked at three engine slots against two detector slots, the same ratio as
twelve against eight.

Left out
~~~~~~~~

* The channel packet is reduced to its first header beat. The engine binds
  vectors to a slot whether or not its packet is complete, so the later beats
  only delay the context, as processing does.
* Processing, the context credits and the context output buffer are folded
  into the delay of the context link. Contexts leave in order and nothing else
  waits on them, so no order of events at the ports is lost.
* The apply pipeline is folded into the vector output queue, and an engine
  slot is freed when its last vector is started instead of when its z is
  written. In the detector the admission spacing and the search pipeline are
  left out, and a slot is freed at admission instead of when the LLR beat is
  written. A later release only delays channel packets or context beats,
  which the model already does.
* Header and framing faults. A faulty context and an error vector take their
  slots and travel like any other.
* The order output and its consumer.
* Reset. Both blocks share one reset, and the model starts from reset only.

Results
-------

``make model`` runs the design's rules and passes only when no error is found.
``make model-counterexamples`` removes one rule in each run and passes only
when each run ends in the error listed. Each counterexample runs first at the
smallest size that shows it, so that its trace is the directed test below, and
again at the size of the passing runs. Verifiers are compiled with ``cc -O2
-mcx16``, every run is limited to 300 s, and logs and traces are written to
``$(BUILD)/protocol``. The make variables ``PROTOCOL_CONTEXTS`` and
``PROTOCOL_VECTORS`` change the size of the passing runs.

.. list-table::
   :header-rows: 1

   * - Run
     - Slots, engine and detector
     - Packets and vectors
     - Changed
     - Outcome
     - States
     - Time
   * - ``equal-rings``
     - 2 and 2
     - 4 and 5
     - nothing
     - no error
     - 3,150,527
     - 34 s
   * - ``larger-engine``
     - 3 and 2
     - 4 and 5
     - nothing
     - no error
     - 3,999,279
     - 42 s
   * - ``no-hold``
     - 2 and 2
     - 2 and 1
     - rule 5 removed, one-cycle rule off
     - ``binding differs``, case 1
     - 408
     - under 1 s
   * - ``hold-later-only``
     - 2 and 2
     - 2 and 1
     - rule 5 limited to later cycles
     - ``binding differs`` through the one-cycle rule, case 2
     - 458
     - under 1 s
   * - ``no-open-limit``
     - 3 and 2
     - 3 and 1
     - rule 6 removed
     - deadlock, case 3
     - 2,103
     - under 1 s
   * - ``no-hold-full``
     - 2 and 2
     - 4 and 5
     - as ``no-hold``
     - ``binding differs``
     - 2,770
     - under 1 s
   * - ``hold-later-only-full``
     - 2 and 2
     - 4 and 5
     - as ``hold-later-only``
     - ``binding differs`` through the one-cycle rule
     - 4,326
     - under 1 s
   * - ``no-open-limit-full``
     - 3 and 2
     - 4 and 5
     - as ``no-open-limit``
     - deadlock
     - 227,208
     - 3 s

The times are wall-clock times of the verifier on the development machine
while other jobs loaded it, with eight threads for the passing runs and one
for the counterexamples. Generating and compiling each verifier adds a few
seconds. With five packets and six vectors per run the two passing runs
explored 12,502,567 and 18,344,735 states, found no error, and took 124 s and
152 s in the same conditions.

In ``no-hold`` the one-cycle rule is switched off, so that the checker reports
a context accepted in a later cycle. With it switched on, the shortest trace
is the one of case 2.

Decisions in the model
----------------------

* Only a first channel beat and a vector handshake at the same edge of the
  engine need a rule of their own, because rule 5 depends on the cycle in
  which both happened. Every other pair of events at one edge, such as a
  context beat and a vector at the detector, or a slot freed and a channel
  beat, behaves as if the event that is not seen came second, which the
  interleaving already covers.
* Rule 5 releases the context when the detector accepts the vector, not when
  the vector is started. The model records, at each first header beat, the
  number of vectors received up to and including the newest unmatched one,
  and holds the first detector beat until the detector has accepted that
  many. Counting unmatched vectors alone, as the RTL may, gives the same
  order, because vectors leave in order.
* Rule 6 counts the open slots at the start of the cycle, so a slot that a
  vector closes at the same edge still counts.
* A state in which no rule can fire counts as a finished run only at rest, as
  defined above. Upstream is bounded, so a run can stop with contexts open and
  with contexts waiting for a detector slot.

Counterexamples
---------------

Each case is a directed test of the engine. It lists the stimulus on the
channel and receive ports, the backpressure on the context and vector
outputs, and the expected outcome, at the design's sizes. Both outputs are
ready unless stated. In a chain test the detector's own ``vec_tready`` gives
no such backpressure, so a stall is placed on the vector link between the
blocks.

Case 1: context after an unmatched vector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

#. Channel packet C0 with tag 0.
#. After the first header beat of C0, vector v0 with tag 1 and TLAST low. C0
   is the only open slot, so v0 is unmatched.
#. After the handshake of v0, channel packet C1 with tag 1.
#. ``vec_tready`` is held low from before v0 is offered until C1 could have
   left completely, and then raised.

The engine offers the first beat of C1 only after v0 has been accepted. v0
leaves with zero TDATA, tag 1 and TLAST low, and the engine sets its unmatched
error bit. In the chain the detector also finds v0 unmatched and sets its
unmatched bit but not its stale bit. C0 and C1 stay open in both blocks, so a
following vector with tag 0 binds to C0. Without rule 5, C1 reached the
detector before v0, and the detector bound v0 to C1 and closed C0 as stale.

Case 2: context in the same cycle as an unmatched vector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

As case 1, except that the first header beat of C1 and the handshake of v0
are at the same edge. The engine does not see C1 when it binds v0, so v0 is
unmatched. The expected outcome is that of case 1. With the hold limited to
contexts accepted in a later cycle, C1 overtook v0 and the detector bound v0
to C1.

Case 3: more open contexts than the detector holds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

#. Channel packets C0 to C7 with tag 0, with no vector between them.
#. Channel packet C8 with tag 1, offered next.
#. Vector v0 with tag 1 and TLAST low, offered while C8 waits.
#. Vector v1 with tag 0 and TLAST high.

The first header beat of C8 waits while C0 to C7 are open. v0 finds
no open slot with tag 1, so it is unmatched in both blocks and leaves with
zero TDATA. v1 binds to C0 and closes it in both blocks. C8 is accepted after
that handshake and leaves once the detector has freed the slot of C0. Without
rule 6 the engine accepted C8 and bound v0 to it, closing C0 to C7 as stale.
The detector's eight slots hold C0 to C7 open, so C8 waits for a slot, v0
waits for C8, and every later vector waits behind v0, so the chain hangs.
The model shows the same case with two packets of tag 0 and one of tag 1 at
three engine slots against two.
