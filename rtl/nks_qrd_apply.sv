module nks_qrd_apply
  import nks_qrd_pkg::*;
#(
    parameter  type bind_t   = nks_qrd_bind_t,
    parameter  type info_t   = nks_qrd_slot_info_t,
    parameter  type qrow_t   = nks_qrd_qrow_t,
    parameter  type zbeat_t  = nks_qrd_zbeat_t,
    localparam int  Q_ADDR_W = $clog2(SLOTS * LAYERS)
) (
    input logic clk,
    input logic rst_n,

    input logic head_valid_i,
    input bind_t head_i,
    output logic head_pop_o,
    input logic [SLOTS-1:0] slot_left_i,

    input logic  info_valid_i,
    input info_t info_i,

    output logic q_rd_en_o,
    output logic [Q_ADDR_W-1:0] q_rd_addr_o,
    input qrow_t q_rd_data_i,

    input logic vec_credit_i,

    output logic zbeat_valid_o,
    output zbeat_t zbeat_o,
    output logic zdone_valid_o,
    output logic [SLOT_W-1:0] zdone_slot_o,
    output logic zsat_add_o,
    output logic [4:0] vec_free_o,
    output logic busy_o
);

  localparam int POS_W = (LAYERS > 1) ? $clog2(LAYERS) : 1;
  localparam int CREDIT_W = $clog2(VEC_DEPTH + 1);
  localparam int WAIT_W = $clog2(PERIOD);
  localparam int Y_W = IN_W;
  localparam int BYTE = Y_W / 2;
  localparam int PART_W = QW + BYTE + 1;
  localparam int PROD_W = QW + Y_W;
  localparam int Z_W = PROD_W + $clog2(2 * ANTENNAS);
  localparam int TERMS = 4 * ANTENNAS + 1;
  localparam int LOW = 0;
  localparam int OUT_MAX = (1 << (OUT_W - 1)) - 1;

  // row stages after the read: fetch, operands, products, sums, shift, then round
  localparam int STAGES = 5;
  localparam int FETCH = 0;
  localparam int PAIR = 3;
  localparam int SHIFTED = 4;
  localparam int LATENCY = LAYERS + STAGES;

  typedef logic signed [Y_W-1:0] sample_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [BYTE:0] byte_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [OUT_W-1:0] entry_t;

  typedef struct packed {
    sample_t im;
    sample_t re;
  } ysample_t;

  typedef struct packed {
    logic unmatched;
    logic zero;
    logic [TAG_W-1:0] tag;
    logic last;
    logic [SLOT_W-1:0] slot;
    logic [ZSHIFT_W-1:0] zshift;
  } meta_t;

  typedef struct packed {
    logic unmatched;
    logic [TAG_W-1:0] tag;
    logic last;
    logic [SLOT_W-1:0] slot;
  } beat_meta_t;

  typedef struct packed {
    logic fault;
    logic [ZSHIFT_W-1:0] zshift;
  } setting_t;

  localparam z_t OUT_HIGH = z_t'(OUT_MAX);
  localparam z_t OUT_LOW = -OUT_HIGH - z_t'(1);

  function automatic logic [1:0][Z_W-1:0] csa(z_t a, z_t b, z_t c);
    return {(a & b | a & c | b & c) << 1, a ^ b ^ c};
  endfunction

  function automatic logic [1:0][Z_W-1:0] reduce(z_t terms[TERMS]);
    z_t part[TERMS];
    int count;
    int groups;
    int rest;
    part  = terms;
    count = TERMS;
    for (int level = 0; level < TERMS; level++) begin
      if (count > 2) begin
        groups = count / 3;
        rest   = count % 3;
        for (int g = 0; g < TERMS / 3; g++) begin
          if (g < groups) {part[2*g+1], part[2*g]} = csa(part[3*g], part[3*g+1], part[3*g+2]);
        end
        for (int r = 0; r < 2; r++) begin
          if (r < rest) part[2*groups+r] = part[3*groups+r];
        end
        count = 2 * groups + rest;
      end
    end
    return {part[1], part[0]};
  endfunction

  // explicit sign extension, because one simulator zero-extends the cast of a packed element
  function automatic z_t widen(logic [PART_W-1:0] value);
    return {{(Z_W - PART_W) {value[PART_W-1]}}, value};
  endfunction

  // the low byte unsigned, the high byte signed
  function automatic byte_t byte_of(sample_t value, int half);
    return (half == LOW) ? {1'b0, value[BYTE-1:0]} : {value[Y_W-1], value[Y_W-1:BYTE]};
  endfunction

  // vector settings per slot, written by the former before the slot's packet leaves
  setting_t setting_q[SLOTS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (info_valid_i && info_i.slot == SLOT_W'(s)) begin
        setting_q[s] <= '{fault: info_i.fault, zshift: info_i.zshift};
      end
    end
  end

  // start
  logic [CREDIT_W-1:0] credit_q;
  logic [WAIT_W-1:0] wait_q;
  logic head_left;
  setting_t head_setting;
  logic pop;

  always_comb begin
    head_left = 1'b0;
    head_setting = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (head_i.slot == SLOT_W'(s)) begin
        head_left = slot_left_i[s];
        head_setting = setting_q[s];
      end
    end
  end

  assign pop = head_valid_i && (head_i.unmatched || head_left) && credit_q != '0 && wait_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(VEC_DEPTH);
      wait_q   <= '0;
    end else begin
      credit_q <= credit_q + CREDIT_W'(vec_credit_i) - CREDIT_W'(pop);
      if (pop) wait_q <= WAIT_W'(PERIOD - 1);
      else if (wait_q != '0) wait_q <= wait_q - 1'b1;
    end
  end

  assign head_pop_o = pop;
  assign vec_free_o = credit_q;

  meta_t head_meta;

  always_comb begin
    head_meta.unmatched = head_i.unmatched;
    head_meta.zero = head_i.unmatched || head_setting.fault;
    head_meta.tag = head_i.tag;
    head_meta.last = head_i.last;
    head_meta.slot = head_i.slot;
    head_meta.zshift = head_i.unmatched ? '0 : head_setting.zshift;
  end

  // Q row reads, row 0 in the start cycle and one row a cycle after it
  logic reader_q;
  logic [POS_W-1:0] reader_row_q;
  meta_t reader_meta_q;
  logic issue_valid;
  logic [POS_W-1:0] issue_row;
  meta_t issue_meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_q <= 1'b0;
    end else if (pop) begin
      reader_q <= LAYERS > 1;
    end else if (reader_q && reader_row_q == POS_W'(LAYERS - 1)) begin
      reader_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      reader_row_q  <= POS_W'(1);
      reader_meta_q <= head_meta;
    end else if (reader_q) begin
      reader_row_q <= reader_row_q + 1'b1;
    end
  end

  always_comb begin
    issue_valid = pop || reader_q;
    issue_row   = pop ? '0 : reader_row_q;
    issue_meta  = pop ? head_meta : reader_meta_q;
  end

  assign q_rd_en_o   = issue_valid && !issue_meta.zero;
  assign q_rd_addr_o = Q_ADDR_W'(issue_meta.slot) * Q_ADDR_W'(LAYERS) + Q_ADDR_W'(issue_row);

  // y_operand_q follows y_q a cycle late, so the next start can load y_q while the last row
  // of this vector multiplies
  ysample_t y_q[ANTENNAS];
  ysample_t y_operand_q[ANTENNAS];

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int a = 0; a < ANTENNAS; a++) y_q[a] <= head_i.data[32*a+:32];
    end
  end

  // row pipeline control
  logic [STAGES-1:0] stage_valid_q;
  logic [POS_W-1:0] stage_row_q[STAGES];
  meta_t stage_meta_q[STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid_q <= '0;
    else stage_valid_q <= {stage_valid_q[STAGES-2:0], issue_valid};
  end

  always_ff @(posedge clk) begin
    stage_row_q[FETCH]  <= issue_row;
    stage_meta_q[FETCH] <= issue_meta;
    for (int s = 1; s < STAGES; s++) begin
      stage_row_q[s]  <= stage_row_q[s-1];
      stage_meta_q[s] <= stage_meta_q[s-1];
    end
  end

  // operands
  qrow_t q_operand_q;

  always_ff @(posedge clk) begin
    q_operand_q <= q_rd_data_i;
    y_operand_q <= y_q;
  end

  // conj(q) y as partial products on the low and high byte of y
  part_t rr_q[2][ANTENNAS];
  part_t ii_q[2][ANTENNAS];
  part_t ri_q[2][ANTENNAS];
  part_t ir_q[2][ANTENNAS];

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int a = 0; a < ANTENNAS; a++) begin
        rr_q[half][a] <= q_operand_q[a].re * byte_of(y_operand_q[a].re, half);
        ii_q[half][a] <= q_operand_q[a].im * byte_of(y_operand_q[a].im, half);
        ri_q[half][a] <= q_operand_q[a].re * byte_of(y_operand_q[a].im, half);
        ir_q[half][a] <= q_operand_q[a].im * byte_of(y_operand_q[a].re, half);
      end
    end
  end

  // sums in carry-save form; each subtracted term is inverted and owes one, added as a constant
  z_t zr_terms[TERMS];
  z_t zi_terms[TERMS];
  logic [1:0][Z_W-1:0] zr_pair_q;
  logic [1:0][Z_W-1:0] zi_pair_q;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int a = 0; a < ANTENNAS; a++) begin
        zr_terms[4*a+2*half]   = widen(rr_q[half][a]) << (BYTE * half);
        zr_terms[4*a+2*half+1] = widen(ii_q[half][a]) << (BYTE * half);
        zi_terms[4*a+2*half]   = widen(ri_q[half][a]) << (BYTE * half);
        zi_terms[4*a+2*half+1] = ~(widen(ir_q[half][a]) << (BYTE * half));
      end
    end
    zr_terms[TERMS-1] = '0;
    zi_terms[TERMS-1] = z_t'(2 * ANTENNAS);
  end

  always_ff @(posedge clk) begin
    zr_pair_q <= reduce(zr_terms);
    zi_pair_q <= reduce(zi_terms);
  end

  // rnd(z, s) = floor((floor(z / 2^(s-1)) + 1) / 2), with s at least 1
  logic [ZSHIFT_W-1:0] pre_shift;
  z_t zr_shifted_q;
  z_t zi_shifted_q;

  assign pre_shift = stage_meta_q[PAIR].zshift - 1'b1;

  always_ff @(posedge clk) begin
    zr_shifted_q <= z_t'(zr_pair_q[0] + zr_pair_q[1]) >>> pre_shift;
    zi_shifted_q <= z_t'(zi_pair_q[0] + zi_pair_q[1]) >>> pre_shift;
  end

  function automatic entry_t saturate(z_t value, output logic clipped);
    clipped = value > OUT_HIGH || value < OUT_LOW;
    if (value > OUT_HIGH) return entry_t'(OUT_HIGH);
    if (value < OUT_LOW) return entry_t'(OUT_LOW);
    return entry_t'(value);
  endfunction

  entry_t zr_entry;
  entry_t zi_entry;
  logic   zr_clipped;
  logic   zi_clipped;

  always_comb begin
    zr_entry = saturate((zr_shifted_q + z_t'(1)) >>> 1, zr_clipped);
    zi_entry = saturate((zi_shifted_q + z_t'(1)) >>> 1, zi_clipped);
  end

  // beat assembly
  logic round_valid;
  logic round_last_row;
  entry_t beat_q[2*LAYERS];
  logic saturated_q;
  logic row_saturated;

  assign round_valid = stage_valid_q[SHIFTED];
  assign round_last_row = stage_row_q[SHIFTED] == POS_W'(LAYERS - 1);
  assign row_saturated = !stage_meta_q[SHIFTED].zero && (zr_clipped || zi_clipped);

  always_ff @(posedge clk) begin
    if (round_valid) begin
      for (int k = 0; k < LAYERS; k++) begin
        if (stage_row_q[SHIFTED] == POS_W'(k)) begin
          beat_q[2*k]   <= stage_meta_q[SHIFTED].zero ? '0 : zr_entry;
          beat_q[2*k+1] <= stage_meta_q[SHIFTED].zero ? '0 : zi_entry;
        end
      end
      saturated_q <= (stage_row_q[SHIFTED] != '0 && saturated_q) || row_saturated;
    end
  end

  logic zbeat_valid_q;
  beat_meta_t zbeat_meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) zbeat_valid_q <= 1'b0;
    else zbeat_valid_q <= round_valid && round_last_row;
  end

  always_ff @(posedge clk) begin
    if (round_valid && round_last_row) begin
      zbeat_meta_q <= '{
          unmatched: stage_meta_q[SHIFTED].unmatched,
          tag: stage_meta_q[SHIFTED].tag,
          last: stage_meta_q[SHIFTED].last,
          slot: stage_meta_q[SHIFTED].slot
      };
    end
  end

  always_comb begin
    zbeat_o.unmatched = zbeat_meta_q.unmatched;
    zbeat_o.tag = zbeat_meta_q.tag;
    zbeat_o.last = zbeat_meta_q.last;
    zbeat_o.data = '0;
    for (int j = 0; j < 2 * LAYERS; j++) zbeat_o.data[OUT_W*j+:OUT_W] = beat_q[j];
  end

  assign zbeat_valid_o = zbeat_valid_q;
  assign zdone_valid_o = zbeat_valid_q && !zbeat_meta_q.unmatched;
  assign zdone_slot_o = zbeat_meta_q.slot;
  assign zsat_add_o = zbeat_valid_q && saturated_q;
  assign busy_o = reader_q || stage_valid_q != '0 || zbeat_valid_q;

  if (32 * ANTENNAS < RX_DATA_W) begin : g_unused
    logic head_unused;
    assign head_unused = ^head_i.data[RX_DATA_W-1:32*ANTENNAS];
  end

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  pop_only_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) head_pop_o |-> head_valid_i);

  pop_only_left_or_unmatched :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    head_pop_o |-> head_i.unmatched || slot_left_i[head_i.slot]);

  starts_spaced :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    head_pop_o |=> !head_pop_o [* PERIOD - 1]);

  credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) 32'(credit_q) <= VEC_DEPTH);

  credit_not_returned_past_depth :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    vec_credit_i |-> 32'(credit_q) < VEC_DEPTH || head_pop_o);

  beat_at_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    head_pop_o |-> ##LATENCY zbeat_valid_o);

  // $past reaches LATENCY edges back, so no beat is allowed until that many edges have passed
  // since reset
  logic [$clog2(LATENCY + 1)-1:0] edges_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_q <= '0;
    else if (32'(edges_q) < LATENCY) edges_q <= edges_q + 1'b1;
  end

  beat_only_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    zbeat_valid_o |-> 32'(edges_q) >= LATENCY && $past(head_pop_o, LATENCY));

  reads_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    q_rd_en_o |-> 32'(issue_meta.slot) < SLOTS);

  settings_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    info_valid_i |-> 32'(info_i.slot) < SLOTS);

  shift_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    head_pop_o && !head_meta.zero |-> head_meta.zshift != '0);

  zero_beat_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    zsat_add_o |-> !zbeat_o.unmatched && zbeat_o.data != '0);

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !zbeat_valid_o && !zdone_valid_o && !zsat_add_o);

  if (LAYERS > PERIOD) begin : g_period_check
    $error("one Q row a cycle needs at most PERIOD rows a vector");
  end

`endif

endmodule
