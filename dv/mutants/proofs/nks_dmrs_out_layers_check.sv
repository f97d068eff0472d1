// Bound into the output unit of M81, whose layers register no longer gathers
// the layers of a job's earlier tokens. A copy of the register as it was must
// add nothing to the closing token's layers whenever a token closes, because
// the report row and the register itself take the layers only then. The proof
// rests on the input invariant that every token of a job carries the layers of
// the job's first token.
module nks_dmrs_out_layers_check
  import nks_dmrs_pkg::*;
#(
    parameter int STAGES = 4
) (
    input logic clk,
    input logic rst_n,

    input logic done_valid_i,
    input logic done_last_i,
    input logic [LAYERS_W-1:0] done_layers_i,

    input logic [STAGES-1:0] stage_valid,
    input logic [STAGES-1:0] stage_last,
    input logic [STAGES-1:0][LAYERS_W-1:0] stage_layers,

    input logic [LAYERS_W-1:0] layers_q,
    input logic [LAYERS_W-1:0] layers_total
);

  logic initial_q = 1'b1;

  always_ff @(posedge clk) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  // job state seen at the input
  logic in_open_q;
  logic [LAYERS_W-1:0] in_layers_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q <= 1'b0;
      in_layers_q <= '0;
    end else if (done_valid_i) begin
      in_open_q <= !done_last_i;
      in_layers_q <= done_layers_i;
    end
  end

  always_comb begin
    if (!initial_q && rst_n && done_valid_i && in_open_q) assume (done_layers_i == in_layers_q);
  end

  // job state at the entry of each token, carried along the done pipeline
  logic [STAGES-1:0] entry_open_q;
  logic [STAGES-1:0][LAYERS_W-1:0] entry_layers_q;

  always_ff @(posedge clk) begin
    if (done_valid_i) begin
      entry_open_q[0] <= in_open_q;
      entry_layers_q[0] <= in_layers_q;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (stage_valid[stage-1]) begin
        entry_open_q[stage] <= entry_open_q[stage-1];
        entry_layers_q[stage] <= entry_layers_q[stage-1];
      end
    end
  end

  // job state after the last token that closed
  logic close_valid;
  logic close_open_q;
  logic [LAYERS_W-1:0] close_layers_q;

  assign close_valid = stage_valid[STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_open_q <= 1'b0;
      close_layers_q <= '0;
    end else if (close_valid) begin
      close_open_q <= !stage_last[STAGES-1];
      close_layers_q <= stage_layers[STAGES-1];
    end
  end

  // the register with its old update
  logic [LAYERS_W-1:0] unchanged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unchanged_q <= '0;
    else if (close_valid && stage_last[STAGES-1]) unchanged_q <= '0;
    else if (close_valid) unchanged_q <= unchanged_q | stage_layers[STAGES-1];
  end

  // each token's entry state is the state after the token ahead of it
  logic [STAGES-1:0] ahead_open;
  logic [STAGES-1:0][LAYERS_W-1:0] ahead_layers;
  logic newest_open;
  logic [LAYERS_W-1:0] newest_layers;

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      ahead_open[stage] = close_open_q;
      ahead_layers[stage] = close_layers_q;
      for (int older = STAGES - 1; older > stage; older--) begin
        if (stage_valid[older]) begin
          ahead_open[stage] = !stage_last[older];
          ahead_layers[stage] = stage_layers[older];
        end
      end
    end
    newest_open = close_open_q;
    newest_layers = close_layers_q;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      if (stage_valid[stage]) begin
        newest_open = !stage_last[stage];
        newest_layers = stage_layers[stage];
      end
    end
  end

  always_comb begin
    if (!initial_q && rst_n) begin
      assert (in_open_q == newest_open && in_layers_q == newest_layers);
      for (int stage = 0; stage < STAGES; stage++) begin
        if (stage_valid[stage]) begin
          assert (entry_open_q[stage] == ahead_open[stage] && entry_layers_q[stage] == ahead_layers[stage]);
          if (entry_open_q[stage]) assert (stage_layers[stage] == entry_layers_q[stage]);
        end
      end
      assert (unchanged_q == '0 || (close_open_q && unchanged_q == close_layers_q));
      assert ((layers_q | unchanged_q) == unchanged_q);
      if (close_valid) assert (layers_total == (unchanged_q | stage_layers[STAGES-1]));
    end
  end

endmodule

bind nks_dmrs_out nks_dmrs_out_layers_check #(
    .STAGES(DONE_STAGES)
) u_layers_check (
    .clk(clk),
    .rst_n(rst_n),
    .done_valid_i(done_valid_i),
    .done_last_i(done_i.job_last),
    .done_layers_i(done_i.layers),
    .stage_valid(done_valid_q),
    .stage_last({done_q[3].job_last, done_q[2].job_last, done_q[1].job_last, done_q[0].job_last}),
    .stage_layers({done_q[3].layers, done_q[2].layers, done_q[1].layers, done_q[0].layers}),
    .layers_q(layers_q),
    .layers_total(layers_total)
);
