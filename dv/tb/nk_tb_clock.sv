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
  bit  run = 1'b1;

  // Each edge is placed at its own instant, kept in a real, so that the
  // femtosecond rounding of every delay does not add up. With 1/600 MHz it
  // would otherwise run the core clock 0.4 ppm fast.
  initial begin
    realtime next_edge;
    o_clk     = 1'b0;
    next_edge = PHASE_NS + PERIOD_NS * (1.0 + ppm * 1.0e-6) * 0.5;
    forever begin
      #(next_edge - $realtime);

      // A stopped clock stays low and rises half a period after it is let run
      if (!o_clk && !run) begin
        wait (run);
        next_edge = $realtime + PERIOD_NS * (1.0 + ppm * 1.0e-6) * 0.5;
        continue;
      end

      o_clk = ~o_clk;
      next_edge += PERIOD_NS * (1.0 + ppm * 1.0e-6) * 0.5;
    end
  end

endmodule
