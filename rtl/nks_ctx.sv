module nks_ctx
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter type adm_t = nks_adm_t,
    parameter type slot_t = nks_slot_t,
    parameter type tab_t = nks_row_tab_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    input  logic                  ctx_tvalid,
    output logic                  ctx_tready,
    input  logic [CTX_DATA_W-1:0] ctx_tdata,
    input  logic                  ctx_tlast,

    input  logic                  vec_tvalid,
    output logic                  vec_tready,
    input  logic [VEC_DATA_W-1:0] vec_tdata,
    input  logic [VEC_USER_W-1:0] vec_tuser,
    input  logic                  vec_tlast,

    output adm_t  adm_o,
    output slot_t slot_o[SLOTS],
    output tab_t  tab_o [SLOTS][MAX_LEVELS],

    input logic              credit_i,
    input logic              release_i,
    input logic [SLOT_W-1:0] release_slot_i,

    output logic irq
);

  localparam int FREE_SLOTS_W = $clog2(SLOTS + 1);
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);

  // streams stay closed until the first edge after reset, so their first beat comes one edge later
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  logic enable;
  logic accept_en;
  logic [MAX_LEVELS-1:0][ALPHA_W-1:0] alpha;
  logic [ERR_COUNT-1:0] err_set;
  logic [FREE_SLOTS_W-1:0] free_slots;
  logic [CREDIT_W-1:0] free_credits;
  logic busy;

  assign accept_en = run_q && enable;

  logic alloc;
  logic alloc_free;
  logic [SLOT_W-1:0] alloc_ptr;
  logic open;
  logic [SLOT_W-1:0] open_slot;
  logic [SLOT_W-1:0] oldest;
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] slot_ready;
  logic close;
  logic [SLOT_W:0] close_count;
  logic bind_vector;
  logic [SLOT_W-1:0] bind_slot;
  logic err_header;
  logic err_framing;
  logic err_stale;
  logic err_unmatched;

  always_comb begin
    err_set = '0;
    err_set[ERR_HEADER] = err_header;
    err_set[ERR_FRAMING] = err_framing;
    err_set[ERR_STALE] = err_stale;
    err_set[ERR_UNMATCHED] = err_unmatched;
  end

  // registers
  nks_ctx_regs #(
      .CFG(CFG)
  ) u_regs (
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
      .err_set_i(err_set),
      .free_slots_i(free_slots),
      .free_credits_i(free_credits),
      .busy_i(busy),
      .enable_o(enable),
      .alpha_o(alpha),
      .irq(irq)
  );

  // context loader and tables
  nks_ctx_load #(
      .CFG(CFG),
      .slot_t(slot_t),
      .tab_t(tab_t)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .accept_en_i(accept_en),
      .alpha_i(alpha),
      .ctx_tvalid(ctx_tvalid),
      .ctx_tready(ctx_tready),
      .ctx_tdata(ctx_tdata),
      .ctx_tlast(ctx_tlast),
      .alloc_free_i(alloc_free),
      .alloc_ptr_i(alloc_ptr),
      .alloc_o(alloc),
      .open_o(open),
      .open_slot_o(open_slot),
      .err_header_o(err_header),
      .err_framing_o(err_framing),
      .slot_o(slot_o),
      .tab_o(tab_o)
  );

  // slot ring
  nks_ctx_ring #(
      .CFG(CFG)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_i(alloc),
      .open_i(open),
      .open_slot_i(open_slot),
      .close_i(close),
      .close_count_i(close_count),
      .bind_i(bind_vector),
      .bind_slot_i(bind_slot),
      .release_i(release_i),
      .release_slot_i(release_slot_i),
      .alloc_ptr_o(alloc_ptr),
      .alloc_free_o(alloc_free),
      .oldest_o(oldest),
      .live_o(live),
      .ready_o(slot_ready),
      .free_slots_o(free_slots)
  );

  // vector admission
  nks_admit #(
      .CFG(CFG),
      .adm_t(adm_t),
      .slot_t(slot_t)
  ) u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .accept_en_i(accept_en),
      .vec_tvalid(vec_tvalid),
      .vec_tready(vec_tready),
      .vec_tdata(vec_tdata),
      .vec_tuser(vec_tuser),
      .vec_tlast(vec_tlast),
      .slot_i(slot_o),
      .oldest_i(oldest),
      .live_i(live),
      .ready_i(slot_ready),
      .close_o(close),
      .close_count_o(close_count),
      .bind_o(bind_vector),
      .bind_slot_o(bind_slot),
      .credit_i(credit_i),
      .adm_o(adm_o),
      .err_stale_o(err_stale),
      .err_unmatched_o(err_unmatched),
      .free_credits_o(free_credits),
      .busy_o(busy)
  );

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  // look-back properties sample the flag in the body too, as disable iff sees it set at that edge
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  logic [SLOTS-1:0] slot_ready_q;

  always_ff @(posedge clk) slot_ready_q <= slot_ready;

  streams_closed_before_first_edge :
  assert property (@(posedge clk) !run_q |-> !ctx_tready && !vec_tready);

  closed_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    !enable |-> !ctx_tready && !vec_tready);

  admission_of_loaded_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q && adm_o.valid && adm_o.bound |-> slot_ready_q[adm_o.slot]);

  vector_waits_for_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) live == '0 |-> !vec_tready);

`endif

endmodule
