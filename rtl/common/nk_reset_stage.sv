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

  // Clear asynchronously, so that the unit is in reset from the moment the
  // pin falls, before any core clock edge. Only the release is timed.
  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      rst_n_r <= 1'b0;
    end else begin
      rst_n_r <= i_rst_n;
    end
  end

  assign o_rst_n = rst_n_r;

endmodule
