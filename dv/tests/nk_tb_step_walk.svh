// ============================================================================
// nk_tb_step_walk.svh : TT windows after long forward steps
// ============================================================================

  // ==========================================================================
  // Common steps and checks
  // ==========================================================================

  // A forward step lands a few us before a TT window, and a 64-byte frame of
  // the window's VL starts on its ingress wire just after the step. The
  // window starts L_TT or more after the step and the frame ends its
  // reception over 2 us before the staging instant, so by section 10.4 of the
  // Interface Specification the window must send it, at its start plus T_FIX,
  // whatever the step size, cycle length and bank size.
  class step_walk_bench extends sched_bench;

    localparam int  FRAME_BYTES = 64;
    localparam int  TT_LIMIT    = 4;
    localparam real LEAD_SLACK  = 250.0;

    // Request to application in local time before the step, of the last step
    // and of the last one applied within 1 us, which aims the next
    static real   step_delay_ns;
    static real   step_latency_ns = 100.0;
    static int    trials;
    static int    on_time;
    static string rows[$];

    // Forward step requested at a local instant, returned once applied
    static task step_at(real instant, longint delta, output real landed);
      int unsigned seen;
      real         asked;
      realtime     limit;
      wait_local(instant);
      seen  = sm.steps_seen;
      asked = sm.local_now;
      wr(REG_STEP_LO, delta[31:0]);
      wr(REG_STEP_HI, delta[63:32]);
      limit = $realtime + 20us;
      while (sm.steps_seen == seen && $realtime < limit) @(posedge nk_tb_top.core_clk);
      landed = sm.local_now;
      check(sm.steps_seen == seen + 1,
            $sformatf("step of %0d ns applied within 20 us of its request", delta));
      check(sm.last_step_ns > real'(delta) - 0.01 && sm.last_step_ns < real'(delta) + 0.01,
            $sformatf("local time jumped by %.3f ns for a step of %0d ns", sm.last_step_ns, delta));
      step_delay_ns = landed - real'(delta) - asked;
      if (step_delay_ns < 1000.0) step_latency_ns = step_delay_ns;
    endtask

    static task send_now(int in_port, int vl, output nk_frame frame);
      frame = make_frame(in_port, critical_da(vl), FRAME_BYTES);
      frame.t_start = $realtime - cable_delay_ns[in_port] * 1ns;
      send_mbx[in_port].put(frame);
    endtask

    static function nk_window window_at(int port, real start);
      nk_sched_port sched = sm.ports[port];
      for (int i = sched.past.size() - 1; i >= 0; i--) begin
        if (sched.past[i].start > start - 0.5 && sched.past[i].start < start + 0.5) return sched.past[i];
      end
      return null;
    endfunction

    // The window's frame against the model, once the window has ended
    static task check_trial(int port, nk_frame frame, real start, real landed, int boundaries,
                            string what);
      nk_window    window = window_at(port, start);
      logic [31:0] late;
      logic [31:0] status;
      real         offset = 0.0;
      real         error = 0.0;
      real         limit = gmii(port) ? GMII_CLOCK_NS : XGMII_CLOCK_NS;
      string       name = $sformatf("port %0d, %s, %0d boundaries, window %.0f ns after the step",
                                    port, what, boundaries, start - landed);
      trials++;
      check(window != null && window.started && !window.skipped,
            $sformatf("%s: the model fires the window", name));
      if (window == null) return;
      check(window.frame == frame && !window.maybe && !window.either,
            $sformatf("%s: the model sends frame %0d in it and allows no other outcome", name,
                      frame.id));
      check(frame.arrived_copies == 1, $sformatf("%s: frame %0d sent", name, frame.id));
      check(window.launched, $sformatf("%s: first word of VL %03h on the pins in the window", name,
                                       window.vl));
      if (window.launched) begin
        offset = (window.t_first - window.t_start) / 1ns;
        error  = offset - sm.t_fix(port);
        check(error <= limit && error >= -limit,
              $sformatf("%s: first word %.3f ns after the window start, T_FIX %.1f ns, limit %.1f ns",
                        name, offset, sm.t_fix(port), limit));
        if (error <= limit && error >= -limit) on_time++;
      end
      rd(counter_reg(port, CNT_DROP_TT_LATE), late);
      check(late == (EN_STATISTICS ? 32'(ref_model.cnt[port][CNT_DROP_TT_LATE]) : 32'd0),
            $sformatf("%s: CNT_DROP_TT_LATE %0d, model %0d", name, late,
                      ref_model.cnt[port][CNT_DROP_TT_LATE]));
      rd(REG_FAULT_STATUS, status);
      check(int'(status[4:0]) == ref_model.faults.size(),
            $sformatf("%s: %0d fault records, model %0d", name, status[4:0], ref_model.faults.size()));
      rows.push_back($sformatf("%4d  %-20s  %10d  %8.1f  %7.1f  %s", port, what, boundaries,
                               step_delay_ns, start - landed,
                               window.launched ? $sformatf("%8.3f  %6.3f", offset, error) :
                                                 "    none        -"));
    endtask

    // CYCLE_COUNT and CYCLE_START of a port as the model gives them, read
    // well after a catch-up and away from a cycle boundary
    static task check_cycle(int port);
      nk_sched_port sched = sm.ports[port];
      logic [31:0]  count;
      logic [31:0]  start_lo;
      logic [31:0]  start_hi;
      rd(sched_reg(port, SREG_CYCLE_COUNT), count);
      rd(sched_reg(port, SREG_CYCLE_START_LO), start_lo);
      rd(sched_reg(port, SREG_CYCLE_START_HI), start_hi);
      check(sched.current_known && count == 32'(sched.current_count),
            $sformatf("port %0d: CYCLE_COUNT %0d at local time %.0f, model %0d", port, count,
                      sm.local_now, sched.current_count));
      check(longint'({start_hi, start_lo}) == longint'(sched.current_start),
            $sformatf("port %0d: CYCLE_START %0d at local time %.0f, model %.0f", port,
                      {start_hi, start_lo}, sm.local_now, sched.current_start));
    endtask

    static task write_trials(string title);
      int fd;
      write_results($sformatf("%s: %0d of %0d frames at their window start plus T_FIX", title,
                              on_time, trials));
      fd = $fopen({out_folder, "/results.txt"}, "a");
      $fwrite(fd, "port  step                  boundaries  apply_ns  lead_ns  first_ns  error_ns\n");
      foreach (rows[i]) $fwrite(fd, "%s\n", rows[i]);
      $fclose(fd);
    endtask

  endclass

  // ==========================================================================
  // Steps over many cycle boundaries
  // ==========================================================================

  // XGMII port 1 and GMII port 7 each run one bank of a 10 us cycle with one
  // window at 9,000 ns, a little longer than a 64-byte frame. Steps of 400,
  // 1,200, 2,000 and 5,000 whole cycles are requested so that each lands
  // 4,000 or 3,400 ns before the window, and a frame of each port's VL
  // follows the step, from XGMII ports 0 and 2.
  class step_cycles_test extends step_walk_bench;

    localparam longint CYCLE_NS  = 10000;
    localparam longint OFFSET_NS = 9000;
    localparam int     VL_XGMII  = 'h3D1;
    localparam int     VL_GMII   = 'h3D7;

    static task run();
      longint boundaries[4] = '{400, 1200, 2000, 5000};
      real    leads[2] = '{4000.0, 3400.0};
      longint start_ns;
      real    window = 0.0;
      start_sched();
      set_vl(VL_XGMII, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0, TT_LIMIT));
      set_vl(VL_GMII, tt_entry(2, NUM_PORTS'(1) << 7, 0, 0, TT_LIMIT));
      write_entry(1, 1, 0, OFFSET_NS, 100, VL_XGMII);
      set_bank(1, 1, CYCLE_NS, 1);
      write_entry(7, 1, 0, OFFSET_NS, 700, VL_GMII);
      set_bank(7, 1, CYCLE_NS, 1);
      set_free_run(1'b1);
      start_ns = start_after(5000.0);
      enable_sched(1, start_ns);
      enable_sched(7, start_ns);
      wait_local(real'(start_ns) + 1000.0);

      foreach (boundaries[b]) begin
        foreach (leads[l]) begin
          real     cycle_start;
          real     instant;
          real     landed;
          longint  passed;
          nk_frame to_xgmii;
          nk_frame to_gmii;
          void'(sm.ports[1].cycle_of(sm.local_now, cycle_start));
          instant = cycle_start + real'(OFFSET_NS) - leads[l] - step_latency_ns;
          if (instant < sm.local_now + 500.0) instant += real'(CYCLE_NS);
          if (window != 0.0) begin
            wait_local(instant - 200.0);
            check_cycle(1);
            check_cycle(7);
          end
          step_at(instant, boundaries[b] * CYCLE_NS, landed);
          send_now(0, VL_XGMII, to_xgmii);
          send_now(2, VL_GMII, to_gmii);
          passed = longint'($floor((landed - real'(start_ns)) / real'(CYCLE_NS))) -
                   longint'($floor((instant - real'(start_ns)) / real'(CYCLE_NS)));
          void'(sm.ports[1].cycle_of(landed, cycle_start));
          window = cycle_start + real'(OFFSET_NS);
          check(passed == boundaries[b] && window - landed > leads[l] - LEAD_SLACK &&
                window - landed < leads[l] + LEAD_SLACK,
                $sformatf("step over %0d boundaries lands %.1f ns before the window (aimed at %0d boundaries and %.0f ns)",
                          passed, window - landed, boundaries[b], leads[l]));
          wait_local(window + 1500.0);
          check_trial(1, to_xgmii, window, landed, int'(passed), "XGMII, whole cycles");
          check_trial(7, to_gmii, window, landed, int'(passed), "GMII, whole cycles");
        end
      end

      // A frame left behind would be dropped as stale at the VL's next window
      wait_local(window + real'(CYCLE_NS) + 1500.0);
      check_cycle(1);
      check_cycle(7);
      expect_reg(counter_reg(1, CNT_DROP_TT_LATE), 32'd0, '1, "port 1 CNT_DROP_TT_LATE after every step");
      expect_reg(counter_reg(7, CNT_DROP_TT_LATE), 32'd0, '1, "port 7 CNT_DROP_TT_LATE after every step");
      expect_reg(REG_FAULT_STATUS, 32'd0, 32'h1F, "no fault record after every step");
      check_dispatch(2 * $size(boundaries) * $size(leads));
      write_trials("test-top-step_cycles");
    endtask

  endclass

  // ==========================================================================
  // Steps into a long bank
  // ==========================================================================

  // XGMII port 1 runs a 1 ms cycle in which the window of one VL, at 800 us,
  // follows 2,400 empty TT windows of another VL, 300 ns apart. Forward steps
  // within the cycle and across one boundary land 3,400 or 3,800 ns before
  // that window, and a frame of its VL from port 0 follows each step. Local
  // time is placed by steps, so no whole cycle is simulated.
  class step_walk_test extends step_walk_bench;

    localparam longint CYCLE_NS   = 1000000;
    localparam longint OFFSET_NS  = 800000;
    localparam int     FILLERS    = 2400;
    localparam longint SPACING_NS = 300;
    localparam longint LENGTH_NS  = 100;
    localparam longint EARLY_NS   = 20000;
    localparam real    SPACING_STEP_NS = 15000.0;
    localparam int     VL_FILLER  = 'h3E0;
    localparam int     VL_TARGET  = 'h3E1;

    static longint start_ns;
    static real    last_landed;

    // Words 1 and 2 of an entry stay in the staging registers that every
    // port and bank share, so an entry with the same length and VL as the
    // one before needs only its offset and the commit
    static task write_offset(int port, int bank, int index, longint offset, longint length, int vl);
      wr(entry_addr(port, bank, index, 0), 32'(offset));
      wr(entry_addr(port, bank, index, 3), 32'd0);
      sm.write_entry(port, bank, index, '{offset, length, vl, 0});
    endtask

    static function longint cycle_index(real local_time);
      return longint'($floor((local_time - real'(start_ns)) / real'(CYCLE_NS)));
    endfunction

    // Each step is requested at least 15 us after the one before, once its
    // catch-up has surely ended, and CYCLE_COUNT is read first
    static task step_to(real target, output real instant, output real landed);
      wait_local(last_landed + SPACING_STEP_NS);
      check_cycle(1);
      instant = sm.local_now + 300.0;
      step_at(instant, longint'(target - instant - step_latency_ns), landed);
      last_landed = landed;
    endtask

    // Step to target and the frame after it
    static task trial(real target, real lead, int boundaries, string what);
      real     asked;
      real     landed;
      real     window = target + lead;
      longint  passed;
      nk_frame frame;
      step_to(target, asked, landed);
      send_now(0, VL_TARGET, frame);
      passed = cycle_index(landed) - cycle_index(asked);
      check(passed == boundaries && window - landed > lead - LEAD_SLACK &&
            window - landed < lead + LEAD_SLACK,
            $sformatf("step over %0d boundaries lands %.1f ns before the window (aimed at %0d and %.0f ns)",
                      passed, window - landed, boundaries, lead));
      wait_local(window + 1500.0);
      check_trial(1, frame, window, landed, int'(passed), what);
    endtask

    static task run();
      real asked;
      real landed;
      start_sched();
      set_vl(VL_FILLER, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0));
      set_vl(VL_TARGET, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0, TT_LIMIT));

      // Bank 1 of port 1, written with no handshake delay
      nk_tb_top.u_axil.max_delay = 0;
      write_entry(1, 1, 0, OFFSET_NS - SPACING_NS * FILLERS, LENGTH_NS, VL_FILLER);
      for (int i = 1; i < FILLERS; i++) begin
        write_offset(1, 1, i, OFFSET_NS - SPACING_NS * longint'(FILLERS - i), LENGTH_NS, VL_FILLER);
      end
      wr(entry_addr(1, 1, FILLERS, 0), 32'(OFFSET_NS));
      wr(entry_addr(1, 1, FILLERS, 2), 32'(VL_TARGET));
      wr(entry_addr(1, 1, FILLERS, 3), 32'd0);
      sm.write_entry(1, 1, FILLERS, '{OFFSET_NS, LENGTH_NS, VL_TARGET, 0});
      set_bank(1, 1, CYCLE_NS, FILLERS + 1);
      nk_tb_top.u_axil.max_delay = 3;
      expect_reg(entry_addr(1, 1, FILLERS - 1, 0), 32'(OFFSET_NS - SPACING_NS), '1, "last filler offset");
      expect_reg(entry_addr(1, 1, FILLERS - 1, 1), 32'(LENGTH_NS), '1, "last filler length");
      expect_reg(entry_addr(1, 1, FILLERS - 1, 2), 32'(VL_FILLER), 32'h1_0FFF, "last filler VL");
      expect_reg(entry_addr(1, 1, FILLERS, 1), 32'(LENGTH_NS), '1, "target window length");
      expect_reg(entry_addr(1, 1, FILLERS, 2), 32'(VL_TARGET), 32'h1_0FFF, "target window VL");

      set_free_run(1'b1);
      start_ns = start_after(5000.0);
      enable_sched(1, start_ns);
      last_landed = real'(start_ns) + 1000.0 - SPACING_STEP_NS;

      trial(real'(start_ns + OFFSET_NS) - 3400.0, 3400.0, 0, "XGMII, within cycle");
      trial(real'(start_ns + CYCLE_NS + OFFSET_NS) - 3400.0, 3400.0, 1, "XGMII, one boundary");

      // Ahead of the first entry of the next cycle, then the same with a
      // longer lead
      step_to(real'(start_ns + 2 * CYCLE_NS + EARLY_NS), asked, landed);
      check(cycle_index(landed) == 2, $sformatf("local time %.0f in the third cycle", landed));
      trial(real'(start_ns + 2 * CYCLE_NS + OFFSET_NS) - 3800.0, 3800.0, 0, "XGMII, within cycle");
      trial(real'(start_ns + 3 * CYCLE_NS + OFFSET_NS) - 3800.0, 3800.0, 1, "XGMII, one boundary");

      wait_local(last_landed + SPACING_STEP_NS);
      check_cycle(1);
      expect_reg(counter_reg(1, CNT_DROP_TT_LATE), 32'd0, '1, "port 1 CNT_DROP_TT_LATE after every step");
      expect_reg(REG_FAULT_STATUS, 32'd0, 32'h1F, "no fault record after every step");
      check_dispatch(4);
      write_trials("test-top-step_walk");
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_step_walk_test(string name, output bit found);
    found = 1;
    case (name)
      "step_cycles": step_cycles_test::run();
      "step_walk":   step_walk_test::run();
      default:       found = 0;
    endcase
  endtask
