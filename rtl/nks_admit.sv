module nks_admit
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter type adm_t = nks_adm_t,
    parameter type slot_t = nks_slot_t
) (
    input logic clk,
    input logic rst_n,

    input logic accept_en_i,

    input  logic                  vec_tvalid,
    output logic                  vec_tready,
    input  logic [VEC_DATA_W-1:0] vec_tdata,
    input  logic [VEC_USER_W-1:0] vec_tuser,
    input  logic                  vec_tlast,

    input slot_t              slot_i  [SLOTS],
    input logic  [SLOT_W-1:0] oldest_i,
    input logic  [ SLOTS-1:0] live_i,
    input logic  [ SLOTS-1:0] ready_i,

    output logic              close_o,
    output logic [  SLOT_W:0] close_count_o,
    output logic              bind_o,
    output logic [SLOT_W-1:0] bind_slot_o,

    input logic credit_i,

    output adm_t                           adm_o,
    output logic                           err_stale_o,
    output logic                           err_unmatched_o,
    output logic [$clog2(OUT_DEPTH+1)-1:0] free_credits_o,
    output logic                           busy_o
);

  localparam int LEVELS = int'(CFG.levels);
  localparam int BUFFER_DEPTH = 2;
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int SPACE_W = $clog2(PERIOD);

  typedef struct packed {
    logic unmatched;
    logic [SLOT_W-1:0] slot;
    logic last;
    logic [TAG_W-1:0] tag;
    logic [Z_W*LEVELS-1:0] data;
  } entry_t;

  // binding at the handshake, on the slot states at the start of the cycle
  logic push;
  logic [SLOTS-1:0] match;
  logic oldest_match;
  logic younger_found;
  logic [SLOT_W-1:0] younger_slot;
  logic [SLOT_W-1:0] target;
  logic unmatched;
  logic stale;

  always_comb begin
    logic [SLOT_W-1:0] slot;
    for (int s = 0; s < SLOTS; s++) match[s] = live_i[s] && slot_i[s].tag == vec_tuser;

    younger_found = 1'b0;
    younger_slot  = '0;
    for (int d = SLOTS - 1; d >= 1; d--) begin
      slot = oldest_i + SLOT_W'(d);
      if (match[slot]) begin
        younger_found = 1'b1;
        younger_slot  = slot;
      end
    end
  end

  assign oldest_match = match[oldest_i];
  assign stale = !oldest_match && younger_found;
  assign unmatched = !oldest_match && !younger_found;
  assign target = oldest_match ? oldest_i : younger_slot;

  // stale slots and a slot ended by TLAST close together, oldest first
  assign bind_o = push && !unmatched;
  assign bind_slot_o = target;
  assign close_o = push && (stale || (!unmatched && vec_tlast));
  assign close_count_o = {1'b0, target - oldest_i} + (SLOT_W + 1)'(vec_tlast);
  assign err_stale_o = push && stale;
  assign err_unmatched_o = push && unmatched;

  // input buffer of bound vectors
  entry_t buffer_q[BUFFER_DEPTH];
  logic [BUFFER_DEPTH-1:0] filled_q;
  entry_t incoming;
  entry_t head;
  logic pop;

  assign incoming = '{
          unmatched: unmatched,
          slot: unmatched ? '0 : target,
          last: vec_tlast,
          tag: vec_tuser,
          data: vec_tdata[Z_W*LEVELS-1:0]
      };

  assign vec_tready = accept_en_i && !filled_q[BUFFER_DEPTH-1] && live_i != '0;
  assign push = vec_tvalid && vec_tready;
  assign head = buffer_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else if (push && !pop) begin
      filled_q <= {filled_q[0], 1'b1};
    end else if (pop && !push) begin
      filled_q <= {1'b0, filled_q[1]};
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      buffer_q[0] <= filled_q[1] ? buffer_q[1] : incoming;
    end else if (push) begin
      if (filled_q[0]) buffer_q[1] <= incoming;
      else buffer_q[0] <= incoming;
    end
  end

  // credits and spacing
  logic head_ready;
  logic admit;
  logic [CREDIT_W-1:0] credits_q;
  logic [SPACE_W-1:0] space_q;
  logic [VID_W-1:0] vid_q;

  assign head_ready = filled_q[0] && (head.unmatched || ready_i[head.slot]);
  assign admit = head_ready && credits_q != '0 && space_q == '0;
  assign pop = admit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CREDIT_W'(OUT_DEPTH);
      space_q <= '0;
      vid_q <= '0;
    end else begin
      credits_q <= credits_q - CREDIT_W'(admit) + CREDIT_W'(credit_i);
      if (admit) space_q <= SPACE_W'(PERIOD - 1);
      else if (space_q != '0) space_q <= space_q - 1'b1;
      if (admit) vid_q <= vid_q + 1'b1;
    end
  end

  // admitted vector
  adm_t adm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_q <= '0;
    end else begin
      adm_q.valid <= admit;
      if (admit) begin
        adm_q.err <= head.unmatched || slot_i[head.slot].poisoned;
        adm_q.bound <= !head.unmatched;
        adm_q.vid <= vid_q;
        adm_q.slot <= head.slot;
        adm_q.tag <= head.tag;
        adm_q.last <= head.last;
        adm_q.z <= (MAX_LEVELS * Z_W)'(head.data);
      end
    end
  end

  assign adm_o = adm_q;
  assign free_credits_o = credits_q;
  assign busy_o = filled_q[0] || credits_q != CREDIT_W'(OUT_DEPTH);

  // entries above the build's rows are ignored
  if (LEVELS < MAX_LEVELS) begin : g_unused
    logic unused;
    assign unused = ^vec_tdata[VEC_DATA_W-1:Z_W*LEVELS];
  end

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !vec_tready);

  logic [VEC_DATA_W+VEC_USER_W:0] vec_beat;
  assign vec_beat = {vec_tdata, vec_tuser, vec_tlast};

  logic vec_stall;
  assign vec_stall = vec_tvalid && !vec_tready;

  vector_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) vec_stall |=> vec_tvalid);

  vector_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    vec_stall |=> $stable(vec_beat));

  buffer_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) filled_q[1] |-> filled_q[0]);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) filled_q[1] |-> !push);

  no_push_without_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) push |-> live_i[oldest_i]);

  admission_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    adm_q.valid |=> !adm_q.valid [* PERIOD - 1]);

  credit_bounds :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    credits_q <= CREDIT_W'(OUT_DEPTH));

  no_admission_without_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) admit |-> credits_q != '0);

  no_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    credit_i |-> credits_q != CREDIT_W'(OUT_DEPTH));

  bind_matches_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    bind_o |-> live_i[bind_slot_o] && slot_i[bind_slot_o].tag == vec_tuser);

  unmatched_has_no_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    err_unmatched_o |-> match == '0);

  stale_skips_oldest :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    stale |-> younger_slot != oldest_i && live_i[younger_slot]);

  admit_only_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit |-> head.unmatched || ready_i[head.slot]);

`endif

endmodule
