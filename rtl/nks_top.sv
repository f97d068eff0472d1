module nks_top #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type adm_t = nks_pkg::nks_adm_t,
    parameter type node_t = nks_pkg::nks_node_t,
    parameter type tok_t = nks_pkg::nks_tok_t,
    parameter type kids_t = nks_pkg::nks_kids_t,
    parameter type slot_t = nks_pkg::nks_slot_t,
    parameter type tab_t = nks_pkg::nks_row_tab_t,
    parameter type beat_t = nks_pkg::nks_beat_t,
    parameter type ann_t = nks_pkg::nks_ann_t
) (
    input logic clk,
    input logic rst_n,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    input  logic        ctx_tvalid,
    output logic        ctx_tready,
    input  logic [63:0] ctx_tdata,
    input  logic        ctx_tlast,

    input  logic         vec_tvalid,
    output logic         vec_tready,
    input  logic [127:0] vec_tdata,
    input  logic [  7:0] vec_tuser,
    input  logic         vec_tlast,

    output logic         llr_tvalid,
    input  logic         llr_tready,
    output logic [255:0] llr_tdata,
    output logic [ 47:0] llr_tuser,
    output logic         llr_tlast,

    output logic irq
);

  localparam int ENGINES = int'(CFG.engines);
  localparam int LANE_W = $clog2(ENGINES);

  adm_t adm;
  slot_t slot[nks_pkg::SLOTS];
  tab_t tab[nks_pkg::SLOTS][nks_pkg::MAX_LEVELS];

  logic credit;
  logic slot_release;
  logic [nks_pkg::SLOT_W-1:0] slot_release_id;

  node_t root;
  tok_t root_tok;
  ann_t root_ann;
  tok_t babai_tok;

  node_t lane_node[ENGINES];
  tok_t lane_tok[ENGINES];
  ann_t lane_ann[ENGINES];

  beat_t beat;

  // registers, contexts and admission
  nks_ctx #(
      .CFG(CFG),
      .adm_t(adm_t),
      .slot_t(slot_t),
      .tab_t(tab_t)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .ctx_tvalid(ctx_tvalid),
      .ctx_tready(ctx_tready),
      .ctx_tdata(ctx_tdata),
      .ctx_tlast(ctx_tlast),
      .vec_tvalid(vec_tvalid),
      .vec_tready(vec_tready),
      .vec_tdata(vec_tdata),
      .vec_tuser(vec_tuser),
      .vec_tlast(vec_tlast),
      .adm_o(adm),
      .slot_o(slot),
      .tab_o(tab),
      .credit_i(credit),
      .release_i(slot_release),
      .release_slot_i(slot_release_id),
      .irq(irq)
  );

  // babai pre-pass
  nks_babai #(
      .CFG(CFG),
      .adm_t(adm_t),
      .slot_t(slot_t),
      .tab_t(tab_t),
      .node_t(node_t),
      .tok_t(tok_t),
      .ann_t(ann_t)
  ) u_babai (
      .clk(clk),
      .rst_n(rst_n),
      .adm_i(adm),
      .slot_i(slot),
      .tab_i(tab),
      .root_o(root),
      .root_tok_o(root_tok),
      .root_ann_o(root_ann),
      .tok_o(babai_tok)
  );

  // search lanes, vector n on lane n mod E
  for (genvar lane = 0; lane < ENGINES; lane++) begin : g_lane
    localparam logic [LANE_W-1:0] LANE_ID = LANE_W'(lane);

    logic  root_here;
    logic  ann_here;
    logic  babai_here;
    node_t lane_root;
    tok_t  lane_root_tok;
    ann_t  lane_root_ann;
    tok_t  lane_babai_tok;

    assign root_here  = root_tok.vid[LANE_W-1:0] == LANE_ID;
    assign ann_here   = root_ann.vid[LANE_W-1:0] == LANE_ID;
    assign babai_here = babai_tok.vid[LANE_W-1:0] == LANE_ID;

    always_comb begin
      lane_root = root;
      lane_root.valid = root.valid && root_here;
      lane_root.first = root.first && root_here;
      lane_root_tok = root_tok;
      lane_root_tok.valid = root_tok.valid && root_here;
      lane_root_ann = root_ann;
      lane_root_ann.valid = root_ann.valid && ann_here;
      lane_babai_tok = babai_tok;
      lane_babai_tok.valid = babai_tok.valid && babai_here;
    end

    nks_lane #(
        .CFG(CFG),
        .node_t(node_t),
        .tok_t(tok_t),
        .kids_t(kids_t),
        .slot_t(slot_t),
        .tab_t(tab_t),
        .ann_t(ann_t)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .slot_i(slot),
        .tab_i(tab),
        .root_i(lane_root),
        .root_tok_i(lane_root_tok),
        .root_ann_i(lane_root_ann),
        .babai_tok_i(lane_babai_tok),
        .node_o(lane_node[lane]),
        .tok_o(lane_tok[lane]),
        .ann_o(lane_ann[lane])
    );
  end

  // llr capture and finalizer
  nks_llr #(
      .CFG(CFG),
      .node_t(node_t),
      .tok_t(tok_t),
      .slot_t(slot_t),
      .beat_t(beat_t),
      .ann_t(ann_t)
  ) u_llr (
      .clk(clk),
      .rst_n(rst_n),
      .node_i(lane_node),
      .tok_i(lane_tok),
      .ann_i(lane_ann),
      .slot_i(slot),
      .beat_o(beat)
  );

  // output buffer and credit return
  nks_out #(
      .CFG(CFG),
      .beat_t(beat_t)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .beat_i(beat),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata(llr_tdata),
      .llr_tuser(llr_tuser),
      .llr_tlast(llr_tlast),
      .credit_o(credit),
      .release_o(slot_release),
      .release_slot_o(slot_release_id)
  );

`ifndef SYNTHESIS

  localparam int IN_FLIGHT_W = nks_pkg::VID_W + 1;
  localparam logic [IN_FLIGHT_W-1:0] CREDITS = IN_FLIGHT_W'(nks_pkg::OUT_DEPTH);
  localparam logic [31:0] LATENCY_LIMIT = 32'd200;

  typedef struct packed {
    logic [nks_pkg::TAG_W-1:0] tag;
    logic last;
  } expect_t;

  if (ENGINES < 2 || (ENGINES & (ENGINES - 1)) != 0 || nks_pkg::OUT_DEPTH % ENGINES != 0)
  begin : g_engines_check
    $error("engines per level must be a power of two of at least 2");
  end

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // scoreboard of admitted vectors
  logic llr_beat;
  logic [nks_pkg::LLR_DATA_W+nks_pkg::LLR_USER_W:0] llr_word;
  logic [IN_FLIGHT_W-1:0] in_flight;
  logic [IN_FLIGHT_W-1:0] buffered;
  logic [nks_pkg::VID_W-1:0] adm_vid;
  logic [nks_pkg::VID_W-1:0] write_vid;
  logic [nks_pkg::VID_W-1:0] read_vid;
  logic [31:0] cycle;
  logic [31:0] adm_cycle[nks_pkg::OUT_DEPTH];
  expect_t expected[nks_pkg::OUT_DEPTH];
  expect_t head;

  assign llr_beat = llr_tvalid && llr_tready;
  assign llr_word = {llr_tdata, llr_tuser, llr_tlast};
  assign head = expected[read_vid];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      buffered <= '0;
      adm_vid <= '0;
      write_vid <= '0;
      read_vid <= '0;
      cycle <= '0;
    end else begin
      cycle <= cycle + 32'd1;
      in_flight <= in_flight + IN_FLIGHT_W'(adm.valid) - IN_FLIGHT_W'(llr_beat);
      buffered <= buffered + IN_FLIGHT_W'(beat.valid) - IN_FLIGHT_W'(llr_beat);
      if (adm.valid) adm_vid <= adm_vid + 1'b1;
      if (beat.valid) write_vid <= write_vid + 1'b1;
      if (llr_beat) read_vid <= read_vid + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (adm.valid) begin
      expected[adm.vid]  <= '{tag: adm.tag, last: adm.last};
      adm_cycle[adm.vid] <= cycle;
    end
  end

  // admission and buffer writes
  admission_in_vid_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    adm.valid |-> adm.vid == adm_vid);

  credits_never_exceeded :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) in_flight <= CREDITS);

  no_admission_without_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    in_flight == CREDITS |-> !adm.valid);

  writes_in_admission_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat.valid |-> beat.vid == write_vid);

  no_write_without_admission :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat.valid |-> buffered < in_flight);

  write_within_latency_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    buffered < in_flight |-> cycle - adm_cycle[write_vid] < LATENCY_LIMIT);

  // output beats
  no_beat_without_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    llr_tvalid |-> buffered != '0);

  beat_in_admission_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    llr_beat |-> llr_tuser[nks_pkg::USER_TAG_LSB+:nks_pkg::TAG_W] == head.tag
        && llr_tlast == head.last);

  logic llr_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) llr_beat_q <= 1'b0;
    else llr_beat_q <= llr_beat;
  end

  credit_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) credit == llr_beat_q);

  llr_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    llr_tvalid && !llr_tready |=> llr_tvalid && $stable(
      llr_word
  ));

  // reset values at the ports
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ctx_tready && !vec_tready && !llr_tvalid && !pready);

`endif

endmodule
