module nks_chain_tb (
    input logic clk,
    input logic rst_n,

    input  logic        qrd_psel,
    input  logic        qrd_penable,
    input  logic        qrd_pwrite,
    input  logic [11:0] qrd_paddr,
    input  logic [31:0] qrd_pwdata,
    input  logic [ 3:0] qrd_pstrb,
    input  logic [ 2:0] qrd_pprot,
    output logic [31:0] qrd_prdata,
    output logic        qrd_pready,
    output logic        qrd_pslverr,

    input  logic        det_psel,
    input  logic        det_penable,
    input  logic        det_pwrite,
    input  logic [11:0] det_paddr,
    input  logic [31:0] det_pwdata,
    input  logic [ 3:0] det_pstrb,
    input  logic [ 2:0] det_pprot,
    output logic [31:0] det_prdata,
    output logic        det_pready,
    output logic        det_pslverr,

    input  logic        chan_tvalid,
    output logic        chan_tready,
    input  logic [63:0] chan_tdata,
    input  logic        chan_tlast,

    input  logic         rx_tvalid,
    output logic         rx_tready,
    input  logic [255:0] rx_tdata,
    input  logic [  7:0] rx_tuser,
    input  logic         rx_tlast,

    output logic         llr_tvalid,
    input  logic         llr_tready,
    output logic [255:0] llr_tdata,
    output logic [ 47:0] llr_tuser,
    output logic         llr_tlast,

    output logic        ord_tvalid,
    input  logic        ord_tready,
    output logic [15:0] ord_tdata,

    output logic qrd_irq,
    output logic det_irq,

    output logic        link_ctx_tvalid,
    output logic        link_ctx_tready,
    output logic [63:0] link_ctx_tdata,
    output logic        link_ctx_tlast,

    output logic         link_vec_tvalid,
    output logic         link_vec_tready,
    output logic [127:0] link_vec_tdata,
    output logic [  7:0] link_vec_tuser,
    output logic         link_vec_tlast
);

  nks_qrd_top u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .psel(qrd_psel),
      .penable(qrd_penable),
      .pwrite(qrd_pwrite),
      .paddr(qrd_paddr),
      .pwdata(qrd_pwdata),
      .pstrb(qrd_pstrb),
      .pprot(qrd_pprot),
      .prdata(qrd_prdata),
      .pready(qrd_pready),
      .pslverr(qrd_pslverr),
      .chan_tvalid(chan_tvalid),
      .chan_tready(chan_tready),
      .chan_tdata(chan_tdata),
      .chan_tlast(chan_tlast),
      .rx_tvalid(rx_tvalid),
      .rx_tready(rx_tready),
      .rx_tdata(rx_tdata),
      .rx_tuser(rx_tuser),
      .rx_tlast(rx_tlast),
      .ctx_tvalid(link_ctx_tvalid),
      .ctx_tready(link_ctx_tready),
      .ctx_tdata(link_ctx_tdata),
      .ctx_tlast(link_ctx_tlast),
      .vec_tvalid(link_vec_tvalid),
      .vec_tready(link_vec_tready),
      .vec_tdata(link_vec_tdata),
      .vec_tuser(link_vec_tuser),
      .vec_tlast(link_vec_tlast),
      .ord_tvalid(ord_tvalid),
      .ord_tready(ord_tready),
      .ord_tdata(ord_tdata),
      .irq(qrd_irq)
  );

  nks_top u_detector (
      .clk(clk),
      .rst_n(rst_n),
      .psel(det_psel),
      .penable(det_penable),
      .pwrite(det_pwrite),
      .paddr(det_paddr),
      .pwdata(det_pwdata),
      .pstrb(det_pstrb),
      .pprot(det_pprot),
      .prdata(det_prdata),
      .pready(det_pready),
      .pslverr(det_pslverr),
      .ctx_tvalid(link_ctx_tvalid),
      .ctx_tready(link_ctx_tready),
      .ctx_tdata(link_ctx_tdata),
      .ctx_tlast(link_ctx_tlast),
      .vec_tvalid(link_vec_tvalid),
      .vec_tready(link_vec_tready),
      .vec_tdata(link_vec_tdata),
      .vec_tuser(link_vec_tuser),
      .vec_tlast(link_vec_tlast),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata(llr_tdata),
      .llr_tuser(llr_tuser),
      .llr_tlast(llr_tlast),
      .irq(det_irq)
  );

`ifndef SYNTHESIS
  logic [ 64:0] link_context_word;
  logic [136:0] link_vector_word;

  assign link_context_word = {link_ctx_tlast, link_ctx_tdata};
  assign link_vector_word  = {link_vec_tlast, link_vec_tuser, link_vec_tdata};

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // link between the blocks
  link_context_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      link_ctx_tvalid && !link_ctx_tready |=> link_ctx_tvalid && $stable(
      link_context_word
  ));

  link_vector_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      link_vec_tvalid && !link_vec_tready |=> link_vec_tvalid && $stable(
      link_vector_word
  ));

  // the detector takes every beat after a packet's first without waiting, while it is
  // enabled, which the chain never changes
  link_context_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      link_ctx_tvalid && link_ctx_tready && !link_ctx_tlast
      |=> !link_ctx_tvalid || link_ctx_tready);
`endif

endmodule
