module nks_dmrs_out
  import nks_dmrs_pkg::*;
#(
    parameter type beat_t = nks_dmrs_beat_t,
    parameter type done_t = nks_dmrs_done_t
) (
    input logic clk,
    input logic rst_n,

    input logic  beat_valid_i,
    input beat_t beat_i,
    input logic  done_valid_i,
    input done_t done_i,

    output logic                   chan_tvalid_o,
    output logic [CHAN_DATA_W-1:0] chan_tdata_o,
    output logic                   chan_tlast_o,
    input  logic                   chan_tready_i,

    output logic                  rep_tvalid_o,
    output logic [REP_DATA_W-1:0] rep_tdata_o,
    output logic                  rep_tlast_o,
    input  logic                  rep_tready_i,

    output logic                 chan_credit_o,
    output logic                 report_credit_o,
    output logic                 job_written_o,
    output logic                 block_written_o,
    output logic [SAT_ADD_W-1:0] sat_add_o,
    output logic                 busy_o
);

  localparam int CHAN_AW = $clog2(CHAN_DEPTH);
  localparam int CHAN_COUNT_W = $clog2(CHAN_DEPTH + 1);
  localparam logic [CHAN_BEAT_W-1:0] CHAN_LAST_BEAT = CHAN_BEAT_W'(CHAN_BEATS - 1);
  localparam logic [CHAN_AW-1:0] CHAN_LAST_BASE = CHAN_AW'(CHAN_DEPTH - CHAN_BEATS);
  localparam logic [CHAN_AW-1:0] CHAN_LAST_ADDR = CHAN_AW'(CHAN_DEPTH - 1);

  localparam int REP_AW = $clog2(REPORT_DEPTH);
  localparam int REP_ROW_W = REP_BEATS * REP_DATA_W;
  localparam logic [REP_BEAT_W-1:0] REP_LAST_BEAT = REP_BEAT_W'(REP_BEATS - 1);

  localparam int PARTS = 2 * CHAN_PER_BEAT;
  localparam int PART_SQUARE_W = 2 * OUT_W;
  localparam int PAIR_W = PART_SQUARE_W + 1;
  localparam int QUAD_W = PAIR_W + 1;
  localparam int HALF_W = POWER_W / 2;
  localparam int CARRY_W = QUAD_W - HALF_W;
  localparam int LAYER_W = (LAYERS > 1) ? $clog2(LAYERS) : 1;
  localparam int PAIR_SHIFT = $clog2(ANTENNAS / CHAN_PER_BEAT);

  // The report is built in the stage where the last squares of its job have been added.
  localparam int DONE_STAGES = 4;

  typedef logic [REP_BEATS-1:0][REP_DATA_W-1:0] report_row_t;
  typedef logic [(1<<REP_BEAT_W)-1:0][REP_DATA_W-1:0] report_padded_t;

  // input registers
  logic beat_valid_q;
  beat_t beat_q;
  logic [DONE_STAGES-1:0] done_valid_q;
  done_t done_q[DONE_STAGES];
  logic packet_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      done_valid_q <= '0;
    end else begin
      beat_valid_q <= beat_valid_i;
      done_valid_q <= {done_valid_q[DONE_STAGES-2:0], done_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i) beat_q <= beat_i;
    if (done_valid_i) done_q[0] <= done_i;
    for (int stage = 1; stage < DONE_STAGES; stage++) begin
      if (done_valid_q[stage-1]) done_q[stage] <= done_q[stage-1];
    end
  end

  assign packet_done = done_valid_q[0] && done_q[0].kind != TOKEN_REPORT;

  // TLAST comes from the read counter
  logic unused;
  assign unused = beat_q.last;

  // counter events
  assign block_written_o = done_valid_q[0] && done_q[0].kind == TOKEN_BLOCK;
  assign sat_add_o = block_written_o ? done_q[0].saturated : '0;

  // channel buffer writes
  // A beat in the cycle of a done belongs to the next token, so it goes to the next slot.
  logic [CHAN_AW-1:0] write_base_q;
  logic [CHAN_AW-1:0] next_base;
  logic [CHAN_AW-1:0] beat_base;
  logic [CHAN_AW-1:0] write_addr;

  assign next_base  = (write_base_q == CHAN_LAST_BASE) ? '0 : write_base_q + CHAN_AW'(CHAN_BEATS);
  assign beat_base  = packet_done ? next_base : write_base_q;
  assign write_addr = beat_base + CHAN_AW'(beat_q.beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_base_q <= '0;
    else if (packet_done) write_base_q <= next_base;
  end

  // channel port
  // The RAM read register is the port register, so a word is read only when the port is
  // empty or its beat is taken. Beats are readable from the edge of the done event because
  // every beat was written at the latest in that cycle.
  logic [CHAN_COUNT_W-1:0] chan_ready_q;
  logic [CHAN_AW-1:0] read_addr_q;
  logic [CHAN_BEAT_W-1:0] read_beat_q;
  logic chan_read;
  logic chan_beat;
  logic chan_arrival;

  assign chan_arrival = done_valid_i && done_i.kind != TOKEN_REPORT;
  assign chan_read = chan_ready_q != '0 && (!chan_tvalid_o || chan_tready_i);
  assign chan_beat = chan_tvalid_o && chan_tready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_ready_q  <= '0;
      read_addr_q   <= '0;
      read_beat_q   <= '0;
      chan_tvalid_o <= 1'b0;
      chan_tlast_o  <= 1'b0;
    end else begin
      chan_ready_q <= chan_ready_q + (chan_arrival ? CHAN_COUNT_W'(CHAN_BEATS) : '0)
          - CHAN_COUNT_W'(chan_read);

      if (chan_read) begin
        read_addr_q   <= (read_addr_q == CHAN_LAST_ADDR) ? '0 : read_addr_q + 1'b1;
        read_beat_q   <= (read_beat_q == CHAN_LAST_BEAT) ? '0 : read_beat_q + 1'b1;
        chan_tvalid_o <= 1'b1;
        chan_tlast_o  <= read_beat_q == CHAN_LAST_BEAT;
      end else if (chan_tready_i) begin
        chan_tvalid_o <= 1'b0;
      end
    end
  end

  nks_ram_1r1w #(
      .WIDTH(CHAN_DATA_W),
      .DEPTH(CHAN_DEPTH)
  ) u_chan_buffer (
      .clk(clk),
      .wr_en_i(beat_valid_q),
      .wr_addr_i(write_addr),
      .wr_data_i(beat_q.data),
      .rd_en_i(chan_read),
      .rd_addr_i(read_addr_q),
      .rd_data_o(chan_tdata_o)
  );

  // entry squares
  // Poisoned packets carry zero entries, so every H beat is squared without knowing its kind.
  logic square_valid_q;
  logic [LAYER_W-1:0] square_layer_q;
  logic [PART_SQUARE_W-1:0] square_q[PARTS];
  logic h_beat;
  logic [CHAN_BEAT_W-1:0] h_index;

  assign h_beat  = beat_valid_q && beat_q.beat >= CHAN_BEAT_W'(CHAN_HDR_BEATS);
  assign h_index = beat_q.beat - CHAN_BEAT_W'(CHAN_HDR_BEATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) square_valid_q <= 1'b0;
    else square_valid_q <= h_beat;
  end

  // Each part is widened into a signed variable before the square, because one simulator
  // build squared a cast part-select as unsigned.
  logic signed [OUT_W-1:0] part_value[PARTS];
  logic signed [PART_SQUARE_W-1:0] part_wide[PARTS];

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      part_value[part] = beat_q.data[part*OUT_W+:OUT_W];
      part_wide[part]  = {{(PART_SQUARE_W - OUT_W) {part_value[part][OUT_W-1]}}, part_value[part]};
    end
  end

  always_ff @(posedge clk) begin
    if (h_beat) begin
      square_layer_q <= LAYER_W'(h_index >> PAIR_SHIFT);
      for (int part = 0; part < PARTS; part++) begin
        square_q[part] <= part_wide[part] * part_wide[part];
      end
    end
  end

  // entry power
  logic pair_valid_q;
  logic [LAYER_W-1:0] pair_layer_q;
  logic [PAIR_W-1:0] pair_q[CHAN_PER_BEAT];
  logic quad_valid_q;
  logic [LAYER_W-1:0] quad_layer_q;
  logic [QUAD_W-1:0] quad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
      quad_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= square_valid_q;
      quad_valid_q <= pair_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid_q) begin
      pair_layer_q <= square_layer_q;
      for (int entry = 0; entry < CHAN_PER_BEAT; entry++) begin
        pair_q[entry] <= PAIR_W'(square_q[2*entry]) + PAIR_W'(square_q[2*entry+1]);
      end
    end
    if (pair_valid_q) begin
      quad_layer_q <= pair_layer_q;
      quad_q <= QUAD_W'(pair_q[0]) + QUAD_W'(pair_q[1]);
    end
  end

  // job accumulators
  // Each 64-bit sum is kept as a low half and a high half that takes the low half's carry a
  // cycle later. A job's total is therefore the high half plus the pending carry.
  logic  close_valid;
  done_t close;
  logic  close_block;
  logic  close_job;

  assign close_valid = done_valid_q[DONE_STAGES-1];
  assign close = done_q[DONE_STAGES-1];
  assign close_block = close_valid && close.kind == TOKEN_BLOCK;
  assign close_job = close_valid && close.job_last;

  logic [HALF_W-1:0] power_low_q[LAYERS];
  logic [CARRY_W-1:0] power_carry_q[LAYERS];
  logic [HALF_W-1:0] power_high_q[LAYERS];
  logic [HALF_W-1:0] power_high[LAYERS];

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_power
    logic hit;
    logic [HALF_W:0] low_sum;

    assign hit = quad_valid_q && quad_layer_q == LAYER_W'(layer);
    assign low_sum = {1'b0, power_low_q[layer]} + {1'b0, quad_q[HALF_W-1:0]};
    assign power_high[layer] = power_high_q[layer] + HALF_W'(power_carry_q[layer]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        power_low_q[layer]   <= '0;
        power_carry_q[layer] <= '0;
        power_high_q[layer]  <= '0;
      end else if (close_job) begin
        power_low_q[layer]   <= hit ? quad_q[HALF_W-1:0] : '0;
        power_carry_q[layer] <= hit ? CARRY_W'(quad_q[QUAD_W-1:HALF_W]) : '0;
        power_high_q[layer]  <= '0;
      end else begin
        if (hit) power_low_q[layer] <= low_sum[HALF_W-1:0];
        power_carry_q[layer] <= hit ? CARRY_W'(low_sum[HALF_W]) + CARRY_W'(quad_q[QUAD_W-1:HALF_W])
            : '0;
        power_high_q[layer] <= power_high[layer];
      end
    end
  end

  logic active_q;
  logic [TAG_W-1:0] tag_q;
  logic [LAYERS_W-1:0] layers_q;
  logic [BLOCKS_W-1:0] blocks_q;
  logic [SAT_W-1:0] saturated_q;
  logic [FAULT_W-1:0] faults_q;
  logic [HALF_W-1:0] n0_low_q;
  logic n0_carry_q;
  logic [HALF_W-1:0] n0_high_q;

  logic [TAG_W-1:0] tag_total;
  logic [LAYERS_W-1:0] layers_total;
  logic [BLOCKS_W-1:0] blocks_total;
  logic [SAT_W-1:0] saturated_total;
  logic [FAULT_W-1:0] faults_total;
  logic [HALF_W:0] n0_low_sum;
  logic [HALF_W-1:0] n0_high;

  // the first token's tag is the base tag, whether done carries the block's or the job's tag
  assign tag_total = active_q ? tag_q : close.tag;
  assign layers_total = layers_q | close.layers;
  assign blocks_total = blocks_q + BLOCKS_W'(close_block);
  assign saturated_total = saturated_q + SAT_W'(close.saturated);
  assign faults_total = faults_q | close.faults;
  assign n0_low_sum = {1'b0, n0_low_q} + {1'b0, close_block ? close.n0 : '0};
  assign n0_high = n0_high_q + HALF_W'(n0_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      tag_q <= '0;
      layers_q <= '0;
      blocks_q <= '0;
      saturated_q <= '0;
      faults_q <= '0;
      n0_low_q <= '0;
      n0_carry_q <= 1'b0;
      n0_high_q <= '0;
    end else begin
      n0_carry_q <= 1'b0;
      n0_high_q  <= n0_high;
      if (close_job) begin
        active_q <= 1'b0;
        tag_q <= '0;
        layers_q <= '0;
        blocks_q <= '0;
        saturated_q <= '0;
        faults_q <= '0;
        n0_low_q <= '0;
        n0_high_q <= '0;
      end else if (close_valid) begin
        active_q <= 1'b1;
        tag_q <= tag_total;
        layers_q <= layers_total;
        blocks_q <= blocks_total;
        saturated_q <= saturated_total;
        faults_q <= faults_total;
        n0_low_q <= n0_low_sum[HALF_W-1:0];
        n0_carry_q <= n0_low_sum[HALF_W];
      end
    end
  end

  // report row
  // The N0 sum's last carry is added in the write stage, one cycle after the row is taken.
  logic row_valid_q;
  report_row_t row_q;
  logic row_carry_q;
  report_row_t row;
  report_row_t row_write;

  always_comb begin
    row = '0;
    row[0][RP_TAG_LSB+:TAG_W] = tag_total;
    row[0][RP_LAYERS_LSB+:LAYERS_W] = faults_total[FAULT_HEADER] ? '0 : layers_total;
    row[0][RP_BLOCKS_LSB+:BLOCKS_W] = blocks_total;
    row[0][RP_SAT_LSB+:SAT_W] = saturated_total;
    row[0][RP_FAULT_LSB+:FAULT_W] = faults_total;
    row[1] = {n0_high, n0_low_sum[HALF_W-1:0]};
    for (int layer = 0; layer < LAYERS; layer++) begin
      row[2+layer] = {power_high[layer], power_low_q[layer]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_valid_q <= 1'b0;
    else row_valid_q <= close_job;
  end

  always_ff @(posedge clk) begin
    if (close_job) begin
      row_q <= row;
      row_carry_q <= n0_low_sum[HALF_W];
    end
  end

  always_comb begin
    row_write = row_q;
    row_write[1][REP_DATA_W-1:HALF_W] = row_q[1][REP_DATA_W-1:HALF_W] + HALF_W'(row_carry_q);
  end

  assign job_written_o = row_valid_q;

  // report buffer and port
  logic [REP_AW-1:0] rep_write_q;
  logic [REP_AW-1:0] rep_read_q;
  logic [REPORT_W-1:0] rep_ready_q;
  logic [REP_BEAT_W-1:0] rep_beat_q;
  logic rep_last;
  logic rep_start;
  logic rep_beat;
  report_row_t rep_row;

  assign rep_last  = rep_beat_q == REP_LAST_BEAT;
  assign rep_beat  = rep_tvalid_o && rep_tready_i;
  assign rep_start = rep_ready_q != '0 && (!rep_tvalid_o || (rep_tready_i && rep_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_write_q  <= '0;
      rep_read_q   <= '0;
      rep_ready_q  <= '0;
      rep_beat_q   <= '0;
      rep_tvalid_o <= 1'b0;
    end else begin
      rep_ready_q <= rep_ready_q + REPORT_W'(row_valid_q) - REPORT_W'(rep_start);
      if (row_valid_q) rep_write_q <= rep_write_q + 1'b1;

      if (rep_start) begin
        rep_read_q   <= rep_read_q + 1'b1;
        rep_beat_q   <= '0;
        rep_tvalid_o <= 1'b1;
      end else if (rep_beat) begin
        if (rep_last) rep_tvalid_o <= 1'b0;
        else rep_beat_q <= rep_beat_q + 1'b1;
      end
    end
  end

  // eight rows stay in flops in both builds
  nks_ram_1r1w #(
      .WIDTH(REP_ROW_W),
      .DEPTH(REPORT_DEPTH)
  ) u_rep_buffer (
      .clk(clk),
      .wr_en_i(row_valid_q),
      .wr_addr_i(rep_write_q),
      .wr_data_i(row_write),
      .rd_en_i(rep_start),
      .rd_addr_i(rep_read_q),
      .rd_data_o(rep_row)
  );

  // the row is padded to the beat counter's range, so no read passes its end
  report_padded_t rep_padded;

  assign rep_padded  = report_padded_t'(rep_row);
  assign rep_tdata_o = rep_padded[rep_beat_q];
  assign rep_tlast_o = rep_last;

  // credits
  logic chan_credit_q;
  logic report_credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_credit_q   <= 1'b0;
      report_credit_q <= 1'b0;
    end else begin
      chan_credit_q   <= chan_beat && chan_tlast_o;
      report_credit_q <= rep_beat && rep_last;
    end
  end

  assign chan_credit_o   = chan_credit_q;
  assign report_credit_o = report_credit_q;

  // activity
  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else if (done_valid_i) open_q <= beat_valid_i;
    else if (beat_valid_i) open_q <= 1'b1;
  end

  assign busy_o = open_q || beat_valid_q || |done_valid_q || square_valid_q || pair_valid_q
      || quad_valid_q || active_q || row_valid_q || chan_ready_q != '0 || chan_tvalid_o
      || rep_ready_q != '0 || rep_tvalid_o || chan_credit_q || report_credit_q;

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  if ((1 << REP_AW) != REPORT_DEPTH) begin : g_report_depth_check
    $error("the report buffer depth must be a power of two");
  end

  if ((ANTENNAS % CHAN_PER_BEAT) != 0 || (1 << PAIR_SHIFT) * CHAN_PER_BEAT != ANTENNAS)
  begin : g_antenna_check
    $error("H beats of one layer must be a power of two");
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !chan_tvalid_o && !rep_tvalid_o);

  // ports hold their beat until it is accepted
  logic [CHAN_DATA_W:0] chan_word;
  logic [REP_DATA_W:0] rep_word;
  logic chan_stall;
  logic rep_stall;

  assign chan_word  = {chan_tdata_o, chan_tlast_o};
  assign rep_word   = {rep_tdata_o, rep_tlast_o};
  assign chan_stall = chan_tvalid_o && !chan_tready_i;
  assign rep_stall  = rep_tvalid_o && !rep_tready_i;

  chan_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    chan_stall |=> chan_tvalid_o);

  chan_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) chan_stall |=> $stable(
      chan_word
  ));

  rep_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) rep_stall |=> rep_tvalid_o);

  rep_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) rep_stall |=> $stable(
      rep_word
  ));

  // every beat of a packet once before its done, none for a report-only token
  logic [CHAN_BEATS-1:0] seen_q;
  logic [CHAN_BEATS-1:0] seen_before;

  assign seen_before = done_valid_i ? '0 : seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_q <= '0;
    else seen_q <= seen_before | (beat_valid_i ? CHAN_BEATS'(1) << beat_i.beat : '0);
  end

  beat_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat_valid_i |-> 32'(beat_i.beat) < CHAN_BEATS);

  beat_once :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat_valid_i |-> !seen_before[beat_i.beat]);

  packet_whole_at_done :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    done_valid_i && done_i.kind != TOKEN_REPORT |-> &seen_q);

  report_token_without_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    done_valid_i && done_i.kind == TOKEN_REPORT |-> seen_q == '0 && done_i.job_last);

  done_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    done_valid_i |-> done_i.kind inside {TOKEN_BLOCK, TOKEN_POISON, TOKEN_REPORT});

  // no write into a slot whose packet has not been read out
  localparam int CHAN_SLOT_W = $clog2(CHAN_CREDITS);

  logic [CHAN_CREDITS-1:0] slot_full_q;
  logic [CHAN_SLOT_W-1:0] write_slot_q;
  logic [CHAN_SLOT_W-1:0] read_slot_q;
  logic [CHAN_SLOT_W-1:0] beat_slot;
  logic slot_read;

  assign beat_slot = packet_done ? ((write_slot_q == CHAN_SLOT_W'(CHAN_CREDITS - 1)) ? '0
      : write_slot_q + 1'b1) : write_slot_q;
  assign slot_read = chan_read && read_beat_q == CHAN_LAST_BEAT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q  <= '0;
      write_slot_q <= '0;
      read_slot_q  <= '0;
    end else begin
      if (packet_done) begin
        slot_full_q[write_slot_q] <= 1'b1;
        write_slot_q <= (write_slot_q == CHAN_SLOT_W'(CHAN_CREDITS - 1)) ? '0 : write_slot_q + 1'b1;
      end
      if (slot_read) begin
        slot_full_q[read_slot_q] <= 1'b0;
        read_slot_q <= (read_slot_q == CHAN_SLOT_W'(CHAN_CREDITS - 1)) ? '0 : read_slot_q + 1'b1;
      end
    end
  end

  write_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat_valid_q |-> !slot_full_q[beat_slot]);

  slot_base_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    32'(write_base_q) == 32'(write_slot_q) * CHAN_BEATS);

  // buffered packets and reports never exceed the credits that admission hands out
  logic [CREDIT_W:0] packets_q;
  logic [REPORT_W:0] reports_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packets_q <= '0;
      reports_q <= '0;
    end else begin
      packets_q <= packets_q + (CREDIT_W + 1)'(packet_done)
          - (CREDIT_W + 1)'(chan_beat && chan_tlast_o);
      reports_q <= reports_q + (REPORT_W + 1)'(row_valid_q) - (REPORT_W + 1)'(rep_beat && rep_last);
    end
  end

  packets_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    32'(packets_q) <= CHAN_CREDITS);

  reports_within_entries :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    32'(reports_q) <= REPORT_DEPTH);

  chan_credit_only_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    chan_beat && chan_tlast_o |-> packets_q != '0);

  report_credit_only_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    rep_beat && rep_last |-> reports_q != '0);

  chan_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    32'(chan_ready_q) <= CHAN_DEPTH);

  // the flag is sampled in the body as well, because an event-driven simulator
  // does not disable the attempt at the first edge after reset
  report_only_at_job_last :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) checks_on_q && job_written_o |-> $past(
      close_valid && close.job_last
  ));

  chan_credit_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) checks_on_q |-> chan_credit_o == $past(
      chan_beat && chan_tlast_o
  ));

  report_credit_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) checks_on_q |-> report_credit_o == $past(
      rep_beat && rep_last
  ));

  // every token of a job carries the job's layers
  logic layers_open_q;
  logic [LAYERS_W-1:0] layers_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layers_open_q <= 1'b0;
      layers_seen_q <= '0;
    end else if (done_valid_i) begin
      layers_open_q <= !done_i.job_last;
      layers_seen_q <= done_i.layers;
    end
  end

  job_layers_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    done_valid_i && layers_open_q |-> done_i.layers == layers_seen_q);

`endif

endmodule
