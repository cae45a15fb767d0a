// ============================================================================
// nk_ram_2clk.sv : register-file RAM with separate read and write clocks
// ============================================================================

module nk_ram_2clk #(
    parameter  int DEPTH  = 32,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // Write side
    input logic              i_wr_clk,
    input logic              i_we,
    input logic [ADDR_W-1:0] i_waddr,
    input logic [ WIDTH-1:0] i_wdata,

    // Read side, one read on every edge
    input  logic              i_rd_clk,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // The address is read on every read edge and the word is shown until the
  // next one. A read of the address written on the same edge returns
  // undefined data, which the user must not take.

`ifdef SYNTHESIS
  localparam bit USE_MACROS = 1'b1;
`elsif NK_RAM_TILED
  localparam bit USE_MACROS = 1'b1;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_model

    // ========================================================================
    // Array model
    // ========================================================================

    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_wr_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_rd_clk) begin
      o_rdata <= mem_r[i_raddr];
    end

  end else begin : g_tiled

    // ========================================================================
    // fakeregfile tiles
    // ========================================================================

    localparam int MACRO = nk_ram_pkg::best_rf_macro(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = nk_ram_pkg::RF_DEPTH[MACRO];
    localparam int MACRO_WIDTH = nk_ram_pkg::RF_WIDTH[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLUMNS * MACRO_WIDTH;
    localparam int PAD_ADDR_W = MACRO_ADDR_W + ROW_W;

    logic [PAD_ADDR_W-1:0]                padded_waddr;
    logic [PAD_ADDR_W-1:0]                padded_raddr;
    logic [     ROW_W-1:0]                wrow;
    logic [     ROW_W-1:0]                rrow;
    logic [ PAD_WIDTH-1:0]                wdata;
    logic [      ROWS-1:0][PAD_WIDTH-1:0] row_rdata;
    logic [     ROW_W-1:0]                rrow_r;

    assign padded_waddr = PAD_ADDR_W'(i_waddr);
    assign padded_raddr = PAD_ADDR_W'(i_raddr);
    assign wrow         = (ROWS > 1) ? padded_waddr[MACRO_ADDR_W+:ROW_W] : '0;
    assign rrow         = (ROWS > 1) ? padded_raddr[MACRO_ADDR_W+:ROW_W] : '0;
    assign wdata        = PAD_WIDTH'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        nk_ram_rf_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .i_wr_clk(i_wr_clk),
            .i_we    (i_we && (wrow == ROW_W'(row))),
            .i_waddr (padded_waddr[MACRO_ADDR_W-1:0]),
            .i_wdata (wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_rd_clk(i_rd_clk),
            .i_re    (1'b1),
            .i_raddr (padded_raddr[MACRO_ADDR_W-1:0]),
            .o_rdata (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Row select
    always_ff @(posedge i_rd_clk) begin
      rrow_r <= rrow;
    end

    assign o_rdata = row_rdata[rrow_r][WIDTH-1:0];

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_wr_clk) !i_we || (32'(i_waddr) < DEPTH))
  else $error("nk_ram_2clk: write address %0d out of range", i_waddr);
`endif

endmodule
