// ============================================================================
// nk_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module nk_ram_1r1w
  import nk_ram_pkg::*;
#(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // Simulation keeps the array model unless the tiled view is asked for
`ifdef SYNTHESIS
  localparam bit USE_MACROS = 1'b1;
`elsif NK_RAM_TILED
  localparam bit USE_MACROS = 1'b1;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  localparam bit TILED = USE_MACROS && (DEPTH * WIDTH > FLOP_RAM_MAX_BITS);

  if (!TILED) begin : g_model

    // ========================================================================
    // Array model
    // ========================================================================

    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
      end
    end

  end else begin : g_tiled

    // ========================================================================
    // fakeregfile tiles
    // ========================================================================

    localparam int MACRO = best_rf_macro(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = RF_DEPTH[MACRO];
    localparam int MACRO_WIDTH = RF_WIDTH[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLUMNS * MACRO_WIDTH;
    localparam int PAD_ADDR_W = MACRO_ADDR_W + ROW_W;

    logic [PAD_ADDR_W-1:0]                waddr;
    logic [PAD_ADDR_W-1:0]                raddr;
    logic [     ROW_W-1:0]                wrow;
    logic [     ROW_W-1:0]                rrow;
    logic [ PAD_WIDTH-1:0]                macro_wdata;
    logic [      ROWS-1:0][PAD_WIDTH-1:0] row_rdata;

    logic                                 pend_we_r;
    logic [    ADDR_W-1:0]                pend_addr_r;
    logic [     WIDTH-1:0]                pend_data_r;
    logic                                 read_r;
    logic                                 forward_r;
    logic [     ROW_W-1:0]                rrow_r;
    logic [     WIDTH-1:0]                side_r;
    logic                                 hit;

    // Writes are held one cycle before they reach the macros. A read of the
    // held address is served from the holding register, so the macro never
    // sees a read and a write of one address on the same edge.
    always_ff @(posedge i_clk) begin
      pend_we_r <= i_we;
      if (i_we) begin
        pend_addr_r <= i_waddr;
        pend_data_r <= i_wdata;
      end
    end

    assign hit = pend_we_r && (pend_addr_r == i_raddr);

    // Read select and hold
    always_ff @(posedge i_clk) begin
      read_r <= i_re;
      if (i_re) begin
        forward_r <= hit;
        rrow_r    <= rrow;
      end
      side_r <= (i_re && hit) ? pend_data_r : o_rdata;
    end

    // Address split
    assign waddr       = PAD_ADDR_W'(pend_addr_r);
    assign raddr       = PAD_ADDR_W'(i_raddr);
    assign wrow        = (ROWS > 1) ? waddr[MACRO_ADDR_W+:ROW_W] : '0;
    assign rrow        = (ROWS > 1) ? raddr[MACRO_ADDR_W+:ROW_W] : '0;
    assign macro_wdata = PAD_WIDTH'(pend_data_r);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        nk_ram_rf_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .i_clk  (i_clk),
            .i_we   (pend_we_r && (wrow == ROW_W'(row))),
            .i_waddr(waddr[MACRO_ADDR_W-1:0]),
            .i_wdata(macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_re   (i_re && (rrow == ROW_W'(row))),
            .i_raddr(raddr[MACRO_ADDR_W-1:0]),
            .o_rdata(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // The macros do not hold their output between reads
    assign o_rdata = (read_r && !forward_r) ? row_rdata[rrow_r][WIDTH-1:0] : side_r;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH))
  else $error("nk_ram_1r1w: write address %0d out of range", i_waddr);

  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH))
  else $error("nk_ram_1r1w: read address %0d out of range", i_raddr);
`endif

endmodule
