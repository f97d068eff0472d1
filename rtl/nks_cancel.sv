module nks_cancel
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter int ROW = 1,
    parameter type node_t = nks_node_t,
    parameter type tok_t = nks_tok_t,
    parameter type tab_t = nks_row_tab_t,
    parameter type ann_t = nks_ann_t
) (
    input logic clk,
    input logic rst_n,
    input node_t node_i,
    input logic [MAX_LEVELS-1:0][NUM_MULT-1:0] sym_hot_i,
    input tok_t tok_i,
    input ann_t ann_i,
    input tab_t tab_i[SLOTS],
    input rval_t [CANCEL_TERMS-1:0] entry_i[SLOTS],
    output node_t node_o,
    output tok_t tok_o,
    output ann_t ann_o
);

  localparam int MAG_W = SYM_W - 1;
  localparam int PARTS = 3;
  localparam int OPERANDS = 2 + PARTS * CANCEL_TERMS;
  localparam int GROUPS = OPERANDS / 3;
  localparam nks_terms_t TERMS = cancel_terms(CFG.levels, ROW);

  // rows whose one-hot symbol is read
  function automatic logic [MAX_LEVELS-1:0] hot_rows();
    hot_rows = '0;
    hot_rows[ROW] = 1'b1;
    for (int t = 0; t < CANCEL_TERMS; t++) begin
      if (TERMS[t].used) hot_rows[TERMS[t].source] = 1'b1;
    end
  endfunction

  localparam logic [MAX_LEVELS-1:0] HOT_READ = hot_rows();

  typedef logic [NUM_MULT-1:0] hot_t;
  typedef sval_t [OPERANDS-1:0] operands_t;

  typedef struct packed {
    logic active;
    logic [MOD_W-1:0] mod;
    rval_t [CANCEL_TERMS-1:0] entry;
    sub_t [NUM_ODD-1:0] sub;
  } terms_t;

  typedef struct packed {
    sval_t [PARTS-1:0] value;
    logic [PARTS-1:0]  carry;
  } parts_t;

  function automatic logic [MAG_W-1:0] magnitude(sym_t sym);
    return sym[SYM_W-1] ? MAG_W'(-sym) : MAG_W'(sym);
  endfunction

  // Shifted copies of r that add up to -r * sym. A subtracted copy is inverted and owes a carry
  // of one, so the negations join the final adder tree instead of forming carry chains of their own.
  function automatic parts_t negated_product(rval_t r, sym_t sym);
    logic [MAG_W-1:0] mag;
    logic positive;
    logic invert;
    sval_t r1;
    sval_t shifted;
    parts_t parts;
    mag = magnitude(sym);
    positive = !sym[SYM_W-1] && sym != '0;
    r1 = S_W'(r);
    parts = '0;

    if (mag != '0) begin
      invert = positive ^ (mag == 4'd7 || mag == 4'd15);
      parts.value[0] = invert ? ~r1 : r1;
      parts.carry[0] = invert;
    end

    case (mag)
      4'd3, 4'd11: shifted = r1 <<< 1;
      4'd5, 4'd13: shifted = r1 <<< 2;
      default: shifted = '0;
    endcase
    if (mag inside {4'd3, 4'd5, 4'd11, 4'd13}) begin
      parts.value[1] = positive ? ~shifted : shifted;
      parts.carry[1] = positive;
    end

    case (mag)
      4'd7, 4'd9, 4'd11, 4'd13: shifted = r1 <<< 3;
      4'd15: shifted = r1 <<< 4;
      default: shifted = '0;
    endcase
    if (mag inside {4'd7, 4'd9, 4'd11, 4'd13, 4'd15}) begin
      parts.value[2] = positive ? ~shifted : shifted;
      parts.carry[2] = positive;
    end
    return parts;
  endfunction

  // the same for any symbol, as an and-or of the constant cases over the one-hot bits
  function automatic parts_t selected_product(rval_t r, hot_t hot);
    parts_t selected;
    selected = '0;
    for (int k = 0; k < NUM_MULT; k++) begin
      selected |= hot[k] ? negated_product(r, sym_t'(2 * k - MAX_SYM)) : '0;
    end
    return selected;
  endfunction

  // Kogge-Stone carries, written out because synthesis built the plain sum here as a ripple
  // chain, the longer half of the path from the new symbol.
  function automatic sval_t prefix_add(sval_t a, sval_t b, logic carry_in);
    logic [S_W-1:0] carry_generate;
    logic [S_W-1:0] carry_propagate;
    logic [S_W-1:0] half_sum;
    half_sum = a ^ b;
    carry_generate = a & b;
    carry_propagate = half_sum;
    carry_generate[0] = carry_generate[0] | (carry_propagate[0] & carry_in);
    for (int span = 1; span < S_W; span = 2 * span) begin
      for (int bit_index = S_W - 1; bit_index >= span; bit_index--) begin
        carry_generate[bit_index] = carry_generate[bit_index] |
            (carry_propagate[bit_index] & carry_generate[bit_index-span]);
        carry_propagate[bit_index] = carry_propagate[bit_index] & carry_propagate[bit_index-span];
      end
    end
    return half_sum ^ {carry_generate[S_W-2:0], carry_in};
  endfunction

  // Carry-save reduction of the first count operands, then one carry-propagate add. Every
  // compressor leaves bit 0 of its carry word free for one owed carry, and the final add takes
  // the last one, because a row owes exactly one carry fewer than it has operands.
  function automatic sval_t carry_save_sum(operands_t operand, logic [OPERANDS-1:0] owed,
                                           int count);
    operands_t next;
    sval_t a;
    sval_t b;
    sval_t c;
    int width;
    int consumed;
    int placed;
    int taken;
    width = count;
    taken = 0;

    for (int level = 0; level < OPERANDS; level++) begin
      if (width > 2) begin
        next = '0;
        consumed = 0;
        placed = 0;
        for (int group = 0; group < GROUPS; group++) begin
          if (consumed + 2 < width) begin
            a = operand[3*group];
            b = operand[3*group+1];
            c = operand[3*group+2];
            next[placed] = a ^ b ^ c;
            next[placed+1] = ((a & b) | (a & c) | (b & c)) << 1;
            next[placed+1][0] = owed[taken];
            taken++;
            consumed += 3;
            placed += 2;
          end
        end
        for (int rest = 0; rest < OPERANDS; rest++) begin
          if (rest >= consumed && rest < width) begin
            next[placed] = operand[rest];
            placed++;
          end
        end
        operand = next;
        width   = placed;
      end
    end

    return prefix_add(operand[0], operand[1], owed[taken]);
  endfunction

  // table slice of the burst, latched from the announcement
  terms_t terms_in;
  terms_t terms_q;

  always_comb begin
    terms_in.active = tab_i[ann_i.slot].active;
    terms_in.mod = tab_i[ann_i.slot].mod;
    terms_in.entry = entry_i[ann_i.slot];
    terms_in.sub = tab_i[ann_i.slot].sub;
  end

  always_ff @(posedge clk) begin
    if (ann_i.valid) terms_q <= terms_in;
  end

  // next row from the sub-diagonal multiples
  sval_t next_value;
  logic  next_carry;

  always_comb begin
    next_value = '0;
    for (int k = 0; k < NUM_ODD; k++) begin
      next_value |= sym_hot_i[ROW][NUM_ODD-1-k] ? S_W'(terms_q.sub[k]) : '0;
      next_value |= sym_hot_i[ROW][NUM_ODD+k] ? ~S_W'(terms_q.sub[k]) : '0;
    end
    next_carry = |sym_hot_i[ROW][NUM_MULT-1:NUM_ODD];
  end

  // scheduled product terms
  parts_t parts[CANCEL_TERMS];

  always_comb begin
    for (int t = 0; t < CANCEL_TERMS; t++) begin
      parts[t] = '0;
      if (TERMS[t].used) parts[t] = selected_product(terms_q.entry[t], sym_hot_i[TERMS[t].source]);
    end
  end

  // one carry-save tree per row
  node_t node_d;
  operands_t operand;
  logic [OPERANDS-1:0] owed;
  int count;

  always_comb begin
    node_d = node_i;
    operand = '0;
    owed = '0;
    count = 0;
    for (int i = 0; i < ROW; i++) begin
      operand = '0;
      owed = '0;
      operand[0] = node_i.s[i];
      count = 1;
      if (i == ROW - 1) begin
        operand[count] = next_value;
        owed[count-1]  = next_carry;
        count++;
      end
      for (int t = 0; t < CANCEL_TERMS; t++) begin
        if (TERMS[t].used && int'(TERMS[t].target) == i) begin
          for (int p = 0; p < PARTS; p++) begin
            operand[count] = parts[t].value[p];
            owed[count-1]  = parts[t].carry[p];
            count++;
          end
        end
      end
      if (node_i.live) node_d.s[i] = carry_save_sum(operand, owed, count);
    end
  end

  // slot, token and announcement registers
  logic  slot_valid_q;
  logic  tok_valid_q;
  node_t node_q;
  tok_t  tok_q;
  ann_t  ann_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      tok_valid_q  <= 1'b0;
      ann_q        <= '0;
    end else begin
      slot_valid_q <= node_i.valid;
      tok_valid_q  <= tok_i.valid;
      ann_q        <= ann_i;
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

  assign ann_o = ann_q;

  // table fields this unit does not read
  logic unused;
  always_comb begin
    unused = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      unused ^= ^{tab_i[s].mult, tab_i[s].step, tab_i[s].col, tab_i[s].coef};
    end
    for (int t = 0; t < CANCEL_TERMS; t++) begin
      if (!TERMS[t].used) unused ^= ^terms_q.entry[t];
    end
    for (int row = 0; row < MAX_LEVELS; row++) begin
      if (!HOT_READ[row]) unused ^= ^sym_hot_i[row];
    end
  end

`ifndef SYNTHESIS
  if (ROW < 1 || ROW >= CFG.levels) begin : g_row_check
    $error("nks_cancel: ROW %0d outside the build", ROW);
  end

  default clocking cb @(posedge clk);
  endclocking

  // checks start at the first edge after reset, since the clock may stand still through it
  // look-back properties sample the flag in the body too, as disable iff sees it set at that edge
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  default disable iff (!rst_n || !checks_on_q);

  logic in_next;
  logic out_next;
  logic [RANK_W-1:0] in_rank_prev;
  logic [RANK_W-1:0] out_rank_prev;
  logic [SLOT_W-1:0] burst_slot;
  logic burst_err;
  terms_t terms_tok;
  sym_t sym;
  logic [MAG_W-1:0] mag;
  logic [MAX_LEVELS-1:0][NUM_MULT-1:0] sym_hot;

  assign sym = node_i.sym[ROW];
  assign mag = magnitude(sym);

  always_comb begin
    for (int row = 0; row < MAX_LEVELS; row++) begin
      for (int k = 0; k < NUM_MULT; k++) begin
        sym_hot[row][k] = (node_i.sym[row] == sym_t'(2 * k - MAX_SYM));
      end
    end
  end

  assign in_next = node_i.valid && !node_i.first;
  assign burst_slot = tok_i.valid ? tok_i.slot : tok_q.slot;
  assign burst_err = tok_i.valid ? tok_i.err : tok_q.err;
  assign out_next = node_o.valid && !node_o.first;
  assign in_rank_prev = node_i.rank - 1'b1;
  assign out_rank_prev = node_o.rank - 1'b1;

  // slice of the burst's own slot
  always_comb begin
    terms_tok.active = tab_i[burst_slot].active;
    terms_tok.mod = tab_i[burst_slot].mod;
    terms_tok.entry = entry_i[burst_slot];
    terms_tok.sub = tab_i[burst_slot].sub;
  end

  // announcement a cycle ahead of slot 0, in and out
  a_ann_ahead :
  assert property (ann_i.valid |=> tok_i.valid);
  a_ann_behind :
  assert property (checks_on_q && tok_i.valid |-> $past(ann_i.valid));
  a_ann_fields :
  assert property (checks_on_q && tok_i.valid |-> {tok_i.vid, tok_i.slot} == $past(
      {ann_i.vid, ann_i.slot}
  ));
  a_out_ann_ahead :
  assert property (ann_o.valid |=> tok_o.valid);
  a_out_ann_behind :
  assert property (checks_on_q && tok_o.valid |-> $past(ann_o.valid));
  a_out_ann_fields :
  assert property (checks_on_q && tok_o.valid |-> {tok_o.vid, tok_o.slot} == $past(
      {ann_o.vid, ann_o.slot}
  ));

  // latched slice held over the burst and equal to the slot's table
  a_slice_stable :
  assert property (checks_on_q && in_next |-> $stable(terms_q));
  a_slice_matches :
  assert property (node_i.valid && !burst_err |-> terms_q == terms_tok);

  // input stream
  a_tok_first :
  assert property (tok_i.valid == (node_i.valid && node_i.first));
  a_first_rank :
  assert property (node_i.valid && node_i.first |-> node_i.rank == '0);
  a_slot_follows :
  assert property (checks_on_q && in_next |-> $past(node_i.valid));
  a_slot_rank :
  assert property (checks_on_q && in_next |-> in_rank_prev == $past(node_i.rank));

  // symbol in range, zero on a pass-through row, and its one-hot copies
  a_sym_range :
  assert property (node_i.valid && node_i.live |->
      (terms_q.active ? sym[0] && int'(mag) < (1 << terms_q.mod) : sym == '0));
  a_sym_hot :
  assert property (node_i.valid |-> sym_hot_i == sym_hot);

  // output stream
  a_out_tok_first :
  assert property (tok_o.valid == (node_o.valid && node_o.first));
  a_out_follows :
  assert property (checks_on_q && out_next |-> $past(node_o.valid));
  a_out_rank :
  assert property (checks_on_q && out_next |-> out_rank_prev == $past(node_o.rank));
`endif

endmodule
