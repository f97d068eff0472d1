Nainsook-KBD interface specification
====================================

Nainsook-KBD is a soft-output K-best MIMO detector. It takes a channel
context per resource block and one received vector at a time, searches the
real-valued tree breadth first with up to K survivors per level, and returns
one beat of max-log LLRs per vector. Everything here is visible at the ports
and registers, and the reference model is written from this document alone.
Where the RTL and this document disagree, this document decides.

Builds
------

One configuration struct in ``nks_pkg`` selects the build. Both builds have
the same ports and field widths. The small build is selected by the macro
``NKS_BUILD_SMALL``.

.. list-table::
   :header-rows: 1

   * - Build
     - Layers
     - Real levels L
     - K max
     - Engines
     - Context beats
   * - large
     - 4
     - 8
     - 16
     - 4
     - 11
   * - small
     - 2
     - 4
     - 8
     - 2
     - 5

Ports
-----

The block has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``. The integrator must release ``rst_n`` synchronously to ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - clock, 480 MHz target
   * - rst_n
     - in
     - 1
     - asynchronous reset, active low
   * - psel, penable, pwrite
     - in
     - 1
     - APB4 control
   * - paddr
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - pwdata
     - in
     - 32
     - write data
   * - pstrb
     - in
     - 4
     - write byte strobes
   * - pprot
     - in
     - 3
     - ignored
   * - prdata
     - out
     - 32
     - read data
   * - pready
     - out
     - 1
     - low in reset, high from the first edge after reset (see Reset)
   * - pslverr
     - out
     - 1
     - error response, see Registers
   * - ctx_tvalid, ctx_tready, ctx_tlast
     - in, out, in
     - 1
     - context stream handshake and packet end
   * - ctx_tdata
     - in
     - 64
     - context beat
   * - vec_tvalid, vec_tready, vec_tlast
     - in, out, in
     - 1
     - vector stream; TLAST marks the last vector of a context
   * - vec_tdata
     - in
     - 128
     - eight 16-bit entries of z
   * - vec_tuser
     - in
     - 8
     - context tag of the vector
   * - llr_tvalid, llr_tready, llr_tlast
     - out, in, out
     - 1
     - LLR stream; TLAST copied from the vector
   * - llr_tdata
     - out
     - 256
     - 32 signed 8-bit LLRs
   * - llr_tuser
     - out
     - 48
     - hard bits, tag and flags
   * - irq
     - out
     - 1
     - level, OR of the error bits enabled in IRQ_MASK

All AXI4-Stream ports follow the usual rules. A beat transfers at a rising
edge where TVALID and TREADY are both high, and a master holds TVALID and its
data until the transfer.

Real-valued model
-----------------

Layer ``l`` (0 to 3) gives two real dimensions, row ``j = 2l`` for the real
part and ``j = 2l + 1`` for the imaginary part. Both rows use the layer's
modulation. R is the L x L real upper-triangular matrix of the model
``z = R s + n``, with ``z = Q^T y``. Entries of R and z are signed 16-bit
integers in the same units. The shared exponent of the context only scales
the LLRs.

A context has ``n`` active layers, the first ``n`` layers, so the active rows
are ``j < 2n``. Rows ``j >= 2n`` are inactive. Their symbol is 0, their
entries of z and R are ignored, and no check is made on them.

Symbols per real dimension are odd integers. A layer with ``m`` bits per real
dimension (``m`` = 1 for QPSK, 2 for 16-QAM, 3 for 64-QAM, 4 for 256-QAM) has
the ``2^m`` points ``-(2^m - 1), ..., -1, +1, ..., +(2^m - 1)``.

Context stream
--------------

A context is one packet: two header beats, then the upper triangle of R in
row-major order (row 0 columns 0 to L-1, then row 1 columns 1 to L-1, and so
on), four entries per beat with the first entry in bits 15:0. The large build
has 36 entries in 9 beats. The small build has 10 entries in 3 beats, and
the last two entries of its last beat are ignored. TLAST is set on the last
beat only.

Header beat 0:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - tag
     - context tag, matched against vector TUSER
   * - 10:8
     - layers
     - active layers ``n``, 1 to the build's layers
   * - 16:12
     - k
     - survivors per level, 1 to the build's K max
   * - 18:17
     - prune
     - 0 off, 1 alphas from the ALPHA registers, 2 alphas from beat 1, 3 reserved
   * - 31:20
     - mod
     - three bits per layer, layer ``l`` at ``20 + 3l``, value ``m`` from 1 to 4
   * - 47:32
     - nvr
     - noise-variance reciprocal, unsigned
   * - 55:48
     - clip
     - LLR magnitude limit, 1 to 127
   * - 61:56
     - shift
     - LLR scaling shift, 0 to 63
   * - others
     - reserved
     - ignored

Header beat 1 holds eight alphas, byte ``i - 1`` for active depth ``i``.
Each is unsigned with six fraction bits (64 is 1.0). They are used only when
``prune`` is 2.

Vector stream
-------------

One beat per vector. Entry ``z_j`` is the signed 16-bit value in bits
``16j + 15 : 16j``. The small build uses entries 0 to 3 and ignores the rest.
TUSER is the tag of the context the vector belongs to, and TLAST marks the
last vector of that context.

LLR stream
----------

One beat per admitted vector, in admission order. Byte ``8l + t`` of TDATA is
the signed LLR of bit ``t`` of layer ``l``. Bytes of inactive layers, and bytes
``t >= 2m`` of an active layer, are zero.

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - Field
     - Meaning
   * - 31:0
     - hard
     - bit ``8l + t`` is the hard decision of bit ``t`` of layer ``l``, zero where the LLR byte is unused
   * - 39:32
     - tag
     - the vector's TUSER
   * - 40
     - fallback
     - the final list was empty and the Babai path was output
   * - 41
     - saturated
     - a saturated metric entered this vector's LLRs
   * - 42
     - error
     - the vector was not detected, see Errors
   * - 47:43
     - reserved
     - zero

A positive LLR favours bit 0. The hard bit is 1 exactly when its LLR byte is
negative.

Bit labels
----------

Labels follow the NR modulation mapper. Within a real dimension with ``m``
bits, the point with ascending index ``k`` (``k = 0`` is the most negative
point, symbol ``2k - 2^m + 1``) carries the label ``~(k ^ (k >> 1))`` on ``m``
bits, first bit most significant. A layer's bits alternate between its rows:
bit ``2u`` of the layer is label bit ``u`` of row ``2l`` (real) and bit
``2u + 1`` is label bit ``u`` of row ``2l + 1`` (imaginary).

.. list-table::
   :header-rows: 1

   * - m
     - Labels from the most negative point upwards
   * - 1
     - 1, 0
   * - 2
     - 11, 10, 00, 01
   * - 3
     - 111, 110, 100, 101, 001, 000, 010, 011
   * - 4
     - 1111, 1110, 1100, 1101, 1001, 1000, 1010, 1011, 0011, 0010, 0000, 0001, 0101, 0100, 0110, 0111

Detection
---------

Search order
~~~~~~~~~~~~

Pipeline level ``d`` (1 to L) handles row ``j = L - d``, so the search starts
at the last row. With ``n`` active layers, levels ``d <= L - 2n`` are
pass-through, and level ``d`` is at active depth ``i = d - (L - 2n)``, from 1
to ``2n``. The latency does not depend on ``n``, K or the modulations.

Metrics
~~~~~~~

Metrics are unsigned 24-bit integers in units of 64 squared R LSBs.
``METRIC_MAX`` is ``2^24 - 1``. For a path with symbols decided on rows above
``j``:

* ``b_j = z_j - sum over k > j of R_jk s_k``, exact;
* ``r_j = max(16, R_jj)``, the active diagonal raised to at least 16;
* the child with symbol ``s`` has the exact residual ``e = b_j - r_j s`` and
  metric ``min(METRIC_MAX, parent metric + floor(e^2 / 64))``.

The root has metric 0. A metric equal to ``METRIC_MAX`` is saturated, and
every descendant of a saturated path is saturated. A pass-through level gives
each parent exactly one child, symbol 0, with the parent's metric.

Because ``r_j >= 16``, two children of one parent with different ``e^2``
differ in ``e^2`` by at least 64, so they never have the same metric unless
both are saturated.

Candidate order
~~~~~~~~~~~~~~~

Children are ordered by metric, then by parent rank, then by symbol, all
ascending. Saturated children therefore rank after every unsaturated one and
among themselves by parent rank and symbol.

Babai path and thresholds
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Babai path is found by successive cancellation over the active rows from
``j = 2n - 1`` down to 0. At each row its symbol is the point of the row's
constellation with the smallest ``|b_j - r_j s|``, and a value exactly
between two points takes the lower symbol. This rule holds even when the
metric is saturated. The Babai partial distance ``D_i`` is the metric of the
Babai path after active depth ``i``, with the same arithmetic and saturation,
and ``C = D_2n``.

With pruning on, the threshold at active depth ``i`` is

* ``frac(i, n) = floor(256 i / (2n) + 1/2)``, so ``frac(2n, n) = 256``;
* ``coef_i = floor((alpha_i frac(i, n) + 128) / 256)``;
* ``F_i = D_i + floor((C - D_i) / 2)``;
* ``thr_i = min(METRIC_MAX, max(F_i, floor(coef_i C / 64)))``.

``alpha_i`` comes from header beat 1 when ``prune`` is 2 and from the ALPHA
registers when ``prune`` is 1. With pruning off there is no threshold.

The floor ``F_i`` is a departure from the plain rule, which drops a node when
its metric exceeds ``alpha_i (i/2n) C``. Because ``C`` is the Babai distance,
the plain rule empties the list in most vectors with the first alpha set, and
a floor at ``D_i`` alone still drops the ML path too often. The floor halfway
between ``D_i`` and ``C`` meets the pruning loss target. The measured figures
are in the performance notes (``dv/perf/README.rst``). The Babai prefix always
passes the threshold, but a list can still empty at a deeper level once the
Babai prefix has left it.

List
~~~~

The list at the root holds one path, the root, with rank 0. At each active
depth ``i``, every path of the previous list has one child per point of the
row's constellation. The children whose metric exceeds ``thr_i`` are
dropped. The remaining children are sorted in candidate order and the first
K form the new list, their position being their rank. A list can become
empty, and then stays empty. The final list is the list after depth ``2n``.

LLRs
~~~~

The candidates are the paths of the final list and the Babai path. The hard
decision is the first path of the final list, unless the list is empty or
``C`` is smaller than that path's metric, in which case it is the Babai path.
Let ``Mh`` be the metric of the hard decision. For every used bit, with hard
bit ``h``:

* ``Mo`` is the smallest metric among the candidates whose bit is not ``h``;
* with no such candidate, the magnitude is ``clip``;
* otherwise ``v = floor(((Mo - Mh) nvr + r) / 2^shift)``, where ``r`` is
  ``2^(shift - 1)`` for ``shift > 0`` and 0 for ``shift = 0``, computed without
  overflow, and the magnitude is ``min(clip, max(1, v))``;
* the LLR is the magnitude for ``h = 0`` and its negative for ``h = 1``.

The fallback flag is set when the final list is empty. The saturated flag is
set when ``Mh`` equals ``METRIC_MAX``, or when ``Mo`` equals ``METRIC_MAX``
for any used bit that has a counter-hypothesis, whether or not its LLR is
then limited by the clip.

Contexts and binding
--------------------

The block holds up to eight contexts in a ring of slots, allocated in ring
order (0, 1, ... 7, 0, ...). A slot is FREE until the first header beat of a
packet allocates it. An allocated slot is loading until its tables are built,
at most eight cycles after its last beat is accepted, and loaded from then on.
Independently of that, an allocated slot is open for binding until it is
closed, either by a vector with TLAST or as stale.

* The first header beat of a packet allocates the next slot in ring order. If
  that slot is not FREE, ``ctx_tready`` stays low until it is.
* Every other context beat is accepted without waiting.
* A slot becomes FREE when it is closed and loaded and every vector bound to
  it has been written into the output buffer. This includes a slot closed
  while no vector of it is in flight and a slot closed while still loading.

A vector binds at the edge of its handshake, so vectors bind in handshake
order. ``vec_tready`` is low in every cycle in which no allocated slot is
open, and a vector that arrives before its context therefore waits at the
port. The rules below are applied in order and evaluated on the slot states at
the start of the handshake cycle. A context beat accepted at the same edge is
not seen.

#. Let A be the oldest allocated slot that is open.
#. If A's tag equals the vector's tag, the vector binds to A, whether A is
   loading or loaded. If the vector has TLAST, A is closed.
#. Otherwise, if a younger open slot has the vector's tag, let Y be the oldest
   such slot. Every open slot older than Y is closed as stale, the stale error
   bit is set, and the vector binds to Y. If the vector has TLAST, Y is
   closed.
#. Otherwise the vector is unmatched. It is admitted as an error vector and
   the unmatched error bit is set. A context that is allocated later never
   changes this outcome.

Admission and order
-------------------

The input buffer holds two bound or unmatched vectors. The head vector is
admitted when its slot is loaded or it is unmatched, an output credit is
free, and at least four cycles have passed since the previous admission. The
block has 64 credits, one per output buffer entry. A credit is taken at
admission and returned in the cycle after the LLR beat is accepted
downstream. Once admitted, a vector never stalls. Output beats leave in
admission order, exactly one per admitted vector.

A vector bound to a poisoned slot, and an unmatched vector, is an error
vector. Its beat has zero TDATA, zero hard bits, the error flag set, fallback
and saturated clear, its own tag and its own TLAST. A poisoned slot loads and
closes like any other.

Latency is counted in cycles from the cycle of the vector handshake to the
first cycle in which its LLR beat has TVALID high. It is the same for every
vector that finds the input buffer empty and its slot loaded, finds a credit and
is not held by the four-cycle spacing, and whose beat is not held behind an
older beat. It must be under 200 cycles in both builds. The README gives the
measured value.

Errors
------

Each fault sets one sticky bit of the ERR register.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Cause
     - Effect
   * - 0
     - header
     - layers, K or an active layer's modulation out of range, clip outside 1 to 127, prune 3, or a negative active diagonal ``R_jj``
     - slot poisoned
   * - 1
     - framing
     - TLAST before the packet's last beat, or missing on it
     - slot poisoned
   * - 2
     - stale
     - slots closed as stale by binding rule 3
     - none further
   * - 3
     - unmatched
     - a vector admitted by binding rule 4
     - error vector

An active diagonal below 16, zero included, is not a fault. It is raised to
16 by the ``r_j`` rule. When TLAST comes early, the packet ends at that beat,
and a diagonal that it cuts off is not checked. When TLAST is missing on the
last beat, the slot is complete at that beat and the following beats, up to
and including the next beat with TLAST, are discarded.

Registers
---------

APB4 with 12-bit byte addresses. ``pready`` is high from the first edge after
reset (see Reset), and from then on every transfer completes in its access
phase with no wait state. Reads of unmapped addresses return zero. An access
to an unmapped address, or a write to a read-only register, responds with
``pslverr`` and changes nothing. Writes honour ``pstrb`` per byte.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4E4B0102
     - 31:16 block identifier (0x4E4B), 15:8 major version, 7:0 minor version
   * - 0x004
     - BUILD
     - RO
     - build
     - 3:0 layers, 7:4 levels, 12:8 K max, 19:16 engines, 23:20 slots, 31:24 output depth
   * - 0x008
     - CTRL
     - RW
     - 0x1
     - 0 enable
   * - 0x00C
     - STATUS
     - RO
     - 0x00004008
     - 3:0 free slots, 14:8 free credits, 16 busy
   * - 0x010
     - ERR
     - W1C
     - 0x0
     - 0 header, 1 framing, 2 stale, 3 unmatched
   * - 0x014
     - IRQ_MASK
     - RW
     - 0x0
     - 3:0 interrupt enable per ERR bit
   * - 0x020
     - ALPHA_LO
     - RW
     - 0x535A6066
     - byte ``i - 1`` is the default alpha of depth ``i``, for depths 1 to 4
   * - 0x024
     - ALPHA_HI
     - RW
     - 0x4040464D
     - depths 5 to 8

With ``enable`` clear, ``ctx_tready`` and ``vec_tready`` are low from the
next cycle. Vectors already in the input buffer are still bound and
admitted, and every admitted vector finishes and leaves. Reserved register
bits read as zero. A write to a read-only register responds with
``pslverr`` whatever its strobes. STATUS ``busy`` is set
while any vector is buffered, in flight or waiting in the output buffer, and
until the credit of the last accepted beat has returned. This release is
version 1.2, which adds the channel and noise estimator beside the engine and
changes no field or behaviour of the detector. The minor version changes with
compatible additions, and the major version with any change to an existing
field or behaviour.

The ALPHA reset values are the first alpha set (1.6, 1.5, 1.4, 1.3, 1.2, 1.1,
1.0, 1.0, rounded to six fraction bits). A context with ``prune`` 1 uses the
values held in the cycle its second header beat is accepted. A write that
completes at that edge is not seen.

A header or framing fault reads as set in ERR no later than the third cycle
after the handshake of the beat that shows it. That beat is header beat 0 for
the header fields, the beat that holds a negative active diagonal, and for a
framing fault the beat with an early TLAST or the last beat without one. The
stale and unmatched bits are set in the cycle after the handshake of the
vector that causes them. A vector is unmatched only against the slots
allocated at the start of its handshake cycle. When a fault and a
write-one-to-clear of the same ERR bit meet in one cycle, the bit stays set.

Reset
-----

While ``rst_n`` is low, ``ctx_tready``, ``vec_tready``, ``llr_tvalid`` and
``pready`` are low. Reset discards every context, buffered vector, vector in
flight and buffered output beat, frees every slot, returns all 64 credits and
clears ERR. Register fields return to their reset values.

Let E0 be the first rising edge at which ``rst_n`` is high. ``pready`` is
driven from a register and rises at E0, so an APB transfer completes at the
edge after E0 at the earliest. A transfer whose access phase spans E0 gets
one wait state and completes at the next edge. The stream ports take their
first beat at the edge after E0 at the earliest. After reset the upstream
must restart both streams at a context boundary, with each context sent
before its vectors.
