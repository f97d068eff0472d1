module nks_cancel
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter int ROW = 1,
    parameter type node_t = nks_node_t,
    parameter type tok_t = nks_tok_t,
    parameter type tab_t = nks_row_tab_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  node_t node_i,
    input  tok_t  tok_i,
    input  tab_t  tab_i [SLOTS],
    output node_t node_o,
    output tok_t  tok_o
);

  localparam int MAG_W = SYM_W - 1;
  localparam int PROD_W = R_W + MAG_W + 1;

  typedef struct packed {
    logic active;
    logic [MOD_W-1:0] mod;
    rval_t [MAX_LEVELS-1:0] col;
    sub_t [NUM_ODD-1:0] sub;
  } terms_t;

  // r * mag for odd mag with at most three shifted terms
  function automatic logic signed [PROD_W-1:0] odd_product(rval_t r, logic [MAG_W-1:0] mag);
    logic signed [PROD_W-1:0] r1;
    logic signed [PROD_W-1:0] low;
    logic signed [PROD_W-1:0] mid;
    logic signed [PROD_W-1:0] high;
    r1 = PROD_W'(r);
    case (mag)
      4'd7, 4'd15: low = -r1;
      default: low = r1;
    endcase
    case (mag)
      4'd3, 4'd11: mid = r1 <<< 1;
      4'd5, 4'd13: mid = r1 <<< 2;
      default: mid = '0;
    endcase
    case (mag)
      4'd7, 4'd9, 4'd11, 4'd13: high = r1 <<< 3;
      4'd15: high = r1 <<< 4;
      default: high = '0;
    endcase
    return high + mid + low;
  endfunction

  // table slice of the burst
  terms_t terms_in;
  terms_t terms_q;
  terms_t terms;

  always_comb begin
    terms_in.active = tab_i[tok_i.slot].active;
    terms_in.mod = tab_i[tok_i.slot].mod;
    terms_in.col = tab_i[tok_i.slot].col;
    terms_in.sub = tab_i[tok_i.slot].sub;
  end

  always_ff @(posedge clk) begin
    if (tok_i.valid) terms_q <= terms_in;
  end

  assign terms = tok_i.valid ? terms_in : terms_q;

  // decided symbol
  sym_t sym;
  logic apply;
  logic negative;
  logic [MAG_W-1:0] mag;

  assign sym = node_i.sym[ROW];
  assign apply = node_i.live && sym != '0;
  assign negative = sym[SYM_W-1];
  assign mag = negative ? MAG_W'(-sym) : MAG_W'(sym);

  // next row from the sub-diagonal multiples, the rest by shifted adds
  sval_t term[ROW];
  node_t node_d;

  always_comb begin
    for (int i = 0; i < ROW - 1; i++) term[i] = S_W'(odd_product(terms.col[i], mag));
    term[ROW-1] = S_W'(terms.sub[mag[MAG_W-1:1]]);
  end

  always_comb begin
    node_d = node_i;
    if (apply) begin
      for (int i = 0; i < ROW; i++) begin
        node_d.s[i] = negative ? node_i.s[i] + term[i] : node_i.s[i] - term[i];
      end
    end
  end

  // slot and token registers
  logic  slot_valid_q;
  logic  tok_valid_q;
  node_t node_q;
  tok_t  tok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      tok_valid_q  <= 1'b0;
    end else begin
      slot_valid_q <= node_i.valid;
      tok_valid_q  <= tok_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    node_q <= node_d;
    if (tok_i.valid) tok_q <= tok_i;
  end

  always_comb begin
    node_o = node_q;
    node_o.valid = slot_valid_q;
    tok_o = tok_q;
    tok_o.valid = tok_valid_q;
  end

  // table fields this unit does not read
  logic unused;
  always_comb begin
    unused = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      unused ^= ^{tab_i[s].mult, tab_i[s].step, tab_i[s].coef};
    end
    for (int i = ROW - 1; i < MAX_LEVELS; i++) unused ^= ^terms.col[i];
  end

`ifndef SYNTHESIS
  if (ROW < 1 || ROW >= CFG.levels) begin : g_row_check
    $error("nks_cancel: ROW %0d outside the build", ROW);
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic in_next;
  logic out_next;
  logic [RANK_W-1:0] in_rank_prev;
  logic [RANK_W-1:0] out_rank_prev;

  assign in_next = node_i.valid && !node_i.first;
  assign out_next = node_o.valid && !node_o.first;
  assign in_rank_prev = node_i.rank - 1'b1;
  assign out_rank_prev = node_o.rank - 1'b1;

  // input stream
  a_tok_first :
  assert property (tok_i.valid == (node_i.valid && node_i.first));
  a_first_rank :
  assert property (node_i.valid && node_i.first |-> node_i.rank == '0);
  a_slot_follows :
  assert property (in_next |-> $past(node_i.valid));
  a_slot_rank :
  assert property (in_next |-> in_rank_prev == $past(node_i.rank));

  // symbol in range, zero on a pass-through row
  a_sym_range :
  assert property (node_i.valid && node_i.live |->
      (terms.active ? sym[0] && int'(mag) < (1 << terms.mod) : sym == '0));

  // output stream
  a_out_tok_first :
  assert property (tok_o.valid == (node_o.valid && node_o.first));
  a_out_follows :
  assert property (out_next |-> $past(node_o.valid));
  a_out_rank :
  assert property (out_next |-> out_rank_prev == $past(node_o.rank));
`endif

endmodule
