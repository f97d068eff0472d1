module nks_qrd_order_check
  import nks_qrd_pkg::*;
#(
    parameter int RING_SLOTS = 3,
    parameter int OPEN_LIMIT = 2,
    parameter int PACKET_BEATS = 2,
    parameter int CONTEXT_ENTRIES = 4,
    parameter int VECTOR_ENTRIES = 2,
    parameter int TAG_BITS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic enable,

    input logic alloc_request,
    input logic [TAG_W-1:0] alloc_tag,
    input logic cbeat_request,

    input logic rx_tvalid,
    input logic [RX_USER_W-1:0] rx_tuser,
    input logic rx_tlast,
    input logic pop_request,
    input logic write_request,

    input logic ctx_tready,
    input logic vec_tready
);

  // numbers are taken modulo 2^NUMBER_W, and only differences far below that are compared
  localparam int NUMBER_W = 8;
  localparam int IN_FLIGHT = RX_DEPTH + VECTOR_ENTRIES;
  localparam int VECTOR_SLOTS = 1 << $clog2(IN_FLIGHT);
  localparam int VECTOR_INDEX_W = $clog2(VECTOR_SLOTS);
  localparam int PACKET_SLOTS = 1 << $clog2(RING_SLOTS + 1);
  localparam int PACKET_INDEX_W = $clog2(PACKET_SLOTS);
  localparam int BEAT_W = $clog2(PACKET_BEATS);
  localparam int STARTED_W = $clog2(VECTOR_ENTRIES + 1);
  localparam int CTX_PTR_W = $clog2(CONTEXT_ENTRIES);
  localparam int VEC_PTR_W = $clog2(VECTOR_ENTRIES);
  localparam int PACKET_PTR_W = $clog2(RING_SLOTS);
  localparam int BARRIER_PTR_W = $clog2(IN_FLIGHT);
  localparam int CHAIN = 1 + 2 * VECTOR_ENTRIES + RX_DEPTH;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(PACKET_BEATS - 1);

  typedef logic [NUMBER_W-1:0] number_t;

  // each vector carries its handshake number, its binding and its barrier in its data
  typedef struct packed {
    number_t barrier;
    logic [NUMBER_W-2:0] unused;
    logic unmatched;
    number_t context_number;
    number_t index;
  } word_t;

  typedef enum logic [1:0] {
    STAGE_OUT,
    STAGE_APPLY,
    STAGE_RECEIVE
  } stage_t;

  typedef struct packed {
    logic valid;
    stage_t stage;
    logic unmatched;
    logic [SLOT_W-1:0] slot;
    word_t word;
  } link_t;

  function automatic logic later_or_equal(input number_t value, input number_t reference);
    number_t difference;
    difference = value - reference;
    return !difference[NUMBER_W-1];
  endfunction

  function automatic number_t gap(input number_t later, input number_t earlier);
    return later - earlier;
  endfunction

  // start in reset
  logic initial_q = 1'b1;

  always_ff @(posedge clk) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  // a few tag values give every equality pattern among the open slots and the vector
  always_comb begin
    assume (alloc_tag < TAG_W'(1 << TAG_BITS));
    assume (rx_tuser < RX_USER_W'(1 << TAG_BITS));
  end

  // units under test
  logic rx_tready;
  logic [RX_DATA_W-1:0] rx_tdata;
  logic alloc_valid;
  logic alloc_ready;
  logic [SLOT_W-1:0] alloc_slot;
  logic [SEQ_W-1:0] alloc_seq;
  logic head_valid;
  nks_qrd_bind_t head;
  logic head_pop;
  logic [RING_SLOTS-1:0] slot_left;
  logic left_valid;
  logic [SLOT_W-1:0] left_slot;
  logic zdone_valid;
  logic [SLOT_W-1:0] zdone_slot;
  logic barrier_valid;
  logic [SEQ_W-1:0] barrier_seq;
  logic stale_err;
  logic unmatched_err;
  logic [3:0] free_slots;
  logic ring_busy;

  logic cbeat_valid;
  nks_qrd_cbeat_t cbeat;
  logic zbeat_valid;
  nks_qrd_zbeat_t zbeat;
  logic ctx_tvalid;
  logic [CTX_DATA_W-1:0] ctx_tdata;
  logic ctx_tlast;
  logic vec_tvalid;
  logic [VEC_DATA_W-1:0] vec_tdata;
  logic [VEC_USER_W-1:0] vec_tuser;
  logic vec_tlast;
  logic ord_tvalid;
  logic [ORD_DATA_W-1:0] ord_tdata;
  logic ctx_credit;
  logic vec_credit;
  logic ord_credit;
  logic out_busy;

  nks_qrd_ring #(
      .RING_SLOTS(RING_SLOTS),
      .OPEN_LIMIT(OPEN_LIMIT),
      .VECTOR_CREDITS(VECTOR_ENTRIES)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .enable_i(enable),
      .rx_tvalid_i(rx_tvalid),
      .rx_tready_o(rx_tready),
      .rx_tdata_i(rx_tdata),
      .rx_tuser_i(rx_tuser),
      .rx_tlast_i(rx_tlast),
      .alloc_valid_i(alloc_valid),
      .alloc_tag_i(alloc_tag),
      .alloc_ready_o(alloc_ready),
      .alloc_slot_o(alloc_slot),
      .alloc_seq_o(alloc_seq),
      .head_valid_o(head_valid),
      .head_o(head),
      .head_pop_i(head_pop),
      .slot_left_o(slot_left),
      .left_valid_i(left_valid),
      .left_slot_i(left_slot),
      .zdone_valid_i(zdone_valid),
      .zdone_slot_i(zdone_slot),
      .barrier_valid_o(barrier_valid),
      .barrier_seq_o(barrier_seq),
      .stale_err_o(stale_err),
      .unmatched_err_o(unmatched_err),
      .free_slots_o(free_slots),
      .busy_o(ring_busy)
  );

  nks_qrd_out #(
      .RING_SLOTS(RING_SLOTS),
      .PACKET_BEATS(PACKET_BEATS),
      .CONTEXT_ENTRIES(CONTEXT_ENTRIES),
      .VECTOR_ENTRIES(VECTOR_ENTRIES),
      .ORDER_ENTRIES(2)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .cbeat_valid_i(cbeat_valid),
      .cbeat_i(cbeat),
      .obeat_valid_i(1'b0),
      .obeat_data_i('0),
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
      .ord_tready(1'b1),
      .ord_tdata(ord_tdata),
      .left_valid_o(left_valid),
      .left_slot_o(left_slot),
      .ctx_credit_o(ctx_credit),
      .vec_credit_o(vec_credit),
      .ord_credit_o(ord_credit),
      .busy_o(out_busy)
  );

  // context port
  logic ctx_taken;
  logic vec_taken;
  logic packet_leaves;
  number_t port_packet;
  logic [BEAT_W-1:0] port_beat;
  word_t port_word;

  assign ctx_taken = ctx_tvalid && ctx_tready;
  assign vec_taken = vec_tvalid && vec_tready;
  assign packet_leaves = ctx_taken && ctx_tlast;
  assign port_packet = ctx_tdata[8+:NUMBER_W];
  assign port_beat = ctx_tdata[BEAT_W-1:0];
  assign port_word = vec_tdata[$bits(word_t)-1:0];

  number_t packets_left_q;
  logic [BEAT_W-1:0] accept_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packets_left_q <= '0;
      accept_beat_q  <= '0;
    end else if (ctx_taken) begin
      accept_beat_q <= (accept_beat_q == LAST_BEAT) ? '0 : accept_beat_q + 1'b1;
      if (accept_beat_q == LAST_BEAT) packets_left_q <= packets_left_q + 1'b1;
    end
  end

  // loader: allocates whenever the ring is ready, and numbers contexts in allocation order
  number_t allocations_q;
  number_t [RING_SLOTS-1:0] number_q;
  logic [PACKET_SLOTS-1:0][SLOT_W-1:0] packet_slot_q;
  logic [RING_SLOTS-1:0] seen_left_q;
  logic [SLOT_W-1:0] leaving_slot;

  assign alloc_valid  = alloc_request && alloc_ready;
  assign leaving_slot = packet_slot_q[port_packet[PACKET_INDEX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocations_q <= '0;
      seen_left_q   <= '0;
    end else begin
      allocations_q <= allocations_q + NUMBER_W'(alloc_valid);
      for (int s = 0; s < RING_SLOTS; s++) begin
        if (alloc_valid && alloc_slot == SLOT_W'(s)) seen_left_q[s] <= 1'b0;
        else if (packet_leaves && leaving_slot == SLOT_W'(s)) seen_left_q[s] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      for (int s = 0; s < RING_SLOTS; s++) begin
        if (alloc_slot == SLOT_W'(s)) number_q[s] <= allocations_q;
      end
      packet_slot_q[allocations_q[PACKET_INDEX_W-1:0]] <= alloc_slot;
    end
  end

  // form: writes each allocated context's packet in allocation order against the context credits
  number_t write_packet_q;
  logic [BEAT_W-1:0] write_beat_q;
  number_t ctx_written_q;
  number_t ctx_credited_q;

  assign cbeat_valid = cbeat_request && ctx_written_q - ctx_credited_q < NUMBER_W'(CONTEXT_ENTRIES)
      && (write_beat_q != '0 || write_packet_q != allocations_q);

  always_comb begin
    cbeat.slot = packet_slot_q[write_packet_q[PACKET_INDEX_W-1:0]];
    cbeat.seq  = write_packet_q[SEQ_W-1:0];
    cbeat.last = write_beat_q == LAST_BEAT;
    cbeat.data = {write_packet_q, 8'(write_beat_q)};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_packet_q <= '0;
      write_beat_q   <= '0;
      ctx_written_q  <= '0;
      ctx_credited_q <= '0;
    end else begin
      if (cbeat_valid) begin
        write_beat_q <= (write_beat_q == LAST_BEAT) ? '0 : write_beat_q + 1'b1;
        if (write_beat_q == LAST_BEAT) write_packet_q <= write_packet_q + 1'b1;
      end
      ctx_written_q  <= ctx_written_q + NUMBER_W'(cbeat_valid);
      ctx_credited_q <= ctx_credited_q + NUMBER_W'(ctx_credit);
    end
  end

  // receive stream
  number_t pushed_q;
  number_t unmatched_pushed_q;
  logic push;
  word_t incoming;
  logic target_valid;
  logic [SLOT_W-1:0] target;

  assign push = rx_tvalid && rx_tready;
  assign target = u_ring.target;
  assign target_valid = u_ring.found && 32'(target) < RING_SLOTS;

  always_comb begin
    incoming = '0;
    incoming.index = pushed_q;
    incoming.unmatched = !u_ring.found;
    incoming.barrier = allocations_q;
    for (int s = 0; s < RING_SLOTS; s++) begin
      if (u_ring.found && target == SLOT_W'(s)) incoming.context_number = number_q[s];
    end
  end

  assign rx_tdata = RX_DATA_W'(incoming);

  // whether each vector's context has left, from its handshake on
  logic [VECTOR_SLOTS-1:0] context_left_q;
  number_t [VECTOR_SLOTS-1:0] context_q;
  logic incoming_left;

  always_comb begin
    incoming_left = 1'b0;
    for (int s = 0; s < RING_SLOTS; s++) begin
      if (target == SLOT_W'(s)) incoming_left = seen_left_q[s];
    end
    if (packet_leaves && port_packet == incoming.context_number) incoming_left = 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < VECTOR_SLOTS; v++) begin
      if (push && pushed_q[VECTOR_INDEX_W-1:0] == VECTOR_INDEX_W'(v)) begin
        context_left_q[v] <= incoming_left;
        context_q[v] <= incoming.context_number;
      end else if (packet_leaves && port_packet == context_q[v]) begin
        context_left_q[v] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      unmatched_pushed_q <= '0;
    end else begin
      pushed_q <= pushed_q + NUMBER_W'(push);
      unmatched_pushed_q <= unmatched_pushed_q + NUMBER_W'(barrier_valid);
    end
  end

  // apply: starts the head vector only once its context has left (or when it is unmatched),
  // against its credits, and writes each z later, in order
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic unmatched;
    logic [TAG_W-1:0] tag;
    logic last;
    word_t word;
  } started_t;

  started_t started_q[VECTOR_ENTRIES];
  logic [STARTED_W-1:0] started_count_q;
  logic [STARTED_W-1:0] credits_q;
  logic write;

  assign head_pop = pop_request && head_valid && (head.unmatched || slot_left[head.slot])
      && credits_q != '0;
  assign write = write_request && started_count_q != '0;
  assign zbeat_valid = write;
  assign zdone_valid = write && !started_q[0].unmatched;
  assign zdone_slot = started_q[0].slot;

  always_comb begin
    zbeat.unmatched = started_q[0].unmatched;
    zbeat.tag = started_q[0].tag;
    zbeat.last = started_q[0].last;
    zbeat.data = VEC_DATA_W'(started_q[0].word);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_count_q <= '0;
      credits_q <= STARTED_W'(VECTOR_ENTRIES);
    end else begin
      started_count_q <= started_count_q + STARTED_W'(head_pop) - STARTED_W'(write);
      credits_q <= credits_q - STARTED_W'(head_pop) + STARTED_W'(vec_credit);
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      for (int e = 0; e < VECTOR_ENTRIES - 1; e++) started_q[e] <= started_q[e+1];
    end
    if (head_pop) begin
      started_q[started_count_q-STARTED_W'(write)] <= '{
          slot: head.slot,
          unmatched: head.unmatched,
          tag: head.tag,
          last: head.last,
          word: head.data[$bits(word_t)-1:0]
      };
    end
  end

  // vector port
  number_t vec_accepted_q;
  number_t unmatched_accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_accepted_q <= '0;
      unmatched_accepted_q <= '0;
    end else begin
      vec_accepted_q <= vec_accepted_q + NUMBER_W'(vec_taken);
      unmatched_accepted_q <= unmatched_accepted_q + NUMBER_W'(vec_taken && port_word.unmatched);
    end
  end


  // every vector in the engine in handshake order: at the port, in the output buffer, started,
  // then in the receive buffer
  link_t chain[CHAIN];
  logic [$clog2(CHAIN+1)-1:0] chain_count;

  always_comb begin
    nks_qrd_zbeat_t stored;
    logic [VEC_PTR_W-1:0] address;
    for (int c = 0; c < CHAIN; c++) chain[c] = '0;
    chain_count = '0;
    if (vec_tvalid) begin
      chain[0] = '{
          valid: 1'b1,
          stage: STAGE_OUT,
          unmatched: u_out.vec_entry.unmatched,
          slot: '0,
          word: u_out.vec_entry.data[$bits(word_t)-1:0]
      };
      chain_count = 1;
    end
    for (int k = 0; k < VECTOR_ENTRIES; k++) begin
      address = u_out.vec_rd_q + VEC_PTR_W'(k);
      stored  = u_out.u_vec_buffer.g_flops.memory[address];
      if (32'(k) < 32'(u_out.vec_count_q)) begin
        chain[chain_count] = '{
            valid: 1'b1,
            stage: STAGE_OUT,
            unmatched: stored.unmatched,
            slot: '0,
            word: stored.data[$bits(word_t)-1:0]
        };
        chain_count = chain_count + 1'b1;
      end
    end
    for (int k = 0; k < VECTOR_ENTRIES; k++) begin
      if (STARTED_W'(k) < started_count_q) begin
        chain[chain_count] = '{
            valid: 1'b1,
            stage: STAGE_APPLY,
            unmatched: started_q[k].unmatched,
            slot: started_q[k].slot,
            word: started_q[k].word
        };
        chain_count = chain_count + 1'b1;
      end
    end
    for (int k = 0; k < RX_DEPTH; k++) begin
      if (u_ring.filled_q[k]) begin
        chain[chain_count] = '{
            valid: 1'b1,
            stage: STAGE_RECEIVE,
            unmatched: u_ring.buffer_q[k].unmatched,
            slot: u_ring.buffer_q[k].slot,
            word: u_ring.buffer_q[k].data[$bits(word_t)-1:0]
        };
        chain_count = chain_count + 1'b1;
      end
    end
  end

  // unmatched vectors in the chain, and the rank of each among them
  number_t unmatched_before[CHAIN];
  number_t unmatched_total;

  always_comb begin
    unmatched_total = '0;
    for (int c = 0; c < CHAIN; c++) begin
      unmatched_before[c] = unmatched_total;
      if (chain[c].valid && chain[c].word.unmatched) unmatched_total = unmatched_total + 1'b1;
    end
  end

  // read position of the context buffer, one beat past the port
  number_t read_packet;
  logic [BEAT_W-1:0] read_beat;
  number_t written_beats;
  number_t read_beats;
  number_t open_packets;

  always_comb begin
    read_packet = packets_left_q;
    read_beat   = accept_beat_q;
    if (ctx_tvalid) begin
      if (accept_beat_q == LAST_BEAT) begin
        read_packet = packets_left_q + 1'b1;
        read_beat   = '0;
      end else begin
        read_beat = accept_beat_q + 1'b1;
      end
    end
  end

  assign written_beats = write_packet_q * NUMBER_W'(PACKET_BEATS) + NUMBER_W'(write_beat_q);
  assign read_beats = read_packet * NUMBER_W'(PACKET_BEATS) + NUMBER_W'(read_beat);
  assign open_packets = write_packet_q - read_packet + NUMBER_W'(write_beat_q != '0);

  logic last_taken_q;
  logic ctx_taken_q;
  logic vec_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_taken_q <= 1'b0;
      ctx_taken_q  <= 1'b0;
      vec_taken_q  <= 1'b0;
    end else begin
      last_taken_q <= packet_leaves;
      ctx_taken_q  <= ctx_taken;
      vec_taken_q  <= vec_taken;
    end
  end

`ifdef NKS_QRD_ORDER_RULES
  // induction invariants: allocation numbers, departures and slot ownership
  number_t owed[RING_SLOTS];

  always_comb begin
    for (int s = 0; s < RING_SLOTS; s++) begin
      owed[s] = '0;
      for (int c = 0; c < CHAIN; c++) begin
        if (chain[c].valid && chain[c].stage != STAGE_OUT && !chain[c].word.unmatched
            && chain[c].slot == SLOT_W'(s)) begin
          owed[s] = owed[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_ring.alloc_seq_q == allocations_q[SEQ_W-1:0]);
      assert (32'(u_ring.alloc_ptr_q) < RING_SLOTS);
      assert ((u_ring.open_q & ~u_ring.allocated_q) == '0);
      assert (32'(gap(allocations_q, packets_left_q)) <= RING_SLOTS);
      for (int d = 0; d < RING_SLOTS; d++) begin
        number_t packet;
        logic [SLOT_W-1:0] slot;
        packet = packets_left_q + NUMBER_W'(d);
        slot   = packet_slot_q[packet[PACKET_INDEX_W-1:0]];
        if (NUMBER_W'(d) < gap(allocations_q, packets_left_q)) begin
          assert (32'(slot) < RING_SLOTS);
          assert (u_ring.allocated_q[slot] && !u_ring.left_q[slot] && !seen_left_q[slot]);
          assert (number_q[slot] == packet);
        end
      end
      if (left_valid) begin
        number_t packet;
        packet = packets_left_q - 1'b1;
        assert (left_slot == packet_slot_q[packet[PACKET_INDEX_W-1:0]]);
        assert (32'(left_slot) < RING_SLOTS);
        assert (u_ring.allocated_q[left_slot] && seen_left_q[left_slot]);
        assert (number_q[left_slot] == packet);
      end
      assert (left_valid == last_taken_q);
      assert (ctx_credit == ctx_taken_q);
    end
  end

  for (genvar s = 0; s < RING_SLOTS; s++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        assert (32'(u_ring.pending_q[s]) == 32'(owed[s]));
        if (!u_ring.allocated_q[s]) assert (u_ring.pending_q[s] == '0);
        if (u_ring.allocated_q[s] && u_ring.left_q[s]) assert (seen_left_q[s]);
        if (u_ring.allocated_q[s] && !seen_left_q[s]) begin
          assert (gap(number_q[s], packets_left_q) < gap(allocations_q, packets_left_q));
          assert (packet_slot_q[number_q[s][PACKET_INDEX_W-1:0]] == SLOT_W'(s));
        end
      end
    end
  end

  // induction invariants: the vectors in the engine
  always_comb begin
    if (rst_n) begin
      assert (32'(chain_count) == 32'(gap(pushed_q, vec_accepted_q)));
      assert (32'(chain_count) <= IN_FLIGHT);
      assert (32'(credits_q) + 32'(started_count_q) + 32'(u_out.vec_count_q) + 32'(vec_tvalid)
          + 32'(vec_credit) == VECTOR_ENTRIES);
      assert (!u_ring.filled_q[1] || u_ring.filled_q[0]);
      assert (u_out.vec_wr_q == u_out.vec_rd_q + VEC_PTR_W'(u_out.vec_count_q));
      assert (32'(u_out.vec_count_q) <= VECTOR_ENTRIES);
      assert (vec_credit == vec_taken_q);
      for (int c = 0; c < CHAIN; c++) begin
        number_t index;
        index = chain[c].word.index;
        if (chain[c].valid) begin
          assert (index == vec_accepted_q + NUMBER_W'(c));
          assert (chain[c].unmatched == chain[c].word.unmatched);
          if (!chain[c].word.unmatched) begin
            assert (context_q[index[VECTOR_INDEX_W-1:0]] == chain[c].word.context_number);
            if (!context_left_q[index[VECTOR_INDEX_W-1:0]]) begin
              assert (gap(chain[c].word.context_number, packets_left_q) <
                      gap(allocations_q, packets_left_q));
            end
            if (chain[c].stage != STAGE_OUT) begin
              assert (32'(chain[c].slot) < RING_SLOTS);
              assert (u_ring.allocated_q[chain[c].slot]);
              assert (number_q[chain[c].slot] == chain[c].word.context_number);
            end
            if (chain[c].stage != STAGE_RECEIVE) begin
              assert (context_left_q[index[VECTOR_INDEX_W-1:0]]);
            end else if (u_ring.left_q[chain[c].slot]) begin
              assert (context_left_q[index[VECTOR_INDEX_W-1:0]]);
            end
          end
        end
      end
    end
  end

  // induction invariants: the context buffer
  always_comb begin
    if (rst_n) begin
      assert (ctx_written_q == written_beats);
      assert (u_out.ctx_wr_q == written_beats[CTX_PTR_W-1:0]);
      assert (u_out.ctx_rd_q == read_beats[CTX_PTR_W-1:0]);
      assert (u_out.ctx_wr_beat_q == write_beat_q);
      assert (u_out.ctx_rd_beat_q == read_beat);
      assert (u_out.packet_wr_q == write_packet_q[PACKET_PTR_W-1:0]);
      assert (u_out.packet_rd_q == read_packet[PACKET_PTR_W-1:0]);
      assert (32'(u_out.ctx_count_q) == 32'(gap(written_beats, read_beats)));
      assert (later_or_equal(written_beats, read_beats));
      assert (32'(gap(
          ctx_written_q, ctx_credited_q
      )) == 32'(u_out.ctx_count_q) + 32'(ctx_tvalid) + 32'(ctx_credit));
      assert (32'(gap(ctx_written_q, ctx_credited_q)) <= CONTEXT_ENTRIES);
      assert (32'(write_beat_q) < PACKET_BEATS && 32'(accept_beat_q) < PACKET_BEATS);
      assert (later_or_equal(allocations_q, write_packet_q + NUMBER_W'(write_beat_q != '0)));
      assert (later_or_equal(write_packet_q, read_packet));
      assert (32'(open_packets) <= RING_SLOTS);
      if (ctx_tvalid) begin
        assert (u_out.ctx_slot_q == packet_slot_q[packets_left_q[PACKET_INDEX_W-1:0]]);
      end
    end
  end

  for (genvar entry = 0; entry < CONTEXT_ENTRIES; entry++) begin : g_ctx_entry
    logic [CTX_PTR_W-1:0] offset;
    number_t packet;
    logic [BEAT_W-1:0] beat;

    assign offset = CTX_PTR_W'(entry) - read_beats[CTX_PTR_W-1:0];

    always_comb begin
      packet = read_packet;
      beat   = read_beat;
      for (int k = 0; k < CONTEXT_ENTRIES; k++) begin
        if (CTX_PTR_W'(k) < offset) begin
          if (beat == LAST_BEAT) begin
            beat   = '0;
            packet = packet + 1'b1;
          end else begin
            beat = beat + 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_n && 32'(offset) < 32'(u_out.ctx_count_q)) begin
        assert (u_out.u_ctx_buffer.g_flops.memory[entry] == {packet, 8'(beat)});
      end
    end
  end

  for (genvar entry = 0; entry < (1 << PACKET_PTR_W); entry++) begin : g_packet_entry
    logic [PACKET_PTR_W-1:0] offset;
    number_t packet;

    assign offset = PACKET_PTR_W'(entry) - read_packet[PACKET_PTR_W-1:0];
    assign packet = read_packet + NUMBER_W'(offset);

    always_comb begin
      if (rst_n && NUMBER_W'(offset) < open_packets) begin
        assert (u_out.packet_q[entry].slot == packet_slot_q[packet[PACKET_INDEX_W-1:0]]);
        assert (u_out.packet_q[entry].seq == packet[SEQ_W-1:0]);
      end
    end
  end

  // induction invariants: barriers of the unmatched vectors
  always_comb begin
    if (rst_n) begin
      assert (u_out.barrier_wr_q == unmatched_pushed_q[BARRIER_PTR_W-1:0]);
      assert (u_out.barrier_rd_q == unmatched_accepted_q[BARRIER_PTR_W-1:0]);
      assert (32'(u_out.barrier_count_q) == 32'(unmatched_total));
      assert (gap(unmatched_pushed_q, unmatched_accepted_q) == unmatched_total);
      for (int c = 0; c < CHAIN; c++) begin
        number_t rank;
        number_t barrier;
        rank = unmatched_accepted_q + unmatched_before[c];
        barrier = chain[c].word.barrier;
        if (chain[c].valid && chain[c].word.unmatched) begin
          assert (u_out.barrier_q[rank[BARRIER_PTR_W-1:0]] == barrier[SEQ_W-1:0]);
          assert (32'(gap(allocations_q, barrier)) <= RING_SLOTS);
          assert (later_or_equal(barrier, packets_left_q));
          if (ctx_tvalid) assert (barrier != packets_left_q);
          if (read_beat != '0) assert (!later_or_equal(read_packet, barrier));
          for (int d = c + 1; d < CHAIN; d++) begin
            if (chain[d].valid && chain[d].word.unmatched) begin
              assert (later_or_equal(chain[d].word.barrier, barrier));
            end
          end
        end
      end
    end
  end

  // rule 1: packets in allocation order and vectors in handshake order, each exactly once
  always_comb begin
    if (rst_n && ctx_tvalid) begin
      assert (port_packet == packets_left_q && port_beat == accept_beat_q);
      assert (ctx_tlast == (port_beat == LAST_BEAT));
    end
    if (rst_n && vec_tvalid) assert (port_word.index == vec_accepted_q);
  end

  // rule 2: a bound vector leaves only after the last beat of its context's packet
  always_comb begin
    if (rst_n && vec_taken && !port_word.unmatched) begin
      assert (context_left_q[port_word.index[VECTOR_INDEX_W-1:0]]);
    end
  end

  // rule 3: a packet allocated with or after an unmatched vector's handshake starts no earlier
  // than the edge that takes the vector
  always_comb begin
    if (rst_n && ctx_taken && port_beat == '0) begin
      for (int c = 0; c < CHAIN; c++) begin
        if (chain[c].valid && chain[c].word.unmatched && (c != 0 || !vec_taken)) begin
          assert (!later_or_equal(port_packet, chain[c].word.barrier));
        end
      end
    end
  end
`endif

`ifdef NKS_QRD_ORDER_COVER
  // an unmatched vector holds back a packet allocated in its own cycle, and a bound vector
  // waits for its packet
  logic held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else if (u_out.ctx_hold && u_out.ctx_count_q != '0 && (!ctx_tvalid || ctx_tready))
      held_q <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (push && !u_ring.found && alloc_valid);
      cover (held_q && ctx_taken && port_beat == '0);
      cover (held_q && ctx_taken && port_beat == '0 && vec_taken && port_word.unmatched);
      cover (head_valid && !head.unmatched && !slot_left[head.slot] && pop_request
          && credits_q != '0);
      cover (vec_taken && !port_word.unmatched
          && port_word.context_number == packets_left_q - NUMBER_W'(1));
    end
  end
`endif

endmodule
