nks_dmrs architecture
=====================

The estimator is a chain of seven units around one rule: every admitted
block owns a 24-cycle window in each finishing unit, on a schedule fixed at
its admission, so nothing after admission stalls. The units are wired by
name in ``nks_dmrs_top``, and the types that pass between them are in
``nks_dmrs_pkg``. The constant tables (jump matrices and the three scale
tables) are in ``nks_dmrs_tables_pkg``, which ``dv/dmrs/gen/dmrs_tables.py``
generates.

::

   APB ──► regs ◄── events, levels ────────────────────────────────────────┐
   job ──► job (checks, queue of 4, c_init) ──► seq (Gold, jump, chunks)    │
               │ queue tags, head          │ chunk of the current block     │
               ▼                           ▼                                │
   samples ─► despread (pairing, descramble, OCC, sums, double buffer,      │
               admission, credits)                                          │
               │ admit: token, S, E                         credits ▲       │
               ▼                                                   │       │
             noise (|S|^2, residual R, 24 cycles) ──► smooth (window of     │
               three blocks, filter, N0, scaling) ──► out (channel buffer, ─┘
               report buffer) ──► channel, report

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
     - Interface to the next unit
   * - nks_dmrs_regs
     - APB registers, sticky ERR, IRQ, counters, STATUS
     - ``enable``, ``clear``; takes error pulses, counter events, levels and busy
   * - nks_dmrs_job
     - job beats, header checks, derived job fields, queue of four, c_init
       of the six (group, symbol) pairs with one 12 x 14 multiplier
     - queue in age order (``nks_dmrs_job_t``, ``nks_dmrs_cinit_t``, valid,
       c_init ready); ``pop`` removes the oldest
   * - nks_dmrs_seq
     - two sets of seven generator states (x1 and six x2): the current job's
       and the next one's, prepared from the queue head by the constant jump
       matrices, two block-offset bits a cycle
     - ``next_ready``, ``take`` (head becomes current), ``drop`` (head
       closed), ``advance`` (next block); ``chunk`` of the current block
   * - nks_dmrs_despread
     - pairing, framing and tag rules, discard runs; descrambling by sign
       changes and adds; cover codes; S and E per block into one of two
       accumulators; admission of block, poisoned and report-only tokens
       against channel credits, report entries and the 24-cycle spacing
     - ``admit`` pulse with ``nks_dmrs_admit_t``; error pulses; credit counts
   * - nks_dmrs_noise
     - ``|S|^2`` and the residuals of the admitted block, with four squarers
       over 16 steps of the window in the large build and one in the small
     - ``nks_dmrs_block_t`` exactly 24 cycles after admission
   * - nks_dmrs_smooth
     - window of three blocks of S and R, filter, N0 (both wide products
       in three steps each on one 16 x 23 multiplier), reciprocal tables, H
       scaling on four multiplier lanes, rounding and saturation, poisoned
       packets
     - packet beats (``nks_dmrs_beat_t``, any order, each once) and a
       ``nks_dmrs_done_t`` per token
   * - nks_dmrs_out
     - channel buffer (``nks_ram_1r1w``, six packets), report accumulation
       and buffer (eight reports), both output streams, credit returns,
       counter events
     - ports; ``chan_credit`` and ``report_credit`` pulses

Tokens
------

Despread admits three kinds of token, one per window:

* a block token with the block's sums, for every complete block;
* a poisoned token, for every block of a job without a header fault that is
  not complete;
* a report-only token, for a job with a header fault.

A token carries the job descriptor, the block index, whether it is its job's
first token (a report entry was reserved) and last token (the report is
written after it), whether the block is known at admission to be the job's
last complete block, and the report fault bits known so far. The last
token of a job carries every fault of the job. A job's tokens are admitted
in block order and before any token of a later job, so poisoned tokens of a
job closed by a younger job's tag come before the younger job's blocks.

Schedule
--------

Let ``A`` be the admission cycle of a token (the cycle of the ``admit``
pulse).

#. Noise forms the block's squares and residuals in ``A`` to ``A + 23`` and
   hands the block to smooth at exactly ``A + 24`` (cycle ``H``).
#. Smooth keeps the last three handed blocks. A token's forming window starts
   at ``F = H + 24``, except that a block token that needs its successor (the
   filter on or N0 mode 1, and not known to be the job's last) starts at the
   successor's hand-over if that is later. If the successor is not a block
   token of the same job with the next index, the waiting block is its job's
   last complete block. Since hand-overs are at least 24 cycles apart, two
   windows never overlap.
#. Smooth writes beat 0 at ``F + 2`` and beat 2 at ``F + 3``, the H beats
   from ``F + 6``, the N0 beat at ``F + 22`` (large) or ``F + 15`` (small),
   and ends with the done event at ``F + 23`` (large) or ``F + 17``
   (small), so every window ends before the next one starts. Out makes a
   packet readable at its done event, raises ``chan_tvalid`` two cycles
   later when the port is idle, and writes a job's report at its last
   token's done event. Admission to the first channel beat is then
   ``48 + 23 + 2 = 73`` cycles in the large build and 67 in the small.

Despread takes one beat a cycle into the accumulator of the block it
belongs to. A block's sums are complete three cycles after its last beat,
and the block is admitted in the cycle after, when a credit and the spacing
allow, so the admission delay is four cycles. Its accumulator is free from the cycle after admission,
when noise has copied the sums. Despread holds ``smp_tready`` low at a
block's first beat while both accumulators hold blocks, and at a job's
first beat while seq has not prepared the job.

The job unit checks a header in two register stages while its later beats
arrive, so a job is waiting from the edge after its last beat. Its six
c_init values take three products of one 14-bit multiplier (the second
symbol adds ``2 * N_ID + 1`` to the first symbol's product) and are ready
five cycles later. Seq prepares the queue head in seven cycles once its
c_init is ready: one cycle forms the x2 states at bit 1600 from c_init,
then six cycles apply two bits of the block offset each, by a matrix
formed at elaboration from the two bits' constant matrices, for all seven
states at once. The current job's states advance by
one block (12 or 8 bits) at each ``advance``, and ``chunk`` gives the low
12 bits of ``x1 xor x2`` of each state, which are ``c(12c')`` onward for
the block ``c'`` in progress.

Credits
-------

Despread counts six channel credits and eight report entries. A block or
poisoned token takes a channel credit at admission, and a job's first token
takes a report entry. Out returns a channel credit when a packet's last beat
leaves the channel port, and a report entry when a report's last beat leaves
the report port. With outputs ready a credit returns about 97 cycles after
its admission, within the four windows that the six credits cover at full
rate.

Memories
--------

The two accumulators and the three-block window are flip-flops (about 2.2
kbit a block in the large build). The channel buffer is ``nks_ram_1r1w``
of 64 bits by ``6 * CHAN_BEATS`` words, a macro in the large build and
flip-flops in the small. The report buffer is 64 bits by
``8 * (2 + LAYERS)`` words of flip-flops.
