module nks_qrd_out_check
  import nks_qrd_pkg::*;
#(
    parameter int RING_SLOTS = 3,
    parameter int PACKET_BEATS = 3,
    parameter int CONTEXT_ENTRIES = 8,
    parameter int VECTOR_ENTRIES = 4,
    parameter int ORDER_ENTRIES = 4
) (
    input logic clk,
    input logic rst_n,

    input logic alloc_request,
    input logic cbeat_request,
    input logic [CTX_DATA_W-1:0] cbeat_data,
    input logic obeat_request,
    input logic [ORD_DATA_W-1:0] obeat_data,
    input logic push_request,
    input logic push_unmatched,
    input logic zbeat_request,
    input logic [VEC_DATA_W-1:0] zbeat_data,
    input logic [TAG_W-1:0] zbeat_tag,
    input logic zbeat_last,

    input logic ctx_tready,
    input logic vec_tready,
    input logic ord_tready
);

  // counters are wider than any distance they hold, and differences are taken modulo their width
  localparam int NUMBER_W = 8;
  localparam int IN_FLIGHT = RX_DEPTH + VECTOR_ENTRIES;
  localparam int VECTOR_SLOTS = 1 << $clog2(IN_FLIGHT);
  localparam int VECTOR_INDEX_W = $clog2(VECTOR_SLOTS);
  localparam int CTX_PTR_W = $clog2(CONTEXT_ENTRIES);
  localparam int VEC_PTR_W = $clog2(VECTOR_ENTRIES);
  localparam int ORD_PTR_W = $clog2(ORDER_ENTRIES);
  localparam int BEAT_W = $clog2(PACKET_BEATS);
  localparam int PACKET_PTR_W = $clog2(RING_SLOTS);
  localparam int BARRIER_PTR_W = $clog2(IN_FLIGHT);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(PACKET_BEATS - 1);

  typedef logic [NUMBER_W-1:0] number_t;

  function automatic logic later_or_equal(input number_t value, input number_t reference);
    number_t difference;
    difference = value - reference;
    return !difference[NUMBER_W-1];
  endfunction

  function automatic number_t gap(input number_t later, input number_t earlier);
    return later - earlier;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_of(input number_t packet);
    return SLOT_W'(packet % NUMBER_W'(RING_SLOTS));
  endfunction

  // start in reset
  logic initial_q = 1'b1;

  always_ff @(posedge clk) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // unit under test
  logic cbeat_valid;
  nks_qrd_cbeat_t cbeat;
  logic obeat_valid;
  logic [ORD_DATA_W-1:0] obeat;
  logic zbeat_valid;
  nks_qrd_zbeat_t zbeat;
  logic barrier_valid;
  logic [SEQ_W-1:0] barrier_seq;
  logic ctx_tvalid;
  logic [CTX_DATA_W-1:0] ctx_tdata;
  logic ctx_tlast;
  logic vec_tvalid;
  logic [VEC_DATA_W-1:0] vec_tdata;
  logic [VEC_USER_W-1:0] vec_tuser;
  logic vec_tlast;
  logic ord_tvalid;
  logic [ORD_DATA_W-1:0] ord_tdata;
  logic left_valid;
  logic [SLOT_W-1:0] left_slot;
  logic ctx_credit;
  logic vec_credit;
  logic ord_credit;
  logic busy;

  nks_qrd_out #(
      .RING_SLOTS(RING_SLOTS),
      .PACKET_BEATS(PACKET_BEATS),
      .CONTEXT_ENTRIES(CONTEXT_ENTRIES),
      .VECTOR_ENTRIES(VECTOR_ENTRIES),
      .ORDER_ENTRIES(ORDER_ENTRIES)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .cbeat_valid_i(cbeat_valid),
      .cbeat_i(cbeat),
      .obeat_valid_i(obeat_valid),
      .obeat_data_i(obeat),
      .zbeat_valid_i(zbeat_valid),
      .zbeat_i(zbeat),
      .barrier_valid_i(barrier_valid),
      .barrier_seq_i(barrier_seq),
      .ctx_tvalid(ctx_tvalid),
      .ctx_tready(ctx_tready),
      .ctx_tdata(ctx_tdata),
      .ctx_tlast(ctx_tlast),
      .vec_tvalid(vec_tvalid),
      .vec_tready(vec_tready),
      .vec_tdata(vec_tdata),
      .vec_tuser(vec_tuser),
      .vec_tlast(vec_tlast),
      .ord_tvalid(ord_tvalid),
      .ord_tready(ord_tready),
      .ord_tdata(ord_tdata),
      .left_valid_o(left_valid),
      .left_slot_o(left_slot),
      .ctx_credit_o(ctx_credit),
      .vec_credit_o(vec_credit),
      .ord_credit_o(ord_credit),
      .busy_o(busy)
  );

  // handshakes and new beats at the ports
  logic ctx_taken;
  logic vec_taken;
  logic ord_taken;
  logic ctx_valid_q;
  logic vec_valid_q;
  logic ord_valid_q;
  logic ctx_taken_q;
  logic vec_taken_q;
  logic ord_taken_q;
  logic ctx_ready_q;
  logic vec_ready_q;
  logic ord_ready_q;
  logic ctx_new;
  logic vec_new;
  logic ord_new;

  assign ctx_taken = ctx_tvalid && ctx_tready;
  assign vec_taken = vec_tvalid && vec_tready;
  assign ord_taken = ord_tvalid && ord_tready;
  assign ctx_new   = ctx_tvalid && (!ctx_valid_q || ctx_taken_q);
  assign vec_new   = vec_tvalid && (!vec_valid_q || vec_taken_q);
  assign ord_new   = ord_tvalid && (!ord_valid_q || ord_taken_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= 1'b0;
      vec_valid_q <= 1'b0;
      ord_valid_q <= 1'b0;
      ctx_taken_q <= 1'b0;
      vec_taken_q <= 1'b0;
      ord_taken_q <= 1'b0;
      ctx_ready_q <= 1'b0;
      vec_ready_q <= 1'b0;
      ord_ready_q <= 1'b0;
    end else begin
      ctx_valid_q <= ctx_tvalid;
      vec_valid_q <= vec_tvalid;
      ord_valid_q <= ord_tvalid;
      ctx_taken_q <= ctx_taken;
      vec_taken_q <= vec_taken;
      ord_taken_q <= ord_taken;
      ctx_ready_q <= ctx_tready;
      vec_ready_q <= vec_tready;
      ord_ready_q <= ord_tready;
    end
  end

  // allocations, and packets written by form in allocation order
  number_t allocations_q;
  number_t packets_left_q;
  number_t write_packet_q;
  logic [BEAT_W-1:0] write_beat_q;
  number_t ctx_written_q;
  number_t ctx_credited_q;
  logic alloc;

  assign alloc = alloc_request && allocations_q - packets_left_q < NUMBER_W'(RING_SLOTS);
  assign cbeat_valid = cbeat_request && ctx_written_q - ctx_credited_q < NUMBER_W'(CONTEXT_ENTRIES)
      && (write_beat_q != '0 || write_packet_q != allocations_q);

  always_comb begin
    cbeat.slot = slot_of(write_packet_q);
    cbeat.seq  = write_packet_q[SEQ_W-1:0];
    cbeat.last = write_beat_q == LAST_BEAT;
`ifdef NKS_QRD_OUT_HOLD
    cbeat.data = cbeat_data;
`else
    cbeat.data = CTX_DATA_W'(ctx_written_q);
`endif
  end

  // order beats against their credits
  number_t ord_written_q;
  number_t ord_credited_q;

  assign obeat_valid = obeat_request && ord_written_q - ord_credited_q < NUMBER_W'(ORDER_ENTRIES);
`ifdef NKS_QRD_OUT_HOLD
  assign obeat = obeat_data;
`else
  assign obeat = ORD_DATA_W'(ord_written_q);
`endif

  // vectors: a handshake records an unmatched vector's barrier, and apply writes z in order
  number_t pushed_q;
  number_t vec_written_q;
  number_t vec_accepted_q;
  number_t vec_credited_q;
  number_t unmatched_pushed_q;
  logic unmatched_q[VECTOR_SLOTS];
  number_t barrier_q[VECTOR_SLOTS];
  number_t rank_q[VECTOR_SLOTS];
  logic push;

  assign push = push_request && pushed_q - vec_credited_q < NUMBER_W'(IN_FLIGHT);
  assign barrier_valid = push && push_unmatched;
  assign barrier_seq = allocations_q[SEQ_W-1:0];
  assign zbeat_valid = zbeat_request && vec_written_q != pushed_q
      && vec_written_q - vec_credited_q < NUMBER_W'(VECTOR_ENTRIES);

  function automatic nks_qrd_zbeat_t vector_beat(input number_t index, input logic unmatched);
    nks_qrd_zbeat_t beat;
    beat.unmatched = unmatched;
    beat.tag = TAG_W'(index);
    beat.last = index[1];
    beat.data = VEC_DATA_W'(index);
    return beat;
  endfunction

  always_comb begin
    zbeat = vector_beat(vec_written_q, unmatched_q[vec_written_q[VECTOR_INDEX_W-1:0]]);
`ifdef NKS_QRD_OUT_HOLD
    zbeat.tag  = zbeat_tag;
    zbeat.last = zbeat_last;
    zbeat.data = zbeat_data;
`endif
  end

  always_ff @(posedge clk) begin
    if (push) begin
      unmatched_q[pushed_q[VECTOR_INDEX_W-1:0]] <= push_unmatched;
      barrier_q[pushed_q[VECTOR_INDEX_W-1:0]] <= allocations_q;
      rank_q[pushed_q[VECTOR_INDEX_W-1:0]] <= unmatched_pushed_q;
    end
  end

  // beats at the ports: the one presented now, and the next to be presented
  number_t ctx_next_q;
  number_t ctx_port_q;
  logic [BEAT_W-1:0] ctx_next_beat_q;
  logic [BEAT_W-1:0] ctx_port_beat_q;
  number_t ctx_next_packet_q;
  number_t ctx_port_packet_q;
  number_t vec_next_q;
  number_t vec_port_q;
  number_t ord_next_q;
  number_t ord_port_q;
  number_t ctx_index;
  logic [BEAT_W-1:0] ctx_beat;
  number_t ctx_packet;
  number_t vec_index;
  number_t ord_index;
  number_t ctx_read;
  number_t vec_read;
  number_t ord_read;
  logic [BEAT_W-1:0] ctx_read_beat;
  number_t ctx_read_packet;

  assign ctx_index = ctx_new ? ctx_next_q : ctx_port_q;
  assign ctx_beat = ctx_new ? ctx_next_beat_q : ctx_port_beat_q;
  assign ctx_packet = ctx_new ? ctx_next_packet_q : ctx_port_packet_q;
  assign vec_index = vec_new ? vec_next_q : vec_port_q;
  assign ord_index = ord_new ? ord_next_q : ord_port_q;

  // what the buffers have read so far, counting the beat now at the port
  assign ctx_read = ctx_next_q + NUMBER_W'(ctx_new);
  assign vec_read = vec_next_q + NUMBER_W'(vec_new);
  assign ord_read = ord_next_q + NUMBER_W'(ord_new);
  assign ctx_read_beat = !ctx_new ? ctx_next_beat_q : (ctx_next_beat_q == LAST_BEAT) ? '0
      : ctx_next_beat_q + 1'b1;
  assign ctx_read_packet = ctx_next_packet_q + NUMBER_W'(ctx_new && ctx_next_beat_q == LAST_BEAT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocations_q <= '0;
      packets_left_q <= '0;
      write_packet_q <= '0;
      write_beat_q <= '0;
      ctx_written_q <= '0;
      ctx_credited_q <= '0;
      ord_written_q <= '0;
      ord_credited_q <= '0;
      pushed_q <= '0;
      vec_written_q <= '0;
      vec_accepted_q <= '0;
      vec_credited_q <= '0;
      unmatched_pushed_q <= '0;
      ctx_next_q <= '0;
      ctx_port_q <= '0;
      ctx_next_beat_q <= '0;
      ctx_port_beat_q <= '0;
      ctx_next_packet_q <= '0;
      ctx_port_packet_q <= '0;
      vec_next_q <= '0;
      vec_port_q <= '0;
      ord_next_q <= '0;
      ord_port_q <= '0;
    end else begin
      allocations_q  <= allocations_q + NUMBER_W'(alloc);
      packets_left_q <= packets_left_q + NUMBER_W'(ctx_taken && ctx_tlast);
      if (cbeat_valid) begin
        write_beat_q <= (write_beat_q == LAST_BEAT) ? '0 : write_beat_q + 1'b1;
        if (write_beat_q == LAST_BEAT) write_packet_q <= write_packet_q + 1'b1;
      end
      ctx_written_q <= ctx_written_q + NUMBER_W'(cbeat_valid);
      ctx_credited_q <= ctx_credited_q + NUMBER_W'(ctx_credit);
      ord_written_q <= ord_written_q + NUMBER_W'(obeat_valid);
      ord_credited_q <= ord_credited_q + NUMBER_W'(ord_credit);
      pushed_q <= pushed_q + NUMBER_W'(push);
      vec_written_q <= vec_written_q + NUMBER_W'(zbeat_valid);
      vec_accepted_q <= vec_accepted_q + NUMBER_W'(vec_taken);
      vec_credited_q <= vec_credited_q + NUMBER_W'(vec_credit);
      unmatched_pushed_q <= unmatched_pushed_q + NUMBER_W'(barrier_valid);
      ctx_port_q <= ctx_index;
      ctx_port_beat_q <= ctx_beat;
      ctx_port_packet_q <= ctx_packet;
      ctx_next_q <= ctx_read;
      ctx_next_beat_q <= ctx_read_beat;
      ctx_next_packet_q <= ctx_read_packet;
      vec_port_q <= vec_index;
      vec_next_q <= vec_read;
      ord_port_q <= ord_index;
      ord_next_q <= ord_read;
    end
  end

  // outstanding unmatched vectors: not accepted before this cycle, and not at this edge
  logic [VECTOR_SLOTS-1:0] outstanding;
  logic [VECTOR_SLOTS-1:0] remaining;
  logic [VECTOR_SLOTS-1:0] holding;
  number_t unmatched_before[VECTOR_SLOTS];
  number_t unmatched_accepted;
  logic hold_next;

  always_comb begin
    unmatched_accepted = unmatched_pushed_q;
    for (int j = VECTOR_SLOTS - 1; j >= 0; j--) begin
      number_t index;
      index = vec_accepted_q + NUMBER_W'(j);
      outstanding[j] = NUMBER_W'(j) < pushed_q - vec_accepted_q
          && unmatched_q[index[VECTOR_INDEX_W-1:0]];
      remaining[j] = outstanding[j] && (j != 0 || !vec_taken);
      holding[j] = outstanding[j] && ctx_read_beat == '0 &&
          later_or_equal(ctx_read_packet, barrier_q[index[VECTOR_INDEX_W-1:0]]);
      if (outstanding[j]) unmatched_accepted = rank_q[index[VECTOR_INDEX_W-1:0]];
    end
    for (int j = 0; j < VECTOR_SLOTS; j++) begin
      unmatched_before[j] = '0;
      for (int i = 0; i < j; i++) begin
        unmatched_before[j] = unmatched_before[j] + NUMBER_W'(outstanding[i]);
      end
    end
  end

  assign hold_next = holding != '0;

  logic ctx_waiting_q;
  logic vec_waiting_q;
  logic ord_waiting_q;
  logic ctx_held_q;
  logic [SLOT_W-1:0] last_slot_q;
  logic last_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_waiting_q <= 1'b0;
      vec_waiting_q <= 1'b0;
      ord_waiting_q <= 1'b0;
      ctx_held_q <= 1'b0;
      last_taken_q <= 1'b0;
      last_slot_q <= '0;
    end else begin
      ctx_waiting_q <= ctx_written_q != ctx_read;
      vec_waiting_q <= vec_written_q != vec_read;
      ord_waiting_q <= ord_written_q != ord_read;
      ctx_held_q <= hold_next;
      last_taken_q <= ctx_taken && ctx_tlast;
      last_slot_q <= slot_of(ctx_packet);
    end
  end

`ifndef NKS_QRD_OUT_HOLD
  // induction invariants: pointers, counts and stored entries follow the counters
  number_t open_packets;

  assign open_packets = write_packet_q - ctx_read_packet + NUMBER_W'(write_beat_q != '0);

  always_comb begin
    if (rst_n) begin
      assert (u_out.ctx_wr_q == ctx_written_q[CTX_PTR_W-1:0]);
      assert (u_out.ctx_rd_q == ctx_read[CTX_PTR_W-1:0]);
      assert (u_out.ctx_wr_beat_q == write_beat_q);
      assert (u_out.ctx_rd_beat_q == ctx_read_beat);
      assert (u_out.packet_wr_q == write_packet_q[PACKET_PTR_W-1:0]);
      assert (u_out.packet_rd_q == ctx_read_packet[PACKET_PTR_W-1:0]);
      assert (32'(gap(ctx_written_q, ctx_read)) == 32'(u_out.ctx_count_q));
      assert (later_or_equal(ctx_written_q, ctx_read));
      assert (later_or_equal(write_packet_q, ctx_read_packet));
      assert (32'(open_packets) <= RING_SLOTS);
      assert (ctx_written_q - ctx_credited_q
          == NUMBER_W'(u_out.ctx_count_q) + NUMBER_W'(ctx_tvalid) + NUMBER_W'(ctx_credit));
      assert (32'(gap(ctx_written_q, ctx_credited_q)) <= CONTEXT_ENTRIES);
      assert (ctx_written_q == write_packet_q * NUMBER_W'(PACKET_BEATS) + NUMBER_W'(write_beat_q));
      assert (ctx_read == ctx_read_packet * NUMBER_W'(PACKET_BEATS) + NUMBER_W'(ctx_read_beat));
      assert (32'(write_beat_q) < PACKET_BEATS && 32'(ctx_read_beat) < PACKET_BEATS);
      assert (later_or_equal(allocations_q, write_packet_q + NUMBER_W'(write_beat_q != '0)));
      assert (later_or_equal(ctx_read_packet, packets_left_q));
      assert (32'(gap(allocations_q, packets_left_q)) <= RING_SLOTS);
      assert (packets_left_q == ctx_read_packet - NUMBER_W'(ctx_tvalid && ctx_beat == LAST_BEAT));
      assert (ctx_credit == ctx_taken_q);
      assert (left_valid == last_taken_q);
      if (ctx_tvalid) begin
        assert (ctx_index == ctx_read - NUMBER_W'(1));
        if (ctx_read_beat == '0) begin
          assert (ctx_beat == LAST_BEAT && ctx_packet == ctx_read_packet - NUMBER_W'(1));
        end else begin
          assert (ctx_beat == ctx_read_beat - 1'b1 && ctx_packet == ctx_read_packet);
        end
      end
      if (ctx_tvalid) assert (u_out.ctx_slot_q == slot_of(ctx_packet));
      if (ctx_tvalid) assert (u_out.ctx_tlast == (ctx_beat == LAST_BEAT));

      assert (u_out.vec_wr_q == vec_written_q[VEC_PTR_W-1:0]);
      assert (u_out.vec_rd_q == vec_read[VEC_PTR_W-1:0]);
      assert (32'(gap(vec_written_q, vec_read)) == 32'(u_out.vec_count_q));
      assert (later_or_equal(vec_written_q, vec_read));
      assert (later_or_equal(pushed_q, vec_written_q));
      assert (vec_written_q - vec_credited_q
          == NUMBER_W'(u_out.vec_count_q) + NUMBER_W'(vec_tvalid) + NUMBER_W'(vec_credit));
      assert (32'(gap(vec_written_q, vec_credited_q)) <= VECTOR_ENTRIES);
      assert (32'(gap(pushed_q, vec_credited_q)) <= IN_FLIGHT);
      assert (vec_accepted_q == vec_read - NUMBER_W'(vec_tvalid));
      assert (vec_credit == vec_taken_q);
      if (vec_tvalid) begin
        assert (vec_index == vec_read - NUMBER_W'(1));
        assert (u_out.vec_entry == vector_beat(
            vec_index, unmatched_q[vec_index[VECTOR_INDEX_W-1:0]]
        ));
      end

      assert (u_out.ord_wr_q == ord_written_q[ORD_PTR_W-1:0]);
      assert (u_out.ord_rd_q == ord_read[ORD_PTR_W-1:0]);
      assert (32'(gap(ord_written_q, ord_read)) == 32'(u_out.ord_count_q));
      assert (later_or_equal(ord_written_q, ord_read));
      assert (ord_written_q - ord_credited_q
          == NUMBER_W'(u_out.ord_count_q) + NUMBER_W'(ord_tvalid) + NUMBER_W'(ord_credit));
      assert (32'(gap(ord_written_q, ord_credited_q)) <= ORDER_ENTRIES);
      assert (ord_credit == ord_taken_q);
      if (ord_tvalid) assert (ord_index == ord_read - NUMBER_W'(1));

      assert (u_out.barrier_wr_q == unmatched_pushed_q[BARRIER_PTR_W-1:0]);
      assert (u_out.barrier_rd_q == unmatched_accepted[BARRIER_PTR_W-1:0]);
      assert (32'(u_out.barrier_count_q) == $countones(outstanding));
      assert (unmatched_pushed_q - unmatched_accepted == NUMBER_W'($countones(outstanding)));
    end
  end

  // stored beats
  for (genvar entry = 0; entry < CONTEXT_ENTRIES; entry++) begin : g_ctx_entry
    logic [CTX_PTR_W-1:0] offset;
    number_t index;

    assign offset = CTX_PTR_W'(entry) - ctx_read[CTX_PTR_W-1:0];
    assign index  = ctx_read + NUMBER_W'(offset);

    always_comb begin
      if (rst_n && later_or_equal(ctx_written_q - NUMBER_W'(1), index)) begin
        assert (u_out.u_ctx_buffer.g_flops.memory[entry] == CTX_DATA_W'(index));
      end
    end
  end

  for (genvar entry = 0; entry < VECTOR_ENTRIES; entry++) begin : g_vec_entry
    logic [VEC_PTR_W-1:0] offset;
    number_t index;

    assign offset = VEC_PTR_W'(entry) - vec_read[VEC_PTR_W-1:0];
    assign index  = vec_read + NUMBER_W'(offset);

    always_comb begin
      if (rst_n && later_or_equal(vec_written_q - NUMBER_W'(1), index)) begin
        assert (u_out.u_vec_buffer.g_flops.memory[entry] ==
                vector_beat(index, unmatched_q[index[VECTOR_INDEX_W-1:0]]));
      end
    end
  end

  for (genvar entry = 0; entry < ORDER_ENTRIES; entry++) begin : g_ord_entry
    logic [ORD_PTR_W-1:0] offset;
    number_t index;

    assign offset = ORD_PTR_W'(entry) - ord_read[ORD_PTR_W-1:0];
    assign index  = ord_read + NUMBER_W'(offset);

    always_comb begin
      if (rst_n && later_or_equal(ord_written_q - NUMBER_W'(1), index)) begin
        assert (u_out.u_ord_buffer.g_flops.memory[entry] == ORD_DATA_W'(index));
      end
    end
  end

  for (genvar entry = 0; entry < (1 << PACKET_PTR_W); entry++) begin : g_packet_entry
    logic [PACKET_PTR_W-1:0] offset;
    number_t packet;

    assign offset = PACKET_PTR_W'(entry) - ctx_read_packet[PACKET_PTR_W-1:0];
    assign packet = ctx_read_packet + NUMBER_W'(offset);

    always_comb begin
      if (rst_n && NUMBER_W'(offset) < open_packets) begin
        assert (u_out.packet_q[entry].slot == slot_of(packet));
        assert (u_out.packet_q[entry].seq == packet[SEQ_W-1:0]);
      end
    end
  end

  // barriers of the outstanding unmatched vectors, in order and within a ring of the packets
  for (genvar j = 0; j < VECTOR_SLOTS; j++) begin : g_vector
    number_t index;
    number_t rank;
    number_t barrier;

    assign index = vec_accepted_q + NUMBER_W'(j);
    assign rank = rank_q[index[VECTOR_INDEX_W-1:0]];
    assign barrier = barrier_q[index[VECTOR_INDEX_W-1:0]];

    // barriers never decrease in handshake order
    always_comb begin
      for (int k = j + 1; k < VECTOR_SLOTS; k++) begin
        number_t other;
        other = vec_accepted_q + NUMBER_W'(k);
        if (rst_n && outstanding[j] && outstanding[k]) begin
          assert (later_or_equal(barrier_q[other[VECTOR_INDEX_W-1:0]], barrier));
        end
      end
    end

    always_comb begin
      if (rst_n && outstanding[j]) begin
        assert (rank == unmatched_accepted + unmatched_before[j]);
        assert (u_out.barrier_q[rank[BARRIER_PTR_W-1:0]] == barrier[SEQ_W-1:0]);
        assert (32'(gap(allocations_q, barrier)) <= RING_SLOTS);
        assert (later_or_equal(barrier, packets_left_q));
        if (ctx_tvalid) assert (!later_or_equal(ctx_packet, barrier));
        if (ctx_read_beat != '0) assert (!later_or_equal(ctx_read_packet, barrier));
      end
    end
  end

  // every beat leaves once and in the order written, context packets with TLAST on their last beat
  always_comb begin
    if (rst_n && ctx_tvalid) begin
      assert (ctx_tdata == CTX_DATA_W'(ctx_index));
      assert (ctx_tlast == (ctx_beat == LAST_BEAT));
      assert (later_or_equal(ctx_written_q - NUMBER_W'(1), ctx_index));
    end
    if (rst_n && vec_tvalid) begin
      assert ({vec_tdata, vec_tuser, vec_tlast} == {
        VEC_DATA_W'(vec_index), TAG_W'(vec_index), vec_index[1]
      });
      assert (later_or_equal(vec_written_q - NUMBER_W'(1), vec_index));
    end
    if (rst_n && ord_tvalid) begin
      assert (ord_tdata == ORD_DATA_W'(ord_index));
      assert (later_or_equal(ord_written_q - NUMBER_W'(1), ord_index));
    end
  end

  // buffers never overflow under the credit rules
  always_comb begin
    if (rst_n && cbeat_valid) begin
      assert (32'(u_out.ctx_count_q) + 32'(ctx_tvalid) < CONTEXT_ENTRIES);
    end
    if (rst_n && zbeat_valid) begin
      assert (32'(u_out.vec_count_q) + 32'(vec_tvalid) < VECTOR_ENTRIES);
    end
    if (rst_n && obeat_valid) begin
      assert (32'(u_out.ord_count_q) + 32'(ord_tvalid) < ORDER_ENTRIES);
    end
    if (rst_n && barrier_valid) assert (32'(u_out.barrier_count_q) < (1 << BARRIER_PTR_W));
  end

  // a packet's departure is reported with its slot in the cycle after its last beat
  always_comb begin
    if (rst_n && left_valid) assert (left_slot == last_slot_q);
  end

  // rule 3: a packet allocated with or after an unmatched vector's handshake starts no earlier
  // than the edge that takes the vector
  always_comb begin
    if (rst_n && ctx_taken && ctx_beat == '0) begin
      for (int j = 0; j < VECTOR_SLOTS; j++) begin
        number_t index;
        index = vec_accepted_q + NUMBER_W'(j);
        if (remaining[j]) begin
          assert (!later_or_equal(ctx_packet, barrier_q[index[VECTOR_INDEX_W-1:0]]));
        end
      end
    end
  end

  // a waiting beat is presented once the port is free, unless rule 3 holds it
  always_comb begin
    if (rst_n && running_q) begin
      if (ctx_waiting_q && (ctx_ready_q || !ctx_valid_q) && !ctx_held_q) assert (ctx_new);
      if (vec_waiting_q && (vec_ready_q || !vec_valid_q)) assert (vec_new);
      if (ord_waiting_q && (ord_ready_q || !ord_valid_q)) assert (ord_new);
    end
  end
`endif

`ifdef NKS_QRD_OUT_HOLD
  // a stalled beat stays at its port with its data
  logic [CTX_DATA_W:0] ctx_held_beat_q;
  logic [VEC_DATA_W+VEC_USER_W:0] vec_held_beat_q;
  logic [ORD_DATA_W-1:0] ord_held_beat_q;

  always_ff @(posedge clk) begin
    ctx_held_beat_q <= {ctx_tdata, ctx_tlast};
    vec_held_beat_q <= {vec_tdata, vec_tuser, vec_tlast};
    ord_held_beat_q <= ord_tdata;
  end

  always_comb begin
    if (rst_n && running_q) begin
      if (ctx_valid_q && !ctx_taken_q) begin
        assert (ctx_tvalid);
        assert ({ctx_tdata, ctx_tlast} == ctx_held_beat_q);
      end
      if (vec_valid_q && !vec_taken_q) begin
        assert (vec_tvalid);
        assert ({vec_tdata, vec_tuser, vec_tlast} == vec_held_beat_q);
      end
      if (ord_valid_q && !ord_taken_q) begin
        assert (ord_tvalid);
        assert (ord_tdata == ord_held_beat_q);
      end
    end
  end
`endif

  // nothing offered in reset
  always_comb begin
    if (!rst_n) assert (!ctx_tvalid && !vec_tvalid && !ord_tvalid);
  end

endmodule
