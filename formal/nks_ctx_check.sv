module nks_ctx_check
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,

    input logic ctx_tvalid,
    input logic [CTX_DATA_W-1:0] ctx_tdata,
    input logic ctx_tlast,

    input logic vec_tvalid,
    input logic [VEC_DATA_W-1:0] vec_tdata,
    input logic [VEC_USER_W-1:0] vec_tuser,
    input logic vec_tlast,

    input logic credit,
    input logic release_valid,
    input logic [SLOT_W-1:0] release_slot
);

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic ctx_tready;
  logic vec_tready;
  logic irq;
  nks_adm_t adm;
  nks_slot_t slot[SLOTS];
  nks_row_tab_t tab[SLOTS][MAX_LEVELS];

  nks_ctx u_dut (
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
      .release_i(release_valid),
      .release_slot_i(release_slot),
      .irq(irq)
  );

  // start in reset
  logic initial_q = 1'b1;

  always_ff @(posedge clk) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  logic reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_q <= 1'b1;
    else reset_q <= 1'b0;
  end

  // no transfer on any port in reset or at the first edge after it
  always_comb begin
    if (!rst_n || reset_q) begin
      assert (!ctx_tready);
      assert (!vec_tready);
    end
    if (!rst_n || reset_q) assert (!pready);
    if (rst_n && !reset_q) assert (pready);
    if (!rst_n) assert (!adm.valid);
  end

endmodule
