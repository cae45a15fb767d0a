// ============================================================================
// nk_egress_step.sv : guard band while a forward clock step waits
// ============================================================================

module nk_egress_step
  import nk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                        i_step_pend,
    input logic signed [TIME_NS_W-1:0] i_step_pend_ns,
    input logic                        i_running,

    // Wire state of the guard band, modulo 2^32 ns
    input logic        [31:0] i_now,
    input logic        [31:0] i_free,
    input logic               i_next_valid,
    input logic        [31:0] i_next,
    input logic signed [31:0] i_slack,

    output logic               o_wait,
    output logic               o_block,
    output logic signed [31:0] o_slack,
    output logic               o_clear
);

  // A step of 2^30 ns or more is never checked against a window, and waits
  // for the wire to be free
  localparam int STEP_BIG_BIT = 30;
  localparam int ARM_CYCLES = 8;
  localparam int ARM_W = 4;

  // Only the sign of b - a is needed. Its high half is formed for both
  // borrows and picked by the borrow of the low half (carry select), because
  // the adders are ripple carry.
  function automatic logic later(input logic [31:0] a, input logic [31:0] b);
    // verilator lint_off UNUSEDSIGNAL
    logic [16:0] low;
    logic [15:0] high_plain;
    logic [15:0] high_borrow;
    // verilator lint_on UNUSEDSIGNAL
    low         = {1'b0, b[15:0]} - {1'b0, a[15:0]};
    high_plain  = b[31:16] - a[31:16];
    high_borrow = b[31:16] + ~a[31:16];
    return (low[16] && high_borrow[15]) || (!low[16] && high_plain[15]);
  endfunction

  logic                        fwd_r;
  logic                        big_r;
  logic        [         31:0] delta_r;
  logic        [         31:0] delta_late_r;
  logic signed [TIME_NS_W-1:0] pend_ns_r;
  logic        [    ARM_W-1:0] arm_r;
  logic        [         31:0] free_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_r   <= 1'b0;
      o_wait  <= 1'b0;
      o_block <= 1'b0;
    end else begin
      fwd_r   <= i_step_pend && (i_step_pend_ns > 0);
      o_wait  <= fwd_r;
      o_block <= fwd_r && big_r;
    end
  end

  // The slack is a cycle old when D is taken off it, so 2 ns more is taken
  always_ff @(posedge i_clk) begin
    pend_ns_r    <= i_step_pend_ns;
    big_r        <= (i_step_pend_ns[TIME_NS_W-1:STEP_BIG_BIT] != '0);
    delta_r      <= i_step_pend_ns[31:0];
    delta_late_r <= i_step_pend_ns[31:0] + 32'd2;
    o_slack      <= i_slack - $signed(delta_late_r);
    free_step_r  <= i_free + delta_r;
  end

  // Choices made before the fit bits carried the step reach F within seven
  // cycles, so the wire is judged only after that. A launched timed frame
  // counts as well, because a step must not move a window onto it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_step_pend || (i_step_pend_ns != pend_ns_r)) begin
      arm_r <= '0;
    end else if (arm_r != ARM_W'(ARM_CYCLES)) begin
      arm_r <= arm_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_clear <= 1'b1;
    end else begin
      o_clear <= !fwd_r || !i_running || ((arm_r == ARM_W'(ARM_CYCLES)) &&
                                          (!later(i_free, i_now) || (
                                           !big_r && i_next_valid && !later(free_step_r, i_next))));
    end
  end

endmodule
