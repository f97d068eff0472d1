module nks_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input logic wr_en_i,
    input logic [ADDR_W-1:0] wr_addr_i,
    input logic [WIDTH-1:0] wr_data_i,

    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  localparam int MACRO_LIMIT = 4096;

  // rd_data_o holds the last word read until the next read, and a read of the address being
  // written returns the old word. The output buffer relies on the hold to keep TDATA stable.
  if (WIDTH * DEPTH > MACRO_LIMIT) begin : g_macro
    localparam int MACRO_W = 64;
    localparam int MACRO_D = 64;
    localparam int MACRO_AW = $clog2(MACRO_D);
    localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_AW = MACRO_AW + ROW_W;
    localparam int PADDED_W = COLUMNS * MACRO_W;

    logic [FULL_AW-1:0] wr_full;
    logic [FULL_AW-1:0] rd_full;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [PADDED_W-1:0] wr_padded;
    logic [PADDED_W-1:0] rd_padded[2**ROW_W];
    logic [PADDED_W-1:0] rd_selected;
    logic [PADDED_W-1:0] rd_unused;

    assign wr_full = FULL_AW'(wr_addr_i);
    assign rd_full = FULL_AW'(rd_addr_i);
    assign wr_row = wr_full[FULL_AW-1:MACRO_AW];
    assign rd_row = rd_full[FULL_AW-1:MACRO_AW];
    assign wr_padded = PADDED_W'(wr_data_i);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_64x64 u_macro (
            .wclk(clk),
            .wen_in(wr_en_i && wr_row == ROW_W'(row)),
            .waddr_in(wr_full[MACRO_AW-1:0]),
            .wdata_in(wr_padded[column*MACRO_W+:MACRO_W]),
            .wmask_in({MACRO_W{1'b1}}),
            .rclk(clk),
            .ren_in(rd_en_i && rd_row == ROW_W'(row)),
            .raddr_in(rd_full[MACRO_AW-1:0]),
            .rdata_out(rd_padded[row][column*MACRO_W+:MACRO_W])
        );
      end
    end

    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_absent
      assign rd_padded[row] = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en_i) rd_row_q <= rd_row;
    end

    assign rd_selected = rd_padded[rd_row_q];
    assign rd_data_o   = rd_selected[WIDTH-1:0];
    assign rd_unused   = rd_selected;

  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    // A depth below the address range would read an unknown word past the end, which the
    // equivalence check cannot match, so such a read returns zero. At a power of two it folds away.
    always_ff @(posedge clk) begin
      if (wr_en_i) memory[wr_addr_i] <= wr_data_i;
      if (rd_en_i) rd_data_o <= (32'(rd_addr_i) < DEPTH) ? memory[rd_addr_i] : '0;
    end
  end

`ifndef SYNTHESIS

  write_in_range :
  assert property (@(posedge clk) wr_en_i |-> 32'(wr_addr_i) < DEPTH);

  read_in_range :
  assert property (@(posedge clk) rd_en_i |-> 32'(rd_addr_i) < DEPTH);

`endif

endmodule
