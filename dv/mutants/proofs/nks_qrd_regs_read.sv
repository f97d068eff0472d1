// The register block as APB4 observes it. PRDATA is sampled only in a read
// transfer, so it is compared only while psel is high and pwrite low.
module nks_qrd_regs_read
  import nks_qrd_pkg::*;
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

    output logic                  enable_o,
    output logic [LLR_FRAC_W-1:0] llr_frac_o,

    input logic [ERR_COUNT-1:0] err_set_i,
    input logic [          2:0] rank_add_i,
    input logic                 clamp_add_i,
    input logic                 zsat_add_i,

    input logic [3:0] free_slots_i,
    input logic [6:0] ctx_free_i,
    input logic [4:0] vec_free_i,
    input logic       busy_i,

    output logic irq_o
);

  logic [31:0] read_data;

  nks_qrd_regs u_regs (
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
      .llr_frac_o(llr_frac_o),
      .err_set_i(err_set_i),
      .rank_add_i(rank_add_i),
      .clamp_add_i(clamp_add_i),
      .zsat_add_i(zsat_add_i),
      .free_slots_i(free_slots_i),
      .ctx_free_i(ctx_free_i),
      .vec_free_i(vec_free_i),
      .busy_i(busy_i),
      .irq_o(irq_o)
  );

  assign prdata = (psel && !pwrite) ? read_data : '0;

endmodule
