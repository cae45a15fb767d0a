// ============================================================================
// nk_sched_div.sv : restoring division for the cycle catch-up
// ============================================================================

module nk_sched_div
  import nk_pkg::*;
  import nk_sched_pkg::*;
#(
    parameter  int DIVIDEND_W = TIME_NS_W,
    parameter  int DIVISOR_W  = 32,
    // Leading dividend bits that always lie below the divisor
    parameter  int LEAD_W     = CATCH_LEAD_W,
    localparam int QUOT_W     = DIVIDEND_W - LEAD_W,
    localparam int STEP_W     = $clog2(QUOT_W + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_start,
    input logic [DIVIDEND_W-1:0] i_dividend,
    input logic [ DIVISOR_W-1:0] i_divisor,

    output logic                 o_busy,
    output logic                 o_done,
    output logic [   QUOT_W-1:0] o_quotient,
    output logic [DIVISOR_W-1:0] o_remainder
);

  // ==========================================================================
  // One quotient bit per cycle
  // ==========================================================================

  // The dividend bits not yet taken shift out of the top of num_r while the
  // quotient bits shift in at the bottom
  logic [   STEP_W-1:0] steps_r;
  logic [DIVISOR_W-1:0] divisor_r;
  logic [DIVISOR_W-1:0] rem_r;
  logic [   QUOT_W-1:0] num_r;
  logic [  DIVISOR_W:0] rem_shift;
  logic [DIVISOR_W+1:0] trial;
  logic                 fits;

  assign rem_shift = {rem_r, num_r[QUOT_W-1]};
  assign trial     = {1'b0, rem_shift} - {2'b0, divisor_r};
  assign fits      = !trial[DIVISOR_W+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
      o_done  <= 1'b0;
    end else begin
      o_done <= (steps_r == STEP_W'(1)) && !i_start;
      if (i_start) begin
        steps_r <= STEP_W'(QUOT_W);
      end else if (steps_r != '0) begin
        steps_r <= steps_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      divisor_r <= i_divisor;
      rem_r     <= DIVISOR_W'(i_dividend[DIVIDEND_W-1-:LEAD_W]);
      num_r     <= i_dividend[QUOT_W-1:0];
    end else if (steps_r != '0) begin
      rem_r <= fits ? trial[DIVISOR_W-1:0] : rem_shift[DIVISOR_W-1:0];
      num_r <= {num_r[QUOT_W-2:0], fits};
    end
  end

  assign o_busy      = steps_r != '0;
  assign o_quotient  = num_r;
  assign o_remainder = rem_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_lead_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> DIVISOR_W'(i_dividend[DIVIDEND_W-1-:LEAD_W]) < i_divisor);

  a_rem_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> rem_r < divisor_r);
`endif

endmodule
