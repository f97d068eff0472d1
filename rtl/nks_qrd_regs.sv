module nks_qrd_regs
  import nks_qrd_pkg::*;
(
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

    output logic                  enable_o,
    output logic [LLR_FRAC_W-1:0] llr_frac_o,

    input logic [ERR_COUNT-1:0] err_set_i,
    input logic [          2:0] rank_add_i,
    input logic                 clamp_add_i,
    input logic                 zsat_add_i,

    input logic [3:0] free_slots_i,
    input logic [6:0] ctx_free_i,
    input logic [4:0] vec_free_i,
    input logic       busy_i,

    output logic irq_o
);

  localparam int WORD_W = APB_ADDR_W - 2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  localparam logic [31:0] BUILD_VALUE = {
    4'b0, 8'(VEC_DEPTH), 8'(CTX_DEPTH), 4'(SLOTS), 4'(ANTENNAS), 4'(LAYERS)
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
  logic hit_frac;
  logic hit_rank;
  logic hit_zsat;
  logic hit_clamp;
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
  assign hit_frac = word == REG_LLR_FRAC[APB_ADDR_W-1:2];
  assign hit_rank = word == REG_RANK_COUNT[APB_ADDR_W-1:2];
  assign hit_zsat = word == REG_ZSAT_COUNT[APB_ADDR_W-1:2];
  assign hit_clamp = word == REG_CLAMP_COUNT[APB_ADDR_W-1:2];

  assign mapped = hit_id || hit_build || hit_ctrl || hit_status || hit_err || hit_mask
      || hit_frac || hit_rank || hit_zsat || hit_clamp;
  assign read_only = hit_id || hit_build || hit_status || hit_rank || hit_zsat || hit_clamp;

  // pready is a flop, so an access phase that spans the end of reset waits one cycle
  logic pready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pready_q <= 1'b0;
    else pready_q <= 1'b1;
  end

  assign pready  = pready_q;
  assign access  = psel && penable && pready_q;
  assign write   = access && pwrite && mapped && !read_only;
  assign pslverr = access && (!mapped || (pwrite && read_only));

  // writable fields, all in byte 0
  logic enable_q;
  logic [ERR_COUNT-1:0] err_q;
  logic [ERR_COUNT-1:0] mask_q;
  logic [LLR_FRAC_W-1:0] frac_q;
  logic irq_q;

  logic byte0;
  logic count_clear;
  logic enable_d;
  logic [ERR_COUNT-1:0] err_d;
  logic [ERR_COUNT-1:0] mask_d;
  logic [LLR_FRAC_W-1:0] frac_d;
  logic [ERR_COUNT-1:0] err_clear;

  assign byte0 = write && pstrb[0];
  assign count_clear = byte0 && hit_ctrl && pwdata[CTRL_CLEAR_BIT];

  always_comb begin
    enable_d  = enable_q;
    mask_d    = mask_q;
    frac_d    = frac_q;
    err_clear = '0;

    if (byte0) begin
      if (hit_ctrl) enable_d = pwdata[CTRL_ENABLE_BIT];
      if (hit_mask) mask_d = pwdata[ERR_COUNT-1:0];
      if (hit_frac) frac_d = pwdata[LLR_FRAC_W-1:0];
      if (hit_err) err_clear = pwdata[ERR_COUNT-1:0];
    end

    // a fault in the cycle of its clear keeps the bit set
    err_d = (err_q & ~err_clear) | err_set_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
      err_q <= '0;
      mask_q <= '0;
      frac_q <= LLR_FRAC_W'(LLR_FRAC_RESET);
      irq_q <= 1'b0;
    end else begin
      enable_q <= enable_d;
      err_q <= err_d;
      mask_q <= mask_d;
      frac_q <= frac_d;
      irq_q <= |(err_d & mask_d);
    end
  end

  assign enable_o = enable_q;
  assign llr_frac_o = frac_q;
  assign irq_o = irq_q;

  // event counters
  // The clear takes effect first, so an event in the clear cycle is counted.
  function automatic logic [COUNT_W-1:0] count_next(logic [COUNT_W-1:0] count, logic clear,
                                                    logic [2:0] add);
    logic [COUNT_W:0] sum;
    sum = {1'b0, clear ? COUNT_W'(0) : count} + (COUNT_W + 1)'(add);
    return sum > {1'b0, COUNT_MAX} ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  logic [COUNT_W-1:0] rank_q;
  logic [COUNT_W-1:0] zsat_q;
  logic [COUNT_W-1:0] clamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q  <= '0;
      zsat_q  <= '0;
      clamp_q <= '0;
    end else begin
      rank_q  <= count_next(rank_q, count_clear, rank_add_i);
      zsat_q  <= count_next(zsat_q, count_clear, {2'b0, zsat_add_i});
      clamp_q <= count_next(clamp_q, count_clear, {2'b0, clamp_add_i});
    end
  end

  // read data
  logic [31:0] status_value;

  assign status_value = {7'b0, busy_i, 3'b0, vec_free_i, 1'b0, ctx_free_i, 4'b0, free_slots_i};

  always_comb begin
    prdata = '0;
    if (psel && !pwrite) begin
      unique case (1'b1)
        hit_id: prdata = ID_VALUE;
        hit_build: prdata = BUILD_VALUE;
        hit_ctrl: prdata = 32'(enable_q);
        hit_status: prdata = status_value;
        hit_err: prdata = 32'(err_q);
        hit_mask: prdata = 32'(mask_q);
        hit_frac: prdata = 32'(frac_q);
        hit_rank: prdata = 32'(rank_q);
        hit_zsat: prdata = 32'(zsat_q);
        hit_clamp: prdata = 32'(clamp_q);
        default: prdata = '0;
      endcase
    end
  end

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  if (LAYERS > 15 || ANTENNAS > 15 || SLOTS > 15 || CTX_DEPTH > 127 || VEC_DEPTH > 31)
  begin : g_field_check
    $error("BUILD or STATUS fields too narrow for the configuration");
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  ready_after_first_edge :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) checks_on_q && $past(rst_n) |-> pready);

  error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) pslverr |-> psel && penable);

  no_write_on_error :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) pslverr |-> !write);

  for (genvar b = 0; b < ERR_COUNT; b++) begin : g_err_check
    fault_sets_error :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) err_set_i[b] |=> err_q[b]);
  end

  irq_matches_status :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) irq_o == |(err_q & mask_q));

  rank_add_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) rank_add_i <= 3'(LAYERS));

  counters_saturate :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    !count_clear && rank_q == COUNT_MAX |=> rank_q == COUNT_MAX);

  logic [3*COUNT_W-1:0] counts;
  logic [3*COUNT_W-1:0] events;

  assign counts = {rank_q, zsat_q, clamp_q};
  assign events = {COUNT_W'(rank_add_i), COUNT_W'(zsat_add_i), COUNT_W'(clamp_add_i)};

  clear_keeps_event :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    count_clear |=> counts == $past(events));

  status_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    free_slots_i <= 4'(SLOTS) && ctx_free_i <= 7'(CTX_DEPTH) && vec_free_i <= 5'(VEC_DEPTH));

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
