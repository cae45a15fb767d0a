// ============================================================================
// nk_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module nk_ram_sp
  import nk_ram_pkg::*;
#(
    parameter  int DEPTH      = 64,
    parameter  int WIDTH      = 32,
    // Enable, write enable and address lead the RAM cycle by one clock
    parameter  bit EARLY_CTRL = 1'b0,
    localparam int ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

    localparam bit FULL_RANGE = (DEPTH == (1 << ADDR_W));

    logic [ WIDTH-1:0] mem_r[DEPTH];
    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;

    if (EARLY_CTRL) begin : g_early
      logic              en_r;
      logic              we_r;
      logic [ADDR_W-1:0] addr_r;

      always_ff @(posedge i_clk) begin
        en_r   <= i_en;
        we_r   <= i_we;
        addr_r <= i_addr;
      end

      // The address flop is not reset, so it can start past the last entry
      // when DEPTH is not a power of two. Entry 0 is used in that case.
      assign en   = en_r;
      assign we   = we_r;
      assign addr = (FULL_RANGE || (32'(addr_r) < DEPTH)) ? addr_r : '0;
    end else begin : g_direct
      assign en   = i_en;
      assign we   = i_we;
      assign addr = i_addr;
    end

    always_ff @(posedge i_clk) begin
      if (en) begin
        if (we) begin
          mem_r[addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[addr];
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

    // Each copy of the address and write enable serves a group of whole rows
    localparam int GROUP_ROWS = (COLUMNS >= TILE_FANOUT) ? 1 : TILE_FANOUT / COLUMNS;
    localparam int GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;
    localparam int SLICES = (WIDTH + SELECT_FANOUT - 1) / SELECT_FANOUT;

    logic [PAD_ADDR_W-1:0]                   addr;
    logic [     ROW_W-1:0]                   row_sel;
    logic [      ROWS-1:0]                   row_read;
    logic [    GROUPS-1:0]                   group_we;
    logic [    GROUPS-1:0][MACRO_ADDR_W-1:0] group_addr;
    logic [      ROWS-1:0]                   tile_ce;
    logic [      ROWS-1:0]                   tile_read;
    logic [      ROWS-1:0][   PAD_WIDTH-1:0] row_rdata;
    logic [ PAD_WIDTH-1:0]                   macro_wdata;
    logic [     WIDTH-1:0]                   hold_r;

    assign addr        = PAD_ADDR_W'(i_addr);
    assign row_sel     = (ROWS > 1) ? addr[MACRO_ADDR_W+:ROW_W] : '0;
    assign macro_wdata = PAD_WIDTH'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row_read
      assign row_read[row] = i_en && !i_we && (row_sel == ROW_W'(row));
    end

    // ========================================================================
    // Tile controls
    // ========================================================================

    if (EARLY_CTRL) begin : g_early

      // Copies that synthesis must not merge, one per group of tiles
      (* keep *) logic [ROWS-1:0] ce_r;
      (* keep *) logic [ROWS-1:0] read_r;
      (* keep *) logic [GROUPS-1:0][MACRO_ADDR_W-1:0] addr_r;

      always_ff @(posedge i_clk) begin
        for (int row = 0; row < ROWS; row++) begin
          ce_r[row] <= i_en && (row_sel == ROW_W'(row));
        end
        read_r <= row_read;
        for (int group = 0; group < GROUPS; group++) begin
          addr_r[group] <= addr[MACRO_ADDR_W-1:0];
        end
      end

      // One flop per write enable copy. A vector of identical bits would be
      // cut to one bit by wreduce, whatever its keep attribute.
      for (genvar group = 0; group < GROUPS; group++) begin : g_we
        (* keep *) logic we_r;

        always_ff @(posedge i_clk) begin
          we_r <= i_we;
        end

        assign group_we[group] = we_r;
      end

      assign tile_ce    = ce_r;
      assign tile_read  = read_r;
      assign group_addr = addr_r;

    end else begin : g_direct

      for (genvar row = 0; row < ROWS; row++) begin : g_row_ce
        assign tile_ce[row] = i_en && (row_sel == ROW_W'(row));
      end
      assign tile_read  = row_read;
      assign group_we   = {GROUPS{i_we}};
      assign group_addr = {GROUPS{addr[MACRO_ADDR_W-1:0]}};

    end

    // ========================================================================
    // Tiles
    // ========================================================================

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        nk_ram_sp_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .i_clk  (i_clk),
            .i_ce   (tile_ce[row]),
            .i_we   (group_we[row/GROUP_ROWS]),
            .i_addr (group_addr[row/GROUP_ROWS]),
            .i_wdata(macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // ========================================================================
    // Read select and hold
    // ========================================================================

    // The select is one-hot by row, with one copy for each slice of the
    // output, so no select net drives more than a slice of AND-OR gates
    (* keep *) logic [SLICES-1:0][ROWS-1:0] select_r;

    always_ff @(posedge i_clk) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        select_r[slice] <= tile_read;
      end
      hold_r <= o_rdata;
    end

    // The macros do not hold their output between reads
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      localparam int LOW = slice * SELECT_FANOUT;
      localparam int SIZE = (WIDTH - LOW < SELECT_FANOUT) ? WIDTH - LOW : SELECT_FANOUT;

      (* keep *) logic hold_sel_r;
      logic [SIZE-1:0] picked;

      always_ff @(posedge i_clk) begin
        hold_sel_r <= (tile_read == '0);
      end

      always_comb begin
        picked = '0;
        for (int row = 0; row < ROWS; row++) begin
          picked |= row_rdata[row][LOW+:SIZE] & {SIZE{select_r[slice][row]}};
        end
      end

      assign o_rdata[LOW+:SIZE] = hold_sel_r ? hold_r[LOW+:SIZE] : picked;
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) !i_en || (32'(i_addr) < DEPTH))
  else $error("nk_ram_sp: address %0d out of range", i_addr);

  if (!TILED && EARLY_CTRL) begin : g_early_assert
    a_early_addr_range :
    assert property (@(posedge i_clk) !g_model.en || (32'(g_model.addr) < DEPTH))
    else $error("nk_ram_sp: early address %0d out of range", g_model.addr);
  end
`endif

endmodule
