nks_qrd microarchitecture
=========================

The engine is a chain of fixed-schedule units. A context is loaded and checked
as its beats arrive, admitted into the first step when the outputs have room
for it, and then moves through one step per layer position and the former
without ever stalling. Vectors bind in the ring at their handshake and are
applied once their context has left. The interface specification
of nks_qrd defines every value at the ports; this document describes
how the units share the work.

::

   APB ──► nks_qrd_regs
   channel ─► nks_qrd_load ─admit─► step 0 ─► step 1 ─► ... ─► nks_qrd_form ─┬─► context buffer ─► ctx
               │ alloc                (nks_qrd_step + nks_qrd_rsqrt)          ├─► order buffer ───► ord
               ▼                                                              └─► Q store (nks_ram_1r1w)
   rx ──────► nks_qrd_ring ─ receive buffer ─► nks_qrd_apply ─► vector buffer ─► vec
                        (binding, release)     (z = Q1^H y)      (nks_qrd_out)

Units and their contracts
-------------------------

Every unit uses the types of ``nks_qrd_pkg``. A pulse is high for one cycle.

nks_qrd_regs
~~~~~~~~~~~~

APB4 slave and the registers. It drives ``enable_o`` and ``llr_frac_o``,
takes error pulses (``err_set_i``, one bit per ERR bit) and counter increments
(``rank_add_i`` from 0 to 4, ``clamp_add_i``, ``zsat_add_i``), and reads the
STATUS fields from the other units. ``irq_o`` is registered.

nks_qrd_load
~~~~~~~~~~~~

Takes the channel port. At the first beat of a packet it asks the ring for
the next slot (``alloc_ready_i`` with ``alloc_slot_i`` and ``alloc_seq_i``)
and pulses ``alloc_valid_o`` with the tag in the cycle the beat is accepted.
Header checks run on beat 0 and framing checks at TLAST. The N0 code starts
its own ``nks_qrd_rsqrt`` at beat 1. As the matrix beats arrive, the loader
keeps the largest magnitude and the raw column norms. After the last beat it
forms the block shift, ``d0``, the shifted columns and their norms into one of
two context buffers. Admission (``admit_o`` with ``rec_o``) follows the rules
of the specification: the 48-cycle spacing, context buffer credits of one
detector packet (``ctx_credit_i`` returns one entry per beat accepted at the
context port) and order buffer credits (``ord_credit_i``).

nks_qrd_step
~~~~~~~~~~~~

One instance per layer position, parameter ``POSITION``. ``start_i`` pulses
with ``rec_i`` valid. Exactly ``STEP_LATENCY`` cycles later (at most 48)
``done_o`` pulses and ``rec_o`` holds the record with this position filled in
(``order``, ``deficient``, ``rows``, ``qrows``, ``remaining``, updated ``cols``).
``rec_o`` stays stable until the next ``done_o``. Starts are at least 48
cycles apart. The fields of this position and every later one are zero in
``rec_i`` (the loader clears them), so a step clears them on input and
synthesis drops their flip-flops. ``STEP_LATENCY`` is 39 cycles in the large
build and 33 in the small one, the inverse square root's 14 plus one
extended row a cycle plus the set-up and write-back stages. A faulty context, or a position at or above its ``layers``,
passes through with this position's row and Q row zero. The steps are chained
``done_o`` to ``start_i``, so the output register of one step is the input
buffer of the next.

nks_qrd_rsqrt
~~~~~~~~~~~~~

Fully pipelined inverse square root of the specification. ``valid_i`` with
``x_i`` in, ``RSQ_LATENCY`` cycles later ``valid_o`` with ``mant_o``,
``exp_o`` and ``y_o``. It accepts an input every cycle.

nks_qrd_form
~~~~~~~~~~~~

``start_i`` pulses with the last step's record. A fixed number of cycles
later it has written the Q rows of the slot (``q_wr_*``, one row a cycle at
address ``slot * LAYERS + position``), the slot's vector settings
(``info_valid_o``, ``info_o``), the order beat (``obeat_valid_o``) and the
detector packet, one beat a cycle in order (``cbeat_valid_o``, ``cbeat_o``).
It pulses ``rank_add_o`` and ``clamp_add_o`` once per context. It reads
``rec_i`` for several cycles after ``start_i``, which is safe because the last
step holds its record for a whole window.

nks_qrd_ring
~~~~~~~~~~~~

The twelve slots, the receive port and the two-entry receive buffer. It
allocates at ``alloc_valid_i``, binds each received vector at its handshake
and pushes it into the receive buffer as an ``nks_qrd_bind_t``. It keeps, per
slot, the state, the tag, the number of bound vectors not yet written
(``zdone_*`` from apply) and whether the packet has left (``left_*`` from the
output unit, exported as ``slot_left_o``). An unmatched vector pushes its
barrier, the sequence number of the next context to be allocated, to the
output unit (``barrier_valid_o``, ``barrier_seq_o``). It pulses the stale and
unmatched error bits.

nks_qrd_apply
~~~~~~~~~~~~~

Starts the head of the receive buffer (``head_pop_o``) when its slot has left
or it is unmatched, a vector credit is free and four cycles have passed since
the previous start. It reads the slot's Q rows one a cycle, forms the
multiply-accumulates of one complex row a cycle, rounds at the slot's shift,
saturates and writes the beat into the vector buffer (``zbeat_valid_o``,
``zbeat_o``), pulsing ``zdone_valid_o`` for the ring. Faulty and unmatched
vectors take the same path with zero data.

nks_qrd_out
~~~~~~~~~~~

The 64-entry context buffer, the 16-entry vector buffer and the 32-entry
order buffer, and their ports. It holds the first beat of a packet while an
unmatched vector whose barrier is at or before the packet's sequence number has
not yet left. It reports each packet's last beat (``left_valid_o``,
``left_slot_o``) and returns credits per beat.

nks_qrd_top
~~~~~~~~~~~

Instantiates the units, the Q store (``nks_ram_1r1w``, ``LAYERS * SLOTS``
words of one Q row) and the step chain, and forms ``busy`` and the STATUS
fields.
