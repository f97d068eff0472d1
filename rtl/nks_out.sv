module nks_out
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter type beat_t = nks_beat_t
) (
    input logic clk,
    input logic rst_n,

    input beat_t beat_i,

    output logic llr_tvalid,
    input logic llr_tready,
    output logic [LLR_DATA_W-1:0] llr_tdata,
    output logic [LLR_USER_W-1:0] llr_tuser,
    output logic llr_tlast,

    output logic credit_o,
    output logic release_o,
    output logic [SLOT_W-1:0] release_slot_o
);

  typedef struct packed {
    logic [LLR_DATA_W-1:0] data;
    logic [LLR_USER_W-1:0] user;
    logic last;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  logic [OUT_DEPTH-1:0] occupied_q;
  logic [VID_W-1:0] read_vid_q;
  logic read;
  entry_t write_entry;
  entry_t read_entry;

  // the port register is the ram output, so a read is issued only when it is free or leaving
  assign read = occupied_q[read_vid_q] && (!llr_tvalid || llr_tready);

  // the credit returns a cycle after its beat, so no path runs from llr_tready into admission
  logic credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q <= '0;
      read_vid_q <= '0;
      llr_tvalid <= 1'b0;
      credit_q   <= 1'b0;
    end else begin
      credit_q <= llr_tvalid && llr_tready;
      for (int entry = 0; entry < OUT_DEPTH; entry++) begin
        if (beat_i.valid && beat_i.vid == VID_W'(entry)) begin
          occupied_q[entry] <= 1'b1;
        end else if (read && read_vid_q == VID_W'(entry)) begin
          occupied_q[entry] <= 1'b0;
        end
      end
      if (read) begin
        read_vid_q <= read_vid_q + 1'b1;
        llr_tvalid <= 1'b1;
      end else if (llr_tready) begin
        llr_tvalid <= 1'b0;
      end
    end
  end

  assign write_entry = '{data: beat_i.data, user: beat_i.user, last: beat_i.last};

  nks_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_buffer (
      .clk(clk),
      .wr_en_i(beat_i.valid),
      .wr_addr_i(beat_i.vid),
      .wr_data_i(write_entry),
      .rd_en_i(read),
      .rd_addr_i(read_vid_q),
      .rd_data_o(read_entry)
  );

  assign llr_tdata = read_entry.data;
  assign llr_tuser = read_entry.user;
  assign llr_tlast = read_entry.last;

  assign credit_o = credit_q;
  assign release_o = beat_i.valid && beat_i.bound;
  assign release_slot_o = beat_i.slot;

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  // look-back properties sample the flag in the body too, as disable iff sees it set at that edge
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  logic [VID_W-1:0] write_vid_q;
  logic [1:0] at_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_vid_q <= '0;
      at_port_q   <= '0;
    end else begin
      if (beat_i.valid) write_vid_q <= write_vid_q + 1'b1;
      at_port_q <= at_port_q + 2'(read) - 2'(llr_tvalid && llr_tready);
    end
  end

  llr_stable_until_accepted :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    llr_tvalid && !llr_tready |=> llr_tvalid && $stable(
      llr_tdata
  ) && $stable(
      llr_tuser
  ) && $stable(
      llr_tlast
  ));

  no_write_to_occupied_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat_i.valid |-> !occupied_q[beat_i.vid]);

  writes_in_vid_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat_i.valid |-> beat_i.vid == write_vid_q);

  reads_in_vid_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) read |=> read_vid_q == $past(
      read_vid_q
  ) + 1'b1);

  read_only_written_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    read |-> occupied_q[read_vid_q]);

  credit_per_read :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) at_port_q == 2'(llr_tvalid));

  credit_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q |-> credit_o == $past(llr_tvalid && llr_tready));

  release_on_bound_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) release_o |-> beat_i.valid);

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !llr_tvalid);

  if (OUT_DEPTH != 1 << VID_W || OUT_DEPTH % CFG.engines != 0) begin : g_depth_check
    $error("output buffer depth must be a power of two and a multiple of the lanes");
  end

`endif

endmodule
