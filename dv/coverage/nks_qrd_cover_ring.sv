module nks_qrd_cover_ring
  import nks_qrd_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic             found,
    input logic             oldest_match,
    input logic [SLOTS-1:0] stale_closing,
    input logic             alloc_valid,
    input logic [      3:0] open_count,
    input logic             next_allocated,
    input logic             rx_tvalid,
    input logic             rx_full
);

  // binding outcomes
  bind_oldest :
  cover property (@(posedge clk) disable iff (!rst_n) push && found && oldest_match);

  stale_several_closed :
  cover property (@(posedge clk) disable iff (!rst_n) push && $countones(stale_closing) > 1);

  unmatched_bind :
  cover property (@(posedge clk) disable iff (!rst_n) push && !found);

  unmatched_with_allocation :
  cover property (@(posedge clk) disable iff (!rst_n) push && !found && alloc_valid);

  // ring occupancy and the receive buffer
  eight_open :
  cover property (@(posedge clk) disable iff (!rst_n) open_count == 4'(DET_SLOTS));

  // The large build holds admission on context credits before every slot is
  // allocated, so only the small build waits on the ring itself.
  if (SLOTS * DET_BEATS <= CTX_DEPTH) begin : g_ring_limit
    next_slot_busy :
    cover property (@(posedge clk) disable iff (!rst_n) next_allocated);
  end

  receive_full :
  cover property (@(posedge clk) disable iff (!rst_n) rx_tvalid && rx_full);

endmodule

bind nks_qrd_ring nks_qrd_cover_ring u_cover_ring (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .found(found),
    .oldest_match(oldest_match),
    .stale_closing(closing & older & open_q),
    .alloc_valid(alloc_valid_i),
    .open_count(4'(open_count)),
    .next_allocated(next_allocated),
    .rx_tvalid(rx_tvalid_i),
    .rx_full(filled_q[RX_DEPTH-1])
);
