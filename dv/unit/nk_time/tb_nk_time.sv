// ============================================================================
// tb_nk_time.sv : time base step unit testbench
// ============================================================================

module tb_nk_time;

  import nk_pkg::*;

  localparam logic [7:0] OFF_RATE       = 8'h14;
  localparam logic [7:0] OFF_STEP_LO    = 8'h24;
  localparam logic [7:0] OFF_STEP_HI    = 8'h28;
  localparam logic [7:0] OFF_STEP_COUNT = 8'h30;

  localparam int RANDOM_STEPS = 400;

  // ==========================================================================
  // Clock, reset and the time base
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  logic                                req_valid;
  nk_csr_req_t                         req;
  logic                                req_ready;
  logic                                rsp_valid;
  nk_csr_rsp_t                         rsp;
  nk_time_cmd_t                        cmd;
  logic                                step_hold;
  nk_time_t                            now;
  nk_time_t                            now_mono;
  logic signed  [       INC_DEV_W-1:0] now_dev;
  logic signed  [       INC_DEV_W-1:0] mono_dev;
  logic                                step_valid;
  logic                                step_next;
  logic signed  [       TIME_NS_W-1:0] step_delta;
  logic                                step_pend;
  logic signed  [       TIME_NS_W-1:0] step_pend_ns;

  nk_time u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_req_valid   (req_valid),
      .i_req         (req),
      .o_req_ready   (req_ready),
      .o_rsp_valid   (rsp_valid),
      .o_rsp         (rsp),
      .i_cmd         (cmd),
      .i_step_hold   (step_hold),
      .o_now         (now),
      .o_now_mono    (now_mono),
      .o_now_dev     (now_dev),
      .o_mono_dev    (mono_dev),
      .o_step_valid  (step_valid),
      .o_step_next   (step_next),
      .o_step_delta  (step_delta),
      .o_step_pend   (step_pend),
      .o_step_pend_ns(step_pend_ns)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int     passed = 0;
  int     failed = 0;
  longint cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // ==========================================================================
  // Offset of local time from the monotonic count
  // ==========================================================================

  // With no slew both counts take the same increment, so their difference
  // changes only by a step, in the cycle that the step is reported.
  logic [TIME_NS_W+TIME_FRAC_W-1:0] offset;
  logic [TIME_NS_W+TIME_FRAC_W-1:0] offset_prev;
  logic [TIME_NS_W+TIME_FRAC_W-1:0] jump;
  logic                             offset_valid;
  int                               reported_steps;
  logic [         TIME_NS_W-1:0]    last_delta;

  assign offset = now - now_mono;
  assign jump   = offset - offset_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_valid   <= 1'b0;
      reported_steps <= 0;
    end else begin
      offset_prev  <= offset;
      offset_valid <= 1'b1;
      if (offset_valid && step_valid) begin
        reported_steps <= reported_steps + 1;
        last_delta     <= step_delta;
        check(jump == {step_delta, {TIME_FRAC_W{1'b0}}},
              $sformatf("local time jumped by 0x%024h for a reported step of %0d ns",
                        jump, step_delta));
      end else if (offset_valid && jump != '0) begin
        check(1'b0, $sformatf("local time moved by 0x%024h with no step reported", jump));
      end
    end
  end

  // Each step is announced exactly one cycle before it is reported
  logic step_next_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_next_prev <= 1'b0;
    end else begin
      if (step_valid || step_next_prev) begin
        check(step_valid == step_next_prev,
              $sformatf("step reported %0d with announce %0d a cycle earlier", step_valid,
                        step_next_prev));
      end
      step_next_prev <= step_next;
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic reg_access(input bit write, input logic [7:0] offset_addr,
                            input logic [31:0] data, output logic [31:0] rdata);
    int waited;
    @(negedge clk);
    req_valid = 1'b1;
    req       = '{write: write, addr: CSR_ADDR_W'(offset_addr), wdata: data};
    waited    = 0;
    while (!req_ready && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    req_valid = 1'b0;
    waited    = 0;
    while (!rsp_valid && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(rsp_valid && !rsp.err,
          $sformatf("%s of register %02h answered", write ? "write" : "read", offset_addr));
    rdata = rsp.rdata;
  endtask

  task automatic reg_write(input logic [7:0] offset_addr, input logic [31:0] data);
    logic [31:0] unused;
    reg_access(1'b1, offset_addr, data, unused);
  endtask

  task automatic reg_read(input logic [7:0] offset_addr, output logic [31:0] data);
    reg_access(1'b0, offset_addr, '0, data);
  endtask

  // ==========================================================================
  // Steps
  // ==========================================================================

  // A step is requested by the host (STEP_LO then STEP_HI) or by the
  // synchronization command, and must be reported once with its own size.
  task automatic do_step(input logic [TIME_NS_W-1:0] step, input bit from_sync);
    logic [31:0] count_before;
    logic [31:0] count_after;
    int          reported_before;
    int          waited;

    reg_read(OFF_STEP_COUNT, count_before);
    reported_before = reported_steps;

    if (from_sync) begin
      @(negedge clk);
      cmd.step_valid = 1'b1;
      cmd.step_ns    = step;
      @(negedge clk);
      cmd.step_valid = 1'b0;
    end else begin
      reg_write(OFF_STEP_LO, step[31:0]);
      reg_write(OFF_STEP_HI, step[63:32]);
    end

    waited = 0;
    while (reported_steps == reported_before && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);

    check(reported_steps == reported_before + 1,
          $sformatf("step of %0d ns (%s) reported %0d times", $signed(step),
                    from_sync ? "sync" : "host", reported_steps - reported_before));
    check(last_delta == step, $sformatf("step of %0d ns reported as %0d ns", $signed(step),
                                        $signed(last_delta)));
    check(!step_pend, $sformatf("step of %0d ns still pending", $signed(step)));
    reg_read(OFF_STEP_COUNT, count_after);
    check(count_after == count_before + 1,
          $sformatf("STEP_COUNT went from %0d to %0d", count_before, count_after));
  endtask

  // Sizes whose low 16 ns bits are all ones, their neighbours and the extremes
  localparam int EDGE_STEPS = 20;
  localparam logic [TIME_NS_W-1:0] EDGE_STEP[EDGE_STEPS] = '{
      64'h0000_0000_0000_FFFF, 64'h0000_0000_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF,
      64'hFFFF_FFFF_FFFE_FFFF, 64'hFFFF_FFFE_FFFF_FFFF, 64'h0000_0000_0001_0000,
      64'h0000_0000_0000_FFFE, 64'hFFFF_FFFF_FFFF_FFFE, 64'h0000_0000_0000_0001,
      64'hFFFF_FFFF_FFFF_0000, 64'hFFFF_FFFF_FFFF_0001, 64'h0000_0000_0001_FFFF,
      64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_FFFF,
      64'h0000_0000_0000_0000, 64'h0000_1234_5678_FFFF, 64'hFFFF_EDCB_A987_FFFF,
      64'h0000_0000_0000_0010, 64'hFFFF_FFFF_FFFF_FFF0
  };

  task automatic do_reset();
    rst_n     = 1'b0;
    req_valid = 1'b0;
    req       = '0;
    cmd       = '0;
    step_hold = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
  endtask

  // Hold requests from the egress come and go at random
  bit hold_random = 0;
  always @(posedge clk) begin
    if (hold_random) begin
      step_hold <= ($urandom_range(0, 7) == 0);
    end
  end

  initial begin
    logic [TIME_NS_W-1:0] step;
    logic [31:0]          rate;

    do_reset();

    // Edge sizes from both sources at nominal rate
    foreach (EDGE_STEP[i]) begin
      do_step(EDGE_STEP[i], 1'b0);
      do_step(EDGE_STEP[i], 1'b1);
    end

    // The same sizes at the rate limits
    foreach (EDGE_STEP[i]) begin
      rate = (i % 2 == 0) ? 32'h0036_9D03 : 32'hFFC9_62FD;
      reg_write(OFF_RATE, rate);
      do_step(EDGE_STEP[i], i % 3 == 0);
    end

    // Random sizes, held now and then
    hold_random = 1;
    for (int i = 0; i < RANDOM_STEPS; i++) begin
      step = {$urandom(), $urandom()};
      case ($urandom_range(0, 3))
        0: step[15:0] = '1;
        1: step = 64'($signed(step[19:0]));
        default: ;
      endcase
      do_step(step, $urandom_range(0, 1) == 1);
    end
    hold_random = 0;

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (400_000) @(posedge clk);
    check(1'b0, "test timed out");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
