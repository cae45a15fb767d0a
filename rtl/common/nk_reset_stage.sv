// ============================================================================
// nk_reset_stage.sv : core reset flop of one unit, cleared at once
// ============================================================================

module nk_reset_stage (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  // Each unit keeps its own flop, so synthesis must not merge the copies
  (* keep *) logic rst_n_r;
  logic clear_n;

`ifdef VERILATOR
  // The simulator starts every flop at a random value and triggers no edge
  // on a clear that is already low at time zero, where the silicon clears
  // the flop. The clear is therefore released for the first picosecond, in
  // which the output is held low, and its fall then clears the flop.
  logic power_up;

  initial begin
    power_up = 1'b1;
    #1ps;
    power_up = 1'b0;
  end

  assign clear_n = i_rst_n || power_up;
  assign o_rst_n = rst_n_r && !power_up;
`else
  assign clear_n = i_rst_n;
  assign o_rst_n = rst_n_r;
`endif

  // The pin clears the flop at once, also before the first clock edge, and
  // the flop releases the unit at the first clock edge at which the pin is
  // high
  always_ff @(posedge i_clk or negedge clear_n) begin
    if (!clear_n) begin
      rst_n_r <= 1'b0;
    end else begin
      rst_n_r <= 1'b1;
    end
  end

endmodule
