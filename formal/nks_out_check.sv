module nks_out_check
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic write_request,
    input logic [LLR_DATA_W-1:0] write_data,
    input logic [LLR_USER_W-1:0] write_user,
    input logic write_bound,
    input logic [SLOT_W-1:0] write_slot,

    input logic llr_tready
);

  localparam int COUNT_W = VID_W + 1;
  localparam logic [COUNT_W-1:0] DEPTH = COUNT_W'(OUT_DEPTH);
  localparam int OCCUPANCY_W = $clog2(OUT_DEPTH + 2);

  // start in reset
  logic initial_q = 1'b1;

  always_ff @(posedge clk) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  // beat counts
  logic [COUNT_W-1:0] written_q;
  logic [COUNT_W-1:0] presented_q;
  logic [COUNT_W-1:0] accepted_q;
  logic [COUNT_W-1:0] credited_q;
  logic valid_q;
  logic taken_q;
  logic ready_q;
  logic waiting_q;
  logic running_q;

  nks_beat_t beat;
  logic llr_tvalid;
  logic [LLR_DATA_W-1:0] llr_tdata;
  logic [LLR_USER_W-1:0] llr_tuser;
  logic llr_tlast;
  logic credit;
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  logic taken;
  logic presented;
  logic waiting;
  logic [COUNT_W-1:0] port_sequence;
  logic [COUNT_W-1:0] read_count;

  assign taken = llr_tvalid && llr_tready;
  assign presented = llr_tvalid && (!valid_q || taken_q);
  assign read_count = presented_q + COUNT_W'(presented);
  assign waiting = written_q != read_count;
  assign port_sequence = presented ? presented_q : presented_q - 1'b1;

  // writes arrive in vid order and only against a free credit
  always_comb begin
    beat = '0;
    beat.valid = write_request && (written_q - accepted_q) < DEPTH;
    beat.vid = written_q[VID_W-1:0];
    beat.bound = write_bound;
    beat.slot = write_slot;
    beat.data = write_data;
    beat.user = write_user;
    beat.user[USER_TAG_LSB+:TAG_W] = TAG_W'(written_q);
    beat.last = written_q[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      presented_q <= '0;
      accepted_q <= '0;
      credited_q <= '0;
      valid_q <= 1'b0;
      taken_q <= 1'b0;
      ready_q <= 1'b0;
      waiting_q <= 1'b0;
      running_q <= 1'b0;
    end else begin
      written_q <= written_q + COUNT_W'(beat.valid);
      presented_q <= presented_q + COUNT_W'(presented);
      accepted_q <= accepted_q + COUNT_W'(taken);
      credited_q <= credited_q + COUNT_W'(credit);
      valid_q <= llr_tvalid;
      taken_q <= taken;
      ready_q <= llr_tready;
      waiting_q <= waiting;
      running_q <= 1'b1;
    end
  end

  nks_out u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .beat_i(beat),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata(llr_tdata),
      .llr_tuser(llr_tuser),
      .llr_tlast(llr_tlast),
      .credit_o(credit),
      .release_o(release_valid),
      .release_slot_o(release_slot)
  );

  // entries holding a written beat
  logic [OCCUPANCY_W-1:0] occupancy;

  always_comb begin
    occupancy = '0;
    for (int entry = 0; entry < OUT_DEPTH; entry++) begin
      occupancy = occupancy + OCCUPANCY_W'(u_dut.occupied_q[entry]);
    end
  end

  // held beat
  logic [LLR_DATA_W-1:0] data_q;
  logic [LLR_USER_W-1:0] user_q;
  logic last_q;

  always_ff @(posedge clk) begin
    data_q <= llr_tdata;
    user_q <= llr_tuser;
    last_q <= llr_tlast;
  end

`ifdef NKS_OUT_ORDER
  // beats leave in vid order, once each
  always_comb begin
    if (rst_n && llr_tvalid) begin
      assert (llr_tuser[USER_TAG_LSB+:TAG_W] == TAG_W'(port_sequence));
      assert (llr_tlast == port_sequence[0]);
    end
  end

  always_comb begin
    if (rst_n) assert (written_q - read_count <= DEPTH);
  end

  always_comb begin
    if (rst_n) assert (COUNT_W'(occupancy) == written_q - read_count);
  end

  always_comb begin
    if (rst_n) assert (read_count - accepted_q == COUNT_W'(llr_tvalid));
  end

  // credits
  always_comb begin
    if (rst_n) begin
      assert (written_q - credited_q == COUNT_W'(occupancy) + COUNT_W'(llr_tvalid) + COUNT_W'(credit));
    end
  end

  // a credit returns in the cycle after its beat is taken
  always_comb begin
    if (rst_n) assert (credit == taken_q);
  end

  // a waiting beat is presented once the port is free
  always_comb begin
    if (rst_n && running_q && waiting_q && (ready_q || !valid_q)) assert (presented);
  end

  // occupied entries are exactly the unread writes, and each holds its own beat
  for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_entry
    logic [VID_W-1:0] offset;
    logic [COUNT_W-1:0] expected;
    logic [63:0] word;

    assign offset = VID_W'(entry) - read_count[VID_W-1:0];
    assign expected = read_count + COUNT_W'(offset);
    assign word = u_dut.u_buffer.g_macro.g_row[0].g_column[0].u_macro.memory[entry];

    always_comb begin
      if (rst_n) begin
        assert (u_dut.occupied_q[entry] == (COUNT_W'(offset) < written_q - read_count));
        if (u_dut.occupied_q[entry]) begin
          assert (word[1+USER_TAG_LSB+:TAG_W] == TAG_W'(expected));
          assert (word[0] == expected[0]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) assert (u_dut.read_vid_q == read_count[VID_W-1:0]);
  end

  // slot release
  always_comb begin
    if (rst_n) assert (release_valid == (beat.valid && beat.bound));
    if (rst_n && release_valid) assert (release_slot == beat.slot);
  end
`endif

`ifdef NKS_OUT_HOLD
  // a stalled beat is held
  always_comb begin
    if (rst_n && running_q && valid_q && !taken_q) begin
      assert (llr_tvalid);
      assert (llr_tdata == data_q);
      assert (llr_tuser == user_q);
      assert (llr_tlast == last_q);
    end
  end
`endif

  // nothing offered in reset
  always_comb begin
    if (!rst_n) assert (!llr_tvalid);
  end

endmodule
