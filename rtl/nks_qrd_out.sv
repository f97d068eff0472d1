module nks_qrd_out
  import nks_qrd_pkg::*;
#(
    parameter type cbeat_t = nks_qrd_cbeat_t,
    parameter type zbeat_t = nks_qrd_zbeat_t,
    parameter int RING_SLOTS = SLOTS,
    parameter int PACKET_BEATS = DET_BEATS,
    parameter int CONTEXT_ENTRIES = CTX_DEPTH,
    parameter int VECTOR_ENTRIES = VEC_DEPTH,
    parameter int ORDER_ENTRIES = ORDER_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input logic   cbeat_valid_i,
    input cbeat_t cbeat_i,

    input logic                  obeat_valid_i,
    input logic [ORD_DATA_W-1:0] obeat_data_i,

    input logic   zbeat_valid_i,
    input zbeat_t zbeat_i,

    input logic             barrier_valid_i,
    input logic [SEQ_W-1:0] barrier_seq_i,

    output logic                  ctx_tvalid,
    input  logic                  ctx_tready,
    output logic [CTX_DATA_W-1:0] ctx_tdata,
    output logic                  ctx_tlast,

    output logic                  vec_tvalid,
    input  logic                  vec_tready,
    output logic [VEC_DATA_W-1:0] vec_tdata,
    output logic [VEC_USER_W-1:0] vec_tuser,
    output logic                  vec_tlast,

    output logic                  ord_tvalid,
    input  logic                  ord_tready,
    output logic [ORD_DATA_W-1:0] ord_tdata,

    output logic              left_valid_o,
    output logic [SLOT_W-1:0] left_slot_o,
    output logic              ctx_credit_o,
    output logic              vec_credit_o,
    output logic              ord_credit_o,
    output logic              busy_o
);

  localparam int CTX_PTR_W = $clog2(CONTEXT_ENTRIES);
  localparam int CTX_COUNT_W = CTX_PTR_W + 1;
  localparam int BEAT_W = $clog2(PACKET_BEATS);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(PACKET_BEATS - 1);

  // at most one packet per slot is buffered
  localparam int PACKET_DEPTH = 1 << $clog2(RING_SLOTS);
  localparam int PACKET_PTR_W = $clog2(PACKET_DEPTH);

  // every vector in the engine may be unmatched, in the receive buffer or under a vector credit
  localparam int BARRIER_DEPTH = 1 << $clog2(RX_DEPTH + VECTOR_ENTRIES);
  localparam int BARRIER_PTR_W = $clog2(BARRIER_DEPTH);
  localparam int BARRIER_COUNT_W = BARRIER_PTR_W + 1;

  localparam int VEC_PTR_W = $clog2(VECTOR_ENTRIES);
  localparam int VEC_COUNT_W = VEC_PTR_W + 1;
  localparam int ORD_PTR_W = $clog2(ORDER_ENTRIES);
  localparam int ORD_COUNT_W = ORD_PTR_W + 1;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
  } packet_t;

  // barriers of unmatched vectors not yet accepted at the vector port
  logic [SEQ_W-1:0] barrier_q[BARRIER_DEPTH];
  logic [BARRIER_PTR_W-1:0] barrier_wr_q;
  logic [BARRIER_PTR_W-1:0] barrier_rd_q;
  logic [BARRIER_COUNT_W-1:0] barrier_count_q;
  logic barrier_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_wr_q <= '0;
      barrier_rd_q <= '0;
      barrier_count_q <= '0;
    end else begin
      if (barrier_valid_i) barrier_wr_q <= barrier_wr_q + 1'b1;
      if (barrier_pop) barrier_rd_q <= barrier_rd_q + 1'b1;
      barrier_count_q <= barrier_count_q + BARRIER_COUNT_W'(barrier_valid_i)
          - BARRIER_COUNT_W'(barrier_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (barrier_valid_i) barrier_q[barrier_wr_q] <= barrier_seq_i;
  end

  // context buffer
  // Packets have a fixed length, so beat counters mark the first and last beats and only the
  // first beat's slot and sequence number are kept.
  logic [CTX_PTR_W-1:0] ctx_wr_q;
  logic [CTX_PTR_W-1:0] ctx_rd_q;
  logic [CTX_COUNT_W-1:0] ctx_count_q;
  logic [BEAT_W-1:0] ctx_wr_beat_q;
  logic [BEAT_W-1:0] ctx_rd_beat_q;
  packet_t packet_q[PACKET_DEPTH];
  logic [PACKET_PTR_W-1:0] packet_wr_q;
  logic [PACKET_PTR_W-1:0] packet_rd_q;
  logic [SLOT_W-1:0] ctx_slot_q;
  logic ctx_beat;
  logic ctx_read;
  logic ctx_hold;
  logic [SEQ_W-1:0] seq_ahead;

  // A packet allocated in the cycle of an unmatched vector's handshake, or later, has a sequence
  // number at or past that vector's barrier, and its first beat waits until the vector has left.
  assign seq_ahead = packet_q[packet_rd_q].seq - barrier_q[barrier_rd_q];
  assign ctx_hold  = ctx_rd_beat_q == '0 && barrier_count_q != '0 && !seq_ahead[SEQ_W-1];

  assign ctx_beat  = ctx_tvalid && ctx_tready;
  assign ctx_read  = ctx_count_q != '0 && (!ctx_tvalid || ctx_tready) && !ctx_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wr_q <= '0;
      ctx_rd_q <= '0;
      ctx_count_q <= '0;
      ctx_wr_beat_q <= '0;
      ctx_rd_beat_q <= '0;
      packet_wr_q <= '0;
      packet_rd_q <= '0;
      ctx_slot_q <= '0;
      ctx_tvalid <= 1'b0;
      ctx_tlast <= 1'b0;
    end else begin
      ctx_count_q <= ctx_count_q + CTX_COUNT_W'(cbeat_valid_i) - CTX_COUNT_W'(ctx_read);

      if (cbeat_valid_i) begin
        ctx_wr_q <= ctx_wr_q + 1'b1;
        ctx_wr_beat_q <= (ctx_wr_beat_q == LAST_BEAT) ? '0 : ctx_wr_beat_q + 1'b1;
        if (ctx_wr_beat_q == LAST_BEAT) packet_wr_q <= packet_wr_q + 1'b1;
      end

      if (ctx_read) begin
        ctx_rd_q <= ctx_rd_q + 1'b1;
        ctx_rd_beat_q <= (ctx_rd_beat_q == LAST_BEAT) ? '0 : ctx_rd_beat_q + 1'b1;
        if (ctx_rd_beat_q == LAST_BEAT) packet_rd_q <= packet_rd_q + 1'b1;
        ctx_slot_q <= packet_q[packet_rd_q].slot;
        ctx_tvalid <= 1'b1;
        ctx_tlast  <= ctx_rd_beat_q == LAST_BEAT;
      end else if (ctx_tready) begin
        ctx_tvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cbeat_valid_i && ctx_wr_beat_q == '0) begin
      packet_q[packet_wr_q] <= '{slot: cbeat_i.slot, seq: cbeat_i.seq};
    end
  end

  // 64 words of 64 bits stay in flops, and the read register is the port register
  nks_ram_1r1w #(
      .WIDTH(CTX_DATA_W),
      .DEPTH(CONTEXT_ENTRIES)
  ) u_ctx_buffer (
      .clk(clk),
      .wr_en_i(cbeat_valid_i),
      .wr_addr_i(ctx_wr_q),
      .wr_data_i(cbeat_i.data),
      .rd_en_i(ctx_read),
      .rd_addr_i(ctx_rd_q),
      .rd_data_o(ctx_tdata)
  );

  // vector buffer
  localparam int ZBEAT_W = $bits(zbeat_t);

  logic [VEC_PTR_W-1:0] vec_wr_q;
  logic [VEC_PTR_W-1:0] vec_rd_q;
  logic [VEC_COUNT_W-1:0] vec_count_q;
  logic vec_beat;
  logic vec_read;
  zbeat_t vec_entry;

  assign vec_beat = vec_tvalid && vec_tready;
  assign vec_read = vec_count_q != '0 && (!vec_tvalid || vec_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_wr_q <= '0;
      vec_rd_q <= '0;
      vec_count_q <= '0;
      vec_tvalid <= 1'b0;
    end else begin
      vec_count_q <= vec_count_q + VEC_COUNT_W'(zbeat_valid_i) - VEC_COUNT_W'(vec_read);
      if (zbeat_valid_i) vec_wr_q <= vec_wr_q + 1'b1;
      if (vec_read) begin
        vec_rd_q   <= vec_rd_q + 1'b1;
        vec_tvalid <= 1'b1;
      end else if (vec_tready) begin
        vec_tvalid <= 1'b0;
      end
    end
  end

  nks_ram_1r1w #(
      .WIDTH(ZBEAT_W),
      .DEPTH(VECTOR_ENTRIES)
  ) u_vec_buffer (
      .clk(clk),
      .wr_en_i(zbeat_valid_i),
      .wr_addr_i(vec_wr_q),
      .wr_data_i(zbeat_i),
      .rd_en_i(vec_read),
      .rd_addr_i(vec_rd_q),
      .rd_data_o(vec_entry)
  );

  assign vec_tdata   = vec_entry.data;
  assign vec_tuser   = vec_entry.tag;
  assign vec_tlast   = vec_entry.last;
  assign barrier_pop = vec_beat && vec_entry.unmatched;

  // order buffer
  logic [ORD_PTR_W-1:0] ord_wr_q;
  logic [ORD_PTR_W-1:0] ord_rd_q;
  logic [ORD_COUNT_W-1:0] ord_count_q;
  logic ord_beat;
  logic ord_read;

  assign ord_beat = ord_tvalid && ord_tready;
  assign ord_read = ord_count_q != '0 && (!ord_tvalid || ord_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_wr_q <= '0;
      ord_rd_q <= '0;
      ord_count_q <= '0;
      ord_tvalid <= 1'b0;
    end else begin
      ord_count_q <= ord_count_q + ORD_COUNT_W'(obeat_valid_i) - ORD_COUNT_W'(ord_read);
      if (obeat_valid_i) ord_wr_q <= ord_wr_q + 1'b1;
      if (ord_read) begin
        ord_rd_q   <= ord_rd_q + 1'b1;
        ord_tvalid <= 1'b1;
      end else if (ord_tready) begin
        ord_tvalid <= 1'b0;
      end
    end
  end

  nks_ram_1r1w #(
      .WIDTH(ORD_DATA_W),
      .DEPTH(ORDER_ENTRIES)
  ) u_ord_buffer (
      .clk(clk),
      .wr_en_i(obeat_valid_i),
      .wr_addr_i(ord_wr_q),
      .wr_data_i(obeat_data_i),
      .rd_en_i(ord_read),
      .rd_addr_i(ord_rd_q),
      .rd_data_o(ord_tdata)
  );

  // credits and departures
  // They follow their beat by a cycle, so no path runs from a TREADY into admission or apply.
  logic ctx_credit_q;
  logic vec_credit_q;
  logic ord_credit_q;
  logic left_valid_q;
  logic [SLOT_W-1:0] left_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_credit_q <= 1'b0;
      vec_credit_q <= 1'b0;
      ord_credit_q <= 1'b0;
      left_valid_q <= 1'b0;
      left_slot_q  <= '0;
    end else begin
      ctx_credit_q <= ctx_beat;
      vec_credit_q <= vec_beat;
      ord_credit_q <= ord_beat;
      left_valid_q <= ctx_beat && ctx_tlast;
      if (ctx_beat && ctx_tlast) left_slot_q <= ctx_slot_q;
    end
  end

  assign ctx_credit_o = ctx_credit_q;
  assign vec_credit_o = vec_credit_q;
  assign ord_credit_o = ord_credit_q;
  assign left_valid_o = left_valid_q;
  assign left_slot_o = left_slot_q;

  assign busy_o = ctx_count_q != '0 || vec_count_q != '0 || ord_count_q != '0
      || barrier_count_q != '0 || ctx_tvalid || vec_tvalid || ord_tvalid
      || ctx_credit_q || vec_credit_q || ord_credit_q || left_valid_q;

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  if ((1 << CTX_PTR_W) != CONTEXT_ENTRIES || (1 << VEC_PTR_W) != VECTOR_ENTRIES
      || (1 << ORD_PTR_W) != ORDER_ENTRIES)
  begin : g_depth_check
    $error("output buffer depths must be powers of two");
  end

  if (PACKET_DEPTH < RING_SLOTS) begin : g_packet_check
    $error("the packet queue must hold one packet per slot");
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ctx_tvalid && !vec_tvalid && !ord_tvalid);

  // ports hold their beat until it is accepted
  logic [CTX_DATA_W:0] ctx_word;
  logic [VEC_DATA_W+VEC_USER_W:0] vec_word;

  assign ctx_word = {ctx_tdata, ctx_tlast};
  assign vec_word = {vec_tdata, vec_tuser, vec_tlast};

  logic ctx_stall;
  logic vec_stall;
  logic ord_stall;

  assign ctx_stall = ctx_tvalid && !ctx_tready;
  assign vec_stall = vec_tvalid && !vec_tready;
  assign ord_stall = ord_tvalid && !ord_tready;

  ctx_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) ctx_stall |=> ctx_tvalid);

  ctx_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_stall |=> $stable(ctx_word));

  vec_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) vec_stall |=> vec_tvalid);

  vec_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    vec_stall |=> $stable(vec_word));

  ord_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) ord_stall |=> ord_tvalid);

  ord_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ord_stall |=> $stable(ord_tdata));

  // admission and apply take credits first, so no buffer overflows
  ctx_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    cbeat_valid_i |-> ctx_count_q + CTX_COUNT_W'(ctx_tvalid) < CTX_COUNT_W'(CONTEXT_ENTRIES));

  vec_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    zbeat_valid_i |-> vec_count_q + VEC_COUNT_W'(vec_tvalid) < VEC_COUNT_W'(VECTOR_ENTRIES));

  ord_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    obeat_valid_i |-> ord_count_q + ORD_COUNT_W'(ord_tvalid) < ORD_COUNT_W'(ORDER_ENTRIES));

  barrier_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    barrier_valid_i |-> barrier_count_q < BARRIER_COUNT_W'(BARRIER_DEPTH));

  barrier_pop_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    barrier_pop |-> barrier_count_q != '0);

  // packets arrive whole and in order
  logic [SLOT_W-1:0] write_slot_q;
  logic [SEQ_W-1:0] write_seq_q;
  logic [PACKET_PTR_W:0] packets_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
      write_seq_q <= '0;
      packets_q <= '0;
    end else begin
      if (cbeat_valid_i && ctx_wr_beat_q == '0) begin
        write_slot_q <= cbeat_i.slot;
        write_seq_q  <= cbeat_i.seq;
      end
      packets_q <= packets_q + (PACKET_PTR_W + 1)'(cbeat_valid_i && ctx_wr_beat_q == '0)
          - (PACKET_PTR_W + 1)'(ctx_read && ctx_rd_beat_q == LAST_BEAT);
    end
  end

  packet_length :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    cbeat_valid_i |-> cbeat_i.last == (ctx_wr_beat_q == LAST_BEAT));

  packet_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    cbeat_valid_i && ctx_wr_beat_q != '0 |-> cbeat_i.slot == write_slot_q
        && cbeat_i.seq == write_seq_q);

  packet_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    cbeat_valid_i && ctx_wr_beat_q == '0 && packets_q != '0
        |-> cbeat_i.seq == write_seq_q + 1'b1);

  packet_queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    packets_q <= (PACKET_PTR_W + 1)'(RING_SLOTS));

  // barriers lie within one ring of slots of the packet they are compared with
  barrier_near_packet :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_count_q != '0 && ctx_rd_beat_q == '0 && barrier_count_q != '0
        |-> seq_ahead <= SEQ_W'(RING_SLOTS) || seq_ahead >= SEQ_W'(-RING_SLOTS));

  // no packet leaves ahead of an earlier unmatched vector
  logic port_first_q;
  logic [SEQ_W-1:0] port_seq_q;
  logic [SEQ_W-1:0] port_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_first_q <= 1'b0;
      port_seq_q   <= '0;
    end else if (ctx_read) begin
      port_first_q <= ctx_rd_beat_q == '0;
      port_seq_q   <= packet_q[packet_rd_q].seq;
    end
  end

  assign port_ahead = port_seq_q - barrier_q[barrier_rd_q];

  first_beat_after_barrier :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_beat && port_first_q && barrier_count_q != '0 |-> port_ahead[SEQ_W-1]);

  ctx_credit_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q |-> ctx_credit_o == $past(ctx_beat));

  vec_credit_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q |-> vec_credit_o == $past(vec_beat));

  ord_credit_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q |-> ord_credit_o == $past(ord_beat));

`endif

endmodule
