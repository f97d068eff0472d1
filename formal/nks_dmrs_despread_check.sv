module nks_dmrs_despread_check
  import nks_dmrs_pkg::*;
#(
    parameter int QUEUE_LIMIT = 2,
    parameter int BLOCK_LIMIT = 3,
    parameter int TAG_BITS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic enable,

    input logic job_request,
    input logic [TAG_W-1:0] job_tag,
    input logic job_fault,
    input logic [1:0] job_count,
    input logic job_double,
    input logic next_ready,

    input logic smp_tvalid,
    input logic [SMP_USER_W-1:0] smp_tuser,
    input logic smp_tlast,

    input logic chan_return,
    input logic report_return
);

  localparam int ID_W = 4;
  localparam int INDEX_W = 3;
  localparam int INDEXES = 1 << INDEX_W;
  localparam int BEAT_W = 5;
  localparam int SINCE_W = 5;
  localparam int WAIT_W = 5;
  localparam int ADMISSION_DELAY = 8;

  typedef logic [ID_W-1:0] id_t;

  typedef enum logic [1:0] {
    SHADOW_IDLE,
    SHADOW_RECEIVE,
    SHADOW_DISCARD
  } shadow_e;

  // start in reset
  logic initial_q = 1'b1;

  always_ff @(posedge clk) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

`ifdef NKS_DMRS_DESPREAD_ORDER
  // the order proof runs enabled from one reset on single-symbol jobs, to reach its depth
  always_comb begin
    if (!initial_q) assume (rst_n && enable);
    assume (!job_double);
  end
`endif

  // sample stream holds a stalled beat
  logic smp_tready;
  logic stall_q;
  logic [SMP_USER_W-1:0] stall_tuser_q;
  logic stall_tlast_q;

  always_ff @(posedge clk) begin
    stall_q <= rst_n && smp_tvalid && !smp_tready;
    stall_tuser_q <= smp_tuser;
    stall_tlast_q <= smp_tlast;
  end

  always_comb begin
    assume (smp_tuser < SMP_USER_W'(1 << TAG_BITS));
    if (rst_n && stall_q) assume (smp_tvalid && smp_tuser == stall_tuser_q && smp_tlast == stall_tlast_q);
  end

  // job queue model, oldest first, with different tags among the waiting jobs
  typedef struct packed {
    logic [TAG_BITS-1:0] tag;
    logic fault;
    logic [1:0] count;
    logic double_symbol;
    id_t id;
  } entry_t;

  entry_t [JOB_DEPTH-1:0] queue_q;
  nks_dmrs_job_t [JOB_DEPTH-1:0] queue_job;
  logic [JOB_DEPTH-1:0] queue_valid_q;
  logic [QUEUE_W-1:0] queued_q;
  id_t pushed_q;
  logic push;
  logic pop;
  logic take;
  logic drop;
  entry_t incoming;
  logic tag_in_use;

  always_comb begin
    tag_in_use = 1'b0;
    for (int e = 0; e < JOB_DEPTH; e++) begin
      if (queue_valid_q[e] && queue_q[e].tag == TAG_BITS'(job_tag)) tag_in_use = 1'b1;
    end
  end

  always_comb begin
    assume (job_tag < TAG_W'(1 << TAG_BITS));
    assume (job_fault || (job_count != '0 && 32'(job_count) <= BLOCK_LIMIT));
    assume (!job_request || !tag_in_use);
  end

  assign push = rst_n && job_request && 32'(queued_q) < QUEUE_LIMIT;
  assign pop  = take || drop;

  assign incoming = '{
          tag: TAG_BITS'(job_tag),
          fault: job_fault,
          count: job_count,
          double_symbol: job_double,
          id: pushed_q
      };

  // the unit reads only these fields, and the job number rides in job_n0
  always_comb begin
    for (int e = 0; e < JOB_DEPTH; e++) begin
      queue_job[e] = '0;
      queue_job[e].tag = TAG_W'(queue_q[e].tag);
      queue_job[e].header_fault = queue_q[e].fault;
      queue_job[e].count = BLOCKS_W'(queue_q[e].count);
      queue_job[e].double_symbol = queue_q[e].double_symbol;
      queue_job[e].job_n0 = N0_W'(queue_q[e].id);
    end
  end

  entry_t [JOB_DEPTH-1:0] queue_next;
  logic [JOB_DEPTH-1:0] valid_next;

  always_comb begin
    queue_next = queue_q;
    valid_next = queue_valid_q;
    if (pop) begin
      for (int e = 0; e < JOB_DEPTH - 1; e++) begin
        queue_next[e] = queue_next[e+1];
        valid_next[e] = valid_next[e+1];
      end
      valid_next[JOB_DEPTH-1] = 1'b0;
    end
    if (push) begin
      queue_next[queued_q-QUEUE_W'(pop)] = incoming;
      valid_next[queued_q-QUEUE_W'(pop)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      queue_valid_q <= '0;
      queued_q <= '0;
      pushed_q <= '0;
    end else begin
      queue_q <= queue_next;
      queue_valid_q <= valid_next;
      queued_q <= queued_q + QUEUE_W'(push) - QUEUE_W'(pop);
      pushed_q <= pushed_q + ID_W'(push);
    end
  end

  // credit returns, only for what was taken
  logic chan_credit;
  logic report_credit;
  logic [CREDIT_W-1:0] chan_owed_q;
  logic [REPORT_W-1:0] report_owed_q;

  assign chan_credit   = chan_return && chan_owed_q != '0;
  assign report_credit = report_return && report_owed_q != '0;

  // unit under test
  logic admit_valid;
  nks_dmrs_admit_t admit;
  nks_dmrs_token_t token;
  logic advance;
  logic framing_error;
  logic orphan_error;
  logic tag_error;
  logic [CREDIT_W-1:0] chan_free;
  logic [REPORT_W-1:0] report_free;
  logic busy;

  nks_dmrs_despread u_despread (
      .clk(clk),
      .rst_n(rst_n),
      .enable_i(enable),
      .smp_tvalid_i(smp_tvalid),
      .smp_tready_o(smp_tready),
      .smp_tdata_i('0),
      .smp_tuser_i(smp_tuser),
      .smp_tlast_i(smp_tlast),
      .queue_job_i(queue_job),
      .queue_valid_i(queue_valid_q),
      .next_ready_i(next_ready && queue_valid_q[0]),
      .head_chunk_i('0),
      .chunk_i('0),
      .take_o(take),
      .drop_o(drop),
      .advance_o(advance),
      .chan_credit_i(chan_credit),
      .report_credit_i(report_credit),
      .admit_valid_o(admit_valid),
      .admit_o(admit),
      .framing_error_o(framing_error),
      .orphan_error_o(orphan_error),
      .tag_error_o(tag_error),
      .chan_free_o(chan_free),
      .report_free_o(report_free),
      .busy_o(busy)
  );

  assign token = admit.token;

  logic token_credit;
  logic token_entry;

  assign token_credit = admit_valid && token.kind != TOKEN_REPORT;
  assign token_entry  = admit_valid && token.job_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_owed_q   <= '0;
      report_owed_q <= '0;
    end else begin
      chan_owed_q   <= chan_owed_q + CREDIT_W'(token_credit) - CREDIT_W'(chan_credit);
      report_owed_q <= report_owed_q + REPORT_W'(token_entry) - REPORT_W'(report_credit);
    end
  end

  // pairing decisions on the waiting jobs at the edge
  logic live_q;
  logic live;
  logic accept;
  logic [JOB_DEPTH-1:0] match;
  logic head_match;
  logic younger_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign live   = live_q && enable;
  assign accept = smp_tvalid && smp_tready;

  always_comb begin
    for (int e = 0; e < JOB_DEPTH; e++) match[e] = queue_valid_q[e] && TAG_W'(queue_q[e].tag) == smp_tuser;
  end

  assign head_match = match[0];
  assign younger_match = |match[JOB_DEPTH-1:1];

  // shadow of the packet in progress, by the rules of the specification
  shadow_e state_q;
  logic [SMP_USER_W-1:0] tag_q;
  id_t packet_id_q;
  logic [BEAT_W-1:0] beat_q;
  logic [1:0] block_q;
  logic [1:0] count_q;
  logic double_q;
  logic faulty_q;

  // every job that has left the queue, until its last token
  logic [INDEXES-1:0][1:0] job_count_q;
  logic [INDEXES-1:0] job_header_q;
  logic [INDEXES-1:0] job_ended_q;
  logic [INDEXES-1:0] job_dropped_q;
  logic [INDEXES-1:0][1:0] job_good_q;
  logic [INDEXES-1:0] job_framing_q;
  logic [INDEXES-1:0] job_tag_q;
  id_t popped_q;

  logic idle;
  logic cut;
  logic block_done;
  logic packet_done;
  logic [INDEX_W-1:0] packet_slot;
  logic [INDEX_W-1:0] head_slot;

  assign idle = state_q == SHADOW_IDLE;
  assign cut = live && smp_tvalid && !idle && smp_tuser != tag_q;
  assign block_done = beat_q == (double_q ? BEAT_W'(2 * SUBCARRIERS - 1) : BEAT_W'(SUBCARRIERS - 1));
  assign packet_done = block_done && block_q == count_q - 1'b1;
  assign packet_slot = packet_id_q[INDEX_W-1:0];
  assign head_slot = queue_q[0].id[INDEX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SHADOW_IDLE;
      tag_q <= '0;
      packet_id_q <= '0;
      beat_q <= '0;
      block_q <= '0;
      count_q <= '0;
      double_q <= 1'b0;
      faulty_q <= 1'b0;
      job_count_q <= '0;
      job_header_q <= '0;
      job_ended_q <= '0;
      job_dropped_q <= '0;
      job_good_q <= '0;
      job_framing_q <= '0;
      job_tag_q <= '0;
      popped_q <= '0;
    end else begin
      if (pop) begin
        popped_q <= popped_q + 1'b1;
        job_count_q[head_slot] <= queue_q[0].count;
        job_header_q[head_slot] <= queue_q[0].fault;
        job_dropped_q[head_slot] <= drop;
        job_ended_q[head_slot] <= drop;
        job_good_q[head_slot] <= '0;
        job_framing_q[head_slot] <= drop;
        job_tag_q[head_slot] <= 1'b0;
      end

      unique case (state_q)
        SHADOW_IDLE: begin
          if (accept) begin
            tag_q <= smp_tuser;
            packet_id_q <= queue_q[0].id;
            beat_q <= BEAT_W'(1);
            block_q <= '0;
            count_q <= queue_q[0].count;
            double_q <= queue_q[0].double_symbol;
            faulty_q <= head_match && queue_q[0].fault;
            if (smp_tlast) begin
              state_q <= SHADOW_IDLE;
              if (head_match) begin
                job_ended_q[head_slot] <= 1'b1;
                job_framing_q[head_slot] <= !queue_q[0].fault;
              end
            end else begin
              state_q <= (head_match && !queue_q[0].fault) ? SHADOW_RECEIVE : SHADOW_DISCARD;
            end
          end
        end
        SHADOW_RECEIVE: begin
          if (cut) begin
            state_q <= SHADOW_IDLE;
            job_ended_q[packet_slot] <= 1'b1;
            job_tag_q[packet_slot] <= 1'b1;
          end else if (accept) begin
            beat_q <= block_done ? '0 : beat_q + 1'b1;
            if (block_done) begin
              block_q <= block_q + 1'b1;
              job_good_q[packet_slot] <= block_q + 1'b1;
            end
            if (packet_done || smp_tlast) begin
              state_q <= (packet_done && !smp_tlast) ? SHADOW_DISCARD : SHADOW_IDLE;
              faulty_q <= 1'b0;
              job_ended_q[packet_slot] <= 1'b1;
              job_framing_q[packet_slot] <= packet_done != smp_tlast;
            end
          end
        end
        default: begin
          if (cut || (accept && smp_tlast)) begin
            state_q <= SHADOW_IDLE;
            faulty_q <= 1'b0;
            if (faulty_q) begin
              job_ended_q[packet_slot] <= 1'b1;
              if (cut) job_tag_q[packet_slot] <= 1'b1;
            end
          end
        end
      endcase
    end
  end

  // tokens expected in job order and block order
  id_t token_job_q;
  logic [1:0] token_block_q;
  logic [INDEX_W-1:0] token_slot;
  id_t token_id;
  logic owing;
  logic [FAULT_W-1:0] expected_faults;

  assign token_slot = token_job_q[INDEX_W-1:0];
  assign token_id = token.job.job_n0[ID_W-1:0];
  assign owing = popped_q != token_job_q;

  always_comb begin
    expected_faults = '0;
    expected_faults[FAULT_HEADER] = job_header_q[token_slot];
    expected_faults[FAULT_FRAMING] = job_framing_q[token_slot];
    expected_faults[FAULT_TAG] = job_tag_q[token_slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_job_q   <= '0;
      token_block_q <= '0;
    end else if (admit_valid) begin
      token_job_q   <= token_job_q + ID_W'(token.job_last);
      token_block_q <= token.job_last ? '0 : token_block_q + 1'b1;
    end
  end

  // admission spacing and the wait of a token that may be admitted
  logic [SINCE_W-1:0] since_q;
  logic [WAIT_W-1:0] waited_q;
  logic spaced;
  logic token_ready;
  logic admissible;

  assign spaced = since_q >= SINCE_W'(WINDOW - 2);

  always_comb begin
    token_ready = 1'b0;
    if (owing) begin
      if (job_header_q[token_slot]) token_ready = job_ended_q[token_slot];
      else if (token_block_q < job_good_q[token_slot]) token_ready = 1'b1;
      else token_ready = job_ended_q[token_slot];
    end
  end

  assign admissible = token_ready && spaced && !admit_valid
      && (job_header_q[token_slot] || 32'(chan_owed_q) < CHAN_CREDITS)
      && (token_block_q != '0 || 32'(report_owed_q) < REPORT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q  <= '1;
      waited_q <= '0;
    end else begin
      if (admit_valid) since_q <= '0;
      else if (since_q != '1) since_q <= since_q + 1'b1;
      waited_q <= admissible ? waited_q + 1'b1 : '0;
    end
  end

  // error pulses a cycle after their beat
  logic orphan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) orphan_q <= 1'b0;
    else orphan_q <= accept && idle && !head_match;
  end

`ifdef NKS_DMRS_DESPREAD_PAIRING
  // pairing
  always_comb begin
    if (rst_n) begin
      assert (take == (accept && idle && head_match));
      if (drop) assert (idle && smp_tvalid && !accept && !head_match && younger_match);
      if (idle && smp_tvalid && !queue_valid_q[0]) assert (!smp_tready);
      if (idle && younger_match && !head_match) assert (!smp_tready);
      if (cut) assert (!accept);
      assert (orphan_error == orphan_q);
      if (pop) assert (queue_valid_q[0]);
      assert (!(take && drop));
    end
  end

  // credits, report entries and accumulators
  always_comb begin
    if (rst_n) begin
      assert (32'(chan_free) + 32'(chan_owed_q) + 32'(token_credit) == CHAN_CREDITS);
      assert (32'(report_free) + 32'(report_owed_q) + 32'(token_entry) == REPORT_DEPTH);
      assert (32'(u_despread.records_q) <= JOB_DEPTH);
      if (u_despread.push) assert (32'(u_despread.records_q) < JOB_DEPTH);
      if (u_despread.data_beat && u_despread.block_start) begin
        assert (!u_despread.held_q[u_despread.wr_buffer_q]);
        assert (!u_despread.complete_q[u_despread.wr_buffer_q]);
      end
    end
  end
`endif

`ifdef NKS_DMRS_DESPREAD_ORDER
  // tokens in order, each block of each job once
  always_comb begin
    if (rst_n && admit_valid) begin
      assert (owing);
      assert (token_id == token_job_q);
      assert (token.block == BLOCKS_W'(token_block_q));
      assert (token.job_first == (token_block_q == '0));
      if (job_header_q[token_slot]) begin
        assert (token.kind == TOKEN_REPORT && token.job_last);
      end else begin
        assert (token.kind != TOKEN_REPORT);
        assert (token.job_last == (token_block_q == job_count_q[token_slot] - 1'b1));
        if (token.kind == TOKEN_BLOCK) assert (token_block_q < job_good_q[token_slot]);
        else assert (job_ended_q[token_slot] && token_block_q >= job_good_q[token_slot]);
        if (job_dropped_q[token_slot]) assert (token.kind == TOKEN_POISON);
      end
      if (token.job_last) assert (token.faults == expected_faults);
    end
    if (rst_n) assert (32'(popped_q - token_job_q) <= JOB_DEPTH);
  end
`endif

`ifdef NKS_DMRS_DESPREAD_PROGRESS
  // a token that may be admitted is admitted within the admission delay
  always_comb begin
    if (rst_n) assert (32'(waited_q) <= ADMISSION_DELAY);
  end
`endif

`ifdef NKS_DMRS_DESPREAD_COVER
  always_comb begin
    if (rst_n) begin
      cover (drop);
      cover (admit_valid && token.kind == TOKEN_BLOCK);
      cover (admit_valid && token.block == BLOCKS_W'(1));
      cover (admit_valid && token.kind == TOKEN_POISON && job_dropped_q[token_slot]);
      cover (admit_valid && token.kind == TOKEN_REPORT);
      cover (admit_valid && token.job_last && token.faults[FAULT_TAG]);
      cover (orphan_error);
    end
  end
`endif

endmodule
