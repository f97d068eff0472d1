module nks_dmrs_cover_despread
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic close,
    input logic close_more,
    input logic orphan,
    input logic orphan_cut,
    input logic tag_cut_in_block,
    input logic tag_cut_at_block,
    input logic early_in_block,
    input logic early_at_block,
    input logic missing_last,
    input logic tail_beat,
    input logic tail_cut,
    input logic faulty_cut,
    input logic buffers_full,
    input logic sequence_waits,
    input logic records_full,
    input logic waiting,
    input logic spacing,
    input logic channel_short,
    input logic report_short,
    input logic report_token,
    input logic admit,
    input logic poison,
    input logic good_before,
    input logic job_first,
    input logic short_last,
    input logic credit_back
);

  // pairing and framing
  close_older_job :
  cover property (@(posedge clk) disable iff (!rst_n) close);

  close_two_jobs :
  cover property (@(posedge clk) disable iff (!rst_n) close && close_more);

  orphan_packet :
  cover property (@(posedge clk) disable iff (!rst_n) orphan);

  orphan_cut_by_tag :
  cover property (@(posedge clk) disable iff (!rst_n) orphan_cut);

  tag_change_in_block :
  cover property (@(posedge clk) disable iff (!rst_n) tag_cut_in_block);

  tag_change_at_block :
  cover property (@(posedge clk) disable iff (!rst_n) tag_cut_at_block);

  sample_tlast_early_in_block :
  cover property (@(posedge clk) disable iff (!rst_n) early_in_block);

  sample_tlast_early_at_block :
  cover property (@(posedge clk) disable iff (!rst_n) early_at_block);

  sample_tlast_missing :
  cover property (@(posedge clk) disable iff (!rst_n) missing_last);

  sample_tail_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) tail_beat);

  sample_tail_cut_by_tag :
  cover property (@(posedge clk) disable iff (!rst_n) tail_cut);

  faulty_packet_cut_by_tag :
  cover property (@(posedge clk) disable iff (!rst_n) faulty_cut);

  // sample port held
  accumulators_full :
  cover property (@(posedge clk) disable iff (!rst_n) buffers_full);

  sequence_not_ready :
  cover property (@(posedge clk) disable iff (!rst_n) sequence_waits);

  records_full_waits :
  cover property (@(posedge clk) disable iff (!rst_n) records_full);

  // admission
  admit_held_by_spacing :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && spacing);

  admit_held_by_channel_credits :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && !spacing && channel_short);

  admit_held_by_report_entries :
  cover property (@(posedge clk) disable iff (!rst_n)
    waiting && !spacing && !channel_short && report_short && !report_token);

  report_only_held_by_entries :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && !spacing && report_short && report_token);

  credit_back_at_admission :
  cover property (@(posedge clk) disable iff (!rst_n) credit_back);

  // tokens
  report_only_token :
  cover property (@(posedge clk) disable iff (!rst_n) admit && report_token);

  poison_after_good_blocks :
  cover property (@(posedge clk) disable iff (!rst_n) admit && poison && good_before);

  poison_whole_job :
  cover property (@(posedge clk) disable iff (!rst_n) admit && poison && job_first && !good_before);

  last_complete_block_short :
  cover property (@(posedge clk) disable iff (!rst_n) admit && short_last);

endmodule

bind nks_dmrs_despread nks_dmrs_cover_despread u_cover_despread (
    .clk(clk),
    .rst_n(rst_n),
    .close(close),
    .close_more(queue_valid_i[1] && !tag_match[1]),
    .orphan(orphan),
    .orphan_cut(cut && frame_q == FRAME_DISCARD && !tail_q && !faulty_q),
    .tag_cut_in_block(cut_receive && !block_start),
    .tag_cut_at_block(cut_receive && block_start),
    .early_in_block(data_beat && smp_tlast_i && !block_end),
    .early_at_block(data_beat && smp_tlast_i && block_end && !packet_end),
    .missing_last(data_beat && packet_end && !smp_tlast_i),
    .tail_beat(discard_beat && tail_q),
    .tail_cut(cut && frame_q == FRAME_DISCARD && tail_q),
    .faulty_cut(cut && faulty_q),
    .buffers_full(live && smp_tvalid_i && frame_q == FRAME_RECEIVE && same_tag && block_start
        && held_q[wr_buffer_q]),
    .sequence_waits(live && smp_tvalid_i && idle && head_match && !head_faulty && record_room && !next_ready_i),
    .records_full(live && smp_tvalid_i && idle && head_match && !record_room),
    .waiting(records_q != '0 && token_ready),
    .spacing(gap_q != '0),
    .channel_short(takes_credit && chan_free_q == '0),
    .report_short(job_first && report_free_q == '0),
    .report_token(kind == TOKEN_REPORT),
    .admit(admit),
    .poison(kind == TOKEN_POISON),
    .good_before(head_good != '0),
    .job_first(job_first),
    .short_last(kind == TOKEN_BLOCK && block_last && !last_block),
    .credit_back(chan_credit_i && admit && takes_credit)
);
