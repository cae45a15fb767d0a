// ============================================================================
// tb_nk_sched.sv : schedule windows across clock steps
// ============================================================================

module tb_nk_sched;
  import nk_pkg::*;
  import nk_sched_pkg::*;

  localparam logic [95:0] TIME_INC = 96'h1_AAAA_AAAB;
  localparam longint L_TT = 1000;
  localparam int NUM_USED = 2;
  localparam int USED_PORT[NUM_USED] = '{0, 6};

  // Bound on the first window after a step, and its length in whole ns with
  // room for the ns fraction of local time at the step
  localparam int L_CATCH = 128;
  localparam longint L_CATCH_NS = (longint'(L_CATCH) * 5 + 2) / 3 + 1;

  // ==========================================================================
  // Expected windows of one port
  // ==========================================================================

  // The schedule is unrolled into absolute starts. A pointer marks the next
  // window not yet settled. A forward step settles every window up to the
  // new local time as skipped, a backward step settles none, and a window
  // that local time reaches is expected to fire. Windows that start within
  // the catch-up after a forward step or a start may go either way.
  class port_model;
    int     port;
    longint start;
    longint cycle_len;
    longint offset         [$];
    int     vl             [$];

    longint pointer_cycle;
    int     pointer_index;
    longint free_low       [$];
    longint free_high      [$];
    bit     fired[longint];
    longint pending        [$];
    int     pending_vl     [$];

    longint settle_fixed;

    int     passed;
    int     failed;
    longint skipped;
    int     either;

    function new(int port_index);
      port = port_index;
    endfunction

    function longint pointer_start();
      return start + pointer_cycle * cycle_len + offset[pointer_index];
    endfunction

    function void advance();
      pointer_index++;
      if (pointer_index == offset.size()) begin
        pointer_index = 0;
        pointer_cycle++;
      end
    endfunction

    // First window of the schedule that starts at or after t
    function longint first_from(longint t);
      longint cycle;
      cycle = (t <= start) ? 0 : (t - start) / cycle_len;
      foreach (offset[i]) begin
        if (start + cycle * cycle_len + offset[i] >= t) return start + cycle * cycle_len + offset[i];
      end
      return start + (cycle + 1) * cycle_len + offset[0];
    endfunction

    function int vl_at(longint at);
      foreach (offset[i]) begin
        if ((at - start) % cycle_len == offset[i]) return vl[i];
      end
      return -1;
    endfunction

    function bit either_way(longint at);
      foreach (free_low[i]) begin
        if (at > free_low[i] && at <= free_high[i]) return 1;
      end
      return 0;
    endfunction

    function void fail(string text);
      failed++;
      if (failed <= 10) $display("FAIL port %0d: %s", port, text);
    endfunction

    // Catch-up bound in ns: two core cycles per cycle walked, four per entry
    // read again, and the stages between
    function longint settle_ns(longint now);
      longint cycles;
      cycles = (now - start - (pointer_cycle - 1) * cycle_len) / cycle_len + 2;
      if (cycles < 2) cycles = 2;
      cycles = 2 * cycles + 4 * offset.size() + 64;
      return (cycles * 5) / 3 + 1;
    endfunction

    // Forward step or start that local time has passed
    function void jump(longint now);
      longint cycle;
      free_low.push_back(now);
      free_high.push_back(now + ((settle_fixed != 0) ? settle_fixed : settle_ns(now)));
      cycle = (now < start) ? 0 : (now - start) / cycle_len;
      if (pointer_cycle < cycle) begin
        skipped += (cycle - pointer_cycle) * offset.size() - longint'(pointer_index);
        pointer_cycle = cycle;
        pointer_index = 0;
      end
      while (pointer_start() <= now) begin
        skipped++;
        advance();
      end
      pending.delete();
      pending_vl.delete();
    endfunction

    function void fire(longint at, int at_vl);
      if (fired.exists(at)) begin
        fail($sformatf("window %0d fired twice", at));
        return;
      end
      fired[at] = 1;
      if (at < pointer_start()) begin
        fail($sformatf("window %0d fired after a step passed it", at));
        return;
      end
      while (pointer_start() < at) begin
        if (either_way(pointer_start())) either++;
        else fail($sformatf("window %0d did not fire", pointer_start()));
        advance();
      end
      if (pointer_start() != at || vl[pointer_index] != at_vl) begin
        fail($sformatf("window %0d of VL %03h is not in the schedule", at, at_vl));
        return;
      end
      passed++;
      advance();
    endfunction

    // Taken windows fire once local time reaches their start
    function void tick(longint now);
      while (pending.size() != 0 && pending[0] <= now) begin
        fire(pending[0], pending_vl[0]);
        void'(pending.pop_front());
        void'(pending_vl.pop_front());
      end
    endfunction

    function void finish(longint now);
      while (pointer_start() <= now - 10) begin
        if (either_way(pointer_start())) either++;
        else fail($sformatf("window %0d did not fire by the end", pointer_start()));
        advance();
      end
    endfunction
  endclass

  // ==========================================================================
  // Clock, local time and the design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  nk_cfg_t                                 cfg;
  nk_time_t                                now_time;
  logic                                    step_valid;
  logic                                    apply;
  logic signed   [    TIME_NS_W-1:0]       step_delta;
  logic                                    req_valid;
  nk_csr_req_t                             req;
  logic                                    req_ready;
  logic                                    rsp_valid;
  nk_csr_rsp_t                             rsp;
  logic          [NUM_NET_PORTS-1:0]       win_valid;
  nk_win_t       [NUM_NET_PORTS-1:0]       win;
  logic          [NUM_NET_PORTS-1:0]       win_take;
  logic          [NUM_NET_PORTS-1:0]       win_known;
  logic          [NUM_NET_PORTS-1:0][31:0] max_gap;
  logic          [NUM_NET_PORTS-1:0]       running;
  logic          [NUM_NET_PORTS-1:0]       tt_active;
  nk_sched_cyc_t [NUM_NET_PORTS-1:0]       cyc;
  logic                                    swap_irq;
  logic                                    fault_valid;
  nk_fault_t                               fault;

  nk_sched dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_now        (now_time),
      .i_step_valid (step_valid),
      .i_step_next  (apply),
      .i_step_delta (step_delta),
      .i_synced     (1'b0),
      .i_req_valid  (req_valid),
      .i_req        (req),
      .o_req_ready  (req_ready),
      .o_rsp_valid  (rsp_valid),
      .o_rsp        (rsp),
      .o_win_valid  (win_valid),
      .o_win        (win),
      .i_win_take   (win_take),
      .o_win_known  (win_known),
      .o_max_gap    (max_gap),
      .o_running    (running),
      .o_tt_active  (tt_active),
      .o_cyc        (cyc),
      .o_swap_irq   (swap_irq),
      .o_fault_valid(fault_valid),
      .o_fault      (fault)
  );

  // Local time in 2^-32 ns, stepped as the time base does, with the new time
  // and the step strobe in the same cycle and the step announced a cycle
  // ahead
  logic   [95:0] local_time;
  longint        apply_delta;
  longint        now;

  assign now_time.ns   = local_time[95:32];
  assign now_time.frac = local_time[31:0];
  assign now           = longint'(local_time[95:32]);

  always @(posedge clk) begin
    if (!rst_n) begin
      local_time <= '0;
      step_valid <= 1'b0;
      step_delta <= '0;
    end else if (apply) begin
      local_time <= local_time + TIME_INC + {apply_delta, 32'd0};
      step_valid <= 1'b1;
      step_delta <= apply_delta;
    end else begin
      local_time <= local_time + TIME_INC;
      step_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Egress side
  // ==========================================================================

  // A window is taken once local time is L_TT before its start, or at once
  // when it is late
  port_model models[NUM_USED];

  always_comb begin
    win_take = '0;
    for (int i = 0; i < NUM_USED; i++) begin
      win_take[USED_PORT[i]] = rst_n && win_valid[USED_PORT[i]]
                             && (now + L_TT >= longint'(win[USED_PORT[i]].start));
    end
  end

  // Steps first, then fires, then the takes of this cycle. A forward step
  // drops the taken windows that have not started, as the egress does, and
  // a backward step leaves them to fire at their starts.
  int     late_takes;
  longint cycles;
  longint max_now;
  longint last_take;

  always @(posedge clk) begin
    cycles++;
    if (rst_n) begin
      if (now > max_now) max_now = now;
      if (step_valid && step_delta > 0) last_take = 0;
      if (win_take[USED_PORT[0]]) last_take = longint'(win[USED_PORT[0]].start);
      for (int i = 0; i < NUM_USED; i++) begin
        if (models[i] == null) continue;
        if (step_valid && step_delta > 0) models[i].jump(now);
        models[i].tick(now);
        if (win_take[USED_PORT[i]]) begin
          if (longint'(win[USED_PORT[i]].start) >= now) begin
            models[i].pending.push_back(longint'(win[USED_PORT[i]].start));
            models[i].pending_vl.push_back(int'(win[USED_PORT[i]].vl));
          end else begin
            late_takes++;
          end
        end
      end
    end
  end

  // No port offers a window in the cycle that shows a stepped time or in the
  // next, so the egress takes none across the step
  int   step_offers;
  logic step_after;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_after <= 1'b0;
    end else begin
      step_after <= step_valid;
      if ((step_valid || step_after) && win_valid != '0) begin
        step_offers++;
        if (step_offers <= 10) $display("FAIL window offered %0d cycles after a step", !step_valid);
      end
    end
  end

  // A backward step waits while a take is near, as it waits in the chip, and
  // comes while the windows taken before it have not started
  function automatic bit back_hold();
    for (int i = 0; i < NUM_USED; i++) begin
      if (win_valid[USED_PORT[i]] && now + L_TT + 200 >= longint'(win[USED_PORT[i]].start))
        return 1;
    end
    return 0;
  endfunction

  task automatic step(longint delta, bit hold = 1'b1);
    @(negedge clk);
    while (hold && delta < 0 && back_hold()) @(negedge clk);
    apply       = 1'b1;
    apply_delta = delta;
    @(negedge clk);
    apply = 1'b0;
  endtask

  // ==========================================================================
  // Register access
  // ==========================================================================

  int csr_errors;

  task automatic access (logic write, logic [23:0] addr, logic [31:0] data);
    @(negedge clk);
    req_valid = 1'b1;
    req       = '{write: write, addr: addr, wdata: data};
    do @(posedge clk); while (!req_ready);
    @(negedge clk);
    req_valid = 1'b0;
    while (!rsp_valid) @(posedge clk);
    if (rsp.err) begin
      csr_errors++;
      $display("FAIL access %h refused", addr);
    end
  endtask

  function automatic logic [23:0] port_reg(int port, int offset);
    return BLK_SCHED + 24'(port * SCHED_PORT_STRIDE) + 24'(offset);
  endfunction

  function automatic logic [23:0] entry_addr(int port, int bank, int index, int word);
    return TBL_SCHED + 24'(((port * 2 + bank) * DEFAULT_SCHED_DEPTH + index) * 16 + 4 * word);
  endfunction

  // Bank 1 is written and swapped in while stopped, then the schedule starts
  task automatic load(port_model model);
    longint enable_time;

    for (int i = 0; i < model.offset.size(); i++) begin
      access (1'b1, entry_addr(model.port, 1, i, 0), 32'(model.offset[i]));
      access (1'b1, entry_addr(model.port, 1, i, 1), 32'd150);
      access (1'b1, entry_addr(model.port, 1, i, 2), 32'(model.vl[i]));
      access (1'b1, entry_addr(model.port, 1, i, 3), 32'd0);
    end
    access (1'b1, port_reg(model.port, 'h18), 32'(model.cycle_len));
    access (1'b1, port_reg(model.port, 'h20), 32'(model.offset.size()));
    access (1'b1, port_reg(model.port, 'h04), 32'd1);
    access (1'b1, port_reg(model.port, 'h0C), model.start[31:0]);
    access (1'b1, port_reg(model.port, 'h10), model.start[63:32]);
    enable_time = now;
    access (1'b1, port_reg(model.port, 'h00), 32'd1);
    model.jump(enable_time);
    model.free_high[model.free_high.size()-1] = now + model.settle_ns(now);
  endtask

  task automatic run_until(longint finish_time);
    while (now < finish_time) @(posedge clk);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // The failing chip run: 24 windows from 4,400 ns, START ahead, a small
  // step back and forth around a large backward one
  task automatic test_case();
    longint step_at[5] = '{131480, 150619, 160618, 125420, 134150};
    longint step_by[5] = '{-9, -4, -43720, 7, 9};

    models[0] = new(USED_PORT[0]);
    models[0].start = 21000;
    models[0].cycle_len = 10000;
    for (int i = 0; i < 24; i++) begin
      models[0].offset.push_back(longint'(4400 + 225 * i));
      models[0].vl.push_back('h200 + i);
    end
    load(models[0]);
    for (int i = 0; i < 5; i++) begin
      run_until(step_at[i]);
      step(step_by[i]);
    end
    run_until(182000);
  endtask

  // Random schedules on an XGMII and a GMII port, and random steps spaced
  // past the catch-up of the previous one
  task automatic test_random();
    int     count;
    longint offset;
    longint delta;
    longint spacing;
    int     kind;

    run_until(2_000_000);
    for (int m = 0; m < NUM_USED; m++) begin
      models[m] = new(USED_PORT[m]);
      models[m].cycle_len = 10000 + 1000 * $urandom_range(0, 30);
      count = $urandom_range(1, 24);
      offset = ($urandom_range(0, 3) == 0) ? 0 : longint'($urandom_range(0, 2000));
      for (int i = 0; i < count && offset < models[m].cycle_len; i++) begin
        models[m].offset.push_back(offset);
        models[m].vl.push_back(m * 'h100 + i);
        offset += longint'(200 + $urandom_range(0, 1500));
      end
      if ($urandom_range(0, 1) == 0) models[m].start = now + longint'($urandom_range(5000, 40000));
      else models[m].start = now - longint'($urandom_range(0, 200000));
    end
    for (int m = 0; m < NUM_USED; m++) load(models[m]);

    for (int i = 0; i < 40; i++) begin
      kind = $urandom_range(0, 9);
      case (kind)
        0, 1:    delta = longint'($urandom_range(1, 50));
        2:       delta = longint'($urandom_range(51, 20000));
        3:       delta = longint'($urandom_range(20001, 400000));
        4, 5:    delta = -longint'($urandom_range(1, 50));
        6:       delta = -longint'($urandom_range(51, 20000));
        7:       delta = -longint'($urandom_range(20001, 100000));
        8:       delta = $urandom_range(1, 3) * longint'(models[0].cycle_len);
        default: delta = -longint'($urandom_range(1, 3)) * longint'(models[1].cycle_len);
      endcase
      if (now + delta < 200_000) delta = -delta;
      step(delta);
      spacing = 2000 + models[0].settle_ns(now) + models[1].settle_ns(now) +
          longint'($urandom_range(0, 40000));
      run_until(now + spacing);
    end
    run_until(now + 60000);
  endtask

  // Steps of every size against banks of 1 to 4,096 entries and cycles of
  // 10 us to 1 s on port 0. After each step, the first window that starts at
  // least L_CATCH core cycles after it, after the latest local time reached
  // and after every window taken before a backward step, must be at the head
  // of the stream by then.
  int     bound_passed;
  int     bound_failed;
  int     bound_steps;
  int     bound_late;
  longint bound_worst;

  task automatic bound_check(longint step_ns, longint floor_ns);
    longint step_cycle;
    longint expect_start;
    port_model model;

    model = models[0];
    step_cycle = cycles;
    bound_steps++;
    expect_start = model.first_from((step_ns + L_CATCH_NS > floor_ns + 1) ? step_ns + L_CATCH_NS :
                                    floor_ns + 1);
    forever begin
      if (win_valid[USED_PORT[0]] && longint'(win[USED_PORT[0]].start) == expect_start) begin
        if (int'(win[USED_PORT[0]].vl) != model.vl_at(expect_start)) begin
          bound_failed++;
          $display("FAIL window %0d offered with VL %03h", expect_start, win[USED_PORT[0]].vl);
        end else begin
          bound_passed++;
        end
        if (cycles - step_cycle > bound_worst) bound_worst = cycles - step_cycle;
        return;
      end
      if (cycles - step_cycle >= longint'(L_CATCH)) begin
        bound_failed++;
        bound_late++;
        if (bound_failed <= 10) begin
          $display("FAIL step to %0d (cycle %0d of %0d ns): window %0d not offered within %0d cycles",
                   step_ns, (step_ns - model.start) / model.cycle_len, model.cycle_len,
                   expect_start, L_CATCH);
        end
        // A late catch-up ends before the next step, so each step is judged alone
        while (!win_known[USED_PORT[0]] && cycles - step_cycle < 4_000_000) @(negedge clk);
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic bound_schedule(longint cycle_len, int count, longint first, longint spacing,
                                int steps);
    port_model model;
    int        port;
    longint    cycle;
    longint    target;
    longint    delta;
    longint    pre_floor;
    longint    boundaries;
    int        kind;
    int        entry;
    int        land;

    port = USED_PORT[0];
    model = new(port);
    model.cycle_len = cycle_len;
    model.settle_fixed = L_CATCH_NS;
    for (int i = 0; i < count; i++) begin
      model.offset.push_back(first + longint'(i) * spacing);
      model.vl.push_back(i % 4096);
    end

    // Stopped, bank 0 written and started ahead of local time
    access (1'b1, port_reg(port, 'h00), 32'd0);
    access (1'b1, entry_addr(port, 0, 0, 1), 32'd150);
    for (int i = 0; i < count; i++) begin
      access (1'b1, entry_addr(port, 0, i, 0), 32'(model.offset[i]));
      access (1'b1, entry_addr(port, 0, i, 2), 32'(model.vl[i]));
      access (1'b1, entry_addr(port, 0, i, 3), 32'd0);
    end
    access (1'b1, port_reg(port, 'h14), 32'(cycle_len));
    access (1'b1, port_reg(port, 'h1C), 32'(count));
    model.start = now + 20000;
    access (1'b1, port_reg(port, 'h0C), model.start[31:0]);
    access (1'b1, port_reg(port, 'h10), model.start[63:32]);
    max_now = now;
    last_take = 0;
    models[0] = model;
    access (1'b1, port_reg(port, 'h00), 32'd1);
    run_until(model.start + 3000);

    for (int s = 0; s < steps; s++) begin
      kind = s % 8;
      cycle = (now - model.start) / cycle_len;
      case (kind)
        0:       boundaries = 0;
        1:       boundaries = 1;
        2:       boundaries = 400 + longint'($urandom_range(0, 20));
        3:       boundaries = 2000 + longint'($urandom_range(0, 50));
        4:       boundaries = 5000 + longint'($urandom_range(0, 100));
        5:       boundaries = 1_000_000 + longint'($urandom_range(0, 1000));
        default: boundaries = -1;
      endcase

      if (boundaries >= 0) begin
        // Land a little before a window or a boundary, or anywhere in the
        // cycle. A boundary passed during the catch-up takes longest.
        entry = $urandom_range(0, count - 1);
        land = $urandom_range(0, 3);
        if (land < 2) begin
          target = model.start + (cycle + boundaries) * cycle_len + model.offset[entry]
                 - L_CATCH_NS - longint'($urandom_range(0, 4000));
        end else if (land == 2) begin
          target = model.start + (cycle + boundaries + 1) * cycle_len
                 - longint'($urandom_range(1, 200));
        end else begin
          target = model.start + (cycle + boundaries) * cycle_len
                 + longint'($urandom_range(0, int'(cycle_len - 1)));
        end
        delta = target - now;
        if (delta < 100) delta = cycle_len + longint'($urandom_range(100, 2000));
      end else if (kind == 6) begin
        // Back within the cycle, or by up to one cycle
        delta = -longint'($urandom_range(1, 20000));
      end else begin
        delta = -cycle_len - longint'($urandom_range(0, 5000));
      end
      if (now + delta < model.start) delta = -delta;

      step(delta);
      pre_floor = (delta < 0 && last_take > max_now) ? last_take : max_now;
      bound_check(now, pre_floor);
      run_until(now + 1000 + longint'($urandom_range(0, 6000)));
    end
    run_until(now + 3000);

    model.finish(now);
    $display("cycle %0d ns, %0d entries: %0d fired as expected, %0d skipped by steps, %0d either way",
             cycle_len, count, model.passed, model.skipped, model.either);
    bound_passed += model.passed;
    bound_failed += model.failed;
    models[0] = null;
    access (1'b1, port_reg(port, 'h00), 32'd0);
  endtask

  task automatic test_bound();
    run_until(100_000);
    bound_schedule(10_000, 1, 9_000, 0, 48);
    bound_schedule(10_000, 32, 200, 300, 24);
    bound_schedule(1_000_000, 2_500, 100_000, 300, 48);
    bound_schedule(1_000_000, 4_096, 10_000, 240, 48);
    bound_schedule(1_000_000_000, 1, 500_000_000, 0, 24);
    bound_schedule(1_000_000_000, 2_500, 1_000, 300_000, 24);
    bound_schedule(1_000_000_000, 4_096, 100_000, 244_000, 48);
    $display("%0d of %0d steps late, the others offered the window at the latest %0d core cycles after the step",
             bound_late, bound_steps, bound_worst);
  endtask

  // ==========================================================================
  // Dense banks after a step
  // ==========================================================================

  // Windows 100 to 240 ns apart in bank 0, with the length, SYNC bit and
  // entry of every offset
  class dense_model extends port_model;
    longint length   [$];
    bit     sync     [$];
    int     index_of [longint];

    function new(int port_index);
      super.new(port_index);
      settle_fixed = L_CATCH_NS;
    endfunction

    function void add(longint at, longint window_len);
      index_of[at] = offset.size();
      offset.push_back(at);
      length.push_back(window_len);
      vl.push_back(int'($urandom_range(0, 4095)));
      sync.push_back($urandom_range(0, 7) == 0);
    endfunction

    function longint cycle_of(longint t);
      return (t < start) ? -1 : (t - start) / cycle_len;
    endfunction

    function longint at(longint cycle, int index);
      return start + cycle * cycle_len + offset[index];
    endfunction

    // First window that starts after t
    function longint start_after(longint t);
      longint cycle;
      int     low;
      int     high;
      int     middle;

      cycle = (t < start) ? 0 : (t - start) / cycle_len;
      low = 0;
      high = offset.size();
      while (low < high) begin
        middle = (low + high) / 2;
        if (at(cycle, middle) > t) high = middle;
        else low = middle + 1;
      end
      return (low == offset.size()) ? at(cycle + 1, 0) : at(cycle, low);
    endfunction

    // Last window of the cycle of t that has started by t, or -1
    function longint started_by(longint t);
      longint after;

      if (t < start) return -1;
      after = start_after(t);
      if (cycle_of(after) != cycle_of(t)) return at(cycle_of(t), offset.size() - 1);
      if (after - start - cycle_of(t) * cycle_len == offset[0]) return -1;
      return at(cycle_of(t), index_of[after - start - cycle_of(t) * cycle_len] - 1);
    endfunction

    // Entry of a window start, or -1
    function int index_at(longint t);
      longint cycle;

      cycle = cycle_of(t);
      if (cycle < 0 || !index_of.exists(t - start - cycle * cycle_len)) return -1;
      return index_of[t - start - cycle * cycle_len];
    endfunction
  endclass

  // Offsets exactly 100 ns apart (shape 0), 100 to 240 ns apart (shape 1), or
  // in runs 100 ns apart with random gaps (shape 2). The last window also
  // starts at least 100 ns before the first of the next cycle.
  function automatic dense_model dense_bank(int slot, longint cycle_len, int shape, int count);
    dense_model model;
    longint     spacing [$];
    longint     span;
    longint     extra;
    longint     first;
    longint     at;
    longint     next;
    longint     gap;
    int         run;

    model = new(USED_PORT[slot]);
    model.cycle_len = cycle_len;
    extra = cycle_len - 100 - 100 * (longint'(count) - 1);
    span = 0;
    run = 0;
    // Runs average 33 windows, so the gaps spread the spare time of the cycle
    for (int i = 1; i < count; i++) begin
      case (shape)
        0: spacing.push_back(100);
        1: spacing.push_back(longint'($urandom_range(100, 240)));
        default: begin
          if (run == 0) begin
            run = $urandom_range(2, 64);
            gap = (extra > 0) ? longint'($urandom) % (2 * extra * 33 / longint'(count) + 1) : 0;
            spacing.push_back(100 + gap);
          end else begin
            run--;
            spacing.push_back(100);
          end
        end
      endcase
      if (span + spacing[$] > cycle_len - 100) begin
        void'(spacing.pop_back());
        break;
      end
      span += spacing[$];
    end

    first = longint'($urandom) % (cycle_len - span);
    at = first;
    for (int i = 0; i <= spacing.size(); i++) begin
      next = (i < spacing.size()) ? at + spacing[i] : first + cycle_len;
      model.add(at, longint'($urandom_range(10, int'((next - at > 5000) ? 5000 : next - at))));
      at = next;
    end
    return model;
  endfunction

  task automatic read_word(logic [23:0] addr, output logic [31:0] data);
    @(negedge clk);
    req_valid = 1'b1;
    req       = '{write: 1'b0, addr: addr, wdata: 32'd0};
    do @(posedge clk); while (!req_ready);
    @(negedge clk);
    req_valid = 1'b0;
    while (!rsp_valid) @(posedge clk);
    data = rsp.rdata;
    if (rsp.err) begin
      csr_errors++;
      $display("FAIL read %h refused", addr);
    end
  endtask

  // Stopped, bank 0 written whole and started ahead of local time
  task automatic dense_load(dense_model model);
    int port;

    port = model.port;
    access (1'b1, port_reg(port, 'h00), 32'd0);
    for (int i = 0; i < model.offset.size(); i++) begin
      access (1'b1, entry_addr(port, 0, i, 0), 32'(model.offset[i]));
      access (1'b1, entry_addr(port, 0, i, 1), 32'(model.length[i]));
      access (1'b1, entry_addr(port, 0, i, 2), {15'd0, model.sync[i], 4'd0, 12'(model.vl[i])});
      access (1'b1, entry_addr(port, 0, i, 3), 32'd0);
    end
    access (1'b1, port_reg(port, 'h14), 32'(model.cycle_len));
    access (1'b1, port_reg(port, 'h1C), 32'(model.offset.size()));
  endtask

  task automatic dense_start(int slot, dense_model model);
    model.start = now + 20000;
    access (1'b1, port_reg(model.port, 'h0C), model.start[31:0]);
    access (1'b1, port_reg(model.port, 'h10), model.start[63:32]);
    models[slot] = model;
    access (1'b1, port_reg(model.port, 'h00), 32'd1);
  endtask

  // Table reads of each port, and the last window taken since a forward step
  longint table_reads     [NUM_USED];
  longint dense_last_take [NUM_USED];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NUM_USED; i++) begin
        if (req_valid && req_ready && !req.write
            && req.addr >= entry_addr(USED_PORT[i], 0, 0, 0)
            && req.addr < entry_addr(USED_PORT[i] + 1, 0, 0, 0)) begin
          table_reads[i]++;
        end
        if (step_valid && step_delta > 0) dense_last_take[i] = 0;
        if (win_take[USED_PORT[i]]) dense_last_take[i] = longint'(win[USED_PORT[i]].start);
      end
    end
  end

  int dense_passed;
  int dense_failed;
  int dense_checks;
  int dense_first_worst;
  int dense_reach_worst;
  int dense_read_steps;
  int dense_read_most;
  int dense_passed_offers;
  int dense_chained;
  int dense_chain_most;
  int dense_read_late;

  function automatic void dense_fail(string text);
    dense_failed++;
    if (dense_failed <= 20) $display("FAIL %s", text);
  endfunction

  // Table reads of random words of bank 0, each checked against the entry
  task automatic dense_reads(int slot, int count);
    dense_model  model;
    logic [31:0] data;
    logic [31:0] expected;
    int          index;
    int          word;

    $cast(model, models[slot]);
    for (int i = 0; i < count; i++) begin
      index = $urandom_range(0, model.offset.size() - 1);
      word = $urandom_range(0, 2);
      case (word)
        0:       expected = 32'(model.offset[index]);
        1:       expected = 32'(model.length[index]);
        default: expected = {15'd0, model.sync[index], 4'd0, 12'(model.vl[index])};
      endcase
      read_word(entry_addr(model.port, 0, index, word), data);
      if (data !== expected) begin
        dense_fail($sformatf("port %0d entry %0d word %0d read %h, written %h", model.port, index,
                             word, data, expected));
      end
    end
  endtask

  // The offers of one port from a step until the first window that starts
  // L_CATCH core cycles or more after it, or until the bound. The floor is
  // the latest local time reached before the step, or after a backward step
  // the start of the last window taken if that is later. The first window
  // offered must not repeat a window at or below the floor, must not pass
  // the first window that has not started, and must not come before the last
  // window that the step passed in its cycle. Each later one must follow the
  // one before it in the bank.
  task automatic dense_check(int slot, longint floor, longint delta);
    dense_model  model;
    int          port;
    longint      step_cycle;
    longint      step_ns;
    logic [95:0] reach;
    longint      reach_ns;
    longint      passed_start;
    longint      expect_start;
    longint      reads_at_step;
    longint      elapsed;
    longint      bound;
    longint      seen;
    longint      last_seen;
    int          index;
    bit          first_seen;
    bit          first_good;
    int          chain;
    string       where;

    $cast(model, models[slot]);
    port = model.port;
    step_cycle = cycles;
    step_ns = now;
    reach = local_time + 96'(L_CATCH) * TIME_INC;
    reach_ns = longint'(reach[95:32]) + longint'(reach[31:0] != 0);
    expect_start = model.start_after((reach_ns - 1 > floor) ? reach_ns - 1 : floor);
    passed_start = model.started_by(step_ns);
    if (passed_start <= floor) passed_start = -1;
    reads_at_step = table_reads[slot];
    where = $sformatf("port %0d (cycle %0d ns, %0d entries), step %0d to %0d, floor %0d",
                      port, model.cycle_len, model.offset.size(), delta, step_ns, floor);
    dense_checks++;
    first_seen = 1'b0;
    last_seen = -1;
    chain = 0;

    forever begin
      elapsed = cycles - step_cycle;
      bound = longint'(L_CATCH) + table_reads[slot] - reads_at_step;

      if (win_valid[port] && longint'(win[port].start) != last_seen) begin
        seen = longint'(win[port].start);
        index = model.index_at(seen);
        if (index < 0) begin
          dense_fail($sformatf("%s: window %0d offered %0d cycles after is not in the bank",
                               where, seen, elapsed));
          return;
        end
        if (int'(win[port].vl) != model.vl[index] || longint'(win[port].len) != model.length[index]
            || win[port].sync != model.sync[index]
            || longint'(win[port].cycle_len) != model.cycle_len) begin
          dense_fail($sformatf("%s: window %0d offered with VL %03h, length %0d, SYNC %0d", where,
                               seen, win[port].vl, win[port].len, win[port].sync));
        end

        if (!first_seen) begin
          first_seen = 1'b1;
          first_good = 1'b1;
          if (seen <= floor) begin
            first_good = 1'b0;
            dense_fail($sformatf("%s: first window %0d offered again", where, seen));
          end
          if (seen > model.start_after((now > floor) ? now : floor)) begin
            first_good = 1'b0;
            dense_fail($sformatf("%s: first window %0d offered at %0d, window %0d passed over",
                                 where, seen, now, model.start_after((now > floor) ? now : floor)));
          end
          if (delta > 0 && step_ns > floor && seen < model.at(model.cycle_of(step_ns), 0)
              - model.offset[0]) begin
            first_good = 1'b0;
            dense_fail($sformatf("%s: first window %0d lies in a skipped cycle", where, seen));
          end
          if (passed_start >= 0 && model.cycle_of(now) == model.cycle_of(step_ns)
              && (seen < passed_start || (seen > now && model.start_after(step_ns) > now))) begin
            first_good = 1'b0;
            dense_fail($sformatf("%s: window %0d passed by the step not offered, first window %0d",
                                 where, passed_start, seen));
          end
          if (first_good) dense_passed++;
          if (passed_start >= 0 && seen == passed_start) dense_passed_offers++;
          if (int'(elapsed) > dense_first_worst) dense_first_worst = int'(elapsed);
        end else if (seen != model.start_after(last_seen)) begin
          dense_fail($sformatf("%s: window %0d offered after %0d, window %0d passed over", where,
                               seen, last_seen, model.start_after(last_seen)));
        end
        last_seen = seen;

        if (seen == expect_start) begin
          dense_passed++;
          if (int'(elapsed) > dense_reach_worst) dense_reach_worst = int'(elapsed);
          if (elapsed > longint'(L_CATCH)) dense_read_late++;
          if (chain >= 2) dense_chained++;
          if (chain > dense_chain_most) dense_chain_most = chain;
          return;
        end
        chain++;
        if (seen > expect_start) begin
          dense_fail($sformatf("%s: window %0d not offered, window %0d offered %0d cycles after",
                               where, expect_start, seen, elapsed));
          return;
        end
      end

      if (elapsed >= bound) begin
        if (!first_seen) begin
          dense_fail($sformatf("%s: no window offered within %0d cycles", where, bound));
        end
        dense_fail($sformatf("%s: window %0d not offered within %0d cycles", where, expect_start,
                             bound));
        // A late catch-up ends before the next step, so each step is judged alone
        while (!win_valid[port] && cycles - step_cycle < 4_000_000) @(negedge clk);
        return;
      end
      @(negedge clk);
    end
  endtask

  // A step landing in the primary port's bank: forward within the cycle,
  // across one boundary, thousands or a million, back within the cycle,
  // across one boundary or thousands, and back to the latest local time
  // reached after a large backward step
  function automatic longint dense_delta(dense_model model, int kind);
    longint cycle;
    longint target;
    longint delta;
    longint floor_start;
    int     index;
    int     land;

    // Forward, leaving local time behind the latest reached, or to just
    // before it
    if (kind == 8) begin
      return (max_now - now > 400) ? longint'($urandom_range(1, int'(max_now - now - 300))) : 1;
    end
    if (kind == 9) begin
      return (max_now - now > 500) ? max_now - now - longint'($urandom_range(100, 400)) : 1;
    end

    cycle = model.cycle_of(now);
    case (kind)
      0, 4:    cycle += 0;
      1:       cycle += 1;
      2:       cycle += 1000 + longint'($urandom_range(0, 4000));
      3:       cycle += 1_000_000 + longint'($urandom_range(0, 1000));
      5:       cycle -= 1;
      6:       cycle -= 1000 + longint'($urandom_range(0, 4000));
      default: cycle = model.cycle_of(max_now) + longint'($urandom_range(0, 1));
    endcase

    // Before a window, on or just past its start, before the boundary, or
    // anywhere in the cycle
    index = $urandom_range(0, model.offset.size() - 1);
    land = $urandom_range(0, (kind == 0 || kind == 4) ? 5 : 4);
    case (land)
      0, 1:    target = model.at(cycle, index) - longint'($urandom_range(0, 700));
      2:       target = model.at(cycle, index) + longint'($urandom_range(0, 1));
      3:       target = model.at(cycle + 1, 0) - model.offset[0] - longint'($urandom_range(1, 300));
      4:       target = model.at(cycle, 0) - model.offset[0]
                      + longint'($urandom) % model.cycle_len;
      default: target = now + ((kind >= 4 && kind <= 6) ? -1 : 1) * longint'($urandom_range(1, 50));
    endcase
    delta = target - now;

    if ((kind >= 4 && kind <= 6) && delta >= 0) delta = -longint'($urandom_range(1, 300));
    if (kind == 0 && delta <= 0) delta = longint'($urandom_range(1, 2000));
    if (delta <= 0 && !(kind >= 4 && kind <= 6)) delta += model.cycle_len * (1 - delta / model.cycle_len);

    floor_start = 1000;
    for (int i = 0; i < NUM_USED; i++) begin
      if (models[i] != null && models[i].start + 1000 > floor_start) floor_start = models[i].start + 1000;
    end
    if (now + delta < floor_start) delta = -delta;
    return delta;
  endfunction

  // Waits until the next window of the bank starts in the core cycle in which
  // the step is announced, or lead cycles before it. A window that starts
  // there has fired, and a step just after it does not pass it.
  int dense_edges;

  task automatic dense_edge(dense_model model, int lead);
    longint      next;
    logic [95:0] next_time;

    next = model.start_after(now + 4 * longint'(lead) + 8);
    if (next > now + 20000) return;
    run_until(next - 20);
    next_time = {next, 32'd0};
    @(negedge clk);
    while (next_time > local_time + (96'd1 - 96'(lead)) * TIME_INC) @(negedge clk);
    dense_edges++;
  endtask

  // Random steps, or in turn forward within the cycle, back across one
  // boundary, forward while still behind and forward to just before the
  // latest local time reached, each announced in the core cycle in which a
  // window starts or one or two cycles after it
  task automatic dense_steps(int steps, bit directed);
    dense_model primary;
    longint     delta;
    longint     floor [NUM_USED];
    int         kind;
    int         reads;
    int         read_slot;

    for (int s = 0; s < steps; s++) begin
      $cast(primary, models[s % NUM_USED]);
      if (directed) begin
        kind = (s % 4 == 0) ? 0 : (s % 4 == 1) ? 5 : (s % 4 == 2) ? 8 : 9;
        dense_edge(primary, (s / 4) % 3);
      end else begin
        kind = $urandom_range(0, 6);
        if (now + 1000 < max_now && $urandom_range(0, 1) == 0) kind = 7;
        if ($urandom_range(0, 1) == 0) dense_edge(primary, $urandom_range(0, 2));
      end
      delta = dense_delta(primary, kind);

      step(delta, 1'b0);
      for (int i = 0; i < NUM_USED; i++) begin
        floor[i] = (delta < 0 && dense_last_take[i] > max_now) ? dense_last_take[i] : max_now;
      end
      reads = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 40) : 0;
      read_slot = $urandom_range(0, NUM_USED - 1);
      if (reads != 0) dense_read_steps++;

      fork
        dense_check(0, floor[0], delta);
        dense_check(1, floor[1], delta);
        begin
          if (reads != 0) dense_reads(read_slot, reads);
        end
      join
      if (reads > dense_read_most) dense_read_most = reads;
      run_until(now + longint'($urandom_range(500, 6000)));
    end
  endtask

  task automatic dense_pair(longint cycle0, int shape0, int count0, longint cycle1, int shape1,
                            int count1, int steps, bit directed = 1'b0);
    dense_model bank [NUM_USED];

    bank[0] = dense_bank(0, cycle0, shape0, count0);
    bank[1] = dense_bank(1, cycle1, shape1, count1);
    for (int i = 0; i < NUM_USED; i++) dense_load(bank[i]);
    max_now = now;
    dense_last_take = '{default: 0};
    for (int i = 0; i < NUM_USED; i++) dense_start(i, bank[i]);
    run_until(bank[0].start + 3000);

    dense_steps(steps, directed);
    run_until(now + 3000);

    for (int i = 0; i < NUM_USED; i++) begin
      bank[i].finish(now);
      $display("port %0d, cycle %0d ns, %0d entries: %0d fired as expected, %0d skipped by steps, %0d either way",
               bank[i].port, bank[i].cycle_len, bank[i].offset.size(), bank[i].passed,
               bank[i].skipped, bank[i].either);
      dense_passed += bank[i].passed;
      dense_failed += bank[i].failed;
      models[i] = null;
      access (1'b1, port_reg(bank[i].port, 'h00), 32'd0);
    end
  endtask

  // Cycle lengths from 10 us to 1 s, and one drawn between them
  function automatic longint dense_cycle();
    return longint'(10_000) << $urandom_range(0, 16) | longint'($urandom_range(0, 9999));
  endfunction

  task automatic dense_summary();
    $display("%0d step checks: first window offered at the latest %0d core cycles after the step, the first at L_CATCH or later at the latest %0d",
             dense_checks, dense_first_worst, dense_reach_worst);
    $display("%0d steps just after a window start", dense_edges);
    $display("%0d steps with table reads, up to %0d, %0d offers past L_CATCH by the reads",
             dense_read_steps, dense_read_most, dense_read_late);
    $display("%0d first offers of a window the step passed, %0d with two or more windows offered ahead of the one at L_CATCH, up to %0d",
             dense_passed_offers, dense_chained, dense_chain_most);
  endtask

  task automatic test_edge();
    run_until(100_000);
    dense_pair(10_000, 0, 100, 1_000_000, 0, DEFAULT_SCHED_DEPTH, 36, 1'b1);
    dense_pair(1_000_000, 1, DEFAULT_SCHED_DEPTH, 10_000, 1, 100, 36, 1'b1);
    dense_summary();
  endtask

  task automatic test_dense();
    longint cycle0;
    longint cycle1;

    run_until(100_000);
    dense_pair(10_000, 0, 100, 10_000, 1, 100, 32);
    dense_pair(1_000_000, 0, DEFAULT_SCHED_DEPTH, 1_000_000, 1, DEFAULT_SCHED_DEPTH, 32);
    cycle0 = dense_cycle();
    cycle1 = dense_cycle();
    dense_pair(cycle0, 2, $urandom_range(1, DEFAULT_SCHED_DEPTH), cycle1, $urandom_range(0, 2),
               $urandom_range(1, DEFAULT_SCHED_DEPTH), 32);
    dense_pair(1_000_000_000, 0, DEFAULT_SCHED_DEPTH, 1_000_000_000, 2, DEFAULT_SCHED_DEPTH, 32);
    dense_pair(409_600, 0, DEFAULT_SCHED_DEPTH, 40_000, 2, 400, 32);
    dense_pair(999_999_937, 1, DEFAULT_SCHED_DEPTH, 10_000, 0, 100, 32);
    dense_summary();
  endtask

  // ==========================================================================
  // Summary
  // ==========================================================================

  initial begin
    string test;
    int    seed;
    int    passed;
    int    failed;
    int    fires;

    if (!$value$plusargs("test=%s", test)) test = "case";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("test %s, seed %0d", test, seed);
    cfg = '0;
    cfg.free_run = 1'b1;
    req_valid = 1'b0;
    req = '0;
    apply = 1'b0;
    apply_delta = 0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);

    if (test == "case") test_case();
    else if (test == "bound") test_bound();
    else if (test == "dense") test_dense();
    else if (test == "edge") test_edge();
    else test_random();

    passed = bound_passed + dense_passed;
    failed = csr_errors + bound_failed + step_offers + dense_failed;
    for (int i = 0; i < NUM_USED; i++) begin
      if (models[i] == null) continue;
      models[i].finish(now);
      $display("port %0d: %0d fired as expected, %0d skipped by steps, %0d either way",
               models[i].port, models[i].passed, models[i].skipped, models[i].either);
      passed += models[i].passed;
      failed += models[i].failed;
    end
    $display("%0d windows taken after their start", late_takes);

    // A run that fires too few windows checks too little
    fires = passed;
    if (fires < 20) begin
      $display("FAIL only %0d windows fired", fires);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
