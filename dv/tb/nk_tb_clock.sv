// ============================================================================
// nk_tb_clock.sv : clock source with a ppm offset
// ============================================================================

module nk_tb_clock #(
  parameter real PERIOD_NS = 10.0,
  parameter real PHASE_NS  = 0.0
) (
  output logic o_clk
);

  real ppm = 0.0;

  initial begin
    o_clk = 1'b0;
    #(PHASE_NS * 1ns);
    forever begin
      #(PERIOD_NS * (1.0 + ppm * 1.0e-6) * 0.5ns);
      o_clk = ~o_clk;
    end
  end

endmodule
