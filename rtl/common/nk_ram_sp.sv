// ============================================================================
// nk_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module nk_ram_sp
  import nk_ram_pkg::*;
#(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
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
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[i_addr];
        end
      end
    end

  end else begin : g_tiled

    // ========================================================================
    // fakeram7 tiles
    // ========================================================================

    localparam int MACRO = best_sp_macro(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = SP_DEPTH[MACRO];
    localparam int MACRO_WIDTH = SP_WIDTH[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLUMNS * MACRO_WIDTH;
    localparam int PAD_ADDR_W = MACRO_ADDR_W + ROW_W;

    logic [PAD_ADDR_W-1:0]                addr;
    logic [     ROW_W-1:0]                row_sel;
    logic [ PAD_WIDTH-1:0]                macro_wdata;
    logic [      ROWS-1:0][PAD_WIDTH-1:0] row_rdata;
    logic                                 read_r;
    logic [     ROW_W-1:0]                row_sel_r;
    logic [     WIDTH-1:0]                hold_r;

    assign addr        = PAD_ADDR_W'(i_addr);
    assign row_sel     = (ROWS > 1) ? addr[MACRO_ADDR_W+:ROW_W] : '0;
    assign macro_wdata = PAD_WIDTH'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        nk_ram_sp_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .i_clk  (i_clk),
            .i_ce   (i_en && (row_sel == ROW_W'(row))),
            .i_we   (i_we),
            .i_addr (addr[MACRO_ADDR_W-1:0]),
            .i_wdata(macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Read select and hold
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (i_en && !i_we) begin
        row_sel_r <= row_sel;
      end
      hold_r <= o_rdata;
    end

    // The macros do not hold their output between reads
    assign o_rdata = read_r ? row_rdata[row_sel_r][WIDTH-1:0] : hold_r;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("nk_ram_sp: address %0d out of range", i_addr);
`endif

endmodule
