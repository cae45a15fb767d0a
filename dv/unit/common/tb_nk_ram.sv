// ============================================================================
// tb_nk_ram.sv : RAM wrapper testbench, array or tiled view
// ============================================================================

`timescale 1ns / 1ps

module tb_nk_ram;

  localparam realtime CORE_PERIOD = 1.667;
  localparam int WATCHDOG_STEPS = 100_000;

  logic       core_clk;
  logic [9:0] done;
  int         passed;
  int         failed;

  initial begin
    core_clk = 1'b0;
    forever #(CORE_PERIOD / 2) core_clk = !core_clk;
  end

  // Sizes pick different macros and row and column counts when tiled
  tb_ram_agent #(
      .DUAL (1'b1),
      .DEPTH(1000),
      .WIDTH(100),
      .SEED (41)
  ) u_rf_wide (
      .i_clk (core_clk),
      .o_done(done[0])
  );

  tb_ram_agent #(
      .DUAL (1'b1),
      .DEPTH(200),
      .WIDTH(40),
      .SEED (42)
  ) u_rf_narrow (
      .i_clk (core_clk),
      .o_done(done[1])
  );

  tb_ram_agent #(
      .DUAL (1'b1),
      .DEPTH(16),
      .WIDTH(8),
      .SEED (43)
  ) u_rf_flop (
      .i_clk (core_clk),
      .o_done(done[2])
  );

  tb_ram_agent #(
      .DUAL (1'b0),
      .DEPTH(3000),
      .WIDTH(70),
      .SEED (44)
  ) u_sp_deep (
      .i_clk (core_clk),
      .o_done(done[3])
  );

  tb_ram_agent #(
      .DUAL (1'b0),
      .DEPTH(300),
      .WIDTH(20),
      .SEED (45)
  ) u_sp_narrow (
      .i_clk (core_clk),
      .o_done(done[4])
  );

  tb_ram_agent #(
      .DUAL (1'b0),
      .DEPTH(512),
      .WIDTH(522),
      .SEED (46)
  ) u_sp_wide (
      .i_clk (core_clk),
      .o_done(done[5])
  );

  // Early controls, as the cell banks and the descriptor RAM use them
  tb_ram_agent #(
      .DUAL (1'b1),
      .EARLY(1'b1),
      .DEPTH(4500),
      .WIDTH(30),
      .SEED (47)
  ) u_rf_early (
      .i_clk (core_clk),
      .o_done(done[6])
  );

  tb_ram_agent #(
      .DUAL (1'b0),
      .EARLY(1'b1),
      .DEPTH(3000),
      .WIDTH(70),
      .SEED (48)
  ) u_sp_early (
      .i_clk (core_clk),
      .o_done(done[7])
  );

  tb_ram_agent #(
      .DUAL (1'b0),
      .EARLY(1'b1),
      .DEPTH(16),
      .WIDTH(8),
      .SEED (49)
  ) u_sp_early_flop (
      .i_clk (core_clk),
      .o_done(done[8])
  );

  // One entry, whose unreset address flop can start at 1
  tb_ram_agent #(
      .DUAL (1'b1),
      .EARLY(1'b1),
      .DEPTH(1),
      .WIDTH(12),
      .SEED (50)
  ) u_rf_early_single (
      .i_clk (core_clk),
      .o_done(done[9])
  );

  initial begin
    fork
      wait (&done);
      repeat (WATCHDOG_STEPS) @(posedge core_clk);
    join_any
    passed = u_rf_wide.passed + u_rf_narrow.passed + u_rf_flop.passed
           + u_sp_deep.passed + u_sp_narrow.passed + u_sp_wide.passed + u_rf_early.passed
           + u_sp_early.passed + u_sp_early_flop.passed + u_rf_early_single.passed;
    failed = u_rf_wide.failed + u_rf_narrow.failed + u_rf_flop.failed
           + u_sp_deep.failed + u_sp_narrow.failed + u_sp_wide.failed + u_rf_early.failed
           + u_sp_early.failed + u_sp_early_flop.failed + u_rf_early_single.failed;
    if (!(&done)) begin
      $display("FAIL watchdog: agents not done %b", done);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
