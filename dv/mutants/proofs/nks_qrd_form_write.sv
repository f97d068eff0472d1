// The former as the Q store and the output unit see it. The steps leave Q
// entries at zero for a position without a layer, a rank-deficient position
// and an unused antenna, and the former asserts this while it runs. eqy takes
// no assumptions, so a filter zeroes exactly those entries of the record while
// Q rows are written, which changes nothing for a record that meets the
// invariant. Data outputs are compared only under their valid or enable.
module nks_qrd_form_write
  import nks_qrd_pkg::*;
#(
    localparam int Q_ADDR_W = $clog2(SLOTS * LAYERS)
) (
    input logic clk,
    input logic rst_n,

    input logic start_i,
    input nks_qrd_rec_t rec_i,

    output logic q_wr_en_o,
    output logic [Q_ADDR_W-1:0] q_wr_addr_o,
    output nks_qrd_qrow_t q_wr_data_o,

    output logic info_valid_o,
    output nks_qrd_slot_info_t info_o,

    output logic obeat_valid_o,
    output logic [ORD_DATA_W-1:0] obeat_data_o,

    output logic cbeat_valid_o,
    output nks_qrd_cbeat_t cbeat_o,
    output logic [2:0] rank_add_o,
    output logic clamp_add_o,

    output logic busy_o
);

  logic q_wr_en;
  logic [Q_ADDR_W-1:0] q_wr_addr;
  nks_qrd_qrow_t q_wr_data;
  logic info_valid;
  nks_qrd_slot_info_t info;
  logic obeat_valid;
  logic [ORD_DATA_W-1:0] obeat_data;
  logic cbeat_valid;
  nks_qrd_cbeat_t cbeat;

  // Record invariant, as in q_row_zero_off_context and q_entry_zero_off_antenna.
  // It is applied with the write enable, which implies running_q, so that the
  // filter and the masked write data meet in one partition.
  nks_qrd_rec_t record;

  always_comb begin
    record = rec_i;
    for (int p = 0; p < LAYERS; p++) begin
      for (int a = 0; a < ANTENNAS; a++) begin
        if (q_wr_en && (!u_form.active[p] || rec_i.deficient[p] || !u_form.antenna_used[a])) begin
          record.qrows[p][a] = '0;
        end
      end
    end
  end

  nks_qrd_form u_form (
      .clk(clk),
      .rst_n(rst_n),
      .start_i(start_i),
      .rec_i(record),
      .q_wr_en_o(q_wr_en),
      .q_wr_addr_o(q_wr_addr),
      .q_wr_data_o(q_wr_data),
      .info_valid_o(info_valid),
      .info_o(info),
      .obeat_valid_o(obeat_valid),
      .obeat_data_o(obeat_data),
      .cbeat_valid_o(cbeat_valid),
      .cbeat_o(cbeat),
      .rank_add_o(rank_add_o),
      .clamp_add_o(clamp_add_o),
      .busy_o(busy_o)
  );

  // data where it is sampled
  assign q_wr_en_o = q_wr_en;
  assign q_wr_addr_o = q_wr_en ? q_wr_addr : '0;
  assign q_wr_data_o = q_wr_en ? q_wr_data : '0;
  assign info_valid_o = info_valid;
  assign info_o = info_valid ? info : '0;
  assign obeat_valid_o = obeat_valid;
  assign obeat_data_o = obeat_valid ? obeat_data : '0;
  assign cbeat_valid_o = cbeat_valid;
  assign cbeat_o = cbeat_valid ? cbeat : '0;

endmodule
