// ============================================================================
// nk_reset_stage.sv : registered core reset of one unit
// ============================================================================

module nk_reset_stage (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  // Each unit keeps its own flop, so synthesis must not merge the copies
  (* keep *) logic rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  // The pin takes the unit into reset at once, also before the first clock
  // edge, and the flop releases it at a clock edge. Only the release is timed.
  assign o_rst_n = rst_n_r && i_rst_n;

endmodule
