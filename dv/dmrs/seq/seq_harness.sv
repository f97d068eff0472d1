module seq_harness
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic enable_i,

    input  logic                  job_tvalid_i,
    input  logic [JOB_DATA_W-1:0] job_tdata_i,
    input  logic                  job_tlast_i,
    output logic                  job_tready_o,

    // seq head from the bench instead of the queue
    input logic                        direct_i,
    input logic                        direct_valid_i,
    input logic                        direct_cinit_ready_i,
    input logic                        direct_fault_i,
    input logic                        direct_type2_i,
    input logic            [CRB_W-1:0] direct_start_i,
    input nks_dmrs_cinit_t             direct_cinit_i,

    input logic take_i,
    input logic drop_i,
    input logic advance_i,

    output logic [JOB_DEPTH-1:0] queue_valid_o,
    output logic [JOB_DEPTH-1:0] queue_cinit_ready_o,
    output logic [  QUEUE_W-1:0] queued_o,
    output logic                 header_error_o,
    output logic                 job_busy_o,

    // fields of queue entry 0
    output logic [TAG_W-1:0] tag_o,
    output logic header_fault_o,
    output logic [LAYERS_W-1:0] layers_o,
    output logic [ANT_W-1:0] antennas_o,
    output logic type2_o,
    output logic double_symbol_o,
    output logic [CDM_W-1:0] cdm_groups_o,
    output logic smoothing_o,
    output logic [N0_MODE_W-1:0] n0_mode_o,
    output logic [CRB_W-1:0] start_o,
    output logic [BLOCKS_W-1:0] count_o,
    output logic [N0_W-1:0] job_n0_o,
    output logic [LAYERS*GROUP_W-1:0] layer_group_o,
    output logic [LAYERS-1:0] layer_wf_o,
    output logic [LAYERS-1:0] layer_wt_o,
    output logic [GROUPS-1:0] group_used_o,
    output logic [ELEMENTS_W-1:0] elements_o,
    output logic [DOF_W-1:0] dof_o,
    output logic [H_SCALE_W-1:0] h_scale_o,
    output logic [N0_SCALE_W-1:0] n0_scale_o,
    output logic [MOD_W-1:0] mods_o,
    output logic [K_W-1:0] k_o,
    output logic [PRUNE_W-1:0] prune_o,
    output logic mmse_o,
    output logic sort_o,
    output logic [CLIP_W-1:0] clip_o,
    output logic [ALPHAS_W-1:0] alphas_o,
    output nks_dmrs_cinit_t cinit_o,

    output logic            next_ready_o,
    output nks_dmrs_chunk_t head_chunk_o,
    output nks_dmrs_chunk_t chunk_o,
    output logic            seq_busy_o
);

  nks_dmrs_job_t [JOB_DEPTH-1:0] queue_job;
  nks_dmrs_cinit_t [JOB_DEPTH-1:0] queue_cinit;
  nks_dmrs_job_t head_job;
  nks_dmrs_cinit_t head_cinit;
  logic head_valid;
  logic head_cinit_ready;
  logic pop;

  assign pop = !direct_i && (take_i || drop_i);

  nks_dmrs_job u_job (
      .clk(clk),
      .rst_n(rst_n),
      .enable_i(enable_i),
      .job_tvalid_i(job_tvalid_i),
      .job_tdata_i(job_tdata_i),
      .job_tlast_i(job_tlast_i),
      .job_tready_o(job_tready_o),
      .queue_job_o(queue_job),
      .queue_cinit_o(queue_cinit),
      .queue_valid_o(queue_valid_o),
      .queue_cinit_ready_o(queue_cinit_ready_o),
      .pop_i(pop),
      .queued_o(queued_o),
      .header_error_o(header_error_o),
      .busy_o(job_busy_o)
  );

  always_comb begin
    head_job = queue_job[0];
    head_cinit = queue_cinit[0];
    head_valid = queue_valid_o[0];
    head_cinit_ready = queue_cinit_ready_o[0];
    if (direct_i) begin
      head_job = '0;
      head_job.header_fault = direct_fault_i;
      head_job.type2 = direct_type2_i;
      head_job.start = direct_start_i;
      head_cinit = direct_cinit_i;
      head_valid = direct_valid_i;
      head_cinit_ready = direct_cinit_ready_i;
    end
  end

  nks_dmrs_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .head_job_i(head_job),
      .head_cinit_i(head_cinit),
      .head_valid_i(head_valid),
      .head_cinit_ready_i(head_cinit_ready),
      .take_i(take_i),
      .drop_i(drop_i),
      .advance_i(advance_i),
      .next_ready_o(next_ready_o),
      .head_chunk_o(head_chunk_o),
      .chunk_o(chunk_o),
      .busy_o(seq_busy_o)
  );

  assign tag_o = queue_job[0].tag;
  assign header_fault_o = queue_job[0].header_fault;
  assign layers_o = queue_job[0].layers;
  assign antennas_o = queue_job[0].antennas;
  assign type2_o = queue_job[0].type2;
  assign double_symbol_o = queue_job[0].double_symbol;
  assign cdm_groups_o = queue_job[0].cdm_groups;
  assign smoothing_o = queue_job[0].smoothing;
  assign n0_mode_o = queue_job[0].n0_mode;
  assign start_o = queue_job[0].start;
  assign count_o = queue_job[0].count;
  assign job_n0_o = queue_job[0].job_n0;
  assign layer_group_o = queue_job[0].layer_group;
  assign layer_wf_o = queue_job[0].layer_wf;
  assign layer_wt_o = queue_job[0].layer_wt;
  assign group_used_o = queue_job[0].group_used;
  assign elements_o = queue_job[0].elements;
  assign dof_o = queue_job[0].dof;
  assign h_scale_o = queue_job[0].h_scale;
  assign n0_scale_o = queue_job[0].n0_scale;
  assign mods_o = queue_job[0].carry.mods;
  assign k_o = queue_job[0].carry.k;
  assign prune_o = queue_job[0].carry.prune;
  assign mmse_o = queue_job[0].carry.mmse;
  assign sort_o = queue_job[0].carry.sort;
  assign clip_o = queue_job[0].carry.clip;
  assign alphas_o = queue_job[0].carry.alphas;
  assign cinit_o = queue_cinit[0];

  // the bench reads entry 0 only
  logic unused_entries;
  assign unused_entries = ^{queue_job[JOB_DEPTH-1:1], queue_cinit[JOB_DEPTH-1:1]};

endmodule
