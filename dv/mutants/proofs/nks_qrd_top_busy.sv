// The top of the mutant beside the unchanged one (u_gold, from the library
// gold), both driven by the same ports. STATUS busy is compared where the two
// copies form it. The unit activity terms are cut in the proof script and
// shared between the copies, because the units are the same modules with the
// same inputs and busy reaches no unit input. The ring holds the slot of every
// context in the loader or a step, as the top asserts (context_held_with_slot),
// and this is assumed on the same terms.
module nks_qrd_top_busy
  import nks_qrd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,

    input logic        chan_tvalid,
    input logic [63:0] chan_tdata,
    input logic        chan_tlast,

    input logic         rx_tvalid,
    input logic [255:0] rx_tdata,
    input logic [  7:0] rx_tuser,
    input logic         rx_tlast,

    input logic ctx_tready,
    input logic vec_tready,
    input logic ord_tready
);

  nks_qrd_top u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(),
      .pready(),
      .pslverr(),
      .chan_tvalid(chan_tvalid),
      .chan_tready(),
      .chan_tdata(chan_tdata),
      .chan_tlast(chan_tlast),
      .rx_tvalid(rx_tvalid),
      .rx_tready(),
      .rx_tdata(rx_tdata),
      .rx_tuser(rx_tuser),
      .rx_tlast(rx_tlast),
      .ctx_tvalid(),
      .ctx_tready(ctx_tready),
      .ctx_tdata(),
      .ctx_tlast(),
      .vec_tvalid(),
      .vec_tready(vec_tready),
      .vec_tdata(),
      .vec_tuser(),
      .vec_tlast(),
      .ord_tvalid(),
      .ord_tready(ord_tready),
      .ord_tdata(),
      .irq()
  );

  nks_qrd_top u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(),
      .pready(),
      .pslverr(),
      .chan_tvalid(chan_tvalid),
      .chan_tready(),
      .chan_tdata(chan_tdata),
      .chan_tlast(chan_tlast),
      .rx_tvalid(rx_tvalid),
      .rx_tready(),
      .rx_tdata(rx_tdata),
      .rx_tuser(rx_tuser),
      .rx_tlast(rx_tlast),
      .ctx_tvalid(),
      .ctx_tready(ctx_tready),
      .ctx_tdata(),
      .ctx_tlast(),
      .vec_tvalid(),
      .vec_tready(vec_tready),
      .vec_tdata(),
      .vec_tuser(),
      .vec_tlast(),
      .ord_tvalid(),
      .ord_tready(ord_tready),
      .ord_tdata(),
      .irq()
  );

  // shared unit activity
  always_comb begin
    assume (u_gate.load_busy == u_gold.load_busy);
    assume (u_gate.step_busy == u_gold.step_busy);
    assume (u_gate.form_busy == u_gold.form_busy);
    assume (u_gate.ring_busy == u_gold.ring_busy);
    assume (u_gate.apply_busy == u_gold.apply_busy);
    assume (u_gate.out_busy == u_gold.out_busy);
    assume (u_gate.ctx_tvalid == u_gold.ctx_tvalid);
    assume (u_gate.vec_tvalid == u_gold.vec_tvalid);
    assume (u_gate.ord_tvalid == u_gold.ord_tvalid);
  end

  // STATUS is read only in a completed APB transfer, and pready is low in reset
  always_comb begin
    if (rst_n) begin
      if (u_gold.load_busy || |u_gold.step_busy) assume (u_gold.ring_busy);
      assert (u_gate.busy == u_gold.busy);
    end
  end

endmodule

config nks_qrd_top_proof;
  design work.nks_qrd_top_busy;
  instance nks_qrd_top_busy.u_gold liblist gold;
endconfig
