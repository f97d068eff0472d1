module step_harness
  import nks_qrd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         [LAYERS-1:0] start_i,
    input nks_qrd_rec_t [LAYERS-1:0] rec_i,

    output logic         [LAYERS-1:0] done_o,
    output nks_qrd_rec_t [LAYERS-1:0] rec_o,
    output logic         [LAYERS-1:0] busy_o,

    // layout probes on the record of position 0, read back by the bench
    output logic [15:0] rec_bits_o,
    output logic [7:0] latency_o,
    output logic [LAYERS_W-1:0] probe_layers_o,
    output logic probe_fault_o,
    output logic probe_sort_o,
    output logic [LAYERS-1:0] probe_remaining_o,
    output logic [NW-1:0] probe_norm_o,
    output nks_qrd_comp_t probe_comp_o,
    output nks_qrd_r_t probe_entry_o,
    output logic [RW-2:0] probe_diag_o,
    output nks_qrd_q_t probe_q_o,
    output logic [LAYER_IDX_W-1:0] probe_order_o,
    output logic [TAG_W-1:0] probe_tag_o
);

  for (genvar position = 0; position < LAYERS; position++) begin : g_step
    nks_qrd_step #(
        .POSITION(position)
    ) u_step (
        .clk(clk),
        .rst_n(rst_n),
        .start_i(start_i[position]),
        .rec_i(rec_i[position]),
        .done_o(done_o[position]),
        .rec_o(rec_o[position]),
        .busy_o(busy_o[position])
    );
  end

  assign rec_bits_o = 16'($bits(nks_qrd_rec_t));
  assign latency_o = 8'(g_step[0].u_step.STEP_LATENCY);
  assign probe_layers_o = rec_i[0].desc.layers;
  assign probe_fault_o = rec_i[0].desc.fault;
  assign probe_sort_o = rec_i[0].desc.sort;
  assign probe_remaining_o = rec_i[0].remaining;
  assign probe_norm_o = rec_i[0].cols[LAYERS-1].norm;
  assign probe_comp_o = rec_i[0].cols[1].comp[EXT_ROWS-1].im;
  assign probe_entry_o = rec_i[0].rows[LAYERS-1].entry[1].im;
  assign probe_diag_o = rec_i[0].rows[1].diag;
  assign probe_q_o = rec_i[0].qrows[LAYERS-1][ANTENNAS-1].re;
  assign probe_order_o = rec_i[0].order[LAYERS-1];
  assign probe_tag_o = rec_i[0].desc.tag;

endmodule
