// ============================================================================
// tb_sync_pulse_agent.sv : pulse counts and resets for nk_sync_pulse
// ============================================================================

`timescale 1ns / 1ps

module tb_sync_pulse_agent #(
    parameter realtime     SRC_PERIOD = 1.667,
    parameter realtime     DST_PERIOD = 6.4,
    parameter int          PULSES     = 200,
    parameter int unsigned SEED       = 1
) (
    output logic o_done
);

  logic src_clk;
  logic dst_clk;
  logic src_rst_n;
  logic dst_rst_n;
  logic dst_alive;
  logic pulse_in;
  logic pulse_out;

  int   passed;
  int   failed;
  int   received;
  int   gap;

  nk_reset_sync u_dst_alive_sync (
      .i_clk  (src_clk),
      .i_rst_n(dst_rst_n),
      .o_rst_n(dst_alive)
  );

  nk_sync_pulse u_dut (
      .i_src_clk  (src_clk),
      .i_src_rst_n(src_rst_n),
      .i_dst_alive(dst_alive),
      .i_pulse    (pulse_in),
      .i_dst_clk  (dst_clk),
      .i_dst_rst_n(dst_rst_n),
      .o_pulse    (pulse_out)
  );

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %m t=%0t %s", $time, what);
    end
  endtask

  initial begin
    src_clk = 1'b0;
    forever #(SRC_PERIOD / 2) src_clk = !src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    #(DST_PERIOD / 7);
    forever #(DST_PERIOD / 2) dst_clk = !dst_clk;
  end

  initial
    forever begin
      @(posedge dst_clk);
      if (pulse_out) begin
        received++;
      end
    end

  // Send pulses at least four destination cycles apart
  task automatic send(input int count);
    for (int n = 0; n < count; n++) begin
      @(negedge src_clk);
      pulse_in = 1'b1;
      @(negedge src_clk);
      pulse_in = 1'b0;
      gap = int'(DST_PERIOD * 4 / SRC_PERIOD) + 1 + $urandom % 6;
      repeat (gap) @(negedge src_clk);
    end
    #(DST_PERIOD * 6);
  endtask

  initial begin
    void'($urandom(SEED));
    o_done    = 1'b0;
    passed    = 0;
    failed    = 0;
    received  = 0;
    pulse_in  = 1'b0;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    #(DST_PERIOD * 4 + SRC_PERIOD * 4);
    @(negedge src_clk);
    src_rst_n = 1'b1;
    @(negedge dst_clk);
    dst_rst_n = 1'b1;

    // The first pulse waits at the source until the destination is seen
    // running, so the spacing of the traffic below starts after that
    #(DST_PERIOD * 4 + SRC_PERIOD * 3);

    // Plain traffic, ending with the toggle set
    send(PULSES + 1);
    check(received == PULSES + 1, $sformatf("received %0d of %0d", received, PULSES + 1));

    // Source reset alone, with the toggle set, must not make a pulse
    received = 0;
    @(negedge src_clk);
    src_rst_n = 1'b0;
    repeat (3) @(negedge src_clk);
    src_rst_n = 1'b1;
    #(DST_PERIOD * 8);
    check(received == 0, "pulse from a source reset");

    // A pulse in the first source cycle after a source reset arrives
    @(negedge src_clk);
    src_rst_n = 1'b0;
    repeat (3) @(negedge src_clk);
    src_rst_n = 1'b1;
    pulse_in  = 1'b1;
    @(negedge src_clk);
    pulse_in = 1'b0;
    #(DST_PERIOD * 8 + SRC_PERIOD * 4);
    check(received == 1, $sformatf("%0d pulses from one sent right after a source reset", received
          ));

    // A pulse sent in the last source cycle before a source reset arrives
    received = 0;
    @(negedge src_clk);
    pulse_in = 1'b1;
    @(negedge src_clk);
    pulse_in  = 1'b0;
    src_rst_n = 1'b0;
    repeat (3) @(negedge src_clk);
    src_rst_n = 1'b1;
    #(DST_PERIOD * 8);
    check(received == 1, $sformatf("%0d pulses from one sent right before a source reset", received
          ));

    // Destination reset alone, then a pulse once the source has seen the
    // release, while the destination may still hold
    received = 0;
    @(negedge dst_clk);
    dst_rst_n = 1'b0;
    repeat (2) @(negedge dst_clk);
    dst_rst_n = 1'b1;
    repeat (3) @(negedge src_clk);
    pulse_in = 1'b1;
    @(negedge src_clk);
    pulse_in = 1'b0;
    #(DST_PERIOD * 8 + SRC_PERIOD * 4);
    check(received == 1, $sformatf(
          "%0d pulses from one sent right after a destination reset", received));
    received = 0;
    send(PULSES / 4);
    check(received == PULSES / 4, $sformatf("after resets received %0d of %0d", received, PULSES / 4
          ));
    o_done = 1'b1;
  end

endmodule
