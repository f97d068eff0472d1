module nks_qrd_top
  import nks_qrd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    input  logic        chan_tvalid,
    output logic        chan_tready,
    input  logic [63:0] chan_tdata,
    input  logic        chan_tlast,

    input  logic         rx_tvalid,
    output logic         rx_tready,
    input  logic [255:0] rx_tdata,
    input  logic [  7:0] rx_tuser,
    input  logic         rx_tlast,

    output logic        ctx_tvalid,
    input  logic        ctx_tready,
    output logic [63:0] ctx_tdata,
    output logic        ctx_tlast,

    output logic         vec_tvalid,
    input  logic         vec_tready,
    output logic [127:0] vec_tdata,
    output logic [  7:0] vec_tuser,
    output logic         vec_tlast,

    output logic        ord_tvalid,
    input  logic        ord_tready,
    output logic [15:0] ord_tdata,

    output logic irq
);

  localparam int Q_DEPTH = SLOTS * LAYERS;
  localparam int Q_ADDR_W = $clog2(Q_DEPTH);

  // registers
  logic enable;
  logic [LLR_FRAC_W-1:0] llr_frac;
  logic [ERR_COUNT-1:0] err_set;
  logic [2:0] rank_add;
  logic clamp_add;
  logic zsat_add;
  logic [3:0] free_slots;
  logic [6:0] ctx_free;
  logic [4:0] vec_free;
  logic busy;

  // allocation
  logic alloc_valid;
  logic [TAG_W-1:0] alloc_tag;
  logic alloc_ready;
  logic [SLOT_W-1:0] alloc_slot;
  logic [SEQ_W-1:0] alloc_seq;
  logic header_err;
  logic framing_err;

  // credits from the outputs
  logic ctx_credit;
  logic vec_credit;
  logic ord_credit;

  // step chain from admission to form
  logic [LAYERS:0] stage_start;
  nks_qrd_rec_t stage_rec[LAYERS+1];
  logic [LAYERS-1:0] step_busy;

  // form
  logic q_wr_en;
  logic [Q_ADDR_W-1:0] q_wr_addr;
  nks_qrd_qrow_t q_wr_data;
  logic info_valid;
  nks_qrd_slot_info_t info;
  logic obeat_valid;
  logic [ORD_DATA_W-1:0] obeat_data;
  logic cbeat_valid;
  nks_qrd_cbeat_t cbeat;

  // binding and apply
  logic head_valid;
  nks_qrd_bind_t head;
  logic head_pop;
  logic [SLOTS-1:0] slot_left;
  logic left_valid;
  logic [SLOT_W-1:0] left_slot;
  logic zdone_valid;
  logic [SLOT_W-1:0] zdone_slot;
  logic barrier_valid;
  logic [SEQ_W-1:0] barrier_seq;
  logic stale_err;
  logic unmatched_err;
  logic q_rd_en;
  logic [Q_ADDR_W-1:0] q_rd_addr;
  nks_qrd_qrow_t q_rd_data;
  logic zbeat_valid;
  nks_qrd_zbeat_t zbeat;

  // unit activity
  logic load_busy;
  logic form_busy;
  logic ring_busy;
  logic apply_busy;
  logic out_busy;

  nks_qrd_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .enable_o(enable),
      .llr_frac_o(llr_frac),
      .err_set_i(err_set),
      .rank_add_i(rank_add),
      .clamp_add_i(clamp_add),
      .zsat_add_i(zsat_add),
      .free_slots_i(free_slots),
      .ctx_free_i(ctx_free),
      .vec_free_i(vec_free),
      .busy_i(busy),
      .irq_o(irq)
  );

  nks_qrd_load u_load (
      .clk(clk),
      .rst_n(rst_n),
      .enable_i(enable),
      .llr_frac_i(llr_frac),
      .chan_tvalid_i(chan_tvalid),
      .chan_tready_o(chan_tready),
      .chan_tdata_i(chan_tdata),
      .chan_tlast_i(chan_tlast),
      .alloc_valid_o(alloc_valid),
      .alloc_tag_o(alloc_tag),
      .alloc_ready_i(alloc_ready),
      .alloc_slot_i(alloc_slot),
      .alloc_seq_i(alloc_seq),
      .header_err_o(header_err),
      .framing_err_o(framing_err),
      .ctx_credit_i(ctx_credit),
      .ord_credit_i(ord_credit),
      .admit_o(stage_start[0]),
      .rec_o(stage_rec[0]),
      .ctx_free_o(ctx_free),
      .busy_o(load_busy)
  );

  for (genvar position = 0; position < LAYERS; position++) begin : g_step
    nks_qrd_step #(
        .POSITION(position)
    ) u_step (
        .clk(clk),
        .rst_n(rst_n),
        .start_i(stage_start[position]),
        .rec_i(stage_rec[position]),
        .done_o(stage_start[position+1]),
        .rec_o(stage_rec[position+1]),
        .busy_o(step_busy[position])
    );
  end

  nks_qrd_form u_form (
      .clk(clk),
      .rst_n(rst_n),
      .start_i(stage_start[LAYERS]),
      .rec_i(stage_rec[LAYERS]),
      .q_wr_en_o(q_wr_en),
      .q_wr_addr_o(q_wr_addr),
      .q_wr_data_o(q_wr_data),
      .info_valid_o(info_valid),
      .info_o(info),
      .obeat_valid_o(obeat_valid),
      .obeat_data_o(obeat_data),
      .cbeat_valid_o(cbeat_valid),
      .cbeat_o(cbeat),
      .rank_add_o(rank_add),
      .clamp_add_o(clamp_add),
      .busy_o(form_busy)
  );

  // q store, written by form and read by apply
  nks_ram_1r1w #(
      .WIDTH($bits(nks_qrd_qrow_t)),
      .DEPTH(Q_DEPTH)
  ) u_q_store (
      .clk(clk),
      .wr_en_i(q_wr_en),
      .wr_addr_i(q_wr_addr),
      .wr_data_i(q_wr_data),
      .rd_en_i(q_rd_en),
      .rd_addr_i(q_rd_addr),
      .rd_data_o(q_rd_data)
  );

  nks_qrd_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .enable_i(enable),
      .rx_tvalid_i(rx_tvalid),
      .rx_tready_o(rx_tready),
      .rx_tdata_i(rx_tdata),
      .rx_tuser_i(rx_tuser),
      .rx_tlast_i(rx_tlast),
      .alloc_valid_i(alloc_valid),
      .alloc_tag_i(alloc_tag),
      .alloc_ready_o(alloc_ready),
      .alloc_slot_o(alloc_slot),
      .alloc_seq_o(alloc_seq),
      .head_valid_o(head_valid),
      .head_o(head),
      .head_pop_i(head_pop),
      .slot_left_o(slot_left),
      .left_valid_i(left_valid),
      .left_slot_i(left_slot),
      .zdone_valid_i(zdone_valid),
      .zdone_slot_i(zdone_slot),
      .barrier_valid_o(barrier_valid),
      .barrier_seq_o(barrier_seq),
      .stale_err_o(stale_err),
      .unmatched_err_o(unmatched_err),
      .free_slots_o(free_slots),
      .busy_o(ring_busy)
  );

  nks_qrd_apply u_apply (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid_i(head_valid),
      .head_i(head),
      .head_pop_o(head_pop),
      .slot_left_i(slot_left),
      .info_valid_i(info_valid),
      .info_i(info),
      .q_rd_en_o(q_rd_en),
      .q_rd_addr_o(q_rd_addr),
      .q_rd_data_i(q_rd_data),
      .vec_credit_i(vec_credit),
      .zbeat_valid_o(zbeat_valid),
      .zbeat_o(zbeat),
      .zdone_valid_o(zdone_valid),
      .zdone_slot_o(zdone_slot),
      .zsat_add_o(zsat_add),
      .vec_free_o(vec_free),
      .busy_o(apply_busy)
  );

  nks_qrd_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .cbeat_valid_i(cbeat_valid),
      .cbeat_i(cbeat),
      .obeat_valid_i(obeat_valid),
      .obeat_data_i(obeat_data),
      .zbeat_valid_i(zbeat_valid),
      .zbeat_i(zbeat),
      .barrier_valid_i(barrier_valid),
      .barrier_seq_i(barrier_seq),
      .ctx_tvalid(ctx_tvalid),
      .ctx_tready(ctx_tready),
      .ctx_tdata(ctx_tdata),
      .ctx_tlast(ctx_tlast),
      .vec_tvalid(vec_tvalid),
      .vec_tready(vec_tready),
      .vec_tdata(vec_tdata),
      .vec_tuser(vec_tuser),
      .vec_tlast(vec_tlast),
      .ord_tvalid(ord_tvalid),
      .ord_tready(ord_tready),
      .ord_tdata(ord_tdata),
      .left_valid_o(left_valid),
      .left_slot_o(left_slot),
      .ctx_credit_o(ctx_credit),
      .vec_credit_o(vec_credit),
      .ord_credit_o(ord_credit),
      .busy_o(out_busy)
  );

  // error bits and STATUS busy
  always_comb begin
    err_set = '0;
    err_set[ERR_HEADER] = header_err;
    err_set[ERR_FRAMING] = framing_err;
    err_set[ERR_STALE] = stale_err;
    err_set[ERR_UNMATCHED] = unmatched_err;
  end

  assign busy = load_busy || |step_busy || form_busy || ring_busy || apply_busy || out_busy
      || ctx_tvalid || vec_tvalid || ord_tvalid;

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !chan_tready && !rx_tready && !ctx_tvalid && !vec_tvalid && !ord_tvalid && !pready);

  allocation_takes_ready_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) alloc_valid |-> alloc_ready);

  q_rows_not_read_while_written :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    q_wr_en && q_rd_en |-> q_wr_addr != q_rd_addr);

  q_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    q_rd_en |-> 32'(q_rd_addr) < Q_DEPTH);

  // a context in the loader or a step always holds its ring slot
  context_held_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    load_busy || |step_busy |-> ring_busy);

`endif

endmodule
