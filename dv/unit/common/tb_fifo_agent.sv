// ============================================================================
// tb_fifo_agent.sv : random traffic and checks for one nk_fifo
// ============================================================================

`timescale 1ns / 1ps

module tb_fifo_agent #(
    parameter int          WIDTH  = 16,
    parameter int          DEPTH  = 5,
    parameter int          CYCLES = 4000,
    parameter int unsigned SEED   = 1
) (
    input  logic i_clk,
    output logic o_done
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  // Flop and RAM storage alike show a write on the next cycle
  localparam int MAX_LATENCY = 0;

  logic               rst_n;
  logic               wr_valid;
  logic [  WIDTH-1:0] wr_data;
  logic               wr_ready;
  logic               rd_valid;
  logic [  WIDTH-1:0] rd_data;
  logic               rd_ready;
  logic [COUNT_W-1:0] count;

  int                 passed;
  int                 failed;
  logic [  WIDTH-1:0] model    [$];
  int                 waiting;
  int                 pushes;
  int                 pops;

  nk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_data (wr_data),
      .o_wr_ready(wr_ready),
      .o_rd_valid(rd_valid),
      .o_rd_data (rd_data),
      .i_rd_ready(rd_ready),
      .o_count   (count)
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
  // Reference model and checks
  // ==========================================================================

  initial
    forever begin
      @(posedge i_clk);
      if (!rst_n) begin
        check(!wr_ready && !rd_valid, "ready or valid during reset");
        model.delete();
        waiting = 0;
      end else begin
        check(32'(count) == model.size(), $sformatf("count %0d, model %0d", count, model.size()));
        check(wr_ready == (model.size() < DEPTH), "ready does not follow occupancy");
        if (rd_valid) begin
          check(model.size() != 0, "valid while empty");
          if (model.size() != 0) begin
            check(rd_data == model[0], $sformatf("data %h, expected %h", rd_data, model[0]));
          end
        end
        waiting = (model.size() != 0 && !rd_valid) ? waiting + 1 : 0;
        check(waiting <= MAX_LATENCY, "head entry not shown");
        if (rd_valid && rd_ready && model.size() != 0) begin
          void'(model.pop_front());
          pops++;
        end
        if (wr_valid && wr_ready) begin
          model.push_back(wr_data);
          pushes++;
        end
      end
    end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int write_pct;
  int read_pct;

  initial begin
    void'($urandom(SEED));
    o_done   = 1'b0;
    passed   = 0;
    failed   = 0;
    pushes   = 0;
    pops     = 0;
    waiting  = 0;
    rst_n    = 1'b0;
    wr_valid = 1'b0;
    wr_data  = '0;
    rd_ready = 1'b0;
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Traffic phases change the fill level
      if (cycle % 500 == 0) begin
        write_pct = 10 + $urandom % 90;
        read_pct  = 10 + $urandom % 90;
      end
      wr_valid = ($urandom % 100) < write_pct;
      wr_data  = WIDTH'({$urandom, $urandom, $urandom});
      rd_ready = ($urandom % 100) < read_pct;

      // Reset in mid-traffic, traffic keeps coming
      if (cycle % 1300 == 700) begin
        rst_n = 1'b0;
      end else if (!rst_n && ($urandom % 3 == 0)) begin
        rst_n = 1'b1;
      end
      @(negedge i_clk);
    end

    // Drain
    rst_n    = 1'b1;
    wr_valid = 1'b0;
    rd_ready = 1'b1;
    repeat (DEPTH + 8) @(negedge i_clk);
    check(model.size() == 0 && count == 0 && !rd_valid, "not drained");
    check(pushes > CYCLES / 10 && pops > CYCLES / 10, "too little traffic");
    $display("nk_fifo WIDTH=%0d DEPTH=%0d: %0d writes, %0d reads", WIDTH, DEPTH, pushes, pops);
    o_done = 1'b1;
  end

endmodule
