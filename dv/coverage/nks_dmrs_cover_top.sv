module nks_dmrs_cover_top
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic queued,
    input logic blocks,
    input logic windows,
    input logic packets,
    input logic reports,
    input logic closed_in_packet
);

  // resets in traffic, one point per stage holding work
  reset_with_queue :
  cover property (@(posedge clk) $fell(rst_n) && $past(queued));

  reset_with_blocks :
  cover property (@(posedge clk) $fell(rst_n) && $past(blocks));

  reset_with_windows :
  cover property (@(posedge clk) $fell(rst_n) && $past(windows));

  reset_with_packets :
  cover property (@(posedge clk) $fell(rst_n) && $past(packets));

  reset_with_reports :
  cover property (@(posedge clk) $fell(rst_n) && $past(reports));

  apb_at_release :
  cover property (@(posedge clk) $rose(rst_n) && psel && penable);

  // enable cleared while a sample packet is open
  enable_closed_in_packet :
  cover property (@(posedge clk) disable iff (!rst_n) closed_in_packet);

endmodule

bind nks_dmrs_top nks_dmrs_cover_top u_cover_top (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .queued(queued != '0),
    .blocks(u_despread.held_q != '0),
    .windows(u_noise.running_q || u_smooth.running_q),
    .packets(u_out.chan_ready_q != '0 || chan_tvalid),
    .reports(u_out.rep_ready_q != '0 || rep_tvalid),
    .closed_in_packet(!enable && smp_tvalid && !u_despread.idle)
);
