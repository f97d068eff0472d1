nks_qrd interface specification
===============================

nks_qrd is the preprocessing engine of the detector. For each resource block
it takes the channel matrix H and the noise variance N0, computes a sorted QR
decomposition of H, or of the MMSE-extended matrix, in fixed point, and sends
the detector a context packet. For each resource element it takes the received
vector y and sends the detector ``z = Q1^H y``. Its context and vector outputs
connect directly to the detector's context and vector ports, whose formats the
detector's interface specification gives, and a third output tells the LLR consumer which channel
layer the sort placed at each detector layer position. Everything here is
visible at the ports and registers, and the reference model is written from
this document alone. Where the RTL and this document disagree, this document
decides.

The model of the input is ``y = H x + w``, where every layer's symbol has unit
average power (the normalization of the NR modulation mapper) and
``E|w_a|^2 = N0`` at every receive antenna. H and y are in the same integer
units, and N0 is in those units squared.

Builds
------

The configuration struct in ``nks_qrd_pkg`` selects the build, with the same
macro as the detector (``NKS_BUILD_SMALL`` selects the small build). Both
builds have the same ports and field widths.

.. list-table::
   :header-rows: 1

   * - Build
     - Layers ``n`` max (LAYERS)
     - Antennas ``m`` max (ANTENNAS)
     - Channel beats
     - Context beats out
   * - large
     - 4
     - 8
     - 19
     - 11
   * - small
     - 2
     - 4
     - 7
     - 5

Ports
-----

The block has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``, which must be released synchronously to ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk, rst_n
     - in
     - 1
     - clock and reset
   * - psel, penable, pwrite
     - in
     - 1
     - APB4 control
   * - paddr
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - pwdata, prdata
     - in, out
     - 32
     - write and read data
   * - pstrb
     - in
     - 4
     - write byte strobes
   * - pprot
     - in
     - 3
     - ignored
   * - pready, pslverr
     - out
     - 1
     - APB response, see Registers
   * - chan_tvalid, chan_tready, chan_tlast
     - in, out, in
     - 1
     - channel stream, one packet per context
   * - chan_tdata
     - in
     - 64
     - channel beat
   * - rx_tvalid, rx_tready, rx_tlast
     - in, out, in
     - 1
     - receive stream, one beat per vector, TLAST on the last vector of a context
   * - rx_tdata
     - in
     - 256
     - eight complex 16-bit entries of y
   * - rx_tuser
     - in
     - 8
     - context tag of the vector
   * - ctx_tvalid, ctx_tready, ctx_tlast
     - out, in, out
     - 1
     - context stream to the detector's context port
   * - ctx_tdata
     - out
     - 64
     - detector context beat
   * - vec_tvalid, vec_tready, vec_tlast
     - out, in, out
     - 1
     - vector stream to the detector's vector port, TLAST copied from rx
   * - vec_tdata
     - out
     - 128
     - eight 16-bit entries of z
   * - vec_tuser
     - out
     - 8
     - the vector's tag
   * - ord_tvalid, ord_tready
     - out, in
     - 1
     - order stream, one beat per context
   * - ord_tdata
     - out
     - 16
     - order beat
   * - irq
     - out
     - 1
     - level, OR of the ERR bits enabled in IRQ_MASK

All AXI4-Stream ports follow the usual rules. A beat transfers at a rising
edge where TVALID and TREADY are both high, and a master holds TVALID and its
data until the transfer.

Channel stream
--------------

A context is one packet of three header beats and the channel matrix. Fields
marked as carried are not checked here and are copied into the detector's
header.

Header beat 0:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - tag
     - context tag, matched against rx TUSER and copied to the detector
   * - 10:8
     - layers
     - ``n``, the number of channel layers, 1 to LAYERS
   * - 16:12
     - k
     - carried, the detector's K
   * - 18:17
     - prune
     - carried, the detector's pruning mode
   * - 31:20
     - mod
     - three bits per channel layer, layer ``l`` at ``20 + 3l``, bits per real dimension from 1 (QPSK) to 4 (256-QAM)
   * - 35:32
     - antennas
     - ``m``, the number of receive antennas, 1 to ANTENNAS
   * - 36
     - mmse
     - 1 for MMSE, 0 for zero forcing
   * - 37
     - sort
     - 1 to sort the layers by norm, 0 to keep channel order
   * - 55:48
     - clip
     - carried, the detector's LLR clip
   * - others
     - reserved
     - ignored

Header beat 1 holds N0 in bits 31:0 as an unsigned value with four fraction
bits (``N0 = code / 16``). Bits 63:32 are ignored. Header beat 2 holds the
eight alphas of the detector's header beat 1 and is carried unchanged.

The channel matrix follows column by column, two complex entries per beat,
in the build's full ANTENNAS x LAYERS size. Beat ``3 + (l * ANTENNAS + a) / 2``
holds entry ``h(a, l)`` of antenna ``a`` and channel layer ``l`` in bits
31:0 for even ``a`` and 63:32 for odd ``a``. Within an entry the real part is
in the low 16 bits and the imaginary part in the high 16 bits, both signed.
Entries with ``a >= m`` or ``l >= n`` are ignored and taken as zero. TLAST is
set on the last beat only.

Receive stream
--------------

One beat per vector. Entry ``y(a)`` is in bits ``32a + 31 : 32a``, real part
low, imaginary part high, both signed 16-bit. Entries with ``a >= m`` of the
vector's context are ignored. TUSER is the context tag and TLAST marks the
last vector of a context.

Arithmetic
----------

The engine works on integers. Every rounding uses one rule, written
``rnd(v, s)``: for ``s > 0`` it is ``floor((v + 2^(s-1)) / 2^s)``, so halves
round towards plus infinity, and for ``s = 0`` it is ``v``. Sums of products
are exact unless a rounding is written.

Block shift
~~~~~~~~~~~

Let ``A`` be the largest magnitude of a real or imaginary part over the used
entries of H (``a < m``, ``l < n``, with ``|-32768| = 32768``) and ``c`` the N0
code. The block shift ``bs`` is the largest integer from 0 to 15 such that
``A * 2^bs <= 2^15`` and, when mmse is set, ``c * 4^bs <= 2^34``. Every working
value carries this shift: the working component of ``h(a, l)`` is its real and
imaginary part times ``2^bs``.

Inverse square root
~~~~~~~~~~~~~~~~~~~

``rsqrt(x)`` is defined for integers ``0 <= x < 2^40`` and returns a mantissa
``M``, an exponent ``E`` and a value ``Y``, with ``Y / 2^16`` close to
``2^E / sqrt(x)``. It uses no division.

#. Take ``x' = max(x, 1)``. Let ``b`` be the bit length of ``x'`` and
   ``E = ceil(b / 2)``.
#. ``M = floor(x' * 2^(18 - 2E))``, a left shift for ``2E <= 18`` and a
   truncating right shift otherwise, so ``2^16 <= M < 2^18``.
#. The seed is ``y = SEED(floor(M / 2^12))`` with
   ``SEED(i) = round(2^19 / sqrt(i + 1/2))`` for ``i`` from 16 to 63
   (``SEED(16) = 129071``, ``SEED(63) = 65794``).
#. Two Newton steps, each in this order: ``t = rnd(y * y, 16)``,
   ``u = rnd(M * t, 18)``, ``v = 3 * 2^16 - u`` and ``y = rnd(y * v, 17)``.
#. ``Y`` is the final ``y``. It lies from 2^16 to 2^17 and fits 18 bits
   unsigned.

Noise terms
~~~~~~~~~~~

For ``c > 0`` let ``(Mn, En, Yn) = rsqrt(c)``. With mmse set and ``c > 0``
the lower block's diagonal is ``d0 = rnd(Mn * Yn, 36 - En - bs)``, which is
``sqrt(N0)`` in working units. Otherwise ``d0 = 0``.

Extended columns
~~~~~~~~~~~~~~~~

Each channel layer ``l < n`` has a working column of ``ANTENNAS + LAYERS``
complex rows. Row ``a < ANTENNAS`` is the working component of ``h(a, l)``
(zero for ``a >= m``). Row ``ANTENNAS + i`` belongs to the lower block and is
``d0`` (real) for ``i = l`` and zero otherwise. With mmse clear the lower block
is zero, so the engine computes the QR decomposition of H itself. The norm of
a column, ``nu``, is always the exact sum of the squares of all its real and
imaginary parts. Working components stay below ``2^18`` in magnitude.

Sorted Gram-Schmidt
~~~~~~~~~~~~~~~~~~~

The set S starts with every channel layer below ``n``. Positions
``k = 0, 1, ..., n - 1`` are formed in turn.

#. The pivot ``p`` is the layer of S with the smallest norm, the lower layer
   index on equal norms. With sort clear it is the lowest layer index in S.
   Sorting uses the norms of the unscaled columns, whatever the modulations.
#. Position ``k`` takes layer ``p`` (``order(k) = p``), and ``p`` leaves S.
#. If ``nu_p < 1024`` the pivot is rank-deficient. The diagonal ``r_k`` is
   zero, the Q row is zero, every entry ``r(k, j)`` for ``j`` in S is zero and
   the columns of S are unchanged.
#. Otherwise let ``(M, E, Y) = rsqrt(nu_p)``. Then

   * the diagonal is ``r_k = rnd(M * Y, 34 - E)``;
   * every row ``i`` of the pivot gives ``q_i = rnd(h_p,i * Y, E)``, real and
     imaginary part separately;
   * for every layer ``j`` in S, ``g = sum over i of conj(h_p,i) * h_j,i`` is
     formed exactly, and ``r(k, j) = rnd(rnd(g, E) * Y, 16)``, real and
     imaginary part separately;
   * every row of every column in S is updated as
     ``h_j,i = h_j,i - rnd(r(k, j) * q_i, 16)``, where the complex product is
     formed exactly and its real and imaginary parts are rounded separately;
   * the norms of S are recomputed exactly from the updated columns.

#. The Q row of position ``k`` is ``q_i`` for the antenna rows
   ``i < ANTENNAS``. It is zero on antennas ``a >= m``.

Positions ``k >= n`` have no layer (``order(k) = 0``), a zero R row and a zero
Q row. With mmse set every pivot norm is at least ``d0^2``, so a
rank-deficient pivot needs zero forcing, ``N0 = 0``, or an N0 so far below the
largest entry of H that ``d0`` is below 32 (for example ``bs = 0`` and an N0
code below 16,384). Rank-deficient pivots are counted (RANK_COUNT) and are not
errors. The detector raises the small diagonal by its own rule.

The weakest layer therefore takes position 0, which the detector searches
last.

Output exponent
~~~~~~~~~~~~~~~

The detector's symbols are odd integers, so every column of R is scaled to
symbol units by the constant ``C(mod)`` of its layer's modulation:
``C = 46341, 20724, 10112, 5026`` for 1 to 4 bits per real dimension, which is
``round(2^16 / sqrt(2 (4^mod - 1) / 3))``. For positions ``k <= l < n`` the
complex entry ``R(k, l)`` is ``r_k`` (real) for ``l = k`` and
``r(k, order(l))`` for ``l > k``. Its scaled parts are
``a' = Re R(k, l) * C(l)`` and ``b' = Im R(k, l) * C(l)``, where ``C(l)`` is
the constant of layer ``order(l)``.

The row bound of position ``k`` is
``B_k = sum over l from k to n - 1 of (|a'| + |b'|) * (2^mod(l) - 1)``. With
``B`` the largest ``B_k``, the output exponent ``e`` is the smallest integer
from 0 to 31 with ``B + floor(B / 8) < 2^(31 + e)``. The margin of one eighth
leaves room for noise in z. Every rounded entry of R then fits 16 bits.

Detector context packet
~~~~~~~~~~~~~~~~~~~~~~~

Each scaled part is rounded once, ``A = rnd(a', 16 + e)`` and
``B' = rnd(b', 16 + e)``, and expands to the detector's real rows and columns:

.. list-table::
   :header-rows: 1

   * - Real entry
     - Value
   * - ``(2k, 2l)``
     - ``A``
   * - ``(2k, 2l + 1)``
     - ``-B'``
   * - ``(2k + 1, 2l)``
     - ``B'``
   * - ``(2k + 1, 2l + 1)``
     - ``A``

On the diagonal blocks ``B' = 0``, so the real R is upper triangular with a
non-negative diagonal. Entries of positions at or above ``n`` are zero. The
packet has the detector's format: header beat 0, header beat 1 (the carried
alphas), then the upper triangle of the real ``2 LAYERS x 2 LAYERS`` matrix in
row-major order, four entries per beat with the first in bits 15:0, zero
padded, TLAST on the last beat.

.. list-table::
   :header-rows: 1

   * - Detector header bits
     - Field
     - Value
   * - 7:0
     - tag
     - the channel tag
   * - 10:8
     - layers
     - ``n``
   * - 16:12, 18:17
     - k, prune
     - carried
   * - 31:20
     - mod
     - position ``p`` at ``20 + 3p`` holds the modulation of layer ``order(p)``, zero for ``p >= n``
   * - 47:32
     - nvr
     - see LLR scale
   * - 55:48
     - clip
     - carried
   * - 61:56
     - shift
     - see LLR scale
   * - 11, 19, 63:62
     - reserved
     - zero

LLR scale
~~~~~~~~~

The detector forms an LLR as ``(Mo - Mh) * nvr / 2^shift`` from metrics in
units of 64 squared R LSBs. One R LSB is ``2^(e - bs)`` input units, so the
engine sets

* ``nvr = rnd(Yn * Yn, 19)`` and ``s = 3 + 2 En + 2 bs - 2 e - F`` for
  ``c > 0``, where F is the LLR_FRAC register held in the cycle in which the
  context's last channel beat was accepted;
* ``shift = min(63, max(0, s))``, and a context with ``s < 0`` or ``s > 63`` is
  counted in CLAMP_COUNT;
* ``nvr = 65535`` and ``shift = 0`` for ``c = 0``, which is never counted as
  clamped.

The detector's LLRs are then max-log LLRs in nats times ``2^F``, within the
rounding of nvr. With mmse set the detector's metric equals
``|y - H x|^2 + N0 |x|^2`` up to a constant, so its LLRs are max-log LLRs of
this regularized metric, not of the channel alone. The extra term is zero for
QPSK and grows with the amplitude bits of 16- to 256-QAM near a decision
boundary. Zero forcing (mmse clear) gives max-log LLRs of the channel metric
after the QR decomposition.

Vector beat
~~~~~~~~~~~

For every position ``k`` below LAYERS, with the Q row of ``k``,

* ``zr = sum over a < m of (Re q_a Re y_a + Im q_a Im y_a)``;
* ``zi = sum over a < m of (Re q_a Im y_a - Im q_a Re y_a)``;
* entry ``2k`` of the detector vector is ``sat(rnd(zr, 16 - bs + e))`` and
  entry ``2k + 1`` is ``sat(rnd(zi, 16 - bs + e))``,

where ``sat`` limits to -32768 to 32767. A vector with at least one entry
whose rounded value lay outside that range is counted in ZSAT_COUNT. Entries from ``2 LAYERS`` to 7 are zero (the
small build fills entries 0 to 3). Entry ``j`` is in bits ``16j + 15 : 16j``,
TUSER is the vector's tag and TLAST is copied from the receive beat.

Order beat
~~~~~~~~~~

One beat per context, in context order. Bits 7:0 hold the tag, and bits
``8 + 2p + 1 : 8 + 2p`` hold ``order(p)`` for position ``p`` (zero for
``p >= n``). The detector's layer ``p`` is channel layer ``order(p)``.

Faults
~~~~~~

A context with a header or framing fault leaves as a well-formed detector
packet with the tag, every other header field zero (``layers = 0``), zero
alphas and zero R, so the detector poisons it too. Its order beat holds the tag
and zero layers. A vector bound to it, and an unmatched vector, leave with zero
TDATA, their own tag and their own TLAST, and are not counted in ZSAT_COUNT.

Contexts and binding
--------------------

The engine holds up to twelve contexts in a ring of slots, allocated in ring
order (0, 1, ... 11, 0, ...). It binds vectors with the detector's rules, so
that the detector, receiving the engine's outputs in the order given below,
reaches the same decision for every vector.

* The first header beat of a packet allocates the next slot in ring order. It
  waits (``chan_tready`` low) while that slot is not FREE, while eight
  allocated slots are open at the start of the cycle (the detector's slot
  count), or while both context
  buffers of the loader are full. Every other channel beat is accepted without
  waiting while the block is enabled.
* An allocated slot is open for binding until it is closed, by a vector with
  TLAST or as stale.
* A slot becomes FREE when it is closed, its detector packet has left (its
  last beat was accepted on the context port), and every vector bound to it
  has been written into the vector output buffer.

A vector binds at the edge of its handshake, evaluated on the slot states at
the start of the handshake cycle. A channel beat accepted at the same edge is
not seen. ``rx_tready`` is low in every cycle in which no allocated slot is
open, and also while the two-entry receive buffer is full.

#. Let A be the oldest allocated slot that is open.
#. If A's tag equals the vector's tag, the vector binds to A. If the vector
   has TLAST, A is closed.
#. Otherwise, if a younger open slot has the vector's tag, let Y be the oldest
   such slot. Every open slot older than Y is closed as stale, the stale error
   bit is set, and the vector binds to Y. If the vector has TLAST, Y is closed.
#. Otherwise the vector is unmatched and the unmatched error bit is set. A
   context allocated later never changes this outcome.

The limit of eight open slots matches the detector's ring. Without it, a ninth
open context could bind a vector in the engine that the detector cannot yet
accept, and the chain would deadlock. The protocol check of the two rings found this case.

Output order
------------

The outputs keep an order in which the detector necessarily binds every
vector as the engine did. Here "after" means at a later edge:

#. Detector packets leave in the order of their first channel beats, and
   vector beats leave in the order of their receive handshakes, exactly one
   output per input.
#. Every beat of a context's detector packet leaves before the first vector
   bound to it.
#. A context whose first channel beat was accepted in the same cycle as an
   unmatched vector's handshake, or later, leaves after that vector.

These rules, with the eight-open limit and the binding rules above, were
checked on a model of both rings and both links under any backpressure (the
document Protocol between the engine and detector rings). Rule 3 and the
eight-open limit are each needed: without the first, a context accepted with
or after an unmatched vector overtakes it and the detector binds the vector to
that context, and without the second, nine open contexts deadlock the chain.
Rule 3 is also met when the held beat is accepted at the same edge as the
vector.

Order beats leave in context order from their own 32-entry buffer, which is
outside the context credits, so an LLR consumer may hold each order beat until
an LLR beat of its context, or of a later context, appears. A context closed as
stale, or one without vectors, has no LLR beat of its own.

A context with ``prune`` 1 takes the detector's ALPHA registers in the cycle
its second header beat crosses to the detector, which software cannot see. The
ALPHA registers should therefore be written only while no such context is
between the channel port and the detector.

Admission, rate and latency
---------------------------

A context is admitted into the first step when all its beats have arrived and
its block shift, noise terms and norms are formed, at least 48 cycles have
passed since the previous admission, the 64-entry context output buffer has
room for a whole detector packet among the entries not already promised to
admitted contexts, and the order buffer has a free entry not already promised.
Once admitted, a context never stalls: each step takes a fixed window of at
most 48 cycles and the packet is written into the context output buffer a
fixed number of cycles after admission.

A vector is started when it is at the head of the receive buffer, its context
has left (or it is unmatched), a vector output credit is free (16 entries),
and at least four cycles have passed since the previous start. Once started it
never stalls.

.. list-table::
   :header-rows: 1

   * - Figure
     - Condition
     - Requirement
   * - rate
     - contexts sent ahead, 12 vectors a context
     - one context every 48 cycles and one vector every 4 cycles
   * - context latency, from the cycle of the last channel beat's handshake to the first cycle of ``ctx_tvalid`` with that context
     - no admission wait, context output empty and ready
     - at most 250 cycles, the same for every context of a build
   * - vector latency, from the cycle of the receive handshake to the first cycle of ``vec_tvalid`` with that vector
     - context already left, receive buffer empty, no spacing wait, vector output empty and ready
     - at most 16 cycles, the same for every vector of a build

The README gives the measured values.

Errors
------

Each fault sets one sticky bit of the ERR register, which reads as set no
later than the second cycle after the handshake that shows the fault. A header
fault shows at header beat 0, which holds every checked field, a framing fault
at the beat that ends the packet, and a stale or unmatched bind at the
vector's handshake. A packet can have both a header and a framing fault. When
a fault and a write-one-to-clear of the same bit meet in one cycle, the bit
stays set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Cause
     - Effect
   * - 0
     - header
     - ``n`` or ``m`` out of range, an active layer's modulation outside 1 to 4, or mmse clear with ``m < n``
     - context faulty
   * - 1
     - framing
     - TLAST before the packet's last beat, or missing on it
     - context faulty
   * - 2
     - stale
     - slots closed as stale by binding rule 3
     - none further
   * - 3
     - unmatched
     - a vector unmatched by binding rule 4
     - zero vector

When TLAST comes early, the packet ends at that beat. When it is missing on
the last beat, the packet is complete at that beat and the following beats, up
to and including the next beat with TLAST, are discarded. A faulty context
still takes its slot, opens and closes like any other, and leaves in order.

Registers
---------

APB4 with 12-bit byte addresses. ``pready`` is high from the first edge after
reset, and from then on every transfer completes in its access phase with no
wait state. Reads of unmapped addresses return zero. An access to an unmapped
address, or a write to a read-only register, responds with ``pslverr`` and
changes nothing. Writes honour ``pstrb`` per byte. Reserved bits read as zero.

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
     - 0x4E510102
     - 31:16 block identifier (0x4E51), 15:8 major version, 7:0 minor version
   * - 0x004
     - BUILD
     - RO
     - build
     - 3:0 LAYERS, 7:4 ANTENNAS, 11:8 slots (12), 19:12 context buffer entries (64), 27:20 vector buffer entries (16)
   * - 0x008
     - CTRL
     - RW
     - 0x1
     - 0 enable, 1 clear counters (write 1, reads 0)
   * - 0x00C
     - STATUS
     - RO
     - 0x0010400C
     - 3:0 free slots, 14:8 free context buffer entries, 20:16 free vector credits, 24 busy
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
   * - 0x018
     - LLR_FRAC
     - RW
     - 0x2
     - 3:0 fraction bits F of the detector's LLRs
   * - 0x020
     - RANK_COUNT
     - RO
     - 0x0
     - 15:0 rank-deficient pivots
   * - 0x024
     - ZSAT_COUNT
     - RO
     - 0x0
     - 15:0 vectors with a saturated z entry
   * - 0x028
     - CLAMP_COUNT
     - RO
     - 0x0
     - 15:0 contexts whose LLR shift was clamped

The counters stop at 0xFFFF. RANK_COUNT grows by the number of rank-deficient
positions of a context when its packet is formed, CLAMP_COUNT by one for each
clamped context at the same point, and ZSAT_COUNT by one when a saturated
vector is formed. A faulty context adds to neither RANK_COUNT nor
CLAMP_COUNT. A write of 1 to CTRL bit 1 clears all three counters, and an
event in the same cycle counts after the clear. The free context buffer
entries of STATUS do not include entries promised to admitted contexts. STATUS
``busy`` is set while any slot is allocated, any context is held by the loader,
any vector is buffered or in flight, or any context, vector or order beat waits
at an output. Beats discarded after a missing TLAST do not make the block
busy.

With ``enable`` clear, ``chan_tready`` and ``rx_tready`` are low from the next
cycle. Contexts and vectors already accepted finish and leave. Once
``enable`` is set again, both follow their other rules no later than the third
cycle after the write. The engine's first release is version 1.1, the
release of the detector that it feeds, and its version fields follow the
detector's rules from then on.

Reset
-----

The engine and the detector must share one reset. Resetting the engine alone
would leave the detector holding contexts that the restarted upstream no
longer sends, so the chain either deadlocks or binds new vectors to old
contexts. Resetting the detector alone has the same effect in the other
direction.

While ``rst_n`` is low, ``chan_tready``, ``rx_tready``, ``ctx_tvalid``,
``vec_tvalid``, ``ord_tvalid`` and ``pready`` are low. Reset discards every
context, vector and buffered output beat, frees every slot, returns every
credit, clears ERR and the counters, and returns every register field to its
reset value.

Let E0 be the first rising edge at which ``rst_n`` is high. ``pready`` is
driven from a register and rises at E0, so an APB transfer completes at the
edge after E0 at the earliest, and a transfer whose access phase spans E0 gets
one wait state. The stream inputs take their first beat at the edge after E0
at the earliest. After reset the upstream must restart both streams at a
context boundary, with each context sent before its vectors.
