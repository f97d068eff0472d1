module nks_qrd_cover_load
  import nks_qrd_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             header_waits,
    input logic             loader_full,
    input logic             waiting,
    input logic             spacing,
    input logic             context_short,
    input logic             order_short,
    input logic             header_err,
    input logic             early_last,
    input logic             missing_last,
    input logic             discarded,
    input logic             finished,
    input logic [ BS_W-1:0] block_shift,
    input logic             d0_valid,
    input logic             mmse,
    input logic             d0_zero,
    input logic             noise_valid,
    input logic [EXP_W-1:0] noise_exp
);

  localparam logic [EXP_W-1:0] NOISE_EXP_MAX = EXP_W'(N0_W / 2);

  // admission
  loader_full_waits :
  cover property (@(posedge clk) disable iff (!rst_n) header_waits && loader_full);

  admit_held_by_spacing :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && spacing);

  // The small build buffers a packet for every slot, so its context credits never run short.
  if (SLOTS * DET_BEATS > CTX_DEPTH) begin : g_credit_limit
    admit_held_by_context_credits :
    cover property (@(posedge clk) disable iff (!rst_n) waiting && !spacing && context_short);
  end

  admit_held_by_order_credits :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && !spacing && order_short);

  // channel packet faults
  header_fault :
  cover property (@(posedge clk) disable iff (!rst_n) header_err);

  tlast_early :
  cover property (@(posedge clk) disable iff (!rst_n) early_last);

  tlast_missing :
  cover property (@(posedge clk) disable iff (!rst_n) missing_last);

  framing_discard :
  cover property (@(posedge clk) disable iff (!rst_n) discarded);

  // block shift and noise terms
  block_shift_zero :
  cover property (@(posedge clk) disable iff (!rst_n) finished && block_shift == '0);

  block_shift_max :
  cover property (@(posedge clk) disable iff (!rst_n) finished && block_shift == BS_W'(BS_MAX));

  mmse_d0_zero :
  cover property (@(posedge clk) disable iff (!rst_n) d0_valid && mmse && d0_zero);

  noise_exponent_min :
  cover property (@(posedge clk) disable iff (!rst_n) noise_valid && noise_exp == EXP_W'(1));

  noise_exponent_max :
  cover property (@(posedge clk) disable iff (!rst_n) noise_valid && noise_exp == NOISE_EXP_MAX);

endmodule

bind nks_qrd_load nks_qrd_cover_load u_cover_load (
    .clk(clk),
    .rst_n(rst_n),
    .header_waits(chan_tvalid_i && live_q && enable_i && first),
    .loader_full(occupied_q[wr_q]),
    .waiting(complete_q[rd_q]),
    .spacing(gap_q != '0),
    .context_short(ctx_credits_q < CREDIT_W'(DET_BEATS)),
    .order_short(ord_credits_q == '0),
    .header_err(header_err_o),
    .early_last(take && chan_tlast_i && !last_beat),
    .missing_last(take && last_beat && !chan_tlast_i),
    .discarded(accept && discard_q),
    .finished(f6_valid_q && !fault_q[f6_buf_q]),
    .block_shift(f6_shift_q),
    .d0_valid(f5_valid_q && !fault_q[f5_buf_q]),
    .mmse(mmse_q[f5_buf_q]),
    .d0_zero(f5_d0_q == '0),
    .noise_valid(rsq_keep && code_q[rsq_buf_q[RSQ_LATENCY-1]] != '0),
    .noise_exp(rsq_exp)
);
