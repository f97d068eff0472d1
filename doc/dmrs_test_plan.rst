nks_dmrs test plan
==================

The estimator is verified at the top level by its C++ harness, which drives
the job, sample and APB ports with random valid and ready, holds either output
low on request, and compares every channel and report beat bit for bit with
the transaction-level model. The model is written from the nks_dmrs interface
specification. Its model selftest checks it against hand-worked blocks,
noiseless jobs with exact integer channels and an independent bit-serial Gold
generator. The sequence unit has a testbench of its own, which runs the job
queue and ``nks_dmrs_seq`` against the bit-serial generator over random jobs
at random and special start blocks. Concurrent assertions in the RTL check the
handshakes, the credits, the queue, the accumulator buffers, the token order
and the fixed schedules in every run.

The top-level tests are listed in ``dv/dmrs/tests/tests.list``, one line per
build, test, seed and options. Both builds run every line under Verilator,
and the lines marked ``s`` also run under the simulator of record. The
harness, its options and the way to run a test are described in
``dv/dmrs/README.rst``.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - regs_reset
     - reset values of every register, an access whose access phase spans E0
       and one set up at E0, ``pslverr`` on unmapped and read-only addresses,
       byte strobes, each ERR bit with its interrupt and write-one-to-clear,
       the counters and their clear, and a reset in traffic that returns every
       field
   * - traffic
     - random legal jobs, with a share of header faults where asked, under
       random valid and ready on every port and background register reads,
       IRQ_MASK writes, ERR clears, enable toggles and counter clears
   * - scenario
     - the directed scenarios below, each followed by good jobs; the full-rate
       scenarios also measure the rate
   * - hold
     - one output held low for long stretches; with the report port held, no
       more jobs have packets out and reports owed than the eight report
       entries, and admission resumes on release
   * - enable
     - CTRL enable cleared inside sample packets and set again; accepted work
       still leaves while the inputs are closed
   * - reset
     - resets of 1 to 12 cycles in traffic, each with an APB access in the
       first cycle after it, then traffic that must match a fresh model
   * - stopped_clock_reset
     - resets with the clock stopped low and released while it is low, from
       time zero with no rising edge before E0, and in traffic after the
       outputs have drained and with beats in flight. Each is followed by an
       APB access set up at E0, the counters read as zero and traffic that
       must match a fresh model
   * - reset_event
     - ``dv/dmrs/reset/nks_dmrs_reset_tb.sv``, a SystemVerilog testbench run
       event-driven by the simulator on each build
       (``dmrs-reset-event-large`` and ``dmrs-reset-event-small``), with the
       RTL's assertions and the bound properties on. Four resets are held
       with the clock stopped low, at power-up, after twenty idle edges, and
       twice in traffic, where the last edge before the reset takes the last
       beat of a channel packet or of a report. The outputs must be low in reset, ``pready``
       low at E0 and high at every later edge, an ID read set up at E0 must
       return the reset value and no stream beat may be taken at E0. After
       each reset in traffic, every channel and report beat of eight good
       jobs must match the model. A failed assertion, or traffic that has not
       drained within 50 edges per sample beat plus 2,000, fails the run
   * - rate
     - jobs sent ahead with every valid and ready high, 1-, 2- and 60-block
       jobs and a mix, single and double symbol; packets exactly 24 cycles
       apart
   * - latency
     - blocks paced 24 cycles apart with outputs ready, the same latency for
       every block and at most 88 cycles from the last sample beat; at full
       input rate, packets 24 cycles apart
   * - discard_cuts
     - jobs let out one at a time: a header-faulty job whose first sample beat
       is taken in the cycle after its job packet ends and whose packet has no
       TLAST, and an orphan packet without TLAST, each ended by the next job's
       first beat

The harness checks the port rules in every test: levels in reset and at E0,
``pready`` from E0 on, outputs held until their transfer, no stall inside a
block of a clean sample packet, stream readies low from the cycle after
enable is cleared, and the report entries. At the end of a test every
expected beat must have left and ERR, the counters, STATUS and ``irq`` must
agree with the model. After a counter clear in traffic (``+count_clears``),
each counter is checked against a range, because the outputs owed at the
clear may be counted on either side of it.

Directed scenarios
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Scenario
     - Jobs
   * - ports_type1, ports_type2
     - every port of the type as a one-layer job and inside full-width jobs
   * - mixed_groups
     - ports over every CDM group under each scrambling rule, and groups above
       zero only
   * - common_blocks
     - allocations at common blocks 0, 274, 2199 and 2464 to 2473
   * - job_sizes
     - one-, two- and 275-block jobs back to back in every smoothing and N0
       mode
   * - short_jobs_rate, rate_single, rate_double
     - one- and two-block jobs mixing modes, and mixed sizes of one duration,
       at full rate
   * - zero_samples, full_scale, saturation, extreme_samples
     - zero samples, full-scale sign patterns, clipped inputs and extreme or
       uniform random codes
   * - channel_styles, random_jobs
     - flat, per-block and frequency-selective channels over SNR, level and
       timing offset, and random legal jobs
   * - header_faults, header_fault_skipped
     - every header check failing alone, and header-faulty jobs whose sample
       packets never come
   * - job_swallowed
     - a job packet without TLAST that swallows the next job packet, whose
       samples become an orphan
   * - sample_last_missing, sample_last_early
     - sample packets without TLAST and tails of up to 30 beats, and TLAST
       early inside a block, on a block's last beat and on the first beat
   * - sample_skipped, orphans, tag_change
     - skipped sample packets closed by a younger tag, orphans of stray and
       finished tags, and tag changes inside a packet
   * - report_hold, fault_mix
     - 80 one-block jobs with header faults under a held report port, and
       random faults among good jobs

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Test or check
     - Cover points
   * - Registers, ERR with its clear, IRQ and the counters
     - regs_reset, traffic with ``+err_clears``, ``+mask_writes`` and
       ``+count_clears``
     - error_set_at_clear, counter_clear_with_event
   * - Job packet, header checks and queue
     - header_faults, job_swallowed, traffic with ``+faults``, hold
     - queue_full_waits, job_tlast_early, job_tlast_missing,
       job_tail_discarded, header_fault, push_with_pop
   * - c_init and the jump to the start block
     - common_blocks, traffic, the sequence testbench, discard_cuts
     - cinit_dropped_at_pop, cinit_lands_at_pop, restart_while_jumping,
       jump_to_block_zero, jump_to_top_blocks
   * - Descrambling, cover codes and block sums
     - ports_type1, ports_type2, mixed_groups, the sample styles
     - none
   * - Pairing by tag, framing and discarded runs
     - sample_last_missing, sample_last_early, sample_skipped, orphans,
       tag_change, discard_cuts, fault_mix
     - close_older_job, close_two_jobs, orphan_packet, orphan_cut_by_tag,
       tag_change_in_block, tag_change_at_block, sample_tlast_early_in_block,
       sample_tlast_early_at_block, sample_tlast_missing,
       sample_tail_discarded, sample_tail_cut_by_tag,
       faulty_packet_cut_by_tag
   * - Sample port backpressure
     - traffic and rate with outputs ready or held
     - accumulators_full, sequence_not_ready, records_full_waits
   * - Admission, credits and report entries
     - hold, report_hold, traffic with ``+chan_ready`` and ``+rep_ready``,
       rate
     - admit_held_by_spacing, admit_held_by_channel_credits,
       admit_held_by_report_entries, report_only_held_by_entries,
       credit_back_at_admission
   * - Tokens: blocks, poisoned blocks and report-only jobs
     - sample_last_early, sample_skipped, header_faults, fault_mix
     - report_only_token, poison_after_good_blocks, poison_whole_job,
       last_complete_block_short, poison_window, report_only_window
   * - Three-tap filter and N0 window
     - job_sizes, short_jobs_rate, traffic with ``+smooth`` and ``+n0_mode``
     - filter_both_neighbours, filter_first_block, filter_last_block,
       filter_single_block, noise_window_three, noise_window_single,
       last_block_cut_short
   * - Rounding and saturation of H and N0
     - saturation, extreme_samples, full_scale, traffic with
       ``+style=extreme``
     - h_saturated_high, h_saturated_low, n0_x_limited, n0_code_at_max
   * - Output buffers, report sums and their carries
     - hold, traffic with ``+ready_burst``, saturation, extreme_samples
     - channel_stalled_full, report_stalled_full, report_ahead_of_packets,
       n0_sum_carry, n0_carry_at_report, power_sum_carry
   * - Rate and fixed latency
     - rate, latency, short_jobs_rate
     - none
   * - Enable cleared under traffic
     - enable, traffic with ``+enable_toggles``
     - enable_closed_in_packet
   * - Reset in mid-traffic and the first cycle after reset
     - reset, regs_reset, stopped_clock_reset
     - reset_with_queue, reset_with_blocks, reset_with_windows,
       reset_with_packets, reset_with_reports, apb_at_release

Design review findings
----------------------

The five findings of the estimator's plan review (ER1 to ER5 in the design
review) are covered as follows.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Finding
     - Tests
     - Cover points
   * - ER1
     - sample_last_missing, sample_last_early, sample_skipped, orphans,
       tag_change and discard_cuts, each followed by good jobs that must
       match the model bit for bit
     - close_older_job, close_two_jobs, orphan_packet, orphan_cut_by_tag,
       sample_tlast_missing, sample_tail_discarded,
       sample_tlast_early_in_block, last_complete_block_short,
       last_block_cut_short
   * - ER2
     - short_jobs_rate and rate with ``+counts=1,2,1,5,1,275``, with the
       packet spacing checked on every packet
     - filter_first_block, filter_last_block, filter_single_block
   * - ER3
     - latency paced at one block per window and at full input rate
     - admit_held_by_spacing
   * - ER4
     - common_blocks at blocks 0, 274, 2199 and 2464 to 2473, and the
       sequence testbench at random and special start blocks
     - jump_to_block_zero, jump_to_top_blocks
   * - ER5
     - report_hold, and hold with the report port held under one-block and
       header-faulty jobs
     - admit_held_by_report_entries, report_only_held_by_entries,
       report_stalled_full

Cover points
------------

The cover points are ``cover property`` statements in the bind modules
``dv/coverage/nks_dmrs_cover_*.sv``, so the RTL carries none of them. They are
bound into the Verilator models of the top-level testbench only. Every point
exists in both builds and must be hit at least once in each. A point counts
once per cycle in which it holds. "Formed" below means the first cycle of a
token's forming window in ``nks_dmrs_smooth``.

.. list-table::
   :header-rows: 1
   :widths: 32 18 50

   * - Point
     - Bound to
     - Condition
   * - reset_with_queue, reset_with_blocks, reset_with_windows,
       reset_with_packets, reset_with_reports
     - nks_dmrs_top
     - ``rst_n`` is asserted while a job is queued, an accumulator holds a
       block, noise or smooth runs a window, or the channel or report buffer
       or port holds a beat
   * - apb_at_release
     - nks_dmrs_top
     - an APB access phase spans E0
   * - enable_closed_in_packet
     - nks_dmrs_top
     - enable is low while a sample beat is offered inside an open packet
   * - error_set_at_clear
     - nks_dmrs_regs
     - a fault meets a write-one-to-clear of its ERR bit
   * - counter_clear_with_event
     - nks_dmrs_regs
     - a counter clear meets a job, block or saturation event
   * - queue_full_waits
     - nks_dmrs_job
     - a job beat is offered while the queue holds four jobs
   * - job_tlast_early, job_tlast_missing
     - nks_dmrs_job
     - TLAST comes before job beat 4, or is missing on it
   * - job_tail_discarded
     - nks_dmrs_job
     - a job beat after a missing TLAST is discarded
   * - header_fault
     - nks_dmrs_job
     - a job is queued with a header fault
   * - push_with_pop
     - nks_dmrs_job
     - a job is queued in the cycle in which the head leaves
   * - cinit_dropped_at_pop
     - nks_dmrs_job
     - the head leaves while one of its c_init products is in flight
   * - cinit_lands_at_pop
     - nks_dmrs_job
     - a c_init product lands on a younger entry as the head leaves
   * - restart_while_jumping
     - nks_dmrs_seq
     - the head is taken or dropped before its generators reach the start
       block
   * - jump_to_block_zero, jump_to_top_blocks
     - nks_dmrs_seq
     - a head is prepared for common block 0, or for block 2464 or above
   * - close_older_job, close_two_jobs
     - nks_dmrs_despread
     - a first beat closes the oldest waiting job, and another job behind it
       is to be closed as well
   * - orphan_packet, orphan_cut_by_tag
     - nks_dmrs_despread
     - a first beat starts an orphan packet, and an orphan ends at a beat with
       another tag
   * - tag_change_in_block, tag_change_at_block
     - nks_dmrs_despread
     - a beat with another tag ends a job's packet inside a block, or at a
       block boundary
   * - sample_tlast_early_in_block, sample_tlast_early_at_block
     - nks_dmrs_despread
     - TLAST comes inside a block, or on the last beat of a block that is not
       the job's last
   * - sample_tlast_missing, sample_tail_discarded, sample_tail_cut_by_tag
     - nks_dmrs_despread
     - TLAST is missing on the last expected beat, a beat of the tail is
       discarded, and a tail ends at a beat with another tag
   * - faulty_packet_cut_by_tag
     - nks_dmrs_despread
     - the packet of a header-faulty job ends at a beat with another tag
   * - accumulators_full
     - nks_dmrs_despread
     - a block's first beat waits because both accumulators hold blocks
   * - sequence_not_ready
     - nks_dmrs_despread
     - a job's first beat waits for its generators
   * - records_full_waits
     - nks_dmrs_despread
     - a first beat waits because four jobs still owe tokens
   * - admit_held_by_spacing
     - nks_dmrs_despread
     - a ready token waits for the 24-cycle spacing
   * - admit_held_by_channel_credits
     - nks_dmrs_despread
     - a ready token waits, after the spacing, for a channel credit
   * - admit_held_by_report_entries, report_only_held_by_entries
     - nks_dmrs_despread
     - a job's first block token, or a report-only token, waits after the
       spacing for a report entry
   * - credit_back_at_admission
     - nks_dmrs_despread
     - a channel credit returns in the cycle of an admission that takes one
   * - report_only_token, poison_after_good_blocks, poison_whole_job
     - nks_dmrs_despread
     - a report-only token is admitted, a poisoned token follows good blocks
       of its job, or a job's first token is poisoned
   * - last_complete_block_short
     - nks_dmrs_despread
     - a block token is admitted as its job's last complete block before the
       job's block count
   * - filter_both_neighbours, filter_first_block, filter_last_block,
       filter_single_block
     - nks_dmrs_smooth
     - a block with the filter on is formed with both neighbours, the next
       only, the previous only, or neither
   * - noise_window_three, noise_window_single
     - nks_dmrs_smooth
     - a block in N0 mode 1 is formed with both neighbours, or neither
   * - last_block_cut_short
     - nks_dmrs_smooth
     - a block waiting for its successor starts at a hand-over that is not
       its job's next block
   * - poison_window, report_only_window
     - nks_dmrs_smooth
     - a poisoned or report-only token is formed
   * - h_saturated_high, h_saturated_low
     - nks_dmrs_smooth
     - an H part saturates at 32767, or at -32768
   * - n0_x_limited, n0_code_at_max
     - nks_dmrs_smooth
     - X reaches 2^36, or the N0 code saturates with X below it
   * - channel_stalled_full, report_stalled_full
     - nks_dmrs_out
     - that port is stalled while its buffer holds six packets, or eight
       reports
   * - report_ahead_of_packets
     - nks_dmrs_out
     - a report starts while channel beats wait in the buffer
   * - n0_sum_carry, n0_carry_at_report, power_sum_carry
     - nks_dmrs_out
     - the low half of the N0 sum carries on a block that is not the job's
       last, or on the last, and the low half of layer 0's power sum carries

Coverage
--------

``make coverage`` reports the estimator after the detector and the engine,
and ``make coverage-dmrs`` reports it alone. It reuses the data that the
``test`` run of ``dv/dmrs/tests/tests.list`` leaves on the estimator's
Verilator models, which carry line coverage, its branch points and the cover
points. The target reads the run's logs: every Verilator line of the list
for the build must have passed after the model and the list last changed, and
have left its data, and no data of a line outside the list may be present.
Otherwise the target runs the list again on that build.

Lines and branches are counted over ``rtl/nks_dmrs_*.sv``, summed over the
instances, for each build and for both builds together. A branch is each
outcome of an ``if``, an ``else``, a ``case`` item or a conditional operator.
The target fails when line or branch coverage is below 90% in either build or
in both together, when a cover point is unhit in a build, when a point of the
bind modules is missing from both builds, or when a tool is missing, a test
has failed, data are missing or a data line cannot be read.

Exclusions are kept with the others in ``dv/coverage/exclusions``, one entry
a line with the file, the lines, the kind (line, branch or all) and the
reason. The estimator's entries name their lines by the RTL text, as
``function:NAME`` for a whole function or ``text:STRING`` for every line that
holds STRING with blanks removed, so they follow edits above them. An entry
that names no line, or matches no coverage point, fails the target.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - File
     - Lines
     - Reason
   * - nks_dmrs_seq.sv
     - matrix_identity, matrix_product, jump_matrix, step_matrix
     - constant functions that build the step matrices at elaboration
   * - nks_dmrs_out.sv
     - the ``hit`` sides of the power accumulators' load at a job's close
     - under the fixed forming schedule no squared beat lands in the cycle of
       a job's close
   * - nks_dmrs_regs.sv
     - the counter limit in ``count_next``
     - a 32-bit counter needs more than three billion cycles to reach it
   * - nks_dmrs_regs.sv
     - the clear in ``count_next``
     - Verilator does not count the taken side of an ``if`` whose body is a
       return; counter_clear_with_event stands in

The report, the unhit lines and annotated sources are written to
``build/coverage/`` as ``dmrs-report.txt``, ``dmrs-missed.txt`` and
``dmrs-annotated/``.
