module nks_dmrs_job
  import nks_dmrs_pkg::*;
#(
    parameter type job_t   = nks_dmrs_job_t,
    parameter type cinit_t = nks_dmrs_cinit_t
) (
    input logic clk,
    input logic rst_n,

    input logic enable_i,

    input  logic                  job_tvalid_i,
    input  logic [JOB_DATA_W-1:0] job_tdata_i,
    input  logic                  job_tlast_i,
    output logic                  job_tready_o,

    output job_t   [JOB_DEPTH-1:0] queue_job_o,
    output cinit_t [JOB_DEPTH-1:0] queue_cinit_o,
    output logic   [JOB_DEPTH-1:0] queue_valid_o,
    output logic   [JOB_DEPTH-1:0] queue_cinit_ready_o,

    input logic pop_i,

    output logic [QUEUE_W-1:0] queued_o,
    output logic               header_error_o,
    output logic               busy_o
);

  localparam int SYMBOLS_PER_SLOT = 14;
  localparam int FACTOR_W = 12;
  localparam int PRODUCT_W = GOLD_W - NID_W - 1;
  localparam int GROUP_IDX_W = $clog2(GROUPS);
  localparam int SLOT_IDX_W = $clog2(JOB_DEPTH);
  localparam int USED_W = $clog2(GROUPS + 1);
  localparam int PRODUCTS_W = 8;
  localparam int DOF_CALC_W = 7;
  localparam int N0_INDEX_MAX = 96;

  typedef logic [JOB_DATA_W-1:0] beat_t;
  typedef logic [FACTOR_W-1:0] factor_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  // beat framing
  logic live_q;
  logic [JOB_BEAT_W-1:0] beat_q;
  logic discard_q;
  logic accept;
  logic take;
  logic last_beat;
  logic packet_end;
  logic tlast_fault;
  logic push;
  logic [QUEUE_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign job_tready_o = live_q && enable_i && count_q != QUEUE_W'(JOB_DEPTH);
  assign accept = job_tvalid_i && job_tready_o;
  assign take = accept && !discard_q;
  assign last_beat = beat_q == JOB_BEAT_W'(JOB_BEATS - 1);
  assign packet_end = take && (job_tlast_i || last_beat);
  assign tlast_fault = job_tlast_i != last_beat;
  assign push = packet_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      discard_q <= 1'b0;
    end else if (accept) begin
      if (discard_q) begin
        if (job_tlast_i) discard_q <= 1'b0;
      end else begin
        beat_q <= packet_end ? '0 : beat_q + 1'b1;
        if (last_beat && !job_tlast_i) discard_q <= 1'b1;
      end
    end
  end

  // header beats
  beat_t [JOB_BEATS-2:0] beat_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_data_q <= '0;
    end else begin
      for (int b = 0; b < JOB_BEATS - 1; b++) begin
        if (take && beat_q == JOB_BEAT_W'(b)) beat_data_q[b] <= job_tdata_i;
      end
    end
  end

  // A packet cut short by TLAST reads its missing beats as zero. Only the
  // queued fields pass through here, the checks below read the registers.
  beat_t [JOB_BEATS-1:0] packet;

  always_comb begin
    for (int b = 0; b < JOB_BEATS - 1; b++) begin
      if (beat_q == JOB_BEAT_W'(b)) packet[b] = job_tdata_i;
      else if (beat_q > JOB_BEAT_W'(b)) packet[b] = beat_data_q[b];
      else packet[b] = '0;
    end
    packet[JOB_BEATS-1] = last_beat ? job_tdata_i : '0;
  end

  // header decode
  // The checks run on the registered beats 0 and 1, which a good packet has
  // held for three cycles when its last beat arrives. A packet that ends
  // earlier is refused by its TLAST, so its derived fields are left stale.
  beat_t head0;
  beat_t head1;
  logic [LAYERS_W-1:0] layers;
  logic [ANT_W-1:0] antennas;
  logic type2;
  logic double_symbol;
  logic [CDM_W-1:0] cdm_groups;
  logic [LAYERS-1:0][PORT_W-1:0] ports;
  logic [LAYERS-1:0] layer_live;

  assign head0 = beat_data_q[0];
  assign head1 = beat_data_q[1];
  assign layers = head0[JH_LAYERS_LSB+:LAYERS_W];
  assign antennas = head0[JH_ANT_LSB+:ANT_W];
  assign type2 = head0[JH_TYPE_BIT];
  assign double_symbol = head0[JH_DOUBLE_BIT];
  assign cdm_groups = head0[JH_CDM_LSB+:CDM_W];

  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      ports[l] = head1[JH_PORT_LSB+PORT_W*l+:PORT_W];
      layer_live[l] = LAYERS_W'(l) < layers;
    end
  end

  logic range_bad;
  logic [LAYERS-1:0] port_bad;
  logic [LAYERS-1:0][GROUP_W-1:0] layer_group;
  logic [LAYERS-1:0] layer_wf;
  logic [LAYERS-1:0] layer_wt;
  logic [GROUPS-1:0] group_used;
  factor_t first_factor;

  always_comb begin
    logic [CRB_W-1:0] start;
    logic [BLOCKS_W-1:0] count;
    logic [SLOT_W-1:0] slot;
    logic [SYMBOL_W-1:0] symbol;
    start = head1[JH_START_LSB+:CRB_W];
    count = head1[JH_COUNT_LSB+:BLOCKS_W];
    slot = head1[JH_SLOT_LSB+:SLOT_W];
    symbol = head1[JH_SYMBOL_LSB+:SYMBOL_W];

    range_bad = layers == '0 || layers > LAYERS_W'(LAYERS)
        || antennas == '0 || antennas > ANT_W'(ANTENNAS)
        || cdm_groups == '0 || (cdm_groups == CDM_W'(GROUPS) && !type2)
        || head0[JH_N0_MODE_LSB+:N0_MODE_W] == N0_MODE_W'(3)
        || start > CRB_W'(CRB_LAST) || count == '0 || count > BLOCKS_W'(BLOCKS_MAX)
        || (CRB_W + 1)'(start) + (CRB_W + 1)'(count) > (CRB_W + 1)'(CRB_END)
        || slot > SLOT_W'(SLOT_MAX) || symbol > SYMBOL_W'(SYMBOL_MAX)
        || (double_symbol && symbol > SYMBOL_W'(SYMBOL_MAX - 1));

    first_factor = factor_t'(slot) * factor_t'(SYMBOLS_PER_SLOT) + factor_t'(symbol) + 1'b1;
  end

  always_comb begin
    logic [PORT_W-1:0] port;
    logic [PORT_W-1:0] in_half;
    group_used = '0;
    for (int l = 0; l < LAYERS; l++) begin
      port = ports[l];
      in_half = port >= PORT_W'(TYPE2_PORTS / 2) ? port - PORT_W'(TYPE2_PORTS / 2) : port;
      layer_group[l] = type2 ? GROUP_W'(in_half >> 1) : GROUP_W'(port[1]);
      layer_wt[l] = port >= (type2 ? PORT_W'(TYPE2_PORTS / 2) : PORT_W'(TYPE1_PORTS / 2));
      layer_wf[l] = port[0];

      port_bad[l] = layer_live[l] && (port > (type2 ? PORT_W'(TYPE2_PORTS - 1) : PORT_W'(TYPE1_PORTS - 1))
          || (!double_symbol && layer_wt[l]) || CDM_W'(layer_group[l]) >= cdm_groups);
      for (int other = 0; other < l; other++) begin
        if (layer_live[l] && ports[other] == port) port_bad[l] = 1'b1;
      end

      for (int g = 0; g < GROUPS; g++) begin
        if (layer_live[l] && layer_group[l] == GROUP_W'(g)) group_used[g] = 1'b1;
      end
    end
  end

  // checks and derived fields, first stage
  logic check_fault_q;
  logic [LAYERS-1:0][GROUP_W-1:0] check_group_q;
  logic [LAYERS-1:0] check_wf_q;
  logic [LAYERS-1:0] check_wt_q;
  logic [GROUPS-1:0] check_used_q;
  logic [ELEMENTS_W-1:0] check_elements_q;
  logic [LAYERS_W-1:0] check_layers_q;
  logic [ANT_W-1:0] check_antennas_q;
  logic [H_SCALE_W-1:0] check_h_scale_q;
  factor_t check_factor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_fault_q <= 1'b0;
      check_group_q <= '0;
      check_wf_q <= '0;
      check_wt_q <= '0;
      check_used_q <= '0;
      check_elements_q <= '0;
      check_layers_q <= '0;
      check_antennas_q <= '0;
      check_h_scale_q <= '0;
      check_factor_q <= '0;
    end else begin
      check_fault_q <= range_bad || port_bad != '0;
      check_group_q <= layer_group;
      check_wf_q <= layer_wf;
      check_wt_q <= layer_wt;
      check_used_q <= group_used;
      check_elements_q <= type2 ? ELEMENTS_W'(4) << double_symbol : ELEMENTS_W'(6) << double_symbol;
      check_layers_q <= layers;
      check_antennas_q <= antennas;
      check_h_scale_q <= nks_dmrs_tables_pkg::H_SCALE[{type2, double_symbol, cdm_groups}];
      check_factor_q <= first_factor;
    end
  end

  // derived fields, second stage
  logic [USED_W-1:0] used_count;
  logic [PRODUCTS_W-1:0] elements_antennas;
  logic [DOF_W-1:0] dof;
  logic [N0_SCALE_W-1:0] n0_scale;

  always_comb begin
    used_count = '0;
    for (int g = 0; g < GROUPS; g++) used_count += USED_W'(check_used_q[g]);
    elements_antennas = PRODUCTS_W'(check_elements_q) * PRODUCTS_W'(check_antennas_q);
    dof = DOF_W'(DOF_CALC_W'(check_elements_q) * DOF_CALC_W'(used_count) - DOF_CALC_W'(check_layers_q));

    n0_scale = '0;
    for (int v = 0; v <= N0_INDEX_MAX; v++) begin
      if (elements_antennas == PRODUCTS_W'(v)) n0_scale = nks_dmrs_tables_pkg::N0_SCALE[v];
    end
  end

  logic derive_fault_q;
  logic [LAYERS-1:0][GROUP_W-1:0] derive_group_q;
  logic [LAYERS-1:0] derive_wf_q;
  logic [LAYERS-1:0] derive_wt_q;
  logic [GROUPS-1:0] derive_used_q;
  logic [ELEMENTS_W-1:0] derive_elements_q;
  logic [DOF_W-1:0] derive_dof_q;
  logic [H_SCALE_W-1:0] derive_h_scale_q;
  logic [N0_SCALE_W-1:0] derive_n0_scale_q;
  factor_t derive_factor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derive_fault_q <= 1'b0;
      derive_group_q <= '0;
      derive_wf_q <= '0;
      derive_wt_q <= '0;
      derive_used_q <= '0;
      derive_elements_q <= '0;
      derive_dof_q <= '0;
      derive_h_scale_q <= '0;
      derive_n0_scale_q <= '0;
      derive_factor_q <= '0;
    end else begin
      derive_fault_q <= check_fault_q;
      derive_group_q <= check_group_q;
      derive_wf_q <= check_wf_q;
      derive_wt_q <= check_wt_q;
      derive_used_q <= check_used_q;
      derive_elements_q <= check_elements_q;
      derive_dof_q <= dof;
      derive_h_scale_q <= check_h_scale_q;
      derive_n0_scale_q <= n0_scale;
      derive_factor_q <= check_factor_q;
    end
  end

  // job as queued
  job_t incoming;
  logic incoming_fault;

  assign incoming_fault = derive_fault_q || tlast_fault;

  always_comb begin
    incoming = '0;
    incoming.tag = packet[0][JH_TAG_LSB+:TAG_W];
    incoming.header_fault = incoming_fault;
    incoming.layers = packet[0][JH_LAYERS_LSB+:LAYERS_W];
    incoming.antennas = packet[0][JH_ANT_LSB+:ANT_W];
    incoming.type2 = packet[0][JH_TYPE_BIT];
    incoming.double_symbol = packet[0][JH_DOUBLE_BIT];
    incoming.cdm_groups = packet[0][JH_CDM_LSB+:CDM_W];
    incoming.smoothing = packet[0][JH_SMOOTH_BIT];
    incoming.n0_mode = packet[0][JH_N0_MODE_LSB+:N0_MODE_W];
    incoming.start = packet[1][JH_START_LSB+:CRB_W];
    incoming.count = packet[1][JH_COUNT_LSB+:BLOCKS_W];
    incoming.job_n0 = packet[3][N0_W-1:0];
    incoming.layer_group = derive_group_q;
    incoming.layer_wf = derive_wf_q;
    incoming.layer_wt = derive_wt_q;
    incoming.group_used = derive_used_q;
    incoming.elements = derive_elements_q;
    incoming.dof = derive_dof_q;
    incoming.h_scale = derive_h_scale_q;
    incoming.n0_scale = derive_n0_scale_q;
    incoming.carry.mods = packet[0][JH_MOD_LSB+:MOD_W];
    incoming.carry.k = packet[0][JH_K_LSB+:K_W];
    incoming.carry.prune = packet[0][JH_PRUNE_LSB+:PRUNE_W];
    incoming.carry.mmse = packet[0][JH_MMSE_BIT];
    incoming.carry.sort = packet[0][JH_SORT_BIT];
    incoming.carry.clip = packet[0][JH_CLIP_LSB+:CLIP_W];
    incoming.carry.alphas = packet[4][ALPHAS_W-1:0];
  end

  assign header_error_o = push && incoming_fault;

  // queue, entry 0 the oldest
  job_t [JOB_DEPTH-1:0] job_q;
  factor_t [JOB_DEPTH-1:0] factor_q;
  logic [JOB_DEPTH-1:0][GROUPS-1:0][NID_W-1:0] nid_q;
  logic [JOB_DEPTH-1:0][GROUPS-1:0] scid_q;
  logic [JOB_DEPTH-1:0][GROUPS-1:0] lambda_q;
  cinit_t [JOB_DEPTH-1:0] cinit_q;
  logic [JOB_DEPTH-1:0] valid_q;
  logic [JOB_DEPTH-1:0][GROUPS-1:0] issued_q;
  logic [JOB_DEPTH-1:0][GROUPS-1:0] done_q;

  // c_init issue, one group a cycle, oldest entry first
  logic issue;
  logic [SLOT_IDX_W-1:0] issue_entry;
  logic [GROUP_IDX_W-1:0] issue_group;
  factor_t issue_factor;
  logic [NID_W-1:0] issue_nid;
  logic issue_scid;
  logic issue_lambda;

  always_comb begin
    issue = 1'b0;
    issue_entry = '0;
    issue_group = '0;
    issue_factor = '0;
    issue_nid = '0;
    issue_scid = 1'b0;
    issue_lambda = 1'b0;
    for (int e = JOB_DEPTH - 1; e >= 0; e--) begin
      for (int g = GROUPS - 1; g >= 0; g--) begin
        if (valid_q[e] && !issued_q[e][g]) begin
          issue = 1'b1;
          issue_entry = SLOT_IDX_W'(e);
          issue_group = GROUP_IDX_W'(g);
          issue_factor = factor_q[e];
          issue_nid = nid_q[e][g];
          issue_scid = scid_q[e][g];
          issue_lambda = lambda_q[e][g];
        end
      end
    end
  end

  // c_init pipeline
  // An operation follows its entry down the queue, and is dropped when the
  // entry is popped before the result lands.
  logic mul_valid_q;
  logic [SLOT_IDX_W-1:0] mul_entry_q;
  logic [GROUP_IDX_W-1:0] mul_group_q;
  factor_t mul_factor_q;
  product_t mul_odd_q;
  logic mul_lambda_q;
  logic [NID_W:0] mul_low_q;

  logic sum_valid_q;
  logic [SLOT_IDX_W-1:0] sum_entry_q;
  logic [GROUP_IDX_W-1:0] sum_group_q;
  product_t sum_product_q;
  product_t sum_odd_q;
  logic sum_lambda_q;
  logic [NID_W:0] sum_low_q;

  logic [SLOT_IDX_W-1:0] issue_after_pop;
  logic [SLOT_IDX_W-1:0] mul_after_pop;

  assign issue_after_pop = issue_entry - SLOT_IDX_W'(pop_i);
  assign mul_after_pop   = mul_entry_q - SLOT_IDX_W'(pop_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= 1'b0;
      mul_entry_q <= '0;
      mul_group_q <= '0;
      mul_factor_q <= '0;
      mul_odd_q <= '0;
      mul_lambda_q <= 1'b0;
      mul_low_q <= '0;
      sum_valid_q <= 1'b0;
      sum_entry_q <= '0;
      sum_group_q <= '0;
      sum_product_q <= '0;
      sum_odd_q <= '0;
      sum_lambda_q <= 1'b0;
      sum_low_q <= '0;
    end else begin
      mul_valid_q <= issue && !(pop_i && issue_entry == '0);
      sum_valid_q <= mul_valid_q && !(pop_i && mul_entry_q == '0);
      if (issue) begin
        mul_entry_q <= issue_after_pop;
        mul_group_q <= issue_group;
        mul_factor_q <= issue_factor;
        mul_odd_q <= {issue_nid[PRODUCT_W-2:0], 1'b1};
        mul_lambda_q <= issue_lambda;
        mul_low_q <= {issue_nid, issue_scid};
      end
      if (mul_valid_q) begin
        sum_entry_q <= mul_after_pop;
        sum_group_q <= mul_group_q;
        sum_product_q <= product_t'(mul_factor_q) * mul_odd_q;
        sum_odd_q <= mul_odd_q;
        sum_lambda_q <= mul_lambda_q;
        sum_low_q <= mul_low_q;
      end
    end
  end

  // The second symbol's factor is one larger, so its product adds the odd term once more.
  product_t first_high;
  product_t second_high;

  assign first_high  = sum_product_q + PRODUCT_W'(sum_lambda_q);
  assign second_high = first_high + sum_odd_q;

  // queue update
  job_t [JOB_DEPTH-1:0] job_next;
  factor_t [JOB_DEPTH-1:0] factor_next;
  logic [JOB_DEPTH-1:0][GROUPS-1:0][NID_W-1:0] nid_next;
  logic [JOB_DEPTH-1:0][GROUPS-1:0] scid_next;
  logic [JOB_DEPTH-1:0][GROUPS-1:0] lambda_next;
  cinit_t [JOB_DEPTH-1:0] cinit_next;
  logic [JOB_DEPTH-1:0] valid_next;
  logic [JOB_DEPTH-1:0][GROUPS-1:0] issued_next;
  logic [JOB_DEPTH-1:0][GROUPS-1:0] done_next;

  always_comb begin
    job_next = job_q;
    factor_next = factor_q;
    nid_next = nid_q;
    scid_next = scid_q;
    lambda_next = lambda_q;
    cinit_next = cinit_q;
    valid_next = valid_q;
    issued_next = issued_q;
    done_next = done_q;

    for (int e = 0; e < JOB_DEPTH; e++) begin
      if (push && count_q == QUEUE_W'(e)) begin
        job_next[e] = incoming;
        factor_next[e] = derive_factor_q;
        for (int g = 0; g < GROUPS; g++) begin
          nid_next[e][g] = packet[2][JH_NID_LSB+NID_W*g+:NID_W];
          scid_next[e][g] = packet[2][JH_SCID_LSB+g];
          lambda_next[e][g] = packet[2][JH_LAMBDA_LSB+g];
        end
        valid_next[e]  = 1'b1;
        issued_next[e] = '0;
        done_next[e]   = '0;
      end
    end

    for (int e = 0; e < JOB_DEPTH; e++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (issue && issue_entry == SLOT_IDX_W'(e) && issue_group == GROUP_IDX_W'(g)) begin
          issued_next[e][g] = 1'b1;
        end
        if (sum_valid_q && sum_entry_q == SLOT_IDX_W'(e) && sum_group_q == GROUP_IDX_W'(g)) begin
          done_next[e][g] = 1'b1;
          cinit_next[e][g][0] = {first_high, sum_low_q};
          cinit_next[e][g][1] = {second_high, sum_low_q};
        end
      end
    end

    if (pop_i) begin
      for (int e = 0; e < JOB_DEPTH - 1; e++) begin
        job_next[e] = job_next[e+1];
        factor_next[e] = factor_next[e+1];
        nid_next[e] = nid_next[e+1];
        scid_next[e] = scid_next[e+1];
        lambda_next[e] = lambda_next[e+1];
        cinit_next[e] = cinit_next[e+1];
        valid_next[e] = valid_next[e+1];
        issued_next[e] = issued_next[e+1];
        done_next[e] = done_next[e+1];
      end
      valid_next[JOB_DEPTH-1]  = 1'b0;
      issued_next[JOB_DEPTH-1] = '0;
      done_next[JOB_DEPTH-1]   = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      valid_q  <= '0;
      issued_q <= '0;
      done_q   <= '0;
    end else begin
      count_q  <= count_q + QUEUE_W'(push) - QUEUE_W'(pop_i);
      valid_q  <= valid_next;
      issued_q <= issued_next;
      done_q   <= done_next;
    end
  end

  // Entries are reset so that a job refused early leaves no unknown field.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
      factor_q <= '0;
      nid_q <= '0;
      scid_q <= '0;
      lambda_q <= '0;
      cinit_q <= '0;
    end else begin
      job_q <= job_next;
      factor_q <= factor_next;
      nid_q <= nid_next;
      scid_q <= scid_next;
      lambda_q <= lambda_next;
      cinit_q <= cinit_next;
    end
  end

  always_comb begin
    for (int e = 0; e < JOB_DEPTH; e++) queue_cinit_ready_o[e] = valid_q[e] && done_q[e] == '1;
  end

  assign queue_job_o = job_q;
  assign queue_cinit_o = cinit_q;
  assign queue_valid_o = valid_q;
  assign queued_o = count_q;
  assign busy_o = beat_q != '0 || count_q != '0;

  // reserved bits, and fields that are read from the other copy of their beat
  logic unused_bits;
  assign unused_bits = ^{packet[JOB_BEATS-2:0], head1, head0};

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !job_tready_o);

  ready_low_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    count_q == QUEUE_W'(JOB_DEPTH) |-> !job_tready_o);

  ready_low_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) !enable_i |-> !job_tready_o);

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    push |-> count_q < QUEUE_W'(JOB_DEPTH));

  queue_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    count_q <= QUEUE_W'(JOB_DEPTH));

  pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) pop_i |-> valid_q[0]);

  valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    valid_q == JOB_DEPTH'((1 << count_q) - 1));

  done_only_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) (done_q & ~issued_q) == '0);

  queued_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    push && !pop_i |=> valid_q[SLOT_IDX_W'(count_q-1'b1)]);

  no_beat_count_past_end :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat_q < JOB_BEAT_W'(JOB_BEATS));

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) !$isunknown(
      {
        job_tready_o,
        queue_job_o,
        queue_cinit_o,
        queue_valid_o,
        queue_cinit_ready_o,
        queued_o,
        header_error_o,
        busy_o
      }
  ));

`endif

endmodule
