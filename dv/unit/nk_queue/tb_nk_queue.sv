// ============================================================================
// tb_nk_queue.sv : queue and egress unit testbench
// ============================================================================

module tb_nk_queue;

  // ==========================================================================
  // Clock
  // ==========================================================================

  logic clk = 1'b0;

  always #5 clk = !clk;

  // ==========================================================================
  // Environments
  // ==========================================================================

  int   pass_net;
  int   fail_net;
  logic done_net;
  int   pass_host;
  int   fail_host;
  logic done_host;

  tb_queue_env #(
      .PORT_ID(2),
      .SEED   (11)
  ) u_net (
      .i_clk (clk),
      .o_pass(pass_net),
      .o_fail(fail_net),
      .o_done(done_net)
  );

  tb_queue_env #(
      .PORT_ID(8),
      .SEED   (23),
      .CYCLES (20000)
  ) u_host (
      .i_clk (clk),
      .o_pass(pass_host),
      .o_fail(fail_host),
      .o_done(done_host)
  );

  int   pass_egress;
  int   fail_egress;
  logic done_egress;

  tb_egress_env #(
      .PORT_ID(1),
      .SEED   (7)
  ) u_egress (
      .i_clk (clk),
      .o_pass(pass_egress),
      .o_fail(fail_egress),
      .o_done(done_egress)
  );

  int   pass_egress_host;
  int   fail_egress_host;
  logic done_egress_host;

  tb_egress_env #(
      .PORT_ID(8),
      .SEED   (9)
  ) u_egress_host (
      .i_clk (clk),
      .o_pass(pass_egress_host),
      .o_fail(fail_egress_host),
      .o_done(done_egress_host)
  );

  // ==========================================================================
  // Summary
  // ==========================================================================

  initial begin
    int passed;
    int failed;

    #1;
    wait (done_net && done_host && done_egress && done_egress_host);
    passed = pass_net + pass_host + pass_egress + pass_egress_host;
    failed = fail_net + fail_host + fail_egress + fail_egress_host;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #50_000_000;
    $display("timeout");
    $display("0 passed, 1 failed");
    $fatal(1);
  end

endmodule
