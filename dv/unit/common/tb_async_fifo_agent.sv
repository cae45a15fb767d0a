// ============================================================================
// tb_async_fifo_agent.sv : random traffic and resets for nk_async_fifo
// ============================================================================

`timescale 1ns / 1ps

module tb_async_fifo_agent #(
    parameter int          WIDTH     = 32,
    parameter int          ADDR_W    = 3,
    parameter realtime     WR_PERIOD = 6.4,
    parameter realtime     RD_PERIOD = 1.667,
    parameter int          WRITES    = 3000,
    parameter int unsigned SEED      = 1
) (
    output logic o_done
);

  localparam int DEPTH = 1 << ADDR_W;
  localparam int PTR_W = ADDR_W + 1;

  // The faster clock stands for the core clock, which always runs
  localparam bit WR_CLK_RUNS = WR_PERIOD <= RD_PERIOD;

  // Cycles from the later reset release to o_wr_ready, and from a write to
  // o_rd_valid on an empty FIFO
  localparam int MAX_WAKE_CYCLES = 5;
  localparam int MAX_PASS_CYCLES = 4;

  localparam realtime EDGE_OFFSET = 0.013;

  logic             wr_clk;
  logic             rd_clk;
  logic             wr_rst_n;
  logic             rd_rst_n;
  logic             wr_valid;
  logic [WIDTH-1:0] wr_data;
  logic             wr_ready;
  logic [PTR_W-1:0] wr_count;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             rd_ready;
  logic [PTR_W-1:0] rd_count;
  logic             wr_alive;
  logic             rd_alive;
  logic             run_rst_n;
  logic             free_rst_n;

  int               passed;
  int               failed;
  logic [WIDTH-1:0] model           [$];
  int               pushes;
  int               pops;
  int               flushes;
  int               wake_cycles;
  int               pass_cycles;
  logic [WIDTH-1:0] sequence_number;
  bit               stop_reading;

  nk_async_fifo #(
      .WIDTH      (WIDTH),
      .ADDR_W     (ADDR_W),
      .WR_CLK_RUNS(WR_CLK_RUNS)
  ) u_dut (
      .i_wr_clk  (wr_clk),
      .i_wr_rst_n(wr_rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_data (wr_data),
      .o_wr_ready(wr_ready),
      .o_wr_count(wr_count),
      .o_wr_alive(wr_alive),
      .i_rd_clk  (rd_clk),
      .i_rd_rst_n(rd_rst_n),
      .o_rd_valid(rd_valid),
      .o_rd_data (rd_data),
      .i_rd_ready(rd_ready),
      .o_rd_count(rd_count),
      .o_rd_alive(rd_alive)
  );

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %m t=%0t %s", $time, what);
    end
  endtask

  // ==========================================================================
  // Clocks
  // ==========================================================================

  initial begin
    wr_clk = 1'b0;
    forever #(WR_PERIOD / 2) wr_clk = !wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    #(RD_PERIOD / 3);
    forever #(RD_PERIOD / 2) rd_clk = !rd_clk;
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Either reset empties the FIFO after the transfer of the first edge of
  // the running side (the faster clock) that sees its hold. A reset closes
  // its own side at once, and the free side is closed from that edge until
  // its clear is released, which may come before the hold ends. Resets are driven away from both clock edges, so
  // no transfer can race the flush.
  assign run_rst_n  = WR_CLK_RUNS ? wr_rst_n : rd_rst_n;
  assign free_rst_n = WR_CLK_RUNS ? rd_rst_n : wr_rst_n;

  // The running side's hold, as sampled at its edge
  function automatic bit run_held();
    return u_dut.run_hold_r || !run_rst_n;
  endfunction

  bit held_last = 1'b0;

  function automatic void hold_flush(input bit held);
    if (held && !held_last) begin
      model.delete();
      flushes++;
    end
    held_last = held;
  endfunction

  function automatic bit free_closed();
    return !free_rst_n || !u_dut.free_clear_n;
  endfunction

  // Write side
  initial
    forever begin
      @(posedge wr_clk);
      check(!wr_alive || (wr_rst_n && !(WR_CLK_RUNS && run_held())), "write side alive in reset");
      if (!wr_rst_n || (WR_CLK_RUNS ? (run_held() && !wr_ready) : free_closed())) begin
        check(!wr_ready, "write ready during reset");
        if (WR_CLK_RUNS) hold_flush(run_held());
        wake_cycles = 0;
      end else begin
        automatic bit held = WR_CLK_RUNS && run_held();
        check(32'(wr_count) <= DEPTH, "write count above depth");
        check(held || 32'(wr_count) >= model.size(), "write count below occupancy");
        if (wr_valid && wr_ready) begin
          check(model.size() < DEPTH, "write accepted while full");
          model.push_back(wr_data);
          pushes++;
        end
        if (WR_CLK_RUNS) hold_flush(held);
        wake_cycles = (!wr_ready && !held && model.size() < DEPTH) ? wake_cycles + 1 : 0;
        check(wake_cycles <= MAX_WAKE_CYCLES + int'(RD_PERIOD / WR_PERIOD) + 1,
              "write side not ready with room");
      end
    end

  // Read side
  initial
    forever begin
      @(posedge rd_clk);
      check(!rd_alive || (rd_rst_n && !(!WR_CLK_RUNS && run_held())), "read side alive in reset");
      if (!rd_rst_n || (WR_CLK_RUNS ? free_closed() : (run_held() && !rd_valid))) begin
        check(!rd_valid, "read valid during reset");
        if (!WR_CLK_RUNS) hold_flush(run_held());
        pass_cycles = 0;
      end else begin
        automatic bit held = !WR_CLK_RUNS && run_held();
        check(held || 32'(rd_count) <= model.size(), "read count above occupancy");
        if (rd_valid) begin
          check(model.size() != 0, "read valid while empty");
          if (model.size() != 0) begin
            check(rd_data == model[0], $sformatf("data %h, expected %h", rd_data, model[0]));
          end
          if (rd_ready && model.size() != 0) begin
            void'(model.pop_front());
            pops++;
          end
        end
        if (!WR_CLK_RUNS) hold_flush(held);
        pass_cycles = (model.size() != 0 && !rd_valid && !held && free_rst_n) ? pass_cycles + 1 : 0;
        check(pass_cycles <= MAX_PASS_CYCLES + int'(WR_PERIOD / RD_PERIOD) + 1,
              "written entry not shown");
      end
    end

  // ==========================================================================
  // Write stimulus
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    o_done          = 1'b0;
    passed          = 0;
    failed          = 0;
    pushes          = 0;
    pops            = 0;
    flushes         = 0;
    wake_cycles     = 0;
    pass_cycles     = 0;
    sequence_number = '0;
    stop_reading    = 1'b0;
    wr_valid        = 1'b0;
    wr_data         = '0;
    wr_rst_n        = 1'b0;
    rd_rst_n        = 1'b0;
    #(WR_PERIOD * 4 + RD_PERIOD * 4 + EDGE_OFFSET);
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;

    for (int cycle = 0; cycle < WRITES; cycle++) begin
      @(negedge wr_clk);
      wr_valid = ($urandom % 100) < ((cycle / 400) % 2 == 0 ? 90 : 35);
      wr_data  = {WIDTH'($urandom)} ^ (sequence_number << 8);
      sequence_number++;
    end
    @(negedge wr_clk);
    wr_valid = 1'b0;
    stop_reading = 1'b1;
    repeat (DEPTH * 4 + 16) @(posedge rd_clk);
    repeat (4) @(posedge wr_clk);
    check(model.size() == 0 && !rd_valid, "not drained");
    check(wr_count == 0 && rd_count == 0, "counts not zero after drain");
    check(flushes >= 5, "reset scenarios did not run");
    check(pops > int'(WRITES * ((WR_PERIOD < RD_PERIOD) ? WR_PERIOD / RD_PERIOD : 1.0)) / 4,
          "too little traffic");
    $display("nk_async_fifo wr %0.3f ns rd %0.3f ns: %0d writes, %0d reads, %0d flushes",
             WR_PERIOD, RD_PERIOD, pushes, pops, flushes);
    o_done = 1'b1;
  end

  // ==========================================================================
  // Read stimulus
  // ==========================================================================

  initial begin
    rd_ready = 1'b0;
    forever begin
      @(negedge rd_clk);
      rd_ready = stop_reading || (($urandom % 100) < 60);
    end
  end

  // ==========================================================================
  // Resets in mid-traffic
  // ==========================================================================

  // Scenarios: write side alone, read side alone, a one-cycle pulse on each
  // side, and both overlapping. Each is released away from clock edges.
  task automatic pulse_reset(input bit write_side, input int cycles);
    if (write_side) begin
      @(negedge wr_clk);
      #(EDGE_OFFSET);
      wr_rst_n = 1'b0;
      repeat (cycles) @(negedge wr_clk);
      #(EDGE_OFFSET);
      wr_rst_n = 1'b1;
    end else begin
      @(negedge rd_clk);
      #(EDGE_OFFSET);
      rd_rst_n = 1'b0;
      repeat (cycles) @(negedge rd_clk);
      #(EDGE_OFFSET);
      rd_rst_n = 1'b1;
    end
  endtask

  initial begin
    #(WR_PERIOD * WRITES / 8);
    pulse_reset(1'b1, 6);
    #(WR_PERIOD * WRITES / 8);
    pulse_reset(1'b0, 6);
    #(WR_PERIOD * WRITES / 8);
    pulse_reset(1'b1, 1);
    #(WR_PERIOD * WRITES / 8);
    pulse_reset(1'b0, 1);
    #(WR_PERIOD * WRITES / 8);
    fork
      pulse_reset(1'b1, 5);
      begin
        #(WR_PERIOD * 2.5);
        pulse_reset(1'b0, 9);
      end
    join
  end

endmodule
