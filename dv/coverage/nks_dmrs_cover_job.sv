module nks_dmrs_cover_job
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic offered,
    input logic full,
    input logic early_last,
    input logic missing_last,
    input logic discarded,
    input logic header_err,
    input logic push,
    input logic pop,
    input logic head_in_flight,
    input logic other_landing
);

  queue_full_waits :
  cover property (@(posedge clk) disable iff (!rst_n) offered && full);

  // job packet faults
  job_tlast_early :
  cover property (@(posedge clk) disable iff (!rst_n) early_last);

  job_tlast_missing :
  cover property (@(posedge clk) disable iff (!rst_n) missing_last);

  job_tail_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) discarded);

  header_fault :
  cover property (@(posedge clk) disable iff (!rst_n) header_err);

  // queue shifts under a push and the c_init pipeline
  push_with_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

  cinit_dropped_at_pop :
  cover property (@(posedge clk) disable iff (!rst_n) pop && head_in_flight);

  cinit_lands_at_pop :
  cover property (@(posedge clk) disable iff (!rst_n) pop && other_landing);

endmodule

bind nks_dmrs_job nks_dmrs_cover_job u_cover_job (
    .clk(clk),
    .rst_n(rst_n),
    .offered(job_tvalid_i && live_q && enable_i),
    .full(count_q == QUEUE_W'(JOB_DEPTH)),
    .early_last(take && job_tlast_i && !last_beat),
    .missing_last(take && last_beat && !job_tlast_i),
    .discarded(accept && discard_q),
    .header_err(header_error_o),
    .push(push),
    .pop(pop_i),
    .head_in_flight((issue && issue_entry == '0) || (mul_valid_q && mul_entry_q == '0)
        || (sum_valid_q && sum_entry_q == '0)),
    .other_landing(sum_valid_q && sum_entry_q != '0)
);
