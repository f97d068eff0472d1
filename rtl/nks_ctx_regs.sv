module nks_ctx_regs
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG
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

    input logic [ERR_COUNT-1:0] err_set_i,
    input logic [$clog2(SLOTS+1)-1:0] free_slots_i,
    input logic [$clog2(OUT_DEPTH+1)-1:0] free_credits_i,
    input logic busy_i,

    output logic                               enable_o,
    output logic [MAX_LEVELS-1:0][ALPHA_W-1:0] alpha_o,
    output logic                               irq
);

  localparam int WORD_W = APB_ADDR_W - 2;
  localparam int FREE_SLOTS_W = $clog2(SLOTS + 1);
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int ALPHA_WORD_BYTES = 4;

  localparam logic [31:0] BUILD_VALUE = {
    8'(OUT_DEPTH), 4'(SLOTS), 4'(CFG.engines), 3'b000, 5'(CFG.k_max), 4'(CFG.levels), 4'(CFG.layers)
  };

  logic unused;
  assign unused = ^pprot;

  // address decode
  logic [WORD_W-1:0] word;
  logic hit_id;
  logic hit_build;
  logic hit_ctrl;
  logic hit_status;
  logic hit_err;
  logic hit_mask;
  logic hit_alpha_lo;
  logic hit_alpha_hi;
  logic mapped;
  logic read_only;
  logic access;
  logic write;

  assign word = paddr[APB_ADDR_W-1:2];
  assign hit_id = word == REG_ID[APB_ADDR_W-1:2];
  assign hit_build = word == REG_BUILD[APB_ADDR_W-1:2];
  assign hit_ctrl = word == REG_CTRL[APB_ADDR_W-1:2];
  assign hit_status = word == REG_STATUS[APB_ADDR_W-1:2];
  assign hit_err = word == REG_ERR[APB_ADDR_W-1:2];
  assign hit_mask = word == REG_IRQ_MASK[APB_ADDR_W-1:2];
  assign hit_alpha_lo = word == REG_ALPHA_LO[APB_ADDR_W-1:2];
  assign hit_alpha_hi = word == REG_ALPHA_HI[APB_ADDR_W-1:2];

  assign mapped = hit_id || hit_build || hit_ctrl || hit_status || hit_err || hit_mask
      || hit_alpha_lo || hit_alpha_hi;
  assign read_only = hit_id || hit_build || hit_status;

  // pready comes from a flop, so the first access completes at the second edge after reset
  logic pready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pready_q <= 1'b0;
    else pready_q <= 1'b1;
  end

  assign pready  = pready_q;
  assign access  = psel && penable && pready_q;
  assign write   = access && pwrite && mapped && !read_only;
  assign pslverr = access && (!mapped || (pwrite && read_only));

  // register state
  logic enable_q;
  logic [ERR_COUNT-1:0] err_q;
  logic [ERR_COUNT-1:0] mask_q;
  logic [MAX_LEVELS-1:0][ALPHA_W-1:0] alpha_q;
  logic irq_q;

  logic enable_d;
  logic [ERR_COUNT-1:0] err_d;
  logic [ERR_COUNT-1:0] mask_d;
  logic [MAX_LEVELS-1:0][ALPHA_W-1:0] alpha_d;
  logic [ERR_COUNT-1:0] err_clear;

  always_comb begin
    enable_d = enable_q;
    mask_d = mask_q;
    alpha_d = alpha_q;
    err_clear = '0;

    if (write && pstrb[0]) begin
      if (hit_ctrl) enable_d = pwdata[0];
      if (hit_mask) mask_d = pwdata[ERR_COUNT-1:0];
      if (hit_err) err_clear = pwdata[ERR_COUNT-1:0];
    end

    for (int b = 0; b < ALPHA_WORD_BYTES; b++) begin
      if (write && pstrb[b]) begin
        if (hit_alpha_lo) alpha_d[b] = pwdata[8*b+:ALPHA_W];
        if (hit_alpha_hi) alpha_d[ALPHA_WORD_BYTES+b] = pwdata[8*b+:ALPHA_W];
      end
    end

    // a fault in the same cycle as its clear keeps the bit set
    err_d = (err_q & ~err_clear) | err_set_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
      err_q <= '0;
      mask_q <= '0;
      alpha_q <= ALPHA_DEFAULT;
      irq_q <= 1'b0;
    end else begin
      enable_q <= enable_d;
      err_q <= err_d;
      mask_q <= mask_d;
      alpha_q <= alpha_d;
      irq_q <= |(err_d & mask_d);
    end
  end

  assign enable_o = enable_q;
  assign alpha_o = alpha_q;
  assign irq = irq_q;

  // read data
  logic [31:0] status_value;

  assign status_value = {15'b0, busy_i, 1'b0, 7'(free_credits_i), 4'b0, 4'(free_slots_i)};

  always_comb begin
    prdata = '0;
    if (psel && !pwrite) begin
      unique case (1'b1)
        hit_id: prdata = ID_VALUE;
        hit_build: prdata = BUILD_VALUE;
        hit_ctrl: prdata = {31'b0, enable_q};
        hit_status: prdata = status_value;
        hit_err: prdata = 32'(err_q);
        hit_mask: prdata = 32'(mask_q);
        hit_alpha_lo: prdata = alpha_q[ALPHA_WORD_BYTES-1:0];
        hit_alpha_hi: prdata = alpha_q[MAX_LEVELS-1:ALPHA_WORD_BYTES];
        default: prdata = '0;
      endcase
    end
  end

`ifndef SYNTHESIS

  if (FREE_SLOTS_W > 4 || CREDIT_W > 7) begin : g_status_check
    $error("STATUS fields too narrow for the slot or credit count");
  end

  // checks start at the first edge after reset, since the clock may stand still through it
  // look-back properties sample the flag in the body too, as disable iff sees it set at that edge
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  ready_after_first_edge :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) checks_on_q && $past(
      rst_n
  ) |-> pready);

  error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) pslverr |-> psel && penable);

  for (genvar b = 0; b < ERR_COUNT; b++) begin : g_err_check
    fault_sets_error :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) err_set_i[b] |=> err_q[b]);
  end

  irq_matches_status :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) irq == |(err_q & mask_q));

  logic [APB_ADDR_W+36:0] request;
  assign request = {paddr, pwrite, pwrite ? {pstrb, pwdata} : 36'b0};

  logic setup;
  assign setup = psel && !penable;

  logic wait_state;
  assign wait_state = psel && penable && !pready;

  access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) setup |=> psel && penable);

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) setup |=> $stable(request));

  access_held_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    wait_state |=> psel && penable && $stable(request));

`endif

endmodule
