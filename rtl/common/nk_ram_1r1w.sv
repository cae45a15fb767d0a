// ============================================================================
// nk_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module nk_ram_1r1w
  import nk_ram_pkg::*;
#(
    parameter  int DEPTH      = 64,
    parameter  int WIDTH      = 32,
    // Read enable and read address lead the read cycle by one clock
    parameter  bit EARLY_READ = 1'b0,
    localparam int ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

    localparam bit FULL_RANGE = (DEPTH == (1 << ADDR_W));

    logic [ WIDTH-1:0] mem_r [DEPTH];
    logic              re;
    logic [ADDR_W-1:0] raddr;

    if (EARLY_READ) begin : g_early
      logic              re_r;
      logic [ADDR_W-1:0] raddr_r;

      always_ff @(posedge i_clk) begin
        re_r    <= i_re;
        raddr_r <= i_raddr;
      end

      // The address flop is not reset, so it can start past the last entry
      // when DEPTH is not a power of two (a one-entry RAM included). Entry 0
      // is read in that case.
      assign re    = re_r;
      assign raddr = (FULL_RANGE || (32'(raddr_r) < DEPTH)) ? raddr_r : '0;
    end else begin : g_direct
      assign re    = i_re;
      assign raddr = i_raddr;
    end

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (re) begin
        o_rdata <= mem_r[raddr];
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

    // Each address copy serves a group of whole rows, and each write data
    // copy the rows of one column
    localparam int GROUP_ROWS = (COLUMNS >= TILE_FANOUT) ? 1 : TILE_FANOUT / COLUMNS;
    localparam int GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;
    localparam int DATA_GROUPS = (ROWS + TILE_FANOUT - 1) / TILE_FANOUT;
    localparam int SLICES = (WIDTH + SELECT_FANOUT - 1) / SELECT_FANOUT;

    logic [PAD_ADDR_W-1:0]                   waddr;
    logic [PAD_ADDR_W-1:0]                   raddr;
    logic [     ROW_W-1:0]                   wrow;
    logic [     ROW_W-1:0]                   rrow;
    logic [      ROWS-1:0][   PAD_WIDTH-1:0] row_rdata;
    logic [      ROWS-1:0]                   tile_re;
    logic [    GROUPS-1:0][MACRO_ADDR_W-1:0] group_raddr;
    logic                                    read_now;
    logic                                    hit_now;

    assign waddr = PAD_ADDR_W'(i_waddr);
    assign raddr = PAD_ADDR_W'(i_raddr);
    assign wrow  = (ROWS > 1) ? waddr[MACRO_ADDR_W+:ROW_W] : '0;
    assign rrow  = (ROWS > 1) ? raddr[MACRO_ADDR_W+:ROW_W] : '0;

    // ========================================================================
    // Held write
    // ========================================================================

    // Writes are held one cycle before they reach the macros. A read of the
    // held address is served from the holding register, so the macro never
    // sees a read and a write of one address on the same edge. The tile
    // controls are copies of the held write, which synthesis must not merge.
    (* keep *) logic [ROWS-1:0] we_r;
    (* keep *) logic [GROUPS-1:0][MACRO_ADDR_W-1:0] waddr_r;
    (* keep *) logic [DATA_GROUPS-1:0][PAD_WIDTH-1:0] wdata_r;

    always_ff @(posedge i_clk) begin
      for (int row = 0; row < ROWS; row++) begin
        we_r[row] <= i_we && (wrow == ROW_W'(row));
      end
      if (i_we) begin
        for (int group = 0; group < GROUPS; group++) begin
          waddr_r[group] <= waddr[MACRO_ADDR_W-1:0];
        end
        for (int group = 0; group < DATA_GROUPS; group++) begin
          wdata_r[group] <= PAD_WIDTH'(i_wdata);
        end
      end
    end

    // ========================================================================
    // Read controls
    // ========================================================================

    if (EARLY_READ) begin : g_early

      (* keep *) logic [ROWS-1:0] re_r;
      (* keep *) logic [GROUPS-1:0][MACRO_ADDR_W-1:0] raddr_r;
      logic read_r;
      logic hit_r;

      // The compare with the held write is made a cycle ahead, against the
      // write that will be held in the read cycle
      always_ff @(posedge i_clk) begin
        for (int row = 0; row < ROWS; row++) begin
          re_r[row] <= i_re && (rrow == ROW_W'(row));
        end
        for (int group = 0; group < GROUPS; group++) begin
          raddr_r[group] <= raddr[MACRO_ADDR_W-1:0];
        end
        read_r <= i_re;
        hit_r  <= i_we && (i_waddr == i_raddr);
      end

      assign tile_re     = re_r;
      assign group_raddr = raddr_r;
      assign read_now    = read_r;
      assign hit_now     = hit_r;

    end else begin : g_direct

      logic              pend_we_r;
      logic [ADDR_W-1:0] pend_addr_r;

      always_ff @(posedge i_clk) begin
        pend_we_r <= i_we;
        if (i_we) begin
          pend_addr_r <= i_waddr;
        end
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_row_re
        assign tile_re[row] = i_re && (rrow == ROW_W'(row));
      end
      assign group_raddr = {GROUPS{raddr[MACRO_ADDR_W-1:0]}};
      assign read_now    = i_re;
      assign hit_now     = pend_we_r && (pend_addr_r == i_raddr);

    end

    // ========================================================================
    // Tiles
    // ========================================================================

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        nk_ram_rf_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .i_wr_clk(i_clk),
            .i_we    (we_r[row]),
            .i_waddr (waddr_r[row/GROUP_ROWS]),
            .i_wdata (wdata_r[row/TILE_FANOUT][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_rd_clk(i_clk),
            .i_re    (tile_re[row]),
            .i_raddr (group_raddr[row/GROUP_ROWS]),
            .o_rdata (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // ========================================================================
    // Read select and hold
    // ========================================================================

    // The select is one-hot by row, with one copy for each slice of the
    // output, so no select net drives more than a slice of AND-OR gates. A
    // forwarded read takes the held write data, and no read holds the output.
    (* keep *) logic [SLICES-1:0][ROWS-1:0] select_r;
    logic [WIDTH-1:0] forward_r;
    logic [WIDTH-1:0] hold_r;

    always_ff @(posedge i_clk) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        select_r[slice] <= tile_re;
      end
      forward_r <= wdata_r[0][WIDTH-1:0];
      hold_r    <= o_rdata;
    end

    // The macros do not hold their output between reads
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      localparam int LOW = slice * SELECT_FANOUT;
      localparam int SIZE = (WIDTH - LOW < SELECT_FANOUT) ? WIDTH - LOW : SELECT_FANOUT;

      // One flop per slice for each one-bit select. A vector of identical
      // bits would be cut to one bit by wreduce, whatever its keep attribute.
      (* keep *) logic forward_sel_r;
      (* keep *) logic hold_sel_r;
      logic [SIZE-1:0] picked;

      always_ff @(posedge i_clk) begin
        forward_sel_r <= read_now && hit_now;
        hold_sel_r    <= !read_now;
      end

      always_comb begin
        picked = '0;
        for (int row = 0; row < ROWS; row++) begin
          picked |= row_rdata[row][LOW+:SIZE] & {SIZE{select_r[slice][row]}};
        end
      end

      assign o_rdata[LOW+:SIZE] = forward_sel_r ? forward_r[LOW+:SIZE]
                                : hold_sel_r ? hold_r[LOW+:SIZE] : picked;
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) !i_we || (32'(i_waddr) < DEPTH))
  else $error("nk_ram_1r1w: write address %0d out of range", i_waddr);

  a_raddr_range :
  assert property (@(posedge i_clk) !i_re || (32'(i_raddr) < DEPTH))
  else $error("nk_ram_1r1w: read address %0d out of range", i_raddr);

  if (!TILED && EARLY_READ) begin : g_early_assert
    a_early_raddr_range :
    assert property (@(posedge i_clk) !g_model.re || (32'(g_model.raddr) < DEPTH))
    else $error("nk_ram_1r1w: early read address %0d out of range", g_model.raddr);
  end
`endif

endmodule
