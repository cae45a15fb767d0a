// ============================================================================
// nk_tb_edge_check.sv : input changes between its clock's edges
// ============================================================================

module nk_tb_edge_check
  import nk_model_pkg::*;
#(
  parameter int    WIDTH = 1,
  parameter int    PORT  = 0,
  parameter string NAME  = "input"
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic [WIDTH-1:0] i_sig
);

  // Every flop that samples i_sig at i_clk must see it change only at an
  // edge of i_clk, because a change between edges reaches the flops with
  // different delays. A change is allowed when the sampling logic is held in
  // reset at the next edge.
  realtime last_edge   = 0.0;
  realtime last_change = -1.0;
  int      violations  = 0;

  always @(i_sig) last_change = $realtime;

  always @(posedge i_clk) begin
    if (i_rst_n === 1'b1 && last_change > last_edge && last_change < $realtime) begin
      violations++;
      checks_failed++;
      $display("FAIL %t port %0d %s changed at %t, between clock edges at %t and %t",
               $realtime, PORT, NAME, last_change, last_edge, $realtime);
    end
    last_edge = $realtime;
  end

endmodule
