nks_dmrs interface specification
================================

nks_dmrs is the uplink DMRS channel and noise estimator that feeds the
preprocessing engine. For each job, one DMRS occasion of one PUSCH
allocation, it takes the received DMRS resource elements of every receive
antenna, removes the DMRS sequence and the orthogonal cover codes, and sends
one channel packet per resource block in the engine's channel format: the
channel matrix H of the job's layers in the units of the samples, and the
noise variance N0. It also sends one report packet per job. Everything here
is visible at the ports and registers, and the reference model is written
from this document alone. Where the RTL and this document disagree, this
document decides.

The block covers PUSCH with transform precoding disabled, the normal cyclic
prefix, DMRS configuration types 1 and 2, single- and double-symbol DMRS,
and a contiguous allocation of 1 to 275 resource blocks whose common
resource block index runs from 0 to 2473. The model of a received DMRS
element on antenna ``a`` is ``y = beta * w_f * w_t * r * h + w``, where
``h`` is the channel of the port in the units in which the data symbols of
unit average power are received, and ``E|w|^2 = N0``. The fixed-point
targets are measured at a sample level of about 2^11 rms per real part. The
block works at any level and loses precision only below that.

Builds
------

The configuration struct in ``nks_dmrs_pkg`` selects the build with the
project's build macro (``NKS_BUILD_SMALL`` selects the small build). Both
builds have the same ports and field widths.

.. list-table::
   :header-rows: 1

   * - Build
     - Layers ``n`` max (LAYERS)
     - Antennas ``m`` max (ANTENNAS)
     - Channel packet beats
     - Report packet beats
   * - large
     - 4
     - 8
     - 19
     - 6
   * - small
     - 2
     - 4
     - 7
     - 4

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
   * - job_tvalid, job_tready, job_tlast
     - in, out, in
     - 1
     - job stream, one packet of five beats per job
   * - job_tdata
     - in
     - 64
     - job beat
   * - smp_tvalid, smp_tready, smp_tlast
     - in, out, in
     - 1
     - sample stream, one beat per subcarrier, one packet per job
   * - smp_tdata
     - in
     - 256
     - eight complex 16-bit samples, one per antenna
   * - smp_tuser
     - in
     - 8
     - the job's base tag
   * - chan_tvalid, chan_tready, chan_tlast
     - out, in, out
     - 1
     - channel stream to the engine's channel port, one packet per block
   * - chan_tdata
     - out
     - 64
     - channel beat
   * - rep_tvalid, rep_tready, rep_tlast
     - out, in, out
     - 1
     - report stream, one packet per job
   * - rep_tdata
     - out
     - 64
     - report beat
   * - irq
     - out
     - 1
     - level, OR of the ERR bits enabled in IRQ_MASK

All AXI4-Stream ports follow the usual rules. A beat transfers at a rising
edge where TVALID and TREADY are both high, and a master holds TVALID and its
data until the transfer.

Job stream
----------

A job is one packet of five beats with TLAST on beat 4. Fields marked as
carried are not checked and are copied into every channel packet of the job.
Reserved bits are ignored.

Job beat 0 has the layout of the engine's channel header beat 0 where the two
share fields:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - tag
     - base tag of the job, matched against the sample stream's TUSER
   * - 10:8
     - layers
     - ``n``, 1 to LAYERS
   * - 16:12
     - k
     - carried, the detector's K
   * - 18:17
     - prune
     - carried, the detector's pruning mode
   * - 31:20
     - mod
     - carried, three bits per layer
   * - 35:32
     - antennas
     - ``m``, 1 to ANTENNAS
   * - 36
     - mmse
     - carried
   * - 37
     - sort
     - carried
   * - 40
     - type
     - 0 for DMRS configuration type 1, 1 for type 2
   * - 41
     - double
     - 0 for single-symbol DMRS, 1 for double-symbol
   * - 43:42
     - cdm
     - number of CDM groups without data, 1 to 2 for type 1 and 1 to 3 for type 2
   * - 44
     - smooth
     - 0 for no smoothing of H, 1 for the three-tap filter
   * - 46:45
     - n0_mode
     - 0 per block, 1 three-block window, 2 the job's own N0
   * - 55:48
     - clip
     - carried, the detector's LLR clip

Job beat 1:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - port
     - four bits per layer, layer ``l`` at ``4l``: its PUSCH DMRS port, 0 to 7 for type 1 and 0 to 11 for type 2
   * - 27:16
     - start
     - the allocation's first common resource block, 0 to 2473
   * - 40:32
     - count
     - the number of resource blocks, 1 to 275, with ``start + count <= 2474``
   * - 55:48
     - slot
     - slot number ``n_s`` within the frame, 0 to 159
   * - 59:56
     - symbol
     - first DMRS symbol ``l0`` of the occasion within the slot, 0 to 13, at most 12 for double-symbol DMRS

Job beat 2 holds the scrambling of each CDM group ``g`` (0 to 2): ``N_ID(g)``
in bits ``16g + 15 : 16g``, ``n_SCID(g)`` in bit ``48 + g`` and the lambda
term ``lt(g)`` in bit ``52 + g``. Job beat 3 holds the job's own N0 in bits
31:0 in the engine's N0 format (unsigned, ``N0 = code / 16``), used only in
N0 mode 2. Job beat 4 holds the eight alphas of the engine's header beat 2,
carried.

Header checks
~~~~~~~~~~~~~

A job has a header fault when any of these holds:

* ``n`` is 0 or above LAYERS, or ``m`` is 0 or above ANTENNAS;
* cdm is 0, or 3 with type 1, or n0_mode is 3;
* start is above 2473, count is 0 or above 275, or ``start + count > 2474``;
* slot is above 159, symbol is above 13, or above 12 with double set;
* the port of a layer ``l < n`` is above 7 (type 1) or above 11 (type 2);
* with double clear, a layer ``l < n`` has a port with ``w_t(1) = -1``;
* two layers below ``n`` have the same port;
* the CDM group of a layer below ``n`` is not below cdm;
* TLAST is set on a beat before beat 4, or clear on beat 4.

When TLAST comes early the packet ends at that beat, and the missing beats
are taken as zero. When TLAST is missing on beat 4, the packet ends there and
the following beats, up to and including the next beat with TLAST, are
discarded. The port fields of layers at or above ``n``, and the scrambling
fields of unused CDM groups, are ignored. The carried fields are copied as
they are, all twelve mod bits included.

The job is queued when its packet ends. The queue holds four jobs, and
``job_tready`` is low while it is full. The host must give the queued jobs
different base tags, and must send a job's whole packet before the first
beat of its sample packet.

DMRS rules
----------

The estimator implements these rules of the NR specifications "Physical
channels and modulation" (sections 5.2.1 and 6.4.1.1) and "Physical layer
procedures for data" (table 6.2.2-1).

Gold sequence. ``x1(0) = 1``, ``x1(1..30) = 0`` and
``x1(n + 31) = x1(n + 3) xor x1(n)``. ``x2(i)`` for ``i`` from 0 to 30 is bit
``i`` of ``c_init``, and
``x2(n + 31) = x2(n + 3) xor x2(n + 2) xor x2(n + 1) xor x2(n)``. The sequence
is ``c(n) = x1(n + 1600) xor x2(n + 1600)``.

Scrambling initial value. For CDM group ``g`` and the DMRS symbol ``l`` in the
slot (``l0``, and ``l0 + 1`` for the second symbol of double-symbol DMRS),

``c_init = (2^17 * (14 * n_s + l + 1) * (2 * N_ID(g) + 1) + 2^17 * lt(g) + 2 * N_ID(g) + n_SCID(g)) mod 2^31``.

The host sets the fields of each group to apply either NR rule: with the
release 15 rule every group gets the same ``N_ID`` and ``n_SCID`` and
``lt = 0``; with the group-dependent rule group 1 gets ``N_ID`` and
``n_SCID`` of ``1 - n_SCID`` and the lambda term is set where the rule sets
it.

Resource elements. Subcarrier ``k`` is counted from subcarrier 0 of common
resource block 0, so block ``c`` holds subcarriers ``12c`` to ``12c + 11``.
Element ``j`` of CDM group ``g`` in block ``c`` has sequence index
``i = 6c + j`` (type 1, ``j`` from 0 to 5) or ``i = 4c + j`` (type 2, ``j``
from 0 to 3), with ``k' = j mod 2``, and lies on subcarrier:

* type 1: ``12c + 2j + g``;
* type 2: ``12c + 6 * floor(j / 2) + (j mod 2) + 2g``.

Its sequence bits are ``c(2i)`` and ``c(2i + 1)``, and the DMRS value is
``r = ((1 - 2c(2i)) + j (1 - 2c(2i + 1))) / sqrt(2)``. The same element of
both symbols of double-symbol DMRS uses the same ``i``, each symbol with its
own ``c_init``.

Ports. Type 1, ports 0 to 7: group ``(p / 2) mod 2``, ``w_f(1) = -1`` for odd
``p``, ``w_t(1) = -1`` for ``p >= 4``. Type 2, ports 0 to 11: group
``(p mod 6) / 2``, ``w_f(1) = -1`` for odd ``p``, ``w_t(1) = -1`` for
``p >= 6``. ``w_f(0) = w_t(0) = 1``. Element ``j`` of the first symbol
(``l' = 0``) and of the second (``l' = 1``) is weighted by
``w_f(k') * w_t(l')``.

Amplitude. ``beta`` is 1, sqrt(2) or sqrt(3) for 1, 2 or 3 CDM groups
without data (the field cdm).

A CDM group is used when a layer below ``n`` has a port in it. ``P(g)`` is the
number of such layers, and the number of elements of a used group in a block
is ``N = 6`` (type 1) or ``4`` (type 2), doubled for double-symbol DMRS.

Sample stream
-------------

One packet per job carries every subcarrier of the job's blocks in
increasing order, with the job's base tag in TUSER on every beat and TLAST on
the last. Beat entry ``y(a)`` of antenna ``a`` is in bits ``32a + 31 : 32a``,
real part low and imaginary part high, both signed 16-bit, as in the engine's
receive format. Entries with ``a >= m`` are ignored. With single-symbol DMRS
a block is 12 beats, subcarriers ``12c`` to ``12c + 11``. With double-symbol
DMRS it is 24 beats, the 12 subcarriers of symbol ``l0`` and then the 12 of
symbol ``l0 + 1``. The expected packet length is ``count * 12`` or
``count * 24`` beats. Beats on subcarriers of unused groups are taken and
ignored.

Pairing
~~~~~~~

Sample packets are paired with jobs by TUSER. A job is waiting from the edge
after the one at which its job packet ended until its sample packet starts or
it is closed. The first beat of a packet is judged against the jobs waiting at
the edge of its handshake, so a job packet that ends at that same edge is not
seen. While no job is waiting, ``smp_tready`` stays low at a packet's first
beat.

#. If TUSER equals the base tag of the oldest waiting job J, the packet is
   J's.
#. Otherwise, if it equals the base tag of a younger waiting job, let Y be the
   oldest such job. Every waiting job older than Y is closed with a framing
   fault, and the packet is Y's.
#. Otherwise the packet is an orphan. The framing error bit is not set, the
   orphan bit is, and the beats are discarded.

Inside a packet, each later beat is judged in turn:

* A beat whose TUSER differs from the packet's tag ends the packet before
  it, and is judged as the first beat of the next packet. If the packet
  belongs to a job, the job has a tag fault.
* A job's packet ends at its expected length or at an earlier TLAST. An
  earlier TLAST is a framing fault. A missing TLAST on the last expected
  beat is a framing fault too, and the following beats with the same TUSER
  are discarded up to and including the next TLAST.
* An orphan packet, and the packet of a job with a header fault, are
  discarded up to and including their TLAST.
* A discarded run (an orphan packet, the tail after a missing TLAST) also
  ends before a beat with another TUSER, which is judged as the first beat
  of the next packet, with no fault.

A tag fault sets only the tag bit, in ERR and in the job's report. A job with
a header fault takes a queue entry and is paired like any other job. Its
report has ``n``, the block count and every sum zero, and carries the header
fault with any framing or tag fault of its packet.

A block is complete when all its beats were accepted within its job's
packet. Every block of a job that is not complete, because the packet ended
early or the job was closed, leaves as a poisoned packet, and the job's last
complete block is its last block for the filter and the N0 window below. A
job with a header fault sends no channel packet, and a job closed before its
packet started sends only poisoned packets (none with a header fault).

Arithmetic
----------

The estimator works on integers. Every rounding uses one rule, written
``rnd(v, s)``: ``floor((v + 2^(s-1)) / 2^s)``, so halves round towards plus
infinity. ``sat(v)`` is ``v`` limited to the range -32768 to 32767. Sums and
products are exact unless a rounding is written.

Per block, antenna ``a < m`` and element ``e`` of a used group ``g``, with
``s0 = 1 - 2c(2i)`` and ``s1 = 1 - 2c(2i + 1)`` from the sequence of that
group and symbol:

* descrambled value ``d = y * (s0 - j s1)``, so
  ``Re d = s0 * Re y + s1 * Im y`` and ``Im d = s0 * Im y - s1 * Re y``;
* despread sum of layer ``l`` with port ``p`` in group ``g``:
  ``S(l, a) = sum over the group's elements of both symbols of w_f(k') * w_t(l') * d``;
* energy ``E(g, a) = sum over the same elements of (Re y)^2 + (Im y)^2``.

``|Re d|`` and ``|Im d|`` are at most 2^16, so ``S`` fits 21 bits signed.

Residual. ``R(g, a) = 2 * N * E(g, a) - sum over layers l in g of |S(l, a)|^2``,
which is never negative because the cover codes of a group are orthogonal. The
block's residual is ``R = sum over a < m and used g of R(g, a)`` and its
degrees of freedom are ``D = sum over used g of (N - P(g))``.

Channel estimate. With the filter off, ``T = 4 * S(b)``. With the filter on,
within the job's complete blocks:

* ``T = S(b - 1) + 2 * S(b) + S(b + 1)`` for a block with both neighbours;
* ``T = 3 * S(b) + S(b + 1)`` for the job's first block when it has a next;
* ``T = 3 * S(b) + S(b - 1)`` for the last block when it has a previous;
* ``T = 4 * S(b)`` for a job of one complete block.

Each part of ``h(a, l)`` for ``a < m`` and ``l < n`` is then
``sat(rnd(T * K, 24))`` with
``K = round(2^24 / (4 * sqrt(2) * beta * N))``:

.. list-table::
   :header-rows: 1

   * - Type, symbols
     - cdm 1
     - cdm 2
     - cdm 3
   * - type 1, single (N = 6)
     - 494303
     - 349525
     - 
   * - type 1, double (N = 12)
     - 247152
     - 174763
     - 
   * - type 2, single (N = 4)
     - 741455
     - 524288
     - 428079
   * - type 2, double (N = 8)
     - 370728
     - 262144
     - 214040

An entry is saturated when either part was limited. Entries with ``a >= m``
or ``l >= n`` are zero and never saturated.

Noise variance. In mode 0 the window is the block alone. In mode 1 it is the
block and those of its neighbours ``b - 1`` and ``b + 1`` that are complete
blocks of the same job, so one to three blocks. With ``Rw`` the sum of the
window's residuals and ``x = D`` times the number of its blocks,

``X = rnd(Rw * Q(x), 22)`` with ``Q(x) = round(2^22 / x)``,

``N0 code = min(2^32 - 1, rnd(X * U(N * m), 20))`` with
``U(v) = round(2^23 / v)``.

``x`` runs from 2 to 66 and ``N * m`` from 4 to 96 (the tables are
defined from 1 to 69 and from 4 to 96). The N0 code is in the
engine's format, 16 times N0 in the sample units squared. In mode 2 the N0
code is the job's own field for every block.

Channel packet
--------------

Block ``b`` (0 to count - 1) of a job sends one packet of CHAN_BEATS beats in
the engine's channel format, with TLAST on the last beat.

* Beat 0: bits 7:0 the tag ``(base tag + b) mod 256``, 10:8 ``n``, 16:12 k,
  18:17 prune, 31:20 mod, 35:32 ``m``, 36 mmse, 37 sort, 55:48 clip, and zero
  elsewhere.
* Beat 1: bits 31:0 the N0 code, 63:32 zero.
* Beat 2: the carried alphas.
* Beat ``3 + (l * ANTENNAS + a) / 2``: ``h(a, l)`` in bits 31:0 for even ``a``
  and 63:32 for odd ``a``, real part low, imaginary part high.

A poisoned packet has the tag of its block in beat 0 and every other bit of
every beat zero, so the engine takes ``n = 0`` as a header fault and poisons
the context in turn.

Report packet
-------------

Each job sends one report of ``2 + LAYERS`` beats, TLAST on the last.

.. list-table::
   :header-rows: 1

   * - Beat, bits
     - Field
   * - 0, 7:0
     - base tag
   * - 0, 10:8
     - ``n``, zero for a job with a header fault
   * - 0, 24:16
     - blocks sent as good packets
   * - 0, 47:32
     - saturated entries over the job's packets
   * - 0, 48
     - header fault
   * - 0, 49
     - framing fault (packet ended early, TLAST missing, or job closed)
   * - 0, 50
     - tag fault
   * - 1, 63:0
     - sum of the N0 codes of the good packets
   * - ``2 + l``, 63:0
     - layer ``l``: sum over the good packets and ``a < m`` of ``Re h^2 + Im h^2`` (zero for ``l >= n``)

Other bits are zero. The host divides the sums by the block count.

Order, admission and timing
---------------------------

Channel packets leave in job order and block order: every block of every job
without a header fault sends exactly one packet, good or poisoned. Reports
leave in job order. A job's report leaves after the last beat of its last
packet has been written into the channel output buffer, so it may leave
before that packet's beats leave the channel port.

The estimator works in windows of 24 cycles. A block is admitted once its
sums are complete, a channel output credit is free (six packets), for a job's
first block a report entry is free (eight reports), and 24 cycles have passed
since the previous admission. A poisoned block is admitted under the same
rules, and so is a job with a header fault, which needs a report entry and no
channel credit. Credits are returned when a packet's or a report's last beat
leaves its port. Once admitted, a block never stalls. A block's packet is
formed in a window that starts 48 cycles after its admission. With the filter
on, or in N0 mode 1, a block that is not its job's last complete block waits
for the admission of the next block; its window then starts 24 cycles after
that admission if this is later.

``smp_tready`` is low only at the first beat of a block (or of a packet), when
both block accumulators are full, while the job's sequences are not ready, or
while older jobs are closed, and under the rules of Pairing and Reset.

.. list-table::
   :header-rows: 1

   * - Figure
     - Condition
     - Requirement
   * - rate
     - headers sent ahead, outputs ready, single or double symbol, jobs of any size
     - one block every 24 cycles sustained
   * - admission delay, from a block's last sample beat to its admission
     - the previous admission at least 24 cycles earlier, a credit and a report entry free
     - at most 8 cycles, the same for every block of a build
   * - latency, from admission to the first cycle of ``chan_tvalid`` with the block's packet
     - outputs ready, the next block of the job admitted 24 cycles later or the block its job's last
     - at most 80 cycles, the same for every block of a build

With sample blocks paced at one per 24 cycles, each packet's first beat
therefore comes a fixed number of cycles, at most 88, after its block's last
sample beat. The README gives the measured values.

Errors
------

Each fault sets one sticky bit of the ERR register, which reads as set no
later than the second cycle after the handshake that shows the fault: the
beat that ends a job packet for a header fault, the beat that ends or closes
a packet for a framing fault, the first beat of an orphan packet, and the
beat with the other tag for a tag fault. Older jobs are closed while the
first beat that closes them waits, so their framing fault can read as set
before that beat's handshake. A beat with another tag likewise ends its job's
packet while it waits, so the tag fault, the job's poisoned packets, its
report and JOB_COUNT can show before that beat's handshake. When a fault and a
write-one-to-clear of the same bit meet in one cycle, the bit stays set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Cause
     - Effect
   * - 0
     - header
     - a header check fails
     - no channel packet; the report carries the fault
   * - 1
     - framing
     - a sample packet ended early or missed its TLAST, or its job was closed by a younger job's tag
     - blocks not complete leave poisoned
   * - 2
     - orphan
     - a sample packet whose first TUSER matches no waiting job
     - discarded
   * - 3
     - tag
     - a beat inside a job's packet with another TUSER
     - blocks not complete leave poisoned; the beat starts the next packet

A saturated H entry is counted (SAT_COUNT and the report) and is not an error.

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
     - 0x4E440102
     - 31:16 block identifier (0x4E44), 15:8 major version, 7:0 minor version
   * - 0x004
     - BUILD
     - RO
     - build
     - 3:0 LAYERS, 7:4 ANTENNAS, 11:8 job queue entries (4), 15:12 channel credits (6), 19:16 report entries (8)
   * - 0x008
     - CTRL
     - RW
     - 0x1
     - 0 enable, 1 clear counters (write 1, reads 0)
   * - 0x00C
     - STATUS
     - RO
     - 0x00080600
     - 2:0 queued jobs, 11:8 free channel credits, 19:16 free report entries, 24 busy
   * - 0x010
     - ERR
     - W1C
     - 0x0
     - 0 header, 1 framing, 2 orphan, 3 tag
   * - 0x014
     - IRQ_MASK
     - RW
     - 0x0
     - 3:0 interrupt enable per ERR bit
   * - 0x020
     - JOB_COUNT
     - RO
     - 0x0
     - 31:0 reports written
   * - 0x024
     - BLOCK_COUNT
     - RO
     - 0x0
     - 31:0 good channel packets written
   * - 0x028
     - SAT_COUNT
     - RO
     - 0x0
     - 31:0 saturated H entries

The counters stop at 0xFFFFFFFF and grow when a packet or report is written
into its output buffer. A write of 1 to CTRL bit 1 clears all three, and an
event in the same cycle counts after the clear. Queued jobs are those whose
header has ended and whose sample packet has not started. Free credits do not
include those reserved by admitted blocks. STATUS ``busy`` is set while any
job is queued or being received, any block is accumulated, admitted or
waiting, or any packet or report waits at an output. Beats discarded after a
missing TLAST do not make the block busy.

With ``enable`` clear, ``job_tready`` and ``smp_tready`` are low from the
next cycle. Jobs, blocks and packets already accepted finish and leave. Once
``enable`` is set again, both follow their other rules no later than the
third cycle after the write. The estimator's first release is version 1.2.

Reset
-----

The estimator, the engine and the detector must share one reset. Resetting
the estimator alone could leave the engine holding half a channel packet,
whose remainder the next packet would fill.

While ``rst_n`` is low, ``job_tready``, ``smp_tready``, ``chan_tvalid``,
``rep_tvalid`` and ``pready`` are low. Reset discards every job, sample,
block and buffered output beat, returns every credit, clears ERR and the
counters, and returns every register field to its reset value.

Let E0 be the first rising edge at which ``rst_n`` is high. ``pready`` is
driven from a register and rises at E0, so an APB transfer completes at the
edge after E0 at the earliest, and a transfer whose access phase spans E0 gets
one wait state. The stream inputs take their first beat at the edge after E0
at the earliest. After reset the upstream must restart both streams at a
packet boundary.
