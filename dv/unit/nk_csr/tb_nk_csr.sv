// ============================================================================
// tb_nk_csr.sv : register block unit testbench
// ============================================================================

module tb_nk_csr;

  import nk_pkg::*;

  // Unit time-out of the specification, in core cycles
  localparam int TIMEOUT = 65536;

  // Fault record and interrupt delays of the specification
  localparam int LOG_DELAY_MAX = 18;
  localparam int RESPONSE_SLACK = 8;

  localparam logic [CSR_ADDR_W-1:0] UNIT_ADDR[NUM_UNITS] = '{
      BLK_TIME + 24'h10,
      BLK_SYNC + 24'h08,
      BLK_LOOKUP + 24'h14,
      TBL_POLICE + 24'h40,
      BLK_HOST + 24'h0C,
      BLK_SCHED + 24'h24
  };

  // ==========================================================================
  // Clock, reset and the register block
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  logic                         awvalid;
  logic                         awready;
  logic        [CSR_ADDR_W-1:0] awaddr;
  logic                         wvalid;
  logic                         wready;
  logic        [          31:0] wdata;
  logic        [           3:0] wstrb;
  logic                         bvalid;
  logic                         bready;
  logic        [           1:0] bresp;
  logic                         arvalid;
  logic                         arready;
  logic        [CSR_ADDR_W-1:0] araddr;
  logic                         rvalid;
  logic                         rready;
  logic        [          31:0] rdata;
  logic        [           1:0] rresp;

  nk_cfg_t                      cfg;
  logic                         unit_req_valid[NUM_UNITS];
  nk_csr_req_t                  unit_req;
  logic                         unit_req_ready[NUM_UNITS];
  logic                         unit_rsp_valid[NUM_UNITS];
  nk_csr_rsp_t                  unit_rsp      [NUM_UNITS];
  nk_time_t                     now;
  logic                         irq;
  nk_cnt_ev_t  [ NUM_PORTS-1:0] cnt_ev;
  nk_cnt_ev_t  [ NUM_PORTS-1:0] port_cnt_ev;

  nk_csr u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axil_awvalid  (awvalid),
      .o_axil_awready  (awready),
      .i_axil_awaddr   (awaddr),
      .i_axil_awprot   (3'd0),
      .i_axil_wvalid   (wvalid),
      .o_axil_wready   (wready),
      .i_axil_wdata    (wdata),
      .i_axil_wstrb    (wstrb),
      .o_axil_bvalid   (bvalid),
      .i_axil_bready   (bready),
      .o_axil_bresp    (bresp),
      .i_axil_arvalid  (arvalid),
      .o_axil_arready  (arready),
      .i_axil_araddr   (araddr),
      .i_axil_arprot   (3'd0),
      .o_axil_rvalid   (rvalid),
      .i_axil_rready   (rready),
      .o_axil_rdata    (rdata),
      .o_axil_rresp    (rresp),
      .o_cfg           (cfg),
      .o_unit_req_valid(unit_req_valid),
      .o_unit_req      (unit_req),
      .i_unit_req_ready(unit_req_ready),
      .i_unit_rsp_valid(unit_rsp_valid),
      .i_unit_rsp      (unit_rsp),
      .i_now           (now),
      .i_link_up       ('1),
      .i_init_done     (1'b1),
      .i_cnt_ev        (cnt_ev),
      .i_port_cnt_ev   (port_cnt_ev),
      .i_rx_len_ev     ('0),
      .i_tx_len_ev     ('0),
      .i_fault_valid   ('0),
      .i_fault         ('0),
      .i_ecc_corrected (1'b0),
      .i_ecc_double    (1'b0),
      .i_free_cells    ('0),
      .i_used_cells    ('0),
      .i_sync_state    (2'd0),
      .i_sched_irq     (1'b0),
      .i_host_irq      (1'b0),
      .o_irq           (irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int     passed = 0;
  int     failed = 0;
  longint cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  // Local time runs at 5 ns a cycle, so a record's time names its cycle
  always @(posedge clk) begin
    cycle    <= cycle + 1;
    now.ns   <= 64'(cycle + 1) * 64'd5;
    now.frac <= '0;
  end

  // ==========================================================================
  // Stand-in units
  // ==========================================================================

  // ANSWER takes one request at a time and replies delay cycles after the
  // first cycle the request is presented. PIPE does the same but takes a
  // second request while it owes the first. HOLD replies only when released,
  // and NEVER_READY takes nothing.
  typedef enum int {
    ANSWER,
    PIPE,
    HOLD,
    NEVER_READY
  } unit_mode_e;

  unit_mode_e         mode        [NUM_UNITS];
  int                 delay       [NUM_UNITS];
  bit                 release_hold[NUM_UNITS];
  longint             presented_at[NUM_UNITS];
  bit                 presenting  [NUM_UNITS];
  int                 requests    [NUM_UNITS];
  bit          [31:0] last_wdata  [NUM_UNITS];

  // Owed answers, the oldest in slot 0
  bit                 busy        [NUM_UNITS] [2];
  nk_csr_req_t        taken       [NUM_UNITS] [2];
  longint             due         [NUM_UNITS] [2];

  function automatic logic [31:0] unit_word(int u, logic [CSR_ADDR_W-1:0] addr);
    return {4'(u), 4'hA, addr};
  endfunction

  always @(posedge clk) begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (!rst_n) begin
        busy[u]       <= '{default: 0};
        presenting[u] <= 1'b0;
      end else begin
        automatic bit          held    [2] = busy[u];
        automatic nk_csr_req_t held_req[2] = taken[u];
        automatic longint      held_due[2] = due[u];
        if (unit_req_valid[u] && !presenting[u]) begin
          presenting[u]   <= 1'b1;
          presented_at[u] <= cycle;
        end
        if (unit_rsp_valid[u]) begin
          held[0]     = held[1];
          held_req[0] = held_req[1];
          held_due[0] = held_due[1];
          held[1]     = 1'b0;
        end
        if (unit_req_valid[u] && unit_req_ready[u]) begin
          automatic int     slot = held[0] ? 1 : 0;
          automatic longint first = presenting[u] ? presented_at[u] : cycle;
          held[slot]     = 1'b1;
          held_req[slot] = unit_req;
          held_due[slot] = first + longint'(delay[u]);
          presenting[u] <= 1'b0;
          requests[u]   <= requests[u] + 1;
          if (!presenting[u]) presented_at[u] <= cycle;
          if (unit_req.write) last_wdata[u] <= unit_req.wdata;
        end
        busy[u]  <= held;
        taken[u] <= held_req;
        due[u]   <= held_due;
      end
    end
  end

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      case (mode[u])
        ANSWER, HOLD: unit_req_ready[u] = rst_n && !busy[u][0];
        PIPE:         unit_req_ready[u] = rst_n && !busy[u][1];
        default:      unit_req_ready[u] = 1'b0;
      endcase
      unit_rsp_valid[u] = busy[u][0] && ((mode[u] == HOLD) ? release_hold[u] : cycle >= due[u][0]);
      unit_rsp[u]       = '0;
      if (unit_rsp_valid[u]) begin
        unit_rsp[u].rdata = taken[u][0].write ? 32'd0 : unit_word(u, taken[u][0].addr);
      end
    end
  end

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================

  longint addr_taken_at;
  longint response_at;
  int     stray_responses = 0;
  bit     expecting_response = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !expecting_response && (bvalid || rvalid)) stray_responses++;
  end

  task automatic axi_read(input logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr = addr;
    expecting_response = 1'b1;
    @(posedge clk);
    while (!arready) @(posedge clk);
    addr_taken_at = cycle;
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    @(posedge clk);
    while (!rvalid) @(posedge clk);
    response_at = cycle;
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
    expecting_response = 1'b0;
  endtask

  task automatic axi_write(input logic [CSR_ADDR_W-1:0] addr, input logic [31:0] value,
                           output logic [1:0] resp);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = addr;
    wvalid = 1'b1;
    wdata = value;
    wstrb = 4'hF;
    expecting_response = 1'b1;
    @(posedge clk);
    while (!(awready && wready)) @(posedge clk);
    addr_taken_at = cycle;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    @(posedge clk);
    while (!bvalid) @(posedge clk);
    response_at = cycle;
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
    expecting_response = 1'b0;
  endtask

  task automatic expect_read(input logic [CSR_ADDR_W-1:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == expected_resp && data == expected, $sformatf(
          "%s: read %06h gave %08h resp %0d, expected %08h resp %0d",
          what,
          addr,
          data,
          resp,
          expected,
          expected_resp
          ));
  endtask

  task automatic expect_write(input logic [CSR_ADDR_W-1:0] addr, input logic [31:0] value,
                              input logic [1:0] expected_resp, input string what);
    logic [1:0] resp;
    axi_write(addr, value, resp);
    check(resp == expected_resp, $sformatf(
          "%s: write %06h resp %0d, expected %0d", what, addr, resp, expected_resp));
  endtask

  // ==========================================================================
  // Fault log
  // ==========================================================================

  // The oldest record must be a time-out of the unit, stamped between the
  // time-out and the response
  task automatic expect_timeout_record(input int u, input longint timed_out_at, input int records);
    logic   [31:0] data;
    logic   [ 1:0] resp;
    longint        stamp_cycle;
    repeat (LOG_DELAY_MAX) @(negedge clk);
    expect_read(REG_FAULT_STATUS, 32'(records), 2'b00, "fault records");
    expect_read(REG_FAULT_INFO, {4'd0, 12'd0, 4'd0, 4'(u), FAULT_CSR_TIMEOUT}, 2'b00,
                "time-out record");
    axi_read(REG_FAULT_TIME_LO, data, resp);
    stamp_cycle = longint'(data) / 5;
    check(resp == 2'b00 && stamp_cycle >= timed_out_at - 2 && stamp_cycle <= timed_out_at + 2,
          $sformatf(
          "time-out record at cycle %0d, access timed out at %0d", stamp_cycle, timed_out_at));
    expect_read(REG_FAULT_TIME_HI, 32'd0, 2'b00, "time-out record high time");
    axi_read(REG_IRQ_CAUSE, data, resp);
    check(resp == 2'b00 && data[IRQ_FAULT], $sformatf("fault interrupt cause %08h", data));
    expect_write(REG_IRQ_CAUSE, 32'(1 << IRQ_FAULT), 2'b00, "clear fault cause");
    expect_write(REG_FAULT_POP, 32'd1, 2'b00, "pop the record");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void all_answer();
    for (int u = 0; u < NUM_UNITS; u++) begin
      mode[u]         = ANSWER;
      delay[u]        = $urandom_range(0, 6);
      release_hold[u] = 1'b0;
    end
  endfunction

  // Every unit answers, with its own data, and writes reach it
  task automatic test_units_answer();
    for (int round = 0; round < 4; round++) begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        logic [31:0] value;
        int          requests_before;
        delay[u] = $urandom_range(0, 40);
        expect_read(UNIT_ADDR[u], unit_word(u, UNIT_ADDR[u]), 2'b00, $sformatf("unit %0d", u));
        value = $urandom;
        requests_before = requests[u];
        expect_write(UNIT_ADDR[u], value, 2'b00, $sformatf("unit %0d", u));
        check(requests[u] == requests_before + 1 && last_wdata[u] == value, $sformatf(
              "unit %0d saw the write", u));
      end
    end
    expect_read(REG_FAULT_STATUS, 32'd0, 2'b00, "no fault while every unit answers");
  endtask

  // A unit that answers in the last cycle is served, one cycle later is not
  task automatic test_timeout_edge();
    int u;
    u        = UNIT_SYNC;
    delay[u] = TIMEOUT - 1;
    expect_read(UNIT_ADDR[u], unit_word(u, UNIT_ADDR[u]), 2'b00, "answer in the last cycle");
    check(response_at - addr_taken_at > longint'(TIMEOUT) - 2, $sformatf(
          "slow answer came after %0d cycles", response_at - addr_taken_at));
    expect_read(REG_FAULT_STATUS, 32'd0, 2'b00, "no fault for an answer in time");

    delay[u] = TIMEOUT;
    expect_read(UNIT_ADDR[u], 32'd0, 2'b10, "answer one cycle late");
    check(
        response_at - presented_at[u] >= longint'(TIMEOUT)
          && response_at - presented_at[u] <= longint'(TIMEOUT + RESPONSE_SLACK),
        $sformatf("time-out %0d cycles after the request", response_at - presented_at[u]));
    expect_timeout_record(u, presented_at[u] + TIMEOUT - 1, 1);

    // The late answer is dropped, and the unit is then asked again
    delay[u] = 2;
    expect_read(UNIT_ADDR[u] + 24'h4, unit_word(u, UNIT_ADDR[u] + 24'h4), 2'b00,
                "access after a late answer");
    check(stray_responses == 0, "a late answer reached the bus");
  endtask

  // A unit that takes the request and never answers
  task automatic test_never_answers();
    int     u;
    int     requests_before;
    longint timed_out_at;
    u = UNIT_LOOKUP;
    mode[u] = HOLD;
    expect_read(UNIT_ADDR[u], 32'd0, 2'b10, "unit that never answers, read");
    check(
        response_at - addr_taken_at >= longint'(TIMEOUT)
          && response_at - addr_taken_at <= longint'(TIMEOUT + RESPONSE_SLACK),
        $sformatf("read time-out after %0d cycles", response_at - addr_taken_at));
    timed_out_at = presented_at[u] + TIMEOUT - 1;
    expect_timeout_record(u, timed_out_at, 1);

    // Other units and the own registers still work
    expect_read(REG_ID, 32'h4E4B_5454, 2'b00, "own register after a time-out");
    expect_read(UNIT_ADDR[UNIT_TIME], unit_word(UNIT_TIME, UNIT_ADDR[UNIT_TIME]), 2'b00,
                "other unit after a time-out");

    // While the answer is owed, a write to the same unit is not presented
    // and times out too
    requests_before = requests[u];
    expect_write(UNIT_ADDR[u], 32'h1234_5678, 2'b10, "unit that never answers, write");
    check(requests[u] == requests_before, "request presented to a unit that owes an answer");
    expect_timeout_record(u, response_at - 2, 1);

    // The owed answer comes and is dropped, then the unit is served again
    @(negedge clk);
    release_hold[u] = 1'b1;
    @(negedge clk);
    release_hold[u] = 1'b0;
    mode[u] = ANSWER;
    delay[u] = 3;
    repeat (4) @(negedge clk);
    check(stray_responses == 0, "the owed answer reached the bus");
    expect_read(UNIT_ADDR[u] + 24'h8, unit_word(u, UNIT_ADDR[u] + 24'h8), 2'b00,
                "access after the owed answer");
    expect_write(UNIT_ADDR[u], 32'hCAFE_0001, 2'b00, "write after the owed answer");
    check(last_wdata[u] == 32'hCAFE_0001, "write after the owed answer reached the unit");
    expect_read(REG_FAULT_STATUS, 32'd0, 2'b00, "no further record");
  endtask

  // A unit that never takes the request
  task automatic test_never_ready();
    int u;
    u       = UNIT_SCHED;
    mode[u] = NEVER_READY;
    expect_write(UNIT_ADDR[u], 32'h0000_0001, 2'b10, "unit that is never ready, write");
    check(
        response_at - addr_taken_at >= longint'(TIMEOUT)
          && response_at - addr_taken_at <= longint'(TIMEOUT + RESPONSE_SLACK),
        $sformatf("write time-out after %0d cycles", response_at - addr_taken_at));
    expect_timeout_record(u, response_at - 2, 1);
    mode[u]  = ANSWER;
    delay[u] = 0;
    expect_read(UNIT_ADDR[u], unit_word(u, UNIT_ADDR[u]), 2'b00, "unit ready again");
    expect_read(REG_FAULT_STATUS, 32'd0, 2'b00, "log empty");
  endtask

  // Time-outs of two units in a row, both logged in order
  task automatic test_two_timeouts();
    mode[UNIT_HOST]    = HOLD;
    mode[UNIT_INGRESS] = NEVER_READY;
    expect_read(UNIT_ADDR[UNIT_HOST], 32'd0, 2'b10, "host unit time-out");
    expect_read(UNIT_ADDR[UNIT_INGRESS], 32'd0, 2'b10, "ingress unit time-out");
    repeat (LOG_DELAY_MAX) @(negedge clk);
    expect_read(REG_FAULT_STATUS, 32'd2, 2'b00, "two records");
    expect_read(REG_FAULT_INFO, {20'd0, 4'(UNIT_HOST), FAULT_CSR_TIMEOUT}, 2'b00, "first record");
    expect_write(REG_FAULT_POP, 32'd1, 2'b00, "pop");
    expect_read(REG_FAULT_INFO, {20'd0, 4'(UNIT_INGRESS), FAULT_CSR_TIMEOUT}, 2'b00,
                "second record");
    expect_write(REG_FAULT_POP, 32'd1, 2'b00, "pop");

    // A core reset clears the owed answer with everything else
    do_reset();
    all_answer();
    expect_read(UNIT_ADDR[UNIT_HOST], unit_word(UNIT_HOST, UNIT_ADDR[UNIT_HOST]), 2'b00,
                "host unit after reset");
    expect_read(REG_FAULT_STATUS, 32'd0, 2'b00, "log empty after reset");
  endtask

  // A unit that takes a second request while it owes an answer must not see
  // one until the late answer has come, or that answer would be taken for
  // the new access
  task automatic test_pipelined_unit();
    int u;
    u        = UNIT_INGRESS;
    mode[u]  = PIPE;
    delay[u] = TIMEOUT + 100;
    expect_read(UNIT_ADDR[u], 32'd0, 2'b10, "pipelined unit, slow answer");
    expect_timeout_record(u, presented_at[u] + TIMEOUT - 1, 1);
    delay[u] = 2;
    expect_read(UNIT_ADDR[u] + 24'h4, unit_word(u, UNIT_ADDR[u] + 24'h4), 2'b00,
                "pipelined unit, access after the time-out");
    check(stray_responses == 0, "a late answer reached the bus");
  endtask

  // ==========================================================================
  // Counter events
  // ==========================================================================

  function automatic logic [CSR_ADDR_W-1:0] counter_addr(int port, nk_cnt_e counter);
    return BLK_PORT + CSR_ADDR_W'(port * 'h100 + PORT_STATS_OFFSET + 4 * int'(counter));
  endfunction

  // A core unit and the port's MAC or host port can count one counter in
  // the same cycle (the host port and the port 8 egress on
  // CNT_DROP_HOST_RING, the MAC and the egress on CNT_DROP_DRAIN), and the
  // specification counts both
  task automatic test_counter_events();
    expect_write(REG_STATS_CLEAR, 32'd1, 2'b00, "clear the counters");
    @(negedge clk);
    cnt_ev[HOST_PORT][CNT_DROP_HOST_RING]      = 1'b1;
    port_cnt_ev[HOST_PORT][CNT_DROP_HOST_RING] = 1'b1;
    cnt_ev[2][CNT_DROP_DRAIN]                  = 1'b1;
    port_cnt_ev[2][CNT_DROP_DRAIN]             = 1'b1;
    @(negedge clk);
    cnt_ev[2][CNT_DROP_DRAIN] = 1'b0;
    @(negedge clk);
    cnt_ev[HOST_PORT][CNT_DROP_HOST_RING]      = 1'b0;
    port_cnt_ev[HOST_PORT][CNT_DROP_HOST_RING] = 1'b0;
    port_cnt_ev[2][CNT_DROP_DRAIN]             = 1'b0;
    repeat (4) @(negedge clk);
    expect_read(counter_addr(HOST_PORT, CNT_DROP_HOST_RING), 32'd4, 2'b00,
                "two host ring drops in each of two cycles");
    expect_read(counter_addr(2, CNT_DROP_DRAIN), 32'd3, 2'b00,
                "two drains in one cycle and one in the next");
    expect_read(counter_addr(2, CNT_TX_FRAMES), 32'd0, 2'b00, "no other counter moved");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    awvalid = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b0;
    cnt_ev = '0;
    port_cnt_ev = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      requests[u]     = 0;
      last_wdata[u]   = '0;
      presented_at[u] = 0;
    end
    all_answer();
    do_reset();

    test_units_answer();
    test_timeout_edge();
    all_answer();
    test_never_answers();
    all_answer();
    test_never_ready();
    all_answer();
    test_pipelined_unit();
    all_answer();
    test_two_timeouts();
    test_counter_events();
    check(stray_responses == 0, "no response without an access");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (1_600_000) @(posedge clk);
    check(1'b0, "test timed out");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
