module nks_dmrs_chain_tb (
    input logic clk,
    input logic rst_n,

    input  logic        dmrs_psel,
    input  logic        dmrs_penable,
    input  logic        dmrs_pwrite,
    input  logic [11:0] dmrs_paddr,
    input  logic [31:0] dmrs_pwdata,
    input  logic [ 3:0] dmrs_pstrb,
    input  logic [ 2:0] dmrs_pprot,
    output logic [31:0] dmrs_prdata,
    output logic        dmrs_pready,
    output logic        dmrs_pslverr,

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

    input  logic        job_tvalid,
    output logic        job_tready,
    input  logic [63:0] job_tdata,
    input  logic        job_tlast,

    input  logic         smp_tvalid,
    output logic         smp_tready,
    input  logic [255:0] smp_tdata,
    input  logic [  7:0] smp_tuser,
    input  logic         smp_tlast,

    output logic        rep_tvalid,
    input  logic        rep_tready,
    output logic [63:0] rep_tdata,
    output logic        rep_tlast,

    input  logic        replay_select,
    input  logic        replay_tvalid,
    output logic        replay_tready,
    input  logic [63:0] replay_tdata,
    input  logic        replay_tlast,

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

    output logic dmrs_irq,
    output logic qrd_irq,
    output logic det_irq,

    output logic        est_chan_tvalid,
    output logic        est_chan_tready,
    output logic [63:0] est_chan_tdata,
    output logic        est_chan_tlast,

    output logic        link_chan_tvalid,
    output logic        link_chan_tready,
    output logic [63:0] link_chan_tdata,
    output logic        link_chan_tlast,
    output logic        link_chan_route,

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

  logic chan_open;
  logic chan_offered;
  logic chan_held_route;

  nks_dmrs_top u_estimator (
      .clk(clk),
      .rst_n(rst_n),
      .psel(dmrs_psel),
      .penable(dmrs_penable),
      .pwrite(dmrs_pwrite),
      .paddr(dmrs_paddr),
      .pwdata(dmrs_pwdata),
      .pstrb(dmrs_pstrb),
      .pprot(dmrs_pprot),
      .prdata(dmrs_prdata),
      .pready(dmrs_pready),
      .pslverr(dmrs_pslverr),
      .job_tvalid(job_tvalid),
      .job_tready(job_tready),
      .job_tdata(job_tdata),
      .job_tlast(job_tlast),
      .smp_tvalid(smp_tvalid),
      .smp_tready(smp_tready),
      .smp_tdata(smp_tdata),
      .smp_tuser(smp_tuser),
      .smp_tlast(smp_tlast),
      .chan_tvalid(est_chan_tvalid),
      .chan_tready(est_chan_tready),
      .chan_tdata(est_chan_tdata),
      .chan_tlast(est_chan_tlast),
      .rep_tvalid(rep_tvalid),
      .rep_tready(rep_tready),
      .rep_tdata(rep_tdata),
      .rep_tlast(rep_tlast),
      .irq(dmrs_irq)
  );

  // channel source
  // The route is held from the first cycle in which a packet's first beat is
  // offered until its last beat is taken. A beat offered to the engine is
  // therefore never withdrawn, and a packet is never spliced.
  assign link_chan_route = chan_open || chan_offered ? chan_held_route : replay_select;

  assign link_chan_tvalid = link_chan_route ? replay_tvalid : est_chan_tvalid;
  assign link_chan_tdata = link_chan_route ? replay_tdata : est_chan_tdata;
  assign link_chan_tlast = link_chan_route ? replay_tlast : est_chan_tlast;
  assign est_chan_tready = !link_chan_route && link_chan_tready;
  assign replay_tready = link_chan_route && link_chan_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_open <= 1'b0;
      chan_offered <= 1'b0;
      chan_held_route <= 1'b0;
    end else begin
      chan_offered <= link_chan_tvalid && !link_chan_tready;
      if (link_chan_tvalid) chan_held_route <= link_chan_route;
      if (link_chan_tvalid && link_chan_tready) chan_open <= !link_chan_tlast;
    end
  end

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
      .chan_tvalid(link_chan_tvalid),
      .chan_tready(link_chan_tready),
      .chan_tdata(link_chan_tdata),
      .chan_tlast(link_chan_tlast),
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
  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  logic [ 64:0] estimator_word;
  logic [ 64:0] channel_word;
  logic [ 64:0] context_word;
  logic [136:0] vector_word;

  assign estimator_word = {est_chan_tlast, est_chan_tdata};
  assign channel_word   = {link_chan_tlast, link_chan_tdata};
  assign context_word   = {link_ctx_tlast, link_ctx_tdata};
  assign vector_word    = {link_vec_tlast, link_vec_tuser, link_vec_tdata};

  // internal links
  estimator_channel_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      est_chan_tvalid && !est_chan_tready |=> est_chan_tvalid && $stable(
      estimator_word
  ));

  link_channel_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      link_chan_tvalid && !link_chan_tready |=> link_chan_tvalid && $stable(
      channel_word
  ));

  link_context_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      link_ctx_tvalid && !link_ctx_tready |=> link_ctx_tvalid && $stable(
      context_word
  ));

  link_vector_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      link_vec_tvalid && !link_vec_tready |=> link_vec_tvalid && $stable(
      vector_word
  ));

  link_route_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      chan_open || chan_offered |-> link_chan_route == chan_held_route);

  // the detector takes every beat after a packet's first without waiting
  link_context_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      link_ctx_tvalid && link_ctx_tready && !link_ctx_tlast
      |=> !link_ctx_tvalid || link_ctx_tready);
`endif

endmodule
