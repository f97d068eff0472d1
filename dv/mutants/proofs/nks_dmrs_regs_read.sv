// The estimator's register block as APB4 observes it. PRDATA is sampled only in
// a read transfer, so it is compared only while psel is high and pwrite low.
module nks_dmrs_regs_read
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic enable_o,

    input logic [ERR_COUNT-1:0] err_set_i,
    input logic                 job_written_i,
    input logic                 block_written_i,
    input logic [SAT_ADD_W-1:0] sat_add_i,

    input logic [ QUEUE_W-1:0] queued_i,
    input logic [CREDIT_W-1:0] chan_free_i,
    input logic [REPORT_W-1:0] report_free_i,
    input logic                busy_i,

    output logic irq_o
);

  logic [31:0] read_data;

  nks_dmrs_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(read_data),
      .pready(pready),
      .pslverr(pslverr),
      .enable_o(enable_o),
      .err_set_i(err_set_i),
      .job_written_i(job_written_i),
      .block_written_i(block_written_i),
      .sat_add_i(sat_add_i),
      .queued_i(queued_i),
      .chan_free_i(chan_free_i),
      .report_free_i(report_free_i),
      .busy_i(busy_i),
      .irq_o(irq_o)
  );

  assign prdata = (psel && !pwrite) ? read_data : '0;

endmodule
