// ============================================================================
// nk_gate_check_top.sv : small FIFO netlist for the inlining check
// ============================================================================

module nk_gate_check_top (
    input  logic        i_clk,
    input  logic        i_rd_clk,
    input  logic        i_rst_n,
    input  logic        i_wr_valid,
    input  logic [39:0] i_wr_data,
    output logic        o_wr_ready,
    output logic        o_rd_valid,
    output logic [39:0] o_rd_data,
    input  logic        i_rd_ready,
    output logic [ 2:0] o_count,
    input  logic        i_cross_valid,
    input  logic [ 7:0] i_cross_data,
    output logic        o_cross_ready,
    output logic        o_crossed_valid,
    output logic [ 7:0] o_crossed_data,
    input  logic        i_crossed_ready
);

  logic [2:0] cross_wr_count;
  logic [2:0] cross_rd_count;

  nk_fifo #(
      .WIDTH(40),
      .DEPTH(4)
  ) u_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_wr_valid),
      .i_wr_data (i_wr_data),
      .o_wr_ready(o_wr_ready),
      .o_rd_valid(o_rd_valid),
      .o_rd_data (o_rd_data),
      .i_rd_ready(i_rd_ready),
      .o_count   (o_count)
  );

  nk_async_fifo #(
      .WIDTH (8),
      .ADDR_W(2)
  ) u_cross (
      .i_wr_clk  (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_wr_valid(i_cross_valid),
      .i_wr_data (i_cross_data),
      .o_wr_ready(o_cross_ready),
      .o_wr_count(cross_wr_count),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(i_rst_n),
      .o_rd_valid(o_crossed_valid),
      .o_rd_data (o_crossed_data),
      .i_rd_ready(i_crossed_ready),
      .o_rd_count(cross_rd_count)
  );

endmodule
