// ============================================================================
// nk_fifo.sv : synchronous first-word-fall-through FIFO
// ============================================================================

module nk_fifo
  import nk_ram_pkg::*;
#(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_wr_valid,
    input  logic [  WIDTH-1:0] i_wr_data,
    output logic               o_wr_ready,
    output logic               o_rd_valid,
    output logic [  WIDTH-1:0] o_rd_data,
    input  logic               i_rd_ready,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit IN_FLOP = (DEPTH * WIDTH <= FLOP_RAM_MAX_BITS)
                           && ((DEPTH * WIDTH < FIFO_RAM_MIN_BITS) || (DEPTH < FIFO_RAM_MIN_DEPTH));

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_r;

  assign push       = i_wr_valid && o_wr_ready;
  assign pop        = o_rd_valid && i_rd_ready;
  // Ready and valid are gated by the reset so that nothing moves while the
  // occupancy is being cleared
  assign o_wr_ready = i_rst_n && (count_r < COUNT_W'(DEPTH));
  assign o_count    = count_r;

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (push != pop) begin
      count_r <= push ? count_r + 1'b1 : count_r - 1'b1;
    end
  end

  if (IN_FLOP) begin : g_flop

    // ========================================================================
    // Flop storage
    // ========================================================================

    logic [DEPTH-1:0][WIDTH-1:0] mem_r;
    logic [PTR_W-1:0]            wr_ptr_r;
    logic [PTR_W-1:0]            rd_ptr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (push) begin
          wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
        end
        if (pop) begin
          rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_wr_data;
      end
    end

    assign o_rd_valid = i_rst_n && (count_r != '0);
    assign o_rd_data  = mem_r[rd_ptr_r];

  end else begin : g_ram

    // ========================================================================
    // Register-file storage
    // ========================================================================

    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [PTR_W-1:0] rd_ptr_nxt;
    logic [WIDTH-1:0] ram_rdata;
    logic             bypass_r;
    logic [WIDTH-1:0] bypass_data_r;

    assign rd_ptr_nxt = !pop ? rd_ptr_r : (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
        bypass_r <= 1'b0;
      end else begin
        if (push) begin
          wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
        end
        rd_ptr_r <= rd_ptr_nxt;
        bypass_r <= push && (count_r == COUNT_W'(pop));
      end
    end

    // A word pushed into a FIFO that is empty after this cycle's pop is read
    // from the RAM on the edge that writes it, so for its first cycle at the
    // head it is shown from the bypass register.
    always_ff @(posedge i_clk) begin
      if (push) begin
        bypass_data_r <= i_wr_data;
      end
    end

    // The head is read on every edge, at the pointer after this cycle's pop
    nk_ram_2clk #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_wr_clk(i_clk),
        .i_we    (push),
        .i_waddr (wr_ptr_r),
        .i_wdata (i_wr_data),
        .i_rd_clk(i_clk),
        .i_raddr (rd_ptr_nxt),
        .o_rdata (ram_rdata)
    );

    assign o_rd_valid = i_rst_n && (count_r != '0);
    assign o_rd_data  = bypass_r ? bypass_data_r : ram_rdata;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
  else $error("nk_fifo: overflow");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pop || (count_r != '0))
  else $error("nk_fifo: underflow");

  a_valid_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rd_valid || (count_r != '0))
  else $error("nk_fifo: valid with no entry");

  // Values at the previous edge, as registers so that a proof can use them
  logic             stall_last_r;
  logic [WIDTH-1:0] data_last_r;

  always_ff @(posedge i_clk) begin
    stall_last_r <= o_rd_valid && !i_rd_ready;
    data_last_r  <= o_rd_data;
  end

  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !stall_last_r || (o_rd_valid && (o_rd_data == data_last_r)))
  else $error("nk_fifo: read data changed while stalled");
`endif

endmodule
