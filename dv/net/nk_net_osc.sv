// ============================================================================
// nk_net_osc.sv : clock from a drifting oscillator
// ============================================================================

`timescale 1ns / 1fs

module nk_net_osc #(
  parameter real PERIOD_NS = 6.4,
  parameter real PHASE_NS  = 0.0,
  parameter real BASE_PPM  = 0.0,
  parameter real DRIFT_PPM = 0.0,
  parameter real DRIFT_US  = 1000.0,
  parameter real DRIFT_RAD = 0.0
) (
  input  logic i_run,
  output logic o_clk
);

  // Slow sinusoidal drift around a fixed offset
  function automatic real ppm_at(realtime t);
    return BASE_PPM + DRIFT_PPM * $sin(6.283185307179586 * (t / 1us) / DRIFT_US + DRIFT_RAD);
  endfunction

  // The half period is taken again every 64 edges, which follows the drift
  // to well under 0.01 ppm and keeps the sine out of every edge
  realtime half_period;
  int      edges_left;

  initial begin
    o_clk      = 1'b0;
    edges_left = 0;
    #(PHASE_NS * 1ns);
    forever begin
      if (!i_run) begin
        o_clk = 1'b0;
        @(posedge i_run);
      end
      if (edges_left == 0) begin
        half_period = PERIOD_NS * (1.0 + ppm_at($realtime) * 1.0e-6) * 0.5ns;
        edges_left  = 64;
      end
      edges_left--;
      #(half_period);
      o_clk = ~o_clk;
    end
  end

endmodule
