module nks_dmrs_cover_smooth
  import nks_dmrs_pkg::*;
#(
    parameter int LANES = 2 * CHAN_PER_BEAT
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   formed,
    input logic                   good,
    input logic                   poison,
    input logic                   report_only,
    input logic                   smoothing,
    input logic                   noise_window,
    input logic                   previous,
    input logic                   next,
    input logic                   cut_short,
    input logic [LANES-1:0]       limited,
    input logic [CHAN_DATA_W-1:0] h_beat,
    input logic                   code_phase,
    input logic                   x_limit,
    input logic                   n0_phase,
    input logic                   code_max
);

  logic [LANES-1:0] high;
  logic [LANES-1:0] low;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      high[lane] = limited[lane] && !h_beat[OUT_W*lane+OUT_W-1];
      low[lane]  = limited[lane] && h_beat[OUT_W*lane+OUT_W-1];
    end
  end

  // filter taps
  filter_both_neighbours :
  cover property (@(posedge clk) disable iff (!rst_n) formed && good && smoothing && previous && next);

  filter_first_block :
  cover property (@(posedge clk) disable iff (!rst_n) formed && good && smoothing && !previous && next);

  filter_last_block :
  cover property (@(posedge clk) disable iff (!rst_n) formed && good && smoothing && previous && !next);

  filter_single_block :
  cover property (@(posedge clk) disable iff (!rst_n) formed && good && smoothing && !previous && !next);

  // N0 window
  noise_window_three :
  cover property (@(posedge clk) disable iff (!rst_n) formed && good && noise_window && previous && next);

  noise_window_single :
  cover property (@(posedge clk) disable iff (!rst_n) formed && good && noise_window && !previous && !next);

  // a waiting block whose successor is not its job's next block
  last_block_cut_short :
  cover property (@(posedge clk) disable iff (!rst_n) cut_short);

  // token kinds
  poison_window :
  cover property (@(posedge clk) disable iff (!rst_n) formed && poison);

  report_only_window :
  cover property (@(posedge clk) disable iff (!rst_n) formed && report_only);

  // limits
  h_saturated_high :
  cover property (@(posedge clk) disable iff (!rst_n) high != '0);

  h_saturated_low :
  cover property (@(posedge clk) disable iff (!rst_n) low != '0);

  n0_x_limited :
  cover property (@(posedge clk) disable iff (!rst_n) code_phase && x_limit);

  n0_code_at_max :
  cover property (@(posedge clk) disable iff (!rst_n) n0_phase && !x_limit && code_max);

endmodule

bind nks_dmrs_smooth nks_dmrs_cover_smooth u_cover_smooth (
    .clk(clk),
    .rst_n(rst_n),
    .formed(running_q && phase_q == PHASE_W'(1)),
    .good(good),
    .poison(poison),
    .report_only(form_q.kind == TOKEN_REPORT),
    .smoothing(job.smoothing),
    .noise_window(job.n0_mode == N0_WINDOW),
    .previous(use_previous_q),
    .next(use_next_q),
    .cut_short(start && pending_wait_q && !link),
    .limited(limited),
    .h_beat(h_beat),
    .code_phase(running_q && good && job.n0_mode != N0_JOB && phase_q == PHASE_W'(CODE_PHASE)),
    .x_limit(x_limit_q),
    .n0_phase(running_q && good && job.n0_mode != N0_JOB && phase_q == PHASE_W'(N0_PHASE)),
    .code_max(code_q == N0_MAX)
);
