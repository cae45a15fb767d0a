// ============================================================================
// tb_nk_common.sv : FIFO and synchronizer wrapper testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_nk_common;

  localparam realtime CORE_PERIOD = 1.667;
  localparam int WATCHDOG_STEPS = 200_000;

  logic        core_clk;
  logic [11:0] done;
  int          passed;
  int          failed;

  initial begin
    core_clk = 1'b0;
    forever #(CORE_PERIOD / 2) core_clk = !core_clk;
  end

  // ==========================================================================
  // Synchronous FIFOs
  // ==========================================================================

  // Flop storage, depth not a power of two
  tb_fifo_agent #(
      .WIDTH(16),
      .DEPTH(5),
      .SEED (11)
  ) u_fifo_flop (
      .i_clk (core_clk),
      .o_done(done[0])
  );

  // Register-file storage with the bypass register, over and under 4,096 bits
  tb_fifo_agent #(
      .WIDTH(80),
      .DEPTH(64),
      .SEED (12)
  ) u_fifo_ram (
      .i_clk (core_clk),
      .o_done(done[1])
  );

  tb_fifo_agent #(
      .WIDTH(300),
      .DEPTH(8),
      .SEED (14)
  ) u_fifo_rf (
      .i_clk (core_clk),
      .o_done(done[9])
  );

  tb_fifo_agent #(
      .WIDTH(8),
      .DEPTH(1),
      .SEED (13)
  ) u_fifo_one (
      .i_clk (core_clk),
      .o_done(done[2])
  );

  // ==========================================================================
  // Dual-clock FIFOs
  // ==========================================================================

  // XGMII receive into the core
  tb_async_fifo_agent #(
      .WIDTH    (72),
      .ADDR_W   (3),
      .WR_PERIOD(6.4),
      .RD_PERIOD(1.667),
      .SEED     (21)
  ) u_async_up (
      .o_done(done[3])
  );

  // Core into the GMII transmit side
  tb_async_fifo_agent #(
      .WIDTH    (32),
      .ADDR_W   (2),
      .WR_PERIOD(1.667),
      .RD_PERIOD(8.0),
      .SEED     (22)
  ) u_async_down (
      .o_done(done[4])
  );

  // Nearly equal clocks
  tb_async_fifo_agent #(
      .WIDTH    (16),
      .ADDR_W   (4),
      .WR_PERIOD(6.4),
      .RD_PERIOD(6.401),
      .SEED     (23)
  ) u_async_near (
      .o_done(done[5])
  );

  // Register-file storage, into the core and out of it
  tb_async_fifo_agent #(
      .WIDTH    (267),
      .ADDR_W   (3),
      .WR_PERIOD(6.4),
      .RD_PERIOD(1.667),
      .SEED     (24)
  ) u_async_rf_up (
      .o_done(done[10])
  );

  tb_async_fifo_agent #(
      .WIDTH    (267),
      .ADDR_W   (3),
      .WR_PERIOD(1.667),
      .RD_PERIOD(8.0),
      .SEED     (25)
  ) u_async_rf_down (
      .o_done(done[11])
  );

  // ==========================================================================
  // Pulse synchronizers
  // ==========================================================================

  tb_sync_pulse_agent #(
      .SRC_PERIOD(1.667),
      .DST_PERIOD(6.4),
      .SEED      (31)
  ) u_pulse_down (
      .o_done(done[6])
  );

  tb_sync_pulse_agent #(
      .SRC_PERIOD(8.0),
      .DST_PERIOD(1.667),
      .SEED      (32)
  ) u_pulse_up (
      .o_done(done[7])
  );

  tb_sync_pulse_agent #(
      .SRC_PERIOD(6.4),
      .DST_PERIOD(6.399),
      .SEED      (33)
  ) u_pulse_near (
      .o_done(done[8])
  );

  // ==========================================================================
  // Result
  // ==========================================================================

  initial begin
    fork
      wait (&done);
      repeat (WATCHDOG_STEPS) @(posedge core_clk);
    join_any
    passed = u_fifo_flop.passed + u_fifo_ram.passed + u_fifo_rf.passed + u_fifo_one.passed
           + u_async_up.passed + u_async_down.passed + u_async_near.passed
           + u_async_rf_up.passed + u_async_rf_down.passed
           + u_pulse_down.passed + u_pulse_up.passed + u_pulse_near.passed;
    failed = u_fifo_flop.failed + u_fifo_ram.failed + u_fifo_rf.failed + u_fifo_one.failed
           + u_async_up.failed + u_async_down.failed + u_async_near.failed
           + u_async_rf_up.failed + u_async_rf_down.failed
           + u_pulse_down.failed + u_pulse_up.failed + u_pulse_near.failed;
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
