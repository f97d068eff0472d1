module nks_dmrs_despread_sums
  import nks_dmrs_pkg::*;
#(
    parameter type chunk_t = nks_dmrs_chunk_t
) (
    input logic clk,
    input logic rst_n,

    input logic                                          beat_valid_i,
    input logic   [         SMP_DATA_W-1:0]              beat_data_i,
    input chunk_t                                        beat_chunk_i,
    input logic   [$clog2(SUBCARRIERS)-1:0]              beat_subcarrier_i,
    input logic                                          beat_symbol_i,
    input logic                                          beat_buffer_i,
    input logic                                          beat_first_i,
    input logic                                          beat_last_i,
    input logic                                          type2_i,
    input logic   [             LAYERS-1:0]              layer_mask_i,
    input logic   [             LAYERS-1:0][GROUP_W-1:0] layer_group_i,
    input logic   [             LAYERS-1:0]              layer_wf_i,
    input logic   [             LAYERS-1:0]              layer_wt_i,
    input logic   [             GROUPS-1:0]              group_used_i,
    input logic   [           ANTENNAS-1:0]              antenna_mask_i,

    output logic done_valid_o,
    output logic done_buffer_o,

    input  logic               read_buffer_i,
    output nks_dmrs_despread_t sums_o,
    output nks_dmrs_energy_t   energy_o,
    output logic               busy_o
);

  localparam int BUFFERS = 2;
  localparam int SUBCARRIER_W = $clog2(SUBCARRIERS);
  localparam int ELEMENT_W = 3;
  localparam int PART_SQUARE_W = 2 * IN_W - 1;
  localparam int PAIR_W = 2 * IN_W;
  localparam int ENTRY_W = 2 * IN_W;

  typedef logic signed [IN_W-1:0] part_t;
  typedef logic signed [DESC_W-1:0] desc_t;

  typedef struct packed {
    desc_t im;
    desc_t re;
  } desc_cplx_t;

  // registered beat
  logic s1_valid_q;
  logic s1_first_q;
  logic s1_last_q;
  logic s1_buffer_q;
  logic [SMP_DATA_W-1:0] s1_data_q;
  chunk_t s1_chunk_q;
  logic [SUBCARRIER_W-1:0] s1_subcarrier_q;
  logic s1_symbol_q;
  logic s1_type2_q;
  logic [LAYERS-1:0] s1_layer_mask_q;
  logic [LAYERS-1:0][GROUP_W-1:0] s1_layer_group_q;
  logic [LAYERS-1:0] s1_layer_wf_q;
  logic [LAYERS-1:0] s1_layer_wt_q;
  logic [GROUPS-1:0] s1_group_used_q;
  logic [ANTENNAS-1:0] s1_antenna_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      s1_first_q  <= 1'b0;
      s1_last_q   <= 1'b0;
      s1_buffer_q <= 1'b0;
    end else begin
      s1_valid_q <= beat_valid_i;
      if (beat_valid_i) begin
        s1_first_q  <= beat_first_i;
        s1_last_q   <= beat_last_i;
        s1_buffer_q <= beat_buffer_i;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      s1_data_q <= beat_data_i;
      s1_chunk_q <= beat_chunk_i;
      s1_subcarrier_q <= beat_subcarrier_i;
      s1_symbol_q <= beat_symbol_i;
      s1_type2_q <= type2_i;
      s1_layer_mask_q <= layer_mask_i;
      s1_layer_group_q <= layer_group_i;
      s1_layer_wf_q <= layer_wf_i;
      s1_layer_wt_q <= layer_wt_i;
      s1_group_used_q <= group_used_i;
      s1_antenna_mask_q <= antenna_mask_i;
    end
  end

  // element of the subcarrier
  logic [GROUP_W-1:0] s1_group;
  logic [ELEMENT_W-1:0] s1_element;
  logic s1_code;
  logic [1:0] s1_bits;
  logic s1_group_used;

  always_comb begin
    logic [2*SEQ_BITS-1:0] sequence_bits;
    if (s1_type2_q) begin
      unique case (s1_subcarrier_q)
        4'd2, 4'd3, 4'd8, 4'd9: s1_group = 2'd1;
        4'd4, 4'd5, 4'd10, 4'd11: s1_group = 2'd2;
        default: s1_group = 2'd0;
      endcase
      s1_element = {1'b0, s1_subcarrier_q >= SUBCARRIER_W'(6), s1_subcarrier_q[0]};
    end else begin
      s1_group   = {1'b0, s1_subcarrier_q[0]};
      s1_element = s1_subcarrier_q[SUBCARRIER_W-1:1];
    end
    s1_code = s1_element[0];
    // padded to a power of two, so elements past the last read zero
    sequence_bits = {SEQ_BITS'(0), s1_chunk_q[s1_group][s1_symbol_q]};
    s1_bits = sequence_bits[2*s1_element+:2];
    s1_group_used = s1_group_used_q[s1_group];
  end

  // descrambling and squares
  desc_cplx_t [ANTENNAS-1:0] s1_desc;
  logic [ANTENNAS-1:0][1:0][PART_SQUARE_W-1:0] s1_square;
  logic [LAYERS-1:0] s1_layer_hit;
  logic [LAYERS-1:0] s1_layer_negate;
  logic [GROUPS-1:0] s1_group_hit;
  logic unused_sign;

  always_comb begin
    part_t real_in;
    part_t imag_in;
    desc_t real_part;
    desc_t imag_part;
    logic signed [ENTRY_W-1:0] real_square;
    logic signed [ENTRY_W-1:0] imag_square;
    unused_sign = 1'b0;
    for (int a = 0; a < ANTENNAS; a++) begin
      real_in = part_t'(s1_data_q[ENTRY_W*a+:IN_W]);
      imag_in = part_t'(s1_data_q[ENTRY_W*a+IN_W+:IN_W]);
      real_part = desc_t'(real_in);
      imag_part = desc_t'(imag_in);
      // each negation is an inversion and a carry into the one add
      s1_desc[a].re = (real_part ^ {DESC_W{s1_bits[0]}}) + (imag_part ^ {DESC_W{s1_bits[1]}})
          + DESC_W'(s1_bits[0]) + DESC_W'(s1_bits[1]);
      s1_desc[a].im = (imag_part ^ {DESC_W{s1_bits[0]}}) + (real_part ^ {DESC_W{!s1_bits[1]}})
          + DESC_W'(s1_bits[0]) + DESC_W'(!s1_bits[1]);
      if (!s1_antenna_mask_q[a] || !s1_group_used) s1_desc[a] = '0;
      real_square = ENTRY_W'(real_in) * ENTRY_W'(real_in);
      imag_square = ENTRY_W'(imag_in) * ENTRY_W'(imag_in);
      s1_square[a][0] = PART_SQUARE_W'(real_square);
      s1_square[a][1] = PART_SQUARE_W'(imag_square);
      unused_sign ^= real_square[ENTRY_W-1] ^ imag_square[ENTRY_W-1];
    end
    for (int l = 0; l < LAYERS; l++) begin
      s1_layer_hit[l] = s1_layer_mask_q[l] && s1_layer_group_q[l] == s1_group;
      s1_layer_negate[l] = (s1_code && s1_layer_wf_q[l]) ^ (s1_symbol_q && s1_layer_wt_q[l]);
    end
    for (int g = 0; g < GROUPS; g++) begin
      s1_group_hit[g] = s1_group_used && s1_group == GROUP_W'(g);
    end
  end

  logic s2_valid_q;
  logic s2_first_q;
  logic s2_last_q;
  logic s2_buffer_q;
  desc_cplx_t [ANTENNAS-1:0] s2_desc_q;
  logic [ANTENNAS-1:0][1:0][PART_SQUARE_W-1:0] s2_square_q;
  logic [LAYERS-1:0] s2_layer_hit_q;
  logic [LAYERS-1:0] s2_layer_negate_q;
  logic [GROUPS-1:0] s2_group_hit_q;
  logic [ANTENNAS-1:0] s2_antenna_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q  <= 1'b0;
      s2_first_q  <= 1'b0;
      s2_last_q   <= 1'b0;
      s2_buffer_q <= 1'b0;
    end else begin
      s2_valid_q  <= s1_valid_q;
      s2_first_q  <= s1_first_q;
      s2_last_q   <= s1_last_q;
      s2_buffer_q <= s1_buffer_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_desc_q <= s1_desc;
    s2_square_q <= s1_square;
    s2_layer_hit_q <= s1_layer_hit;
    s2_layer_negate_q <= s1_layer_negate;
    s2_group_hit_q <= s1_group_hit;
    s2_antenna_mask_q <= s1_antenna_mask_q;
  end

  // despread sums
  nks_dmrs_despread_t sum_q  [BUFFERS];
  nks_dmrs_despread_t s2_sum;

  always_comb begin
    nks_dmrs_cplx_t prior;
    nks_dmrs_cplx_t term;
    logic carry;
    for (int l = 0; l < LAYERS; l++) begin
      for (int a = 0; a < ANTENNAS; a++) begin
        prior   = s2_first_q ? '0 : sum_q[s2_buffer_q][l][a];
        term.re = SUM_W'(s2_desc_q[a].re) ^ {SUM_W{s2_layer_negate_q[l]}};
        term.im = SUM_W'(s2_desc_q[a].im) ^ {SUM_W{s2_layer_negate_q[l]}};
        carry   = s2_layer_negate_q[l];
        if (!s2_layer_hit_q[l]) begin
          term  = '0;
          carry = 1'b0;
        end
        s2_sum[l][a].re = prior.re + term.re + SUM_W'(carry);
        s2_sum[l][a].im = prior.im + term.im + SUM_W'(carry);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (s2_valid_q && s2_buffer_q == 1'(b)) sum_q[b] <= s2_sum;
    end
  end

  // energy of each antenna
  logic s3_valid_q;
  logic s3_first_q;
  logic s3_last_q;
  logic s3_buffer_q;
  logic [ANTENNAS-1:0][PAIR_W-1:0] s3_pair_q;
  logic [GROUPS-1:0] s3_group_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q  <= 1'b0;
      s3_first_q  <= 1'b0;
      s3_last_q   <= 1'b0;
      s3_buffer_q <= 1'b0;
    end else begin
      s3_valid_q  <= s2_valid_q;
      s3_first_q  <= s2_first_q;
      s3_last_q   <= s2_last_q;
      s3_buffer_q <= s2_buffer_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < ANTENNAS; a++) begin
      s3_pair_q[a] <= s2_antenna_mask_q[a]
          ? PAIR_W'(s2_square_q[a][0]) + PAIR_W'(s2_square_q[a][1]) : '0;
    end
    s3_group_hit_q <= s2_group_hit_q;
  end

  nks_dmrs_energy_t energy_q  [BUFFERS];
  nks_dmrs_energy_t s3_energy;

  always_comb begin
    logic [ENERGY_W-1:0] prior;
    for (int g = 0; g < GROUPS; g++) begin
      for (int a = 0; a < ANTENNAS; a++) begin
        prior = s3_first_q ? '0 : energy_q[s3_buffer_q][g][a];
        s3_energy[g][a] = prior + (s3_group_hit_q[g] ? ENERGY_W'(s3_pair_q[a]) : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (s3_valid_q && s3_buffer_q == 1'(b)) energy_q[b] <= s3_energy;
    end
  end

  assign done_valid_o = s3_valid_q && s3_last_q;
  assign done_buffer_o = s3_buffer_q;
  assign sums_o = sum_q[read_buffer_i];
  assign energy_o = energy_q[read_buffer_i];
  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q;

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // a block's beats stay in one buffer, and its first beat opens it
  logic [BUFFERS-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (s3_valid_q) begin
      open_q[s3_buffer_q] <= !s3_last_q;
    end
  end

  continued_block_open :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    s3_valid_q && !s3_first_q |-> open_q[s3_buffer_q]);

  element_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    s1_valid_q |-> s1_subcarrier_q < SUBCARRIER_W'(SUBCARRIERS));

  // a hit layer lies in a used group
  hit_layer_group_used :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    s1_valid_q && s1_layer_hit != '0 |-> s1_group_used);

`endif

endmodule
