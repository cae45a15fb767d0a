// ============================================================================
// nk_lookup_tb.sv : nk_lookup unit testbench
// ============================================================================

module nk_lookup_tb #(
    parameter bit EN_LEARNING = 1'b1
);

  import nk_pkg::*;
  import nk_lookup_model_pkg::*;

  localparam int NUM_VLS = 256;
  localparam int SETS = 64;
  localparam int LATENCY = 6;
  localparam int SLACK = 24;
  // A request of a port with a learning request made in the last LEARN_WINDOW
  // cycles may wait for it, up to HOLD_MAX cycles: the 16 queued requests at
  // one every two cycles, a few host commands between them, and the BE
  // pipeline
  localparam int LEARN_WINDOW = 128;
  localparam int HOLD_MAX = 64;
  localparam int INIT_MIN = 4096;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic         clk = 1'b0;
  logic         rst_n;
  nk_cfg_t      cfg;
  logic         req_valid;
  nk_lkup_req_t req;
  logic         req_ready;
  logic         rsp_valid;
  nk_lkup_rsp_t rsp;
  logic         learn_valid;
  nk_learn_t    learn;
  logic         csr_valid;
  nk_csr_req_t  csr;
  logic         csr_ready;
  logic         csr_rsp_valid;
  nk_csr_rsp_t  csr_rsp;
  logic         init_done;

  always #1 clk = !clk;

  nk_lookup #(
      .NUM_VLS      (NUM_VLS),
      .BE_TABLE_SETS(SETS),
      .EN_LEARNING  (EN_LEARNING)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_req_valid    (req_valid),
      .i_req          (req),
      .o_req_ready    (req_ready),
      .o_rsp_valid    (rsp_valid),
      .o_rsp          (rsp),
      .i_learn_valid  (learn_valid),
      .i_learn        (learn),
      .i_csr_valid    (csr_valid),
      .i_csr          (csr),
      .o_csr_ready    (csr_ready),
      .o_csr_rsp_valid(csr_rsp_valid),
      .o_csr_rsp      (csr_rsp),
      .o_init_done    (init_done)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  nk_lookup_model model;
  int             passed = 0;
  int             failed = 0;
  longint         cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  // ==========================================================================
  // Lookup traffic and response checker
  // ==========================================================================

  class pending_c;
    nk_lkup_req_t req;
    bit           strict;
    bit           may_wait;
    longint       accepted;
    bit           answered;
    longint       answered_at;
    nk_lkup_rsp_t rsp;
    nk_lkup_rsp_t expected    [$];

    function void add(nk_lkup_rsp_t value);
      foreach (expected[i]) if (expected[i] == value) return;
      expected.push_back(value);
    endfunction
  endclass

  pending_c            pending                 [        $];
  bit                  traffic_on = 1'b0;
  int                  traffic_rate = 100;
  bit                  accepted_at_edge = 1'b0;
  nk_lkup_rsp_t        presented_expect;
  longint              last_learn              [NUM_PORTS];
  longint              last_answer             [NUM_PORTS];
  bit           [47:0] mac_pool                [        $];
  bit           [11:0] vid_pool                [        $];
  int                  lookups_checked = 0;

  // Scripted steps, one per cycle, for tests that need exact order. A step
  // waits while the last scripted request has not been accepted.
  typedef struct {
    bit           learn_valid;
    nk_learn_t    learn;
    bit           model_learn;
    bit           req_valid;
    nk_lkup_req_t req;
  } script_step_t;

  script_step_t script                [$];
  bit           scripted = 1'b0;
  bit           script_learn_r = 1'b0;

  function automatic nk_lkup_req_t random_req();
    nk_lkup_req_t r;
    r          = '0;
    r.port     = 4'($urandom_range(0, NUM_PORTS - 1));
    r.pcp      = 3'($urandom);
    r.has_tag  = 1'($urandom);
    r.critical = ($urandom_range(0, 99) < 40);
    if (r.critical) begin
      r.vl = ($urandom_range(0, 9) == 0) ? 12'($urandom_range(NUM_VLS, 4095)) :
          12'($urandom_range(0, 7));
      r.da = {32'h0300_0000, ($urandom_range(0, 5) == 0) ? 4'($urandom) : 4'd0, r.vl};
      r.vid = 12'($urandom);
    end else begin
      r.vid = vid_pool[$urandom_range(0, vid_pool.size()-1)];
      r.da  = mac_pool[$urandom_range(0, mac_pool.size()-1)];
      if ($urandom_range(0, 9) == 0) r.da[40] = 1'b1;
    end
    r.sa        = mac_pool[$urandom_range(0, mac_pool.size()-1)];
    r.ethertype = 16'($urandom);
    return r;
  endfunction

  function automatic void finish_pending(pending_c item);
    bit found;
    found = 1'b0;
    foreach (item.expected[i]) if (item.expected[i] == item.rsp) found = 1'b1;
    lookups_checked++;
    check(found, $sformatf(
          "lookup port %0d crit %0d vl %0d vid %0d da %012h: verdict %0d mask %03h queue %0d",
          item.req.port,
          item.req.critical,
          item.req.vl,
          item.req.vid,
          item.req.da,
          item.rsp.verdict,
          item.rsp.mask,
          item.rsp.queue
          ));
    if (!found && item.expected.size() > 0) begin
      $display("      expected verdict %0d mask %03h queue %0d, accepted %0d answered %0d",
               item.expected[0].verdict, item.expected[0].mask, item.expected[0].queue,
               item.accepted, item.answered_at);
    end
    if (item.may_wait) begin
      check(
          item.answered_at - item.accepted >= LATENCY
            && item.answered_at - item.accepted <= LATENCY + HOLD_MAX,
          $sformatf(
          "lookup latency %0d after a learn of port %0d",
          item.answered_at - item.accepted,
          item.req.port
          ));
    end else begin
      check(item.answered_at - item.accepted == LATENCY, $sformatf(
            "lookup latency %0d of port %0d", item.answered_at - item.accepted, item.req.port));
    end
  endfunction

  // Requests are answered in order for each port, and a port has at most one
  // request in flight
  function automatic bit port_busy(int port);
    foreach (pending[i]) if (!pending[i].answered && pending[i].req.port == port) return 1'b1;
    return 1'b0;
  endfunction

  function automatic nk_lkup_req_t random_free_req(output bit found);
    nk_lkup_req_t r;
    int           free_ports[$];
    for (int port = 0; port < NUM_PORTS; port++) if (!port_busy(port)) free_ports.push_back(port);
    r     = random_req();
    found = free_ports.size() > 0;
    if (found) r.port = 4'(free_ports[$urandom_range(0, free_ports.size()-1)]);
    return r;
  endfunction

  function automatic int latency_limit(pending_c item);
    return item.may_wait ? LATENCY + HOLD_MAX : LATENCY;
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      pending.delete();
      req_valid = 1'b0;
    end else begin
      // Response of the last edge
      if (rsp_valid) begin
        bit matched;
        matched = 1'b0;
        foreach (pending[i]) begin
          if (!matched && !pending[i].answered && pending[i].req.port == rsp.port) begin
            pending[i].answered    = 1'b1;
            pending[i].answered_at = cycle;
            pending[i].rsp         = rsp;
            matched                = 1'b1;
            last_answer[rsp.port]  = cycle;
          end
        end
        check(matched, "response without request");
      end

      // A lookup may see any table state between its request and a little
      // after its response, because host updates land a few cycles before
      // the model learns of them. A scripted lookup must see the table as the
      // model holds it from its acceptance to its response: a lookup held
      // for its own port's learn may also see a later learn of another port.
      foreach (pending[i]) begin
        if (!pending[i].strict || !pending[i].answered)
          pending[i].add(model.lookup(pending[i].req));
      end
      while (pending.size() > 0 && pending[0].answered
             && cycle > pending[0].answered_at + SLACK) begin
        finish_pending(pending.pop_front());
      end
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (!pending[i].answered && cycle - pending[i].accepted > latency_limit(pending[i])) begin
          check(1'b0, $sformatf("response missing for port %0d", pending[i].req.port));
          pending.delete(i);
        end
      end

      // Request taken at the last edge. Ready can fall in the cycle that a
      // learning request of the same port arrives, so acceptance is sampled
      // at the edge itself.
      if (accepted_at_edge) begin
        pending_c item;
        item          = new();
        item.req      = req;
        item.strict   = scripted;
        item.accepted = cycle - 1;
        item.may_wait = last_learn[req.port] >= 0 && cycle - last_learn[req.port] <= LEARN_WINDOW;
        if (!scripted) item.add(presented_expect);
        item.add(model.lookup(req));
        pending.push_back(item);
      end

      // Next request, from the script or at random
      if (scripted) begin
        if (script_learn_r) begin
          learn_valid    = 1'b0;
          script_learn_r = 1'b0;
        end
        if (accepted_at_edge) req_valid = 1'b0;
        // A request waits for the answer to its port's previous one
        if (script.size() > 0 && !req_valid && !(script[0].req_valid && port_busy(
                script[0].req.port
            ))) begin
          script_step_t step;
          step = script.pop_front();
          if (step.learn_valid) begin
            learn_valid    = 1'b1;
            learn          = step.learn;
            script_learn_r = 1'b1;
            if (step.model_learn) model.learn(step.learn.port, step.learn.sa, step.learn.vid);
          end
          req_valid = step.req_valid;
          if (step.req_valid) req = step.req;
        end
      end else if (!req_valid || accepted_at_edge) begin
        bit found;
        req       = random_free_req(found);
        req_valid = found && traffic_on && ($urandom_range(1, 100) <= traffic_rate);
      end
      if (req_valid) presented_expect = model.lookup(req);
    end
  end

  always @(posedge clk) begin
    accepted_at_edge = rst_n && req_valid && req_ready;
    if (learn_valid) last_learn[learn.port] = cycle;
  end

  task automatic drain();
    traffic_on = 1'b0;
    repeat (LATENCY + HOLD_MAX + SLACK + 8) @(negedge clk);
    check(pending.size() == 0, "lookups left after drain");
  endtask

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic csr_access(input bit write, input bit [23:0] addr, input bit [31:0] wdata,
                            output bit [31:0] rdata, output bit err);
    int wait_cycles;
    @(negedge clk);
    csr_valid = 1'b1;
    csr       = '{write: write, addr: addr, wdata: wdata};
    while (!csr_ready) @(negedge clk);
    @(negedge clk);
    csr_valid   = 1'b0;
    wait_cycles = 0;
    while (!csr_rsp_valid && wait_cycles < 200) begin
      @(negedge clk);
      wait_cycles++;
    end
    check(csr_rsp_valid, $sformatf("register response for %06h", addr));
    rdata = csr_rsp.rdata;
    err   = csr_rsp.err;
  endtask

  task automatic csr_write(input bit [23:0] addr, input bit [31:0] wdata, input bit expect_err = 0);
    bit [31:0] rdata;
    bit        err;
    csr_access(1'b1, addr, wdata, rdata, err);
    check(err == expect_err, $sformatf("write %06h err %0d", addr, err));
  endtask

  task automatic csr_read(input bit [23:0] addr, output bit [31:0] rdata, input bit expect_err = 0);
    bit err;
    csr_access(1'b0, addr, 32'd0, rdata, err);
    check(err == expect_err, $sformatf("read %06h err %0d", addr, err));
  endtask

  task automatic csr_expect(input bit [23:0] addr, input bit [31:0] expected);
    bit [31:0] rdata;
    csr_read(addr, rdata);
    check(rdata == expected, $sformatf("read %06h = %08h, expected %08h", addr, rdata, expected));
  endtask

  // ==========================================================================
  // Table helpers, each updating the model after the hardware
  // ==========================================================================

  bit [31:0] stage[7];

  task automatic vl_write_word(input int vl, input int word, input bit [31:0] value);
    csr_write(TBL_VL + 24'(vl * 32 + word * 4), value);
    if (word < 7) begin
      stage[word] = value;
    end else if (vl < NUM_VLS) begin
      model.vl_table[vl] = {
        value, stage[6], stage[5], stage[4], stage[3], stage[2], stage[1], stage[0]
      };
    end
  endtask

  task automatic vl_write(input int vl, input nk_vl_entry_t entry);
    for (int w = 0; w < 8; w++) vl_write_word(vl, w, entry[32*w+:32]);
  endtask

  task automatic vlan_write(input int vid, input bit [8:0] members);
    csr_write(TBL_VLAN + 24'(vid * 4), {23'd0, members});
    model.vlan_table[vid] = members;
  endtask

  task automatic be_wait(output bit fail);
    bit [31:0] status;
    int        polls;
    polls = 0;
    do begin
      csr_read(BLK_LOOKUP + 24'h10, status);
      polls++;
    end while (status[0] && polls < 50);
    check(!status[0], "BE command finished");
    fail = status[1];
  endtask

  task automatic be_command(input int op, input bit [11:0] vid, input bit [47:0] mac,
                            input int port);
    bit fail;
    bit expected;
    csr_write(BLK_LOOKUP + 24'h04, mac[31:0]);
    csr_write(BLK_LOOKUP + 24'h08, {4'd0, vid, mac[47:32]});
    csr_write(BLK_LOOKUP + 24'h0C, 32'(port));
    csr_write(BLK_LOOKUP + 24'h00, 32'(op));
    be_wait(fail);
    expected = (op == 1) ? model.insert_static(vid, mac, port) : model.delete(vid, mac);
    check(fail == expected, $sformatf(
          "BE command %0d vid %0d mac %012h fail %0d, expected %0d", op, vid, mac, fail, expected));
  endtask

  task automatic be_check_set(input int set_index);
    for (int way = 0; way < 4; way++) begin
      for (int word = 0; word < 4; word++) begin
        csr_expect(TBL_BE + 24'((set_index * 4 + way) * 16 + word * 4), model.be_word(
                   set_index, way, word));
      end
    end
  endtask

  task automatic send_learn(input int port, input bit [47:0] sa, input bit [11:0] vid);
    @(negedge clk);
    learn_valid = 1'b1;
    learn       = '{port: 4'(port), sa: sa, vid: vid};
    @(negedge clk);
    learn_valid = 1'b0;
    model.learn(port, sa, vid);
  endtask

  function automatic nk_vl_entry_t random_entry();
    nk_vl_entry_t e;
    e             = '0;
    e.valid       = ($urandom_range(0, 4) != 0);
    e.cls         = nk_class_e'($urandom_range(0, 3));
    e.in_port     = 4'($urandom_range(0, 8));
    e.mask        = 9'($urandom);
    e.rc_queue    = 3'($urandom);
    e.tt_limit    = 4'($urandom);
    e.win_enable  = 1'($urandom);
    e.sync_master = 3'($urandom);
    e.sync_types  = 4'($urandom);
    e.win_offset0 = $urandom;
    e.win_width0  = $urandom;
    e.win_offset1 = $urandom;
    e.win_width1  = $urandom;
    e.rc_gap      = $urandom;
    e.rc_jitter   = $urandom;
    e.reserved7   = $urandom;
    return e;
  endfunction

  // MACs whose key {vid, mac} falls into one set
  function automatic void colliding_macs(input bit [11:0] vid, input int set_index, input int count,
                                         ref bit [47:0] macs[$]);
    while (count > 0) begin
      bit [47:0] mac;
      mac     = {$urandom, 16'($urandom)};
      mac[40] = 1'b0;
      if (model.hash(vid, mac) == set_index) begin
        macs.push_back(mac);
        count--;
      end
    end
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic do_reset(input int cycles);
    bit ready_seen;
    int init_cycles;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model.reset();
    foreach (last_learn[i]) last_learn[i] = -1;
    model.learn_enable = EN_LEARNING;
    foreach (stage[i]) stage[i] = '0;
    ready_seen  = 1'b0;
    init_cycles = 0;
    while (!init_done && init_cycles < INIT_MIN + 200) begin
      ready_seen |= req_ready || csr_ready;
      @(negedge clk);
      init_cycles++;
    end
    check(!ready_seen, "ready before init done");
    check(init_done, "init done rises");
    check(init_cycles >= INIT_MIN, $sformatf("init took %0d cycles", init_cycles));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_after_reset();
    bit [31:0] rdata;
    for (int i = 0; i < 20; i++) begin
      int vl;
      vl = $urandom_range(0, NUM_VLS - 1);
      csr_expect(TBL_VL + 24'(vl * 32 + $urandom_range(0, 7) * 4), 32'd0);
      csr_expect(TBL_VLAN + 24'($urandom_range(0, 4095) * 4), 32'h1FF);
      csr_expect(TBL_BE + 24'($urandom_range(0, SETS * 4 - 1) * 16 + $urandom_range(0, 3) * 4),
                 32'd0);
    end
    csr_read(TBL_VL + 24'(NUM_VLS * 32), rdata, 1'b1);
    csr_read(TBL_BE + 24'(SETS * 64), rdata, 1'b1);
    csr_read(BLK_LOOKUP + 24'h40, rdata, 1'b1);
    csr_read(24'h00_0600, rdata, 1'b1);
    csr_write(TBL_BE, 32'h1, 1'b1);
    csr_expect(BLK_LOOKUP + 24'h10, 32'd0);
    csr_expect(BLK_LOOKUP + 24'h14, 32'd0);
    csr_expect(BLK_LOOKUP + 24'h18, 32'(EN_LEARNING));
  endtask

  task automatic test_vl_table();
    nk_vl_entry_t entry;
    for (int vl = 0; vl < 8; vl++) begin
      entry       = random_entry();
      entry.valid = (vl != 7);
      vl_write(vl, entry);
      for (int w = 0; w < 8; w++) begin
        csr_expect(TBL_VL + 24'(vl * 32 + w * 4), entry[32*w+:32]);
      end
    end

    // A word 7 write alone commits the words staged before it
    vl_write_word(3, 2, 32'hCAFE_F00D);
    vl_write_word(5, 7, 32'h1234_5678);
    csr_expect(TBL_VL + 24'(5 * 32 + 2 * 4), 32'hCAFE_F00D);
    csr_expect(TBL_VL + 24'(3 * 32 + 2 * 4), model.vl_table[3][95:64]);
    for (int w = 0; w < 8; w++) begin
      csr_expect(TBL_VL + 24'(5 * 32 + w * 4), model.vl_table[5][32*w+:32]);
    end
  endtask

  task automatic test_directed_lookups();
    nk_vl_entry_t entry;
    entry          = '0;
    entry.valid    = 1'b1;
    entry.cls      = CLASS_RC;
    entry.in_port  = 4'd2;
    entry.mask     = 9'h1FF;
    entry.rc_queue = 3'd5;
    vl_write(10, entry);
    entry.cls = CLASS_TT;
    vl_write(11, entry);
    entry.cls = CLASS_BE;
    vl_write(12, entry);
    vlan_write(100, 9'b0_0001_0110);
    vlan_write(101, 9'b0_0000_0001);
    be_command(1, 12'd100, 48'h0200_0000_0001, 4);
    be_command(1, 12'd100, 48'h0200_0000_0002, 9);
    // A group address floods even when the host has put it in the table
    be_command(1, 12'd100, 48'h0100_5E00_0001, 1);

    // Directed cases go through the random traffic checker one at a time
    mac_pool = '{48'h0200_0000_0001, 48'h0200_0000_0002, 48'h0200_0000_0003, 48'h0100_5E00_0001};
    vid_pool = '{12'd100, 12'd101};
    traffic_rate = 100;
    traffic_on = 1'b1;
    repeat (400) @(negedge clk);
    drain();
  endtask

  task automatic test_be_commands();
    bit [47:0] macs      [$];
    bit [11:0] vid;
    int        set_index;
    vid       = 12'd7;
    set_index = 13;
    colliding_macs(vid, set_index, 6, macs);
    for (int i = 0; i < 4; i++) be_command(1, vid, macs[i], i);
    be_check_set(set_index);
    be_command(1, vid, macs[4], 5);
    be_command(1, vid, macs[2], 8);
    be_check_set(set_index);
    be_command(2, vid, macs[5], 0);
    be_command(2, vid, macs[1], 0);
    be_command(1, vid, macs[4], 6);
    be_check_set(set_index);
    be_command(2, 12'(vid + 1), macs[0], 0);
    csr_write(BLK_LOOKUP + 24'h00, 32'd0);
    csr_expect(BLK_LOOKUP + 24'h10, 32'd2);
    be_command(2, vid, macs[0], 0);
    csr_expect(BLK_LOOKUP + 24'h10, 32'd0);
    be_check_set(set_index);
  endtask

  task automatic test_learning();
    bit [47:0] macs      [$];
    bit [11:0] vid;
    int        set_index;
    vid       = 12'd33;
    set_index = 40;
    colliding_macs(vid, set_index, 7, macs);
    be_command(1, vid, macs[0], 3);
    send_learn(5, macs[0], vid);
    send_learn(1, macs[1], vid);
    send_learn(2, macs[2], vid);
    send_learn(2, macs[2], vid);
    send_learn(4, macs[1], vid);
    send_learn(6, macs[3], vid);
    send_learn(7, macs[4], vid);
    send_learn(8, macs[5], vid);
    begin
      bit [47:0] group;
      group     = macs[6];
      group[40] = 1'b1;
      send_learn(0, group, vid);
    end
    repeat (20) @(negedge clk);
    be_check_set(set_index);
    csr_expect(BLK_LOOKUP + 24'h14, model.learn_fail);

    // Learning disabled
    csr_write(BLK_LOOKUP + 24'h18, 32'h0);
    model.learn_enable = 1'b0;
    be_command(2, vid, macs[3], 0);
    send_learn(1, macs[6], vid);
    repeat (20) @(negedge clk);
    be_check_set(set_index);
    csr_write(BLK_LOOKUP + 24'h18, 32'h1);
    model.learn_enable = EN_LEARNING;
    send_learn(1, macs[6], vid);
    repeat (20) @(negedge clk);
    be_check_set(set_index);

    // Back-to-back learns into one set
    fork
      begin
        for (int i = 0; i < 6; i++) send_learn(i, macs[i], vid);
      end
    join
    repeat (20) @(negedge clk);
    be_check_set(set_index);
    csr_expect(BLK_LOOKUP + 24'h14, model.learn_fail);
  endtask

  task automatic test_random(input int operations);
    bit [47:0] macs  [$];
    bit [31:0] rdata;
    colliding_macs(12'd1, 5, 6, macs);
    colliding_macs(12'd2, 5, 3, macs);
    mac_pool = macs;
    mac_pool.push_back(48'hFFFF_FFFF_FFFF);
    vid_pool = '{12'd1, 12'd2, 12'd3};
    traffic_rate = 100;
    traffic_on = 1'b1;
    for (int n = 0; n < operations; n++) begin
      case ($urandom_range(
          0, 7
      ))
        0, 1: vl_write($urandom_range(0, 7), random_entry());
        2: vl_write_word($urandom_range(0, 7), $urandom_range(0, 7), $urandom);
        3: vlan_write(vid_pool[$urandom_range(0, 2)], 9'($urandom));
        4:
        be_command($urandom_range(1, 2), vid_pool[$urandom_range(0, 1)], mac_pool[$urandom_range(
                   0, mac_pool.size()-2)], $urandom_range(0, 9));
        5: begin
          int vl, w;
          vl = $urandom_range(0, 7);
          w  = $urandom_range(0, 7);
          csr_read(TBL_VL + 24'(vl * 32 + w * 4), rdata);
          check(rdata == model.vl_table[vl][32*w+:32], $sformatf("VL %0d word %0d", vl, w));
        end
        6: begin
          int vid;
          vid = vid_pool[$urandom_range(0, 2)];
          csr_read(TBL_VLAN + 24'(vid * 4), rdata);
          check(rdata == 32'(model.vlan_table[vid]), $sformatf("VLAN %0d", vid));
        end
        default: begin
          int way, word;
          way  = $urandom_range(0, 3);
          word = $urandom_range(0, 3);
          csr_read(TBL_BE + 24'((5 * 4 + way) * 16 + word * 4), rdata);
          check(rdata == model.be_word(5, way, word), $sformatf("BE way %0d word %0d", way, word));
        end
      endcase
      if ($urandom_range(0, 3) == 0) traffic_rate = $urandom_range(20, 100);
    end
    drain();
  endtask

  task automatic test_aging();
    bit [47:0] macs    [$];
    bit [31:0] word2;
    int        gone_at;
    int        period;
    period = 65536;
    colliding_macs(12'd9, 20, 3, macs);
    be_command(1, 12'd9, macs[0], 1);
    csr_write(BLK_LOOKUP + 24'h18, 32'h0000_0101);

    // Without learning the control register reads zero and nothing ages
    if (!EN_LEARNING) begin
      csr_expect(BLK_LOOKUP + 24'h18, 32'd0);
      send_learn(2, macs[1], 12'd9);
      repeat (2 * period) @(negedge clk);
      be_check_set(20);
      return;
    end

    send_learn(2, macs[1], 12'd9);
    send_learn(3, macs[2], 12'd9);
    repeat (10) @(negedge clk);
    gone_at = -1;
    for (int t = 0; t < 5 * period; t += 2048) begin
      repeat (2048) @(negedge clk);
      // Refresh one entry well inside each period
      if (t % (period / 2) == 0) send_learn(3, macs[2], 12'd9);
      csr_read(TBL_BE + 24'((20 * 4 + 1) * 16 + 8), word2);
      if (gone_at < 0 && !word2[8]) gone_at = t;
    end
    check(gone_at >= 3 * period - 4096 && gone_at <= 4 * period + 4096, $sformatf(
          "dynamic entry aged out after %0d cycles", gone_at));
    csr_read(TBL_BE + 24'((20 * 4 + 0) * 16 + 8), word2);
    check(word2[8] && word2[9] && word2[11:10] == 0, "static entry kept");
    csr_read(TBL_BE + 24'((20 * 4 + 2) * 16 + 8), word2);
    check(word2[8], "refreshed entry kept");
    csr_write(BLK_LOOKUP + 24'h18, 32'h1);
  endtask

  task automatic test_reset_in_traffic();
    bit [31:0] rdata;
    mac_pool = '{48'h0200_0000_0001, 48'h0200_0000_0003};
    vid_pool = '{12'd1};
    traffic_rate = 100;
    traffic_on = 1'b1;
    repeat (50) @(negedge clk);
    // Start a command and reset while it is in the pipeline
    @(negedge clk);
    csr_valid = 1'b1;
    csr       = '{write: 1'b1, addr: BLK_LOOKUP, wdata: 32'd1};
    while (!csr_ready) @(negedge clk);
    @(negedge clk);
    csr_valid = 1'b0;
    send_learn(4, 48'h0200_0000_0009, 12'd1);
    traffic_on = 1'b0;
    do_reset(3);
    csr_expect(TBL_BE + 24'((model.hash(12'd1, 48'h0200_0000_0009) * 4) * 16 + 8), 32'd0);
    csr_expect(TBL_VL + 24'(10 * 32), 32'd0);
    csr_expect(TBL_VLAN + 24'(100 * 4), 32'h1FF);
    csr_expect(BLK_LOOKUP + 24'h10, 32'd0);
    csr_read(BLK_LOOKUP + 24'h14, rdata);
    check(rdata == 0, "learn failures cleared by reset");
    traffic_on = 1'b1;
    repeat (100) @(negedge clk);
    drain();
  endtask

  // ==========================================================================
  // Learning order and lost requests
  // ==========================================================================

  function automatic nk_lkup_req_t be_req(int port, bit [11:0] vid, bit [47:0] da);
    nk_lkup_req_t r;
    r         = '0;
    r.port    = 4'(port);
    r.vid     = vid;
    r.da      = da;
    r.sa      = 48'h0200_00FF_FF00;
    r.has_tag = 1'b1;
    return r;
  endfunction

  function automatic script_step_t learn_step(int port, bit [11:0] vid, bit [47:0] sa,
                                              bit apply = 1'b1);
    script_step_t step;
    step             = '{default: 0};
    step.learn_valid = 1'b1;
    step.learn       = '{port: 4'(port), sa: sa, vid: vid};
    step.model_learn = apply;
    return step;
  endfunction

  task automatic run_script(input int limit);
    int waited;
    scripted = 1'b1;
    waited   = 0;
    while ((script.size() > 0 || req_valid) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(script.size() == 0 && !req_valid, $sformatf(
          "script stuck with %0d steps left", script.size()));
    repeat (LATENCY + HOLD_MAX + SLACK + 8) @(negedge clk);
    scripted = 1'b0;
    check(pending.size() == 0, "scripted lookups left unanswered");
  endtask

  // A learning request must be applied before the next lookup of its port,
  // also when other requests wait ahead of it and a host command takes slots
  task automatic test_learn_order(input int rounds);
    bit [47:0] macs[$];
    bit [11:0] vid;
    vid = 12'd77;
    for (int n = 0; n < rounds; n++) begin
      bit [47:0] station;
      int        first_port;
      int        move_port;
      int        ahead;
      macs.delete();
      colliding_macs(vid, n % SETS, 1, macs);
      station    = macs[0];
      first_port = $urandom_range(0, NUM_PORTS - 1);
      move_port  = (first_port + 1 + $urandom_range(0, NUM_PORTS - 2)) % NUM_PORTS;

      // A new station, then a move, each followed at once by a lookup of
      // the station from the port that learned it
      ahead = $urandom_range(0, 12);
      for (int k = 0; k < ahead; k++) begin
        bit [47:0] other;
        other = {16'h02AA, 32'(k % 8)};
        script.push_back(learn_step((move_port + 1 + k % (NUM_PORTS - 1)) % NUM_PORTS, 12'd78, other
                         ));
      end
      begin
        script_step_t step;
        step = learn_step(first_port, vid, station);
        if ($urandom_range(0, 1) == 0) begin
          script.push_back(step);
          step = '{default: 0};
        end
        step.req_valid = 1'b1;
        step.req       = be_req(first_port, vid, station);
        script.push_back(step);
        step = learn_step(move_port, vid, station);
        if ($urandom_range(0, 1) == 0) begin
          script.push_back(step);
          step = '{default: 0};
        end
        step.req_valid = 1'b1;
        step.req       = be_req(move_port, vid, station);
        script.push_back(step);
        step.learn_valid = 1'b0;
        step.req         = be_req(first_port, vid, station);
        script.push_back(step);
      end
      if (n % 4 == 1) begin
        fork
          run_script(400);
          begin
            bit [47:0] inserted[$];
            colliding_macs(12'd79, (n + SETS / 2) % SETS, 1, inserted);
            be_command(1, 12'd79, inserted[0], n % NUM_PORTS);
          end
        join
      end else begin
        run_script(400);
      end
    end
  endtask

  // A request held behind its port's learns lets the requests of other ports
  // pass, and then sees the station learned with it
  task automatic test_hold_passes();
    localparam int HELD_PORT = 3;
    bit     [47:0] macs    [$];
    bit     [11:0] vid;
    longint        held_at;
    vid = 12'd81;
    repeat (LEARN_WINDOW) @(negedge clk);
    colliding_macs(vid, 9, 1, macs);
    for (int k = 0; k < 12; k++) begin
      script.push_back(learn_step(HELD_PORT, 12'd82, {16'h02BB, 32'(k)}));
    end
    begin
      script_step_t step;
      step           = learn_step(HELD_PORT, vid, macs[0]);
      step.req_valid = 1'b1;
      step.req       = be_req(HELD_PORT, vid, macs[0]);
      script.push_back(step);
      for (int port = 4; port < 7; port++) begin
        step           = '{default: 0};
        step.req_valid = 1'b1;
        step.req       = be_req(port, vid, 48'h0200_0000_0777);
        script.push_back(step);
      end
    end
    foreach (last_answer[i]) last_answer[i] = -1;
    run_script(400);
    held_at = last_answer[HELD_PORT];
    for (int port = 4; port < 7; port++) begin
      check(last_answer[port] > 0, $sformatf("port %0d answered", port));
      if (EN_LEARNING) begin
        check(last_answer[port] < held_at, $sformatf(
              "port %0d answered at %0d, after the held port %0d at %0d",
              port,
              last_answer[port],
              HELD_PORT,
              held_at
              ));
      end
    end
  endtask

  // A burst of learning requests in adjacent cycles overflows the queue
  task automatic test_learn_lost();
    localparam int BURST = 64;
    localparam int DEPTH = 16;
    bit [47:0] keys        [BURST];
    bit        found       [BURST];
    bit [31:0] word;
    bit [31:0] lost;
    bit [31:0] fail_before;
    int        learned;
    int        lost_min;
    int        lost_max;
    bit [11:0] vid;
    vid = 12'd90;
    csr_read(BLK_LOOKUP + 24'h14, fail_before);
    csr_expect(BLK_LOOKUP + 24'h1C, 32'd0);

    // One key per set, so that no request can fail for a full set
    for (int i = 0; i < BURST; i++) begin
      bit [47:0] macs[$];
      colliding_macs(vid, i % SETS, 1, macs);
      keys[i] = macs[0];
    end
    for (int i = 0; i < BURST; i++) script.push_back(learn_step(i % NUM_PORTS, vid, keys[i], 1'b0));
    run_script(400);

    learned = 0;
    for (int i = 0; i < BURST; i++) begin
      int set_index;
      set_index = model.hash(vid, keys[i]);
      found[i]  = 1'b0;
      for (int way = 0; way < 4; way++) begin
        csr_read(TBL_BE + 24'((set_index * 4 + way) * 16), word);
        if (word == keys[i][31:0]) begin
          csr_read(TBL_BE + 24'((set_index * 4 + way) * 16 + 8), word);
          found[i] = word[8];
        end
      end
      if (found[i]) begin
        model.learn(i % NUM_PORTS, keys[i], vid);
        learned++;
      end
      if (i < DEPTH) check(found[i] || !EN_LEARNING, $sformatf("learn %0d of the burst lost", i));
      if (!EN_LEARNING) check(!found[i], $sformatf("learn %0d taken without learning", i));
    end
    csr_read(BLK_LOOKUP + 24'h1C, lost);
    csr_expect(BLK_LOOKUP + 24'h14, fail_before);
    if (EN_LEARNING) begin
      // At most one request leaves the queue in every two cycles, and one
      // does while the queue holds any and no host command waits
      lost_min = BURST - DEPTH - (BURST + 1) / 2;
      lost_max = BURST - DEPTH - (BURST - 3) / 2;
      check(int'(lost) == BURST - learned, $sformatf(
            "LEARN_LOST %0d with %0d of %0d learned", lost, learned, BURST));
      check(int'(lost) >= lost_min && int'(lost) <= lost_max, $sformatf(
            "LEARN_LOST %0d outside %0d..%0d", lost, lost_min, lost_max));
    end else begin
      check(lost == 0, "LEARN_LOST counts without learning");
    end
    for (int i = 0; i < SETS; i++) be_check_set(i);

    // No port is left waiting for a request that was lost
    for (int port = 0; port < NUM_PORTS; port++) begin
      script_step_t step;
      step           = '{default: 0};
      step.req_valid = 1'b1;
      step.req       = be_req(port, vid, keys[port]);
      script.push_back(step);
    end
    run_script(100);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model       = new(NUM_VLS, SETS);

    cfg         = '0;
    rst_n       = 1'b0;
    req_valid   = 1'b0;
    req         = '0;
    learn_valid = 1'b0;
    learn       = '0;
    csr_valid   = 1'b0;
    csr         = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int pcp = 0; pcp < 8; pcp++) begin
        cfg.port[p].pcp_map[pcp] = 3'($urandom);
        model.pcp_map[p][pcp]    = cfg.port[p].pcp_map[pcp];
      end
    end
    mac_pool = '{48'h0200_0000_0001};
    vid_pool = '{12'd1};

    do_reset(4);
    test_after_reset();
    test_vl_table();
    test_directed_lookups();
    test_be_commands();
    test_learning();
    test_random(600);
    test_reset_in_traffic();
    test_aging();
    do_reset(2);
    test_learn_order(64);
    test_learn_lost();
    test_hold_passes();

    $display("lookups checked: %0d", lookups_checked);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    check(1'b0, "test timed out");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
