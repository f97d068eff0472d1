module nks_dmrs_cover_out
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic chan_stall,
    input logic chan_full,
    input logic rep_stall,
    input logic rep_full,
    input logic report_start,
    input logic packets_left,
    input logic n0_carry,
    input logic n0_carry_last,
    input logic power_carry
);

  // outputs stalled with every buffer entry in use
  channel_stalled_full :
  cover property (@(posedge clk) disable iff (!rst_n) chan_stall && chan_full);

  report_stalled_full :
  cover property (@(posedge clk) disable iff (!rst_n) rep_stall && rep_full);

  // a report leaves while channel beats still wait in the buffer
  report_ahead_of_packets :
  cover property (@(posedge clk) disable iff (!rst_n) report_start && packets_left);

  // carries between the halves of the report sums
  n0_sum_carry :
  cover property (@(posedge clk) disable iff (!rst_n) n0_carry);

  n0_carry_at_report :
  cover property (@(posedge clk) disable iff (!rst_n) n0_carry_last);

  power_sum_carry :
  cover property (@(posedge clk) disable iff (!rst_n) power_carry);

endmodule

// With six packets in the buffer at most one packet's worth of beats has been read.
bind nks_dmrs_out nks_dmrs_cover_out u_cover_out (
    .clk(clk),
    .rst_n(rst_n),
    .chan_stall(chan_tvalid_o && !chan_tready_i),
    .chan_full(chan_ready_q >= CHAN_COUNT_W'(CHAN_DEPTH - CHAN_BEATS)),
    .rep_stall(rep_tvalid_o && !rep_tready_i),
    .rep_full(rep_ready_q + REPORT_W'(rep_tvalid_o) == REPORT_W'(REPORT_DEPTH)),
    .report_start(rep_start),
    .packets_left(chan_ready_q != '0),
    .n0_carry(close_valid && close_block && !close_job && n0_low_sum[HALF_W]),
    .n0_carry_last(close_job && n0_low_sum[HALF_W]),
    .power_carry(g_power[0].hit && g_power[0].low_sum[HALF_W])
);
