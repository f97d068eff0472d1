module nks_dmrs_seq
  import nks_dmrs_pkg::*;
#(
    parameter type job_t   = nks_dmrs_job_t,
    parameter type cinit_t = nks_dmrs_cinit_t,
    parameter type chunk_t = nks_dmrs_chunk_t
) (
    input logic clk,
    input logic rst_n,

    input job_t   head_job_i,
    input cinit_t head_cinit_i,
    input logic   head_valid_i,
    input logic   head_cinit_ready_i,

    input logic take_i,
    input logic drop_i,
    input logic advance_i,

    output logic   next_ready_o,
    output chunk_t head_chunk_o,
    output chunk_t chunk_o,
    output logic   busy_o
);

  localparam int JUMP_BITS = nks_dmrs_tables_pkg::JUMP_BITS;
  localparam int STEP_BITS = 2;
  localparam int STEPS = JUMP_BITS / STEP_BITS;
  localparam int STEP_W = $clog2(STEPS);
  localparam int TYPES = 2;
  localparam int CHOICES = 1 << STEP_BITS;

  typedef nks_dmrs_tables_pkg::gold_matrix_t matrix_t;
  typedef logic [GOLD_W-1:0] state_t;
  typedef state_t [GROUPS-1:0][SYMBOLS-1:0] states_t;

  function automatic matrix_t matrix_identity();
    matrix_t result;
    result = '0;
    for (int i = 0; i < GOLD_W; i++) result[i][i] = 1'b1;
    return result;
  endfunction

  // product applying b first, then a
  function automatic matrix_t matrix_product(input matrix_t a, input matrix_t b);
    matrix_t result;
    result = '0;
    for (int i = 0; i < GOLD_W; i++) begin
      for (int k = 0; k < GOLD_W; k++) begin
        if (a[i][k]) result[i] ^= b[k];
      end
    end
    return result;
  endfunction

  function automatic state_t matrix_apply(input matrix_t matrix, input state_t state);
    state_t result;
    for (int i = 0; i < GOLD_W; i++) result[i] = ^(matrix[i] & state);
    return result;
  endfunction

  function automatic matrix_t jump_matrix(input bit x2, input bit type2, input int bit_index);
    if (x2) begin
      return type2 ? nks_dmrs_tables_pkg::X2_JUMP_TYPE2[bit_index]
          : nks_dmrs_tables_pkg::X2_JUMP_TYPE1[bit_index];
    end
    return type2 ? nks_dmrs_tables_pkg::X1_JUMP_TYPE2[bit_index]
        : nks_dmrs_tables_pkg::X1_JUMP_TYPE1[bit_index];
  endfunction

  // jump over two offset bits at once
  function automatic matrix_t step_matrix(input bit x2, input bit type2, input int step,
                                          input int choice);
    matrix_t result;
    result = matrix_identity();
    for (int b = 0; b < STEP_BITS; b++) begin
      if (choice[b]) result = matrix_product(jump_matrix(x2, type2, STEP_BITS * step + b), result);
    end
    return result;
  endfunction

  function automatic chunk_t chunk_of(input state_t x1, input states_t x2);
    chunk_t result;
    for (int g = 0; g < GROUPS; g++) begin
      for (int s = 0; s < SYMBOLS; s++) result[g][s] = SEQ_BITS'(x1 ^ x2[g][s]);
    end
    return result;
  endfunction

  // constant step matrices
  matrix_t x1_steps[TYPES][STEPS][CHOICES];
  matrix_t x2_steps[TYPES][STEPS][CHOICES];

  for (genvar t = 0; t < TYPES; t++) begin : g_type
    for (genvar step = 0; step < STEPS; step++) begin : g_step
      for (genvar choice = 0; choice < CHOICES; choice++) begin : g_choice
        localparam matrix_t X1_STEP = step_matrix(1'b0, t == 1, step, choice);
        localparam matrix_t X2_STEP = step_matrix(1'b1, t == 1, step, choice);
        assign x1_steps[t][step][choice] = X1_STEP;
        assign x2_steps[t][step][choice] = X2_STEP;
      end
    end
  end

  // preparation of the head
  typedef enum logic [1:0] {
    PREP_IDLE,
    PREP_JUMP,
    PREP_READY
  } prep_e;

  prep_e prep_q;
  logic [STEP_W-1:0] step_q;
  logic [CRB_W-1:0] offset_q;
  logic type2_q;
  state_t next_x1_q;
  states_t next_x2_q;
  logic restart;
  logic load;

  assign restart = take_i || drop_i;
  assign load = prep_q == PREP_IDLE && head_valid_i && head_cinit_ready_i && !restart;

  matrix_t x1_matrix;
  matrix_t x2_matrix;
  logic [STEP_BITS-1:0] choice;

  assign choice = offset_q[STEP_BITS-1:0];

  always_comb begin
    x1_matrix = '0;
    x2_matrix = '0;
    for (int step = 0; step < STEPS; step++) begin
      if (step_q == STEP_W'(step)) begin
        x1_matrix = x1_steps[type2_q][step][choice];
        x2_matrix = x2_steps[type2_q][step][choice];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_q   <= PREP_IDLE;
      step_q   <= '0;
      offset_q <= '0;
      type2_q  <= 1'b0;
    end else if (restart) begin
      prep_q <= PREP_IDLE;
    end else begin
      case (prep_q)
        PREP_IDLE: begin
          if (load) begin
            prep_q   <= PREP_JUMP;
            step_q   <= '0;
            offset_q <= head_job_i.start;
            type2_q  <= head_job_i.type2;
          end
        end
        PREP_JUMP: begin
          offset_q <= offset_q >> STEP_BITS;
          if (step_q == STEP_W'(STEPS - 1)) prep_q <= PREP_READY;
          else step_q <= step_q + 1'b1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_x1_q <= '0;
      next_x2_q <= '0;
    end else if (load) begin
      next_x1_q <= nks_dmrs_tables_pkg::X1_START;
      for (int g = 0; g < GROUPS; g++) begin
        for (int s = 0; s < SYMBOLS; s++) begin
          next_x2_q[g][s] <= matrix_apply(nks_dmrs_tables_pkg::X2_START, head_cinit_i[g][s]);
        end
      end
    end else if (prep_q == PREP_JUMP) begin
      next_x1_q <= matrix_apply(x1_matrix, next_x1_q);
      for (int g = 0; g < GROUPS; g++) begin
        for (int s = 0; s < SYMBOLS; s++) begin
          next_x2_q[g][s] <= matrix_apply(x2_matrix, next_x2_q[g][s]);
        end
      end
    end
  end

  // current job, one block per advance
  state_t x1_q;
  states_t x2_q;
  logic current_type2_q;
  matrix_t x1_block;
  matrix_t x2_block;

  assign x1_block = current_type2_q ? nks_dmrs_tables_pkg::X1_JUMP_TYPE2[0]
      : nks_dmrs_tables_pkg::X1_JUMP_TYPE1[0];
  assign x2_block = current_type2_q ? nks_dmrs_tables_pkg::X2_JUMP_TYPE2[0]
      : nks_dmrs_tables_pkg::X2_JUMP_TYPE1[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_q <= '0;
      x2_q <= '0;
      current_type2_q <= 1'b0;
    end else if (take_i) begin
      x1_q <= next_x1_q;
      x2_q <= next_x2_q;
      current_type2_q <= head_job_i.type2;
    end else if (advance_i) begin
      x1_q <= matrix_apply(x1_block, x1_q);
      for (int g = 0; g < GROUPS; g++) begin
        for (int s = 0; s < SYMBOLS; s++) x2_q[g][s] <= matrix_apply(x2_block, x2_q[g][s]);
      end
    end
  end

  assign next_ready_o = prep_q == PREP_READY && head_valid_i;
  assign head_chunk_o = chunk_of(next_x1_q, next_x2_q);
  assign chunk_o = chunk_of(x1_q, x2_q);
  assign busy_o = prep_q == PREP_JUMP;

  // only the type and start of the head are read here
  logic unused_fields;
  assign unused_fields = ^head_job_i;

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  take_only_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) take_i |-> head_valid_i);

  drop_only_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) drop_i |-> head_valid_i);

  take_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) !(take_i && drop_i));

  take_only_prepared :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    take_i && !head_job_i.header_fault |-> next_ready_o);

  step_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) step_q < STEP_W'(STEPS));

  prepared_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    load ##1 !restart [* STEPS] |=> prep_q == PREP_READY);

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) !$isunknown(
      {next_ready_o, head_chunk_o, chunk_o, busy_o}
  ));

`endif

endmodule
