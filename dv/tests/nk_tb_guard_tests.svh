// ============================================================================
// nk_tb_guard_tests.svh : guard band across clock steps and at its margin
// ============================================================================

`include "dv/model/nk_guard_model.svh"

  // ==========================================================================
  // Time base helpers
  // ==========================================================================

  class guard_bench extends sched_bench;

    localparam logic [CSR_ADDR_W-1:0] TREG_RATE          = BLK_TIME + 24'h14;
    localparam logic [CSR_ADDR_W-1:0] TREG_SLEW_LIMIT    = BLK_TIME + 24'h18;
    localparam logic [CSR_ADDR_W-1:0] TREG_ADJUST        = BLK_TIME + 24'h1C;
    localparam logic [CSR_ADDR_W-1:0] TREG_ADJUST_REMAIN = BLK_TIME + 24'h20;

    localparam logic [31:0] RATE_LIMIT     = 32'h0036_9D03;
    localparam logic [31:0] SLEW_MAX       = 32'h001A_AAAA;
    localparam real         NOMINAL_INC    = real'(36'h1_AAAA_AAAB);
    localparam real         FRACTION_UNITS = 4294967296.0;

    // An untimed head is taken within this many core cycles once it passes
    localparam int          CHOICE_CYCLES  = 16;
    localparam real         CORE_NS        = 1000.0 / 600.0;

    static nk_guard_model guard;

    static task start_guard();
      start_sched();
      guard = new(sm);
      fork
        forever begin
          @(posedge nk_tb_top.core_clk);
          guard.observe(sm.edge_now, sm.local_now);
        end
      join_none
      nk_tb_top.u_axil.idle_cycles(16);
    endtask

    static function longint needed(int port, int len);
      return nk_guard_model::needed_ns(gmii(port), len);
    endfunction

    static function real d_start(int port);
      return d_start_ns(gmii(port));
    endfunction

    // ========================================================================
    // Steps through the registers, as software requests them
    // ========================================================================

    static task request_step(longint delta);
      wr(REG_STEP_LO, delta[31:0]);
      wr(REG_STEP_HI, delta[63:32]);
    endtask

    static task wait_step(int steps_before, real delta, real tolerance, string what);
      logic [31:0] status;
      int          polls = 0;
      do begin
        rd(REG_TIME_STATUS, status);
        polls++;
      end while (status[0] && polls < 4000);
      check(!status[0], $sformatf("%s: STEP_PENDING clear after the step", what));
      nk_tb_top.u_axil.idle_cycles(8);
      check(guard.steps() == steps_before + 1,
            $sformatf("%s: %0d steps seen on the time base, expected %0d", what, guard.steps(),
                      steps_before + 1));
      if (guard.steps() > steps_before) begin
        real seen = guard.step_delta[steps_before];
        check(seen > delta - tolerance && seen < delta + tolerance,
              $sformatf("%s: local time moved by %.3f ns, expected %.1f", what, seen, delta));
      end
    endtask

    // ========================================================================
    // First word of the next frame on a port's transmit pins
    // ========================================================================

    static function bit tx_busy(int port);
      case (port)
        1:       return nk_tb_top.g_phy[1].g_xgmii.u_phy.tx_active;
        3:       return nk_tb_top.g_phy[3].g_xgmii.u_phy.tx_active;
        default: return nk_tb_top.g_phy[7].g_gmii.u_phy.tx_active;
      endcase
    endfunction

    static function realtime tx_started(int port);
      case (port)
        1:       return nk_tb_top.g_phy[1].g_xgmii.u_phy.tx_start;
        3:       return nk_tb_top.g_phy[3].g_xgmii.u_phy.tx_start;
        default: return nk_tb_top.g_phy[7].g_gmii.u_phy.tx_start;
      endcase
    endfunction

    // First frame to start on the port after the given instant
    static task wait_tx_after(int port, realtime after, output realtime first);
      realtime limit = $realtime + 200us;
      while (!(tx_busy(port) && tx_started(port) > after) && $realtime < limit) #(2ns);
      first = tx_started(port) - (gmii(port) ? 4.0ns : 3.2ns);
      check($realtime < limit, $sformatf("port %0d started a frame", port));
    endtask

    static task wait_arrived(nk_frame frame, int max_us);
      realtime limit = $realtime + max_us * 1us;
      while (frame.arrived_copies == 0 && $realtime < limit) #(1us);
    endtask

    // ========================================================================
    // Rate of local time against the core clock
    // ========================================================================

    // Mean increment per core cycle over a number of cycles, in 2^-32 ns
    static task check_increment(real expected_units, int cycles, string what);
      real mean;
      guard.clear_increments();
      repeat (cycles) @(posedge nk_tb_top.core_clk);
      mean = guard.increment_sum / real'(guard.increment_count) * FRACTION_UNITS;
      check(guard.increment_count > cycles / 2 && mean > expected_units - 0.5 &&
            mean < expected_units + 0.5,
            $sformatf("%s: local time advances %.1f units of 2^-32 ns per core cycle, expected %.1f",
                      what, mean, expected_units));
    endtask

    // ========================================================================
    // Wire check of every untimed frame on the ports under test
    // ========================================================================

    static task check_guard_wire(int port);
      int unsigned checked = guard.wire_checks;
      guard.check_port(port, scoreboard, 4.0);
      check(guard.wire_checks > checked,
            $sformatf("port %0d: %0d untimed frames checked against their next window", port,
                      guard.wire_checks - checked));
    endtask

  endclass

  // ==========================================================================
  // Wire-free instant across clock steps
  // ==========================================================================

  // Review finding S3. Every port under test has three windows per 20 us
  // cycle: P, E and N. A forward step during a long BE frame skips the empty
  // window E and leaves the wire-free instant F, moved by the step, too late
  // for the BE frame queued behind it to fit before N. A backward step during
  // a shorter BE frame leaves room for the frame behind it before N, which it
  // did not have before the step. Each case runs on an XGMII and a GMII port.
  class guard_step_test extends guard_bench;

    localparam longint CYCLE_NS   = 20000;
    localparam longint P_NS       = 2000;
    localparam longint E_TO_N_NS  = 3800;
    localparam longint STEP_BACK  = -3000;
    localparam longint REMAIN_NS  = 1000;
    localparam longint N_AHEAD_NS = 1700;

    static longint e_start[NUM_NET_PORTS];
    static longint n_start[NUM_NET_PORTS];
    static int     launches;

    static function longint win_len(int port);
      return gmii(port) ? 800 : 300;
    endfunction

    static function int tt_source(int port);
      return (port == 1) ? 4 : 5;
    endfunction

    static function int vl_of(int port, int index);
      return 'h3D0 + ((port == 7) ? 4 : 0) + index;
    endfunction

    static function int long_len(int port);
      return gmii(port) ? nk_guard_model::longest_within(1, 7399) : MAX_FRAME_BYTES;
    endfunction

    static function int short_len(int port);
      return gmii(port) ? 132 : 1500;
    endfunction

    static function int tt_len(int port);
      return gmii(port) ? 64 : 100;
    endfunction

    // E sits 400 ns after the end of a long frame started at the end of P on
    // the pins plus D_START, and N follows E by 3.8 us
    static task configure_port(int port);
      longint len = win_len(port);
      e_start[port] = P_NS + len + longint'($ceil(sm.t_fix(port))) + longint'(d_start(port)) +
                      needed(port, long_len(port)) + 400;
      n_start[port] = e_start[port] + E_TO_N_NS;
      for (int k = 0; k < 3; k++) begin
        set_vl(vl_of(port, k), tt_entry(tt_source(port), NUM_PORTS'(1) << port, 0, 0));
      end
      write_entry(port, 1, 0, P_NS, len, vl_of(port, 0));
      write_entry(port, 1, 1, e_start[port], len, vl_of(port, 1));
      write_entry(port, 1, 2, n_start[port], len, vl_of(port, 2));
      set_bank(port, 1, CYCLE_NS, 3);
    endtask

    static task send_tt(int port, int index, real window, real lead = 3500.0);
      send_local(make_frame(tt_source(port), critical_da(vl_of(port, index)), tt_len(port)),
                 window - lead);
      launches++;
    endtask

    // ------------------------------------------------------------------------
    // Without a step
    // ------------------------------------------------------------------------

    // The case of the forward step without it: the short frame cannot fit
    // before the empty window E, so it waits for E's end and goes before N
    static task control(int port, real cycle);
      int      source = partner(port);
      nk_frame long_frame = make_frame(source, station(port, 1), long_len(port));
      nk_frame short_frame = make_frame(source, station(port, 1), short_len(port));
      real     ready = cycle - 3000.0;
      real     e_local = cycle + real'(e_start[port]);
      real     n_local = cycle + real'(n_start[port]);
      realtime first;
      nk_window e_window;
      nk_window n_window;
      real     short_first;
      real     latest;

      note($sformatf("port %0d: no step in the cycle at %.0f ns", port, cycle));
      send_local(long_frame, ready - rx_wire(source, long_len(port)));
      send_local(short_frame, ready - rx_wire(source, long_len(port)));
      send_tt(port, 0, cycle + real'(P_NS));
      send_tt(port, 2, n_local);
      wait_local(cycle + real'(P_NS + win_len(port)));
      wait_tx_after(port, sm.sim_at(cycle + real'(P_NS + win_len(port)) - 1.0), first);
      wait_local(n_local + real'(win_len(port)) + 200.0);
      wait_arrived(short_frame, 100);
      e_window    = guard.window_at(port, vl_of(port, 1), e_local);
      n_window    = guard.window_at(port, vl_of(port, 2), n_local);
      short_first = guard.first_word(port, short_frame, scoreboard);
      check(e_window != null && n_window != null,
            $sformatf("port %0d: windows E and N fired without a step", port));
      if (e_window == null || n_window == null || short_first < 0.0) return;
      latest = e_local + real'(win_len(port)) + sm.t_fix(port) + d_start(port) +
               CHOICE_CYCLES * CORE_NS;
      check(guard.local_of(first) + real'(needed(port, long_len(port)) + needed(port, short_len(port))) >
            e_local && latest + real'(needed(port, short_len(port))) <= n_local,
            $sformatf("port %0d: model holds the short frame for E and sends it before N", port));
      check(short_first >= guard.cont_at(e_window.t_start),
            $sformatf("port %0d: short frame started %.1f ns before the empty window E, which it cannot fit before",
                      port, guard.cont_at(e_window.t_start) - short_first));
      check(short_first < guard.cont_at(n_window.t_start),
            $sformatf("port %0d: short frame held %.1f ns past the start of window N, which it fits before",
                      port, short_first - guard.cont_at(n_window.t_start)));
    endtask

    // ------------------------------------------------------------------------
    // Forward step
    // ------------------------------------------------------------------------

    static task forward(int port, real cycle);
      int      source = partner(port);
      nk_frame long_frame = make_frame(source, station(port, 1), long_len(port));
      nk_frame short_frame = make_frame(source, station(port, 1), short_len(port));
      real     ready = cycle - 3000.0;
      realtime first;
      real     first_local;
      real     wire_free;
      real     request_at;
      longint  delta;
      int      steps_before = guard.steps();
      real     n_local = cycle + real'(n_start[port]);
      nk_window n_window;
      real     short_first;

      note($sformatf("port %0d: forward step in the cycle at %.0f ns", port, cycle));
      send_local(long_frame, ready - rx_wire(source, long_len(port)));
      send_local(short_frame, ready - rx_wire(source, long_len(port)));
      send_tt(port, 0, cycle + real'(P_NS));
      send_tt(port, 2, n_local, real'(n_start[port] - P_NS) - 1000.0);

      // Long frame on the wire from the end of P
      wait_local(cycle + real'(P_NS + win_len(port)));
      wait_tx_after(port, sm.sim_at(cycle + real'(P_NS + win_len(port)) - 1.0), first);
      first_local = guard.local_of(first);
      wire_free   = first_local + real'(needed(port, long_len(port)));
      check(wire_free <= cycle + real'(e_start[port]) + 50.0,
            $sformatf("port %0d: long frame ends at %.1f, before E at %.1f", port, wire_free,
                      cycle + real'(e_start[port])));

      // Step REMAIN_NS before the wire is free, to N_AHEAD_NS before N
      request_at = wire_free + 50.0 - real'(REMAIN_NS);
      delta      = longint'($floor(n_local - real'(N_AHEAD_NS) - request_at));
      wr(REG_STEP_LO, delta[31:0]);
      wait_local(request_at);
      wr(REG_STEP_HI, delta[63:32]);
      wait_step(steps_before, real'(delta), 0.01, $sformatf("port %0d forward step", port));
      if (guard.steps() > steps_before) begin
        note($sformatf("port %0d: long frame from local %.1f, step of %0d ns applied at local %.1f",
                       port, first_local, delta, guard.step_before[steps_before]));
      end

      // Model: the reservation moved by the step leaves no room before N
      wait_local(n_local + real'(win_len(port)) + 200.0);
      wait_arrived(short_frame, 100);
      n_window    = guard.window_at(port, vl_of(port, 2), n_local);
      short_first = guard.first_word(port, short_frame, scoreboard);
      check(n_window != null, $sformatf("port %0d: window N fired after the forward step", port));
      check(guard.step_before[steps_before] < cycle + real'(e_start[port]) &&
            guard.step_before[steps_before] + real'(delta) > cycle + real'(e_start[port]),
            $sformatf("port %0d: the forward step passed over the empty window E", port));
      if (n_window != null && short_first >= 0.0) begin
        real earliest = guard.cont_at(first) + real'(needed(port, long_len(port)));
        bit  must_wait = earliest + real'(needed(port, short_len(port))) > guard.cont_at(n_window.t_start);
        check(must_wait, $sformatf("port %0d: model holds the short frame after the step", port));
        check(short_first >= guard.cont_at(n_window.t_start),
              $sformatf("port %0d: short frame started %.1f ns before window N, which it cannot fit before",
                        port, guard.cont_at(n_window.t_start) - short_first));
      end
    endtask

    // ------------------------------------------------------------------------
    // Backward step
    // ------------------------------------------------------------------------

    static task backward(int port, real cycle);
      int      source = partner(port);
      longint  len = win_len(port);
      int      first_len = nk_guard_model::longest_within(gmii(port), 3000 - len);
      nk_frame long_frame = make_frame(source, station(port, 1), first_len);
      nk_frame short_frame = make_frame(source, station(port, 1), short_len(port));
      real     ready = cycle + real'(e_start[port]) - 1500.0;
      real     e_local = cycle + real'(e_start[port]);
      real     n_local = cycle + real'(n_start[port]);
      realtime first;
      real     first_local;
      int      steps_before = guard.steps();
      nk_window n_window;
      real     short_first;

      note($sformatf("port %0d: backward step in the cycle at %.0f ns", port, cycle));
      send_local(long_frame, ready - rx_wire(source, first_len));
      send_local(short_frame, ready - rx_wire(source, first_len));
      send_tt(port, 0, cycle + real'(P_NS));
      send_tt(port, 1, e_local);
      send_tt(port, 2, n_local);

      // First frame on the wire from the end of E, step 1 us into it
      wait_local(e_local + real'(len));
      wait_tx_after(port, sm.sim_at(e_local + real'(len) - 1.0), first);
      first_local = guard.local_of(first);
      check(first_local + real'(needed(port, first_len) + needed(port, short_len(port))) > n_local,
            $sformatf("port %0d: short frame cannot follow the first before N ahead of the step",
                      port));
      wr(REG_STEP_LO, STEP_BACK[31:0]);
      wait_local(first_local + 1000.0);
      wr(REG_STEP_HI, STEP_BACK[63:32]);
      wait_step(steps_before, real'(STEP_BACK), 0.01, $sformatf("port %0d backward step", port));
      if (guard.steps() > steps_before) begin
        note($sformatf("port %0d: first frame from local %.1f, step of %0d ns applied at local %.1f",
                       port, first_local, STEP_BACK, guard.step_before[steps_before]));
      end

      // Model: after the step the frame fits before N with room to spare,
      // also when the egress first waits for local time to pass E again
      wait_local(n_local + real'(len) + 200.0);
      wait_arrived(short_frame, 100);
      n_window    = guard.window_at(port, vl_of(port, 2), n_local);
      short_first = guard.first_word(port, short_frame, scoreboard);
      check(n_window != null, $sformatf("port %0d: window N fired after the backward step", port));
      if (n_window != null && short_first >= 0.0) begin
        real shift = guard.offset_at(n_window.t_start) - guard.offset_at(first);
        real start_new = first_local + d_start(port) + real'(needed(port, first_len)) + shift;
        real latest = start_new;
        bit  must_go;
        if (e_local + real'(len) + sm.t_fix(port) + d_start(port) + CHOICE_CYCLES * CORE_NS >
            latest) begin
          latest = e_local + real'(len) + sm.t_fix(port) + d_start(port) + CHOICE_CYCLES * CORE_NS;
        end
        must_go = latest + real'(needed(port, short_len(port))) <= n_local;
        check(must_go, $sformatf("port %0d: model sends the short frame before N after the step",
                                 port));
        check(short_first < guard.cont_at(n_window.t_start),
              $sformatf("port %0d: short frame held %.1f ns past the start of window N, which it fits before",
                        port, short_first - guard.cont_at(n_window.t_start)));
      end
    endtask

    static task run();
      longint start_ns;
      real    cycle;
      start_guard();
      launches = 0;
      configure_port(1);
      configure_port(7);
      set_free_run(1'b1);
      start_ns = start_after(20000.0);
      enable_sched(1, start_ns);
      enable_sched(7, start_ns);
      wait_local(real'(start_ns) + 100.0);

      // Each case two cycles after the last, so the one between stays idle.
      // Steps move local time but not the cycle boundaries in it.
      cycle = real'(start_ns) + real'(CYCLE_NS);
      control(1, cycle);
      cycle += 2.0 * real'(CYCLE_NS);
      forward(1, cycle);
      cycle += 2.0 * real'(CYCLE_NS);
      backward(1, cycle);
      cycle += 2.0 * real'(CYCLE_NS);
      control(7, cycle);
      cycle += 2.0 * real'(CYCLE_NS);
      forward(7, cycle);
      cycle += 2.0 * real'(CYCLE_NS);
      backward(7, cycle);

      wait_done(200);
      expect_reg(REG_STEP_COUNT, 32'd4, '1, "STEP_COUNT after four steps");
      check_guard_wire(1);
      check_guard_wire(7);
      check(ref_model.cnt[1][CNT_DROP_GUARD] == 0 && ref_model.cnt[7][CNT_DROP_GUARD] == 0,
            "model drops no untimed frame at the guard band");
      check_dispatch(launches);
    endtask

  endclass

  // ==========================================================================
  // Rate margin at its limits
  // ==========================================================================

  // Review finding S4. A 9,216-byte BE frame waits for the end of window A
  // and then just fits before window B, so it must be sent. A second one
  // then just fails to fit between B and C, so it must wait for C. The case
  // runs on XGMII port 1 and GMII port 7, once with the port clocks 100 ppm
  // slow while RATE and the slew are at their positive limits, and once with
  // the port clocks 100 ppm fast and both at their negative limits.
  class guard_margin_test extends guard_bench;

    localparam longint FITS_BY   = 32;
    localparam longint MISSES_BY = 1;

    static longint cycle_len[NUM_NET_PORTS];
    static longint b_start[NUM_NET_PORTS];
    static longint c_start[NUM_NET_PORTS];
    static int     launches;

    static function longint win_len(int port);
      return gmii(port) ? 1000 : 300;
    endfunction

    static function int tt_source(int port);
      return (port == 1) ? 4 : 5;
    endfunction

    static function int vl_of(int port, int index);
      return 'h3E0 + ((port == 7) ? 4 : 0) + index;
    endfunction

    // Offsets from the earliest start of a waiting head, the window end on
    // the pins plus D_START, with T_FIX rounded against the frame. The cycle
    // leaves room for the frame that waits for C.
    static task configure_port(int port);
      longint len = win_len(port);
      longint full = needed(port, MAX_FRAME_BYTES);
      longint tail;
      b_start[port]   = len + longint'($ceil(sm.t_fix(port))) + longint'(d_start(port)) + full +
                        FITS_BY;
      c_start[port]   = b_start[port] + len + longint'($floor(sm.t_fix(port))) +
                        longint'(d_start(port)) + full - MISSES_BY;
      tail            = c_start[port] + len + 200 + full + 200;
      cycle_len[port] = (tail + 999) / 1000 * 1000;
      for (int k = 0; k < 3; k++) begin
        set_vl(vl_of(port, k), tt_entry(tt_source(port), NUM_PORTS'(1) << port, 0, 0));
      end
      write_entry(port, 1, 0, 0, len, vl_of(port, 0));
      write_entry(port, 1, 1, b_start[port], len, vl_of(port, 1));
      write_entry(port, 1, 2, c_start[port], len, vl_of(port, 2));
      set_bank(port, 1, cycle_len[port], 3);
      note($sformatf("port %0d: windows at 0, %0d and %0d of a %0d ns cycle, %0d ns for a 9,216-byte frame",
                     port, b_start[port], c_start[port], cycle_len[port], full));
    endtask

    // Register saturation of SLEW_LIMIT and RATE
    static task check_limits();
      expect_reg(TREG_SLEW_LIMIT, SLEW_MAX, '1, "SLEW_LIMIT after reset");
      wr(TREG_SLEW_LIMIT, SLEW_MAX + 1);
      expect_reg(TREG_SLEW_LIMIT, SLEW_MAX, '1, "SLEW_LIMIT write one above the limit");
      wr(TREG_SLEW_LIMIT, 32'h0010_0000);
      expect_reg(TREG_SLEW_LIMIT, 32'h0010_0000, '1, "SLEW_LIMIT write below the limit");
      wr(TREG_SLEW_LIMIT, 32'h00FF_FFFF);
      expect_reg(TREG_SLEW_LIMIT, SLEW_MAX, '1, "SLEW_LIMIT write of every field bit");
      wr(TREG_RATE, RATE_LIMIT + 1);
      expect_reg(TREG_RATE, RATE_LIMIT, '1, "RATE write one above the limit");
      wr(TREG_RATE, 32'h7FFF_FFFF);
      expect_reg(TREG_RATE, RATE_LIMIT, '1, "RATE write of the largest value");
      wr(TREG_RATE, -RATE_LIMIT - 1);
      expect_reg(TREG_RATE, -RATE_LIMIT, '1, "RATE write one below the negative limit");
      wr(TREG_RATE, 32'h8000_0000);
      expect_reg(TREG_RATE, -RATE_LIMIT, '1, "RATE write of the most negative value");
      wr(TREG_RATE, 32'h0001_2345);
      expect_reg(TREG_RATE, 32'h0001_2345, '1, "RATE write inside the limits");
      wr(TREG_RATE, 32'd0);
    endtask

    // Port clocks, rate and slew of one phase, with the rate of local time
    // checked against them. SLEW_LIMIT holds its saturated value.
    static task set_phase(int sign);
      logic [31:0] status;
      logic [31:0] remain;
      real         expected = NOMINAL_INC + real'(sign) * (real'(RATE_LIMIT) + real'(SLEW_MAX));
      set_port_ppm(1, -100.0 * sign, -100.0 * sign);
      set_port_ppm(7, -100.0 * sign, -100.0 * sign);
      wr(TREG_RATE, (sign > 0) ? RATE_LIMIT : -RATE_LIMIT);
      wr(TREG_ADJUST, 32'(sign * 100000));
      nk_tb_top.u_axil.idle_cycles(8);
      check_increment(expected, 3000, $sformatf("phase %0d", sign));
      rd(REG_TIME_STATUS, status);
      check(status[1], "TIME_STATUS.SLEWING while the offset is slewed");
      rd(TREG_ADJUST_REMAIN, remain);
      check(sign * int'(remain) > 99000 && sign * int'(remain) <= 100000,
            $sformatf("ADJUST_REMAIN %0d after a slew of %0d started", int'(remain), sign * 100000));
    endtask

    static task send_tt(int port, int index, real window);
      send_local(make_frame(tt_source(port), critical_da(vl_of(port, index)), 64), window - 3500.0);
      launches++;
    endtask

    // Both long frames and the TT frames of one cycle
    static task scenario(int port, real cycle, output nk_frame fits, output nk_frame waits);
      int  source = partner(port);
      real ready = cycle - (gmii(port) ? 10000.0 : 3000.0);
      fits  = make_frame(source, station(port, 1), MAX_FRAME_BYTES);
      waits = make_frame(source, station(port, 1), MAX_FRAME_BYTES);
      send_local(fits, ready - rx_wire(source, MAX_FRAME_BYTES));
      send_local(waits, ready - rx_wire(source, MAX_FRAME_BYTES));
      send_tt(port, 0, cycle);
      send_tt(port, 1, cycle + real'(b_start[port]));
      send_tt(port, 2, cycle + real'(c_start[port]));
    endtask

    static function void judge(int port, real cycle, nk_frame fits, nk_frame waits, string phase);
      nk_window b_window = guard.window_at(port, vl_of(port, 1), cycle + real'(b_start[port]));
      nk_window c_window = guard.window_at(port, vl_of(port, 2), cycle + real'(c_start[port]));
      real      fits_first = guard.first_word(port, fits, scoreboard);
      real      waits_first = guard.first_word(port, waits, scoreboard);
      longint   full = needed(port, MAX_FRAME_BYTES);

      // The rule itself, from the earliest start after a window
      check(b_window != null && c_window != null,
            $sformatf("port %0d %s: windows B and C fired", port, phase));
      if (b_window == null || c_window == null) return;
      check(fits_first >= 0.0 && fits_first < guard.cont_at(b_window.t_start),
            $sformatf("port %0d %s: frame that fits before B by 32 ns starts %.1f ns ahead of B",
                      port, phase, guard.cont_at(b_window.t_start) - fits_first));
      check(waits_first >= guard.cont_at(c_window.t_start),
            $sformatf("port %0d %s: frame that misses the gap before C by 1 ns starts %.1f ns ahead of C",
                      port, phase, guard.cont_at(c_window.t_start) - waits_first));
    endfunction

    static task run();
      longint  start_ns;
      real     gmii_cycle[2];
      real     xgmii_cycle[2];
      nk_frame fits[4];
      nk_frame waits[4];

      start_guard();
      launches = 0;
      check_limits();
      wr(TREG_SLEW_LIMIT, 32'h00FF_FFFF);
      configure_port(1);
      configure_port(7);
      set_free_run(1'b1);
      set_phase(1);
      start_ns = start_after(20000.0);
      enable_sched(1, start_ns);
      enable_sched(7, start_ns);
      wait_local(real'(start_ns) + 100.0);

      // Phase 1: port clocks slow, local time fast. The GMII frames of both
      // phases are queued early, because each takes 74 us to receive.
      gmii_cycle[0] = real'(start_ns) + real'(cycle_len[7]);
      gmii_cycle[1] = gmii_cycle[0] + real'(cycle_len[7]);
      scenario(7, gmii_cycle[0], fits[0], waits[0]);
      xgmii_cycle[0] = real'(start_ns) +
                       $ceil((gmii_cycle[0] + 20000.0 - real'(start_ns)) / real'(cycle_len[1])) *
                       real'(cycle_len[1]);
      wait_local(xgmii_cycle[0] - 15000.0);
      scenario(1, xgmii_cycle[0], fits[1], waits[1]);
      scenario(7, gmii_cycle[1], fits[2], waits[2]);

      // Phase 2 once the GMII frame that waits for C is on the wire
      wait_local(gmii_cycle[0] + real'(c_start[7]) + 20000.0);
      set_phase(-1);
      xgmii_cycle[1] = real'(start_ns) +
                       $ceil((gmii_cycle[1] + 20000.0 - real'(start_ns)) / real'(cycle_len[1])) *
                       real'(cycle_len[1]);
      wait_local(xgmii_cycle[1] - 15000.0);
      scenario(1, xgmii_cycle[1], fits[3], waits[3]);

      wait_local(gmii_cycle[1] + real'(cycle_len[7]) - 500.0);
      wr(TREG_ADJUST, 32'd0);
      wr(TREG_RATE, 32'd0);
      wait_done(300);
      judge(7, gmii_cycle[0], fits[0], waits[0], "slow ports");
      judge(1, xgmii_cycle[0], fits[1], waits[1], "slow ports");
      judge(7, gmii_cycle[1], fits[2], waits[2], "fast ports");
      judge(1, xgmii_cycle[1], fits[3], waits[3], "fast ports");
      check_guard_wire(1);
      check_guard_wire(7);
      check_dispatch(launches);
    endtask

  endclass

  // ==========================================================================
  // Clock steps and slews with a timed frame staged
  // ==========================================================================

  // Steps and slews requested while a TT frame is staged on port 1, first by
  // the host and then by the synchronization unit as a client that takes CP
  // frames from the testbench. Every step must wait for the launch, the
  // staged frame must leave at its instant, and the window's next frame must
  // leave one cycle later, neither missed nor doubled. A sweep of small host
  // steps then lands requests around the staging instants of port 3.
  class step_staged_test extends guard_bench;

    localparam logic [CSR_ADDR_W-1:0] SYREG_CTRL        = BLK_SYNC + 24'h00;
    localparam logic [CSR_ADDR_W-1:0] SYREG_STATUS      = BLK_SYNC + 24'h04;
    localparam logic [CSR_ADDR_W-1:0] SYREG_MAX_TX      = BLK_SYNC + 24'h14;
    localparam logic [CSR_ADDR_W-1:0] SYREG_ACC_WINDOW  = BLK_SYNC + 24'h18;
    localparam logic [CSR_ADDR_W-1:0] SYREG_COMP_DELAY  = BLK_SYNC + 24'h1C;
    localparam logic [CSR_ADDR_W-1:0] SYREG_INTEG_CYCLE = BLK_SYNC + 24'h34;
    localparam logic [CSR_ADDR_W-1:0] SYREG_LAST_CORR   = BLK_SYNC + 24'h38;

    localparam longint CYCLE_NS   = 20000;
    localparam longint HOST_WIN   = 4000;
    localparam longint SYNC_WIN   = 12000;
    localparam longint MAX_TX_NS  = 1000;
    localparam longint ACC_NS     = 2000;
    localparam longint COMP_NS    = 6500;
    localparam longint E_CP_NS    = 2 * MAX_TX_NS + COMP_NS;
    localparam longint CLOSE_NS   = E_CP_NS + ACC_NS + 1000;
    localparam int     CP_VL      = 'h3F8;
    localparam int     CP_PORT    = 2;
    localparam int     SWEEP_WINDOWS = 8;
    localparam int     SWEEP_TRIALS  = 32;

    static int launches;

    static function int host_vl();
      return 'h3F0;
    endfunction

    static function int sync_vl();
      return 'h3F1;
    endfunction

    static function int sweep_vl(int index);
      return 'h3F2 + index;
    endfunction

    // CP frame of the compression master, in the format of the specification
    static function nk_frame cp_frame(int cycle_number, logic [7:0] membership);
      nk_frame     frame = new();
      logic [47:0] da = critical_da(CP_VL);
      logic [47:0] sa = station(CP_PORT, 3);
      frame.id      = 100000 + int'(serial);
      frame.in_port = CP_PORT;
      for (int i = 0; i < 6; i++) frame.data.push_back(da[47-8*i-:8]);
      for (int i = 0; i < 6; i++) frame.data.push_back(sa[47-8*i-:8]);
      frame.data.push_back(8'h88);
      frame.data.push_back(8'hB5);
      frame.data.push_back(8'd4);
      frame.data.push_back(8'd0);
      frame.data.push_back(8'(cycle_number >> 8));
      frame.data.push_back(8'(cycle_number));
      frame.data.push_back(membership);
      while (frame.data.size() < MIN_FRAME_BYTES - FCS_BYTES) frame.data.push_back(8'h00);
      serial++;
      return frame;
    endfunction

    // XGMII SFD 7 byte times after the start column
    static task send_cp(int cycle_number, real sfd_local, output nk_frame frame);
      frame = cp_frame(cycle_number, 8'h03);
      send_local(frame, sfd_local - 5.6);
    endtask

    static task queue_tt(int vl, real window);
      send_local(make_frame(4, critical_da(vl), 100), window - 4000.0);
      launches++;
    endtask

    static task expect_pending(bit value, string what);
      logic [31:0] status;
      rd(REG_TIME_STATUS, status);
      check(status[0] == value, $sformatf("%s: STEP_PENDING %0d, expected %0d", what, status[0],
                                          value));
    endtask

    // Step applied after the launch at window, by delta within tolerance
    static function void judge_step(int index, real window, real delta, real tolerance,
                                    string what);
      if (guard.steps() <= index) begin
        check(0, $sformatf("%s: no step seen", what));
        return;
      end
      check(guard.step_before[index] >= window,
            $sformatf("%s: step applied at local %.1f, the staged frame launches at %.1f", what,
                      guard.step_before[index], window));
      check(guard.step_delta[index] > delta - tolerance && guard.step_delta[index] < delta + tolerance,
            $sformatf("%s: local time moved by %.3f ns, expected %.1f", what,
                      guard.step_delta[index], delta));
    endfunction

    // ------------------------------------------------------------------------
    // Host requests
    // ------------------------------------------------------------------------

    static task host_step(real cycle, longint delta, string what);
      real window = cycle + real'(HOST_WIN);
      int  index = guard.steps();
      queue_tt(host_vl(), window);
      queue_tt(host_vl(), window + real'(CYCLE_NS));
      wr(REG_STEP_LO, delta[31:0]);
      wait_local(window - 500.0);
      wr(REG_STEP_HI, delta[63:32]);
      expect_pending(1'b1, what);
      wait_local(window - 50.0);
      expect_pending(1'b1, {what, " just before the launch"});
      wait_step(index, real'(delta), 0.01, what);
      judge_step(index, window, real'(delta), 0.01, what);
    endtask

    static task host_slew(real cycle, int offset, string what);
      real window = cycle + real'(HOST_WIN);
      queue_tt(host_vl(), window);
      wait_local(window - 500.0);
      wr(TREG_ADJUST, 32'(offset));
      expect_pending(1'b0, what);
      wait_local(window + 2000.0);
      wr(TREG_ADJUST, 32'd0);
    endtask

    // ------------------------------------------------------------------------
    // Synchronization unit requests
    // ------------------------------------------------------------------------

    static task configure_sync();
      nk_vl_entry_t entry = '0;
      entry.valid       = 1'b1;
      entry.cls         = CLASS_SYNC;
      entry.in_port     = 4'(CP_PORT);
      entry.mask        = '0;
      entry.sync_master = 3'd0;
      entry.sync_types  = 4'b1100;
      set_vl(CP_VL, entry);
      wr(SYREG_MAX_TX, 32'(MAX_TX_NS));
      wr(SYREG_ACC_WINDOW, 32'(ACC_NS));
      wr(SYREG_COMP_DELAY, 32'(COMP_NS));
    endtask

    static task enable_sync();
      wr(SYREG_CTRL, 32'd0);
      nk_tb_top.u_axil.idle_cycles(20);
      wr(SYREG_CTRL, 32'd1);
      nk_tb_top.u_axil.idle_cycles(200);
      expect_reg(SYREG_STATUS, 32'd0, 32'h3, "client in INTEGRATE after ENABLE");
    endtask

    // A CP whose permanence point lies offset ns after the instant at which
    // CP frames are expected. The client acts at the close of the collection,
    // while the TT frame of the window after it is staged.
    static task sync_correction(real cycle, longint offset, bit in_sync, string what);
      int          number = int'($floor((cycle + 1.0) / real'(CYCLE_NS))) % 65536;
      real         e_cp = cycle + real'(E_CP_NS);
      real         window = cycle + real'(SYNC_WIN);
      int          index = guard.steps();
      nk_frame     cp;
      logic [31:0] value;
      real         permanence;
      longint      expected;

      if (!in_sync) queue_tt(sync_vl(), window);
      queue_tt(sync_vl(), window + real'(CYCLE_NS));
      wait_local(cycle + 200.0);
      expect_reg(SYREG_INTEG_CYCLE, 32'(number), 32'hFFFF, {what, ": INTEG_CYCLE"});
      send_cp(number, e_cp + real'(offset) - real'(MAX_TX_NS), cp);
      wait_local(cycle + real'(CLOSE_NS) + 150.0);
      permanence = sm.frame_sfd(cp) + real'(MAX_TX_NS);
      expected   = longint'($floor(e_cp - permanence + 0.5));
      note($sformatf("%s: CP permanent at %.3f, E_cp %.1f, correction %0d", what, permanence, e_cp,
                     expected));
      if (!in_sync) begin
        expect_pending(1'b1, {what, ": step held by the staged frame"});
        wait_step(index, real'(expected), 1.01, what);
        judge_step(index, window, real'(expected), 1.01, what);
        expect_reg(SYREG_STATUS, 32'd3, 32'h3, {what, ": client in SYNC after the step"});
        rd(SYREG_LAST_CORR, value);
        check(int'(value) >= int'(expected) - 1 && int'(value) <= int'(expected) + 1,
              $sformatf("%s: LAST_CORRECTION %0d, expected %0d", what, int'(value), expected));
      end else begin
        rd(TREG_ADJUST_REMAIN, value);
        check(int'(value) != 0 && int'(value) >= int'(expected) - 1 && int'(value) <= int'(expected) + 1,
              $sformatf("%s: ADJUST_REMAIN %0d after the close, correction %0d", what,
                        int'(value), expected));
        expect_pending(1'b0, {what, ": a slew does not wait"});
        check(guard.steps() == index, $sformatf("%s: no step for a correction in SYNC", what));
      end
    endtask

    // ------------------------------------------------------------------------
    // Sweep of small steps across the staging instants of port 3
    // ------------------------------------------------------------------------

    static task sweep();
      longint start_ns;
      int     index = guard.steps();
      int     trial = 0;
      real    cycle;
      for (int w = 0; w < SWEEP_WINDOWS; w++) begin
        set_vl(sweep_vl(w), tt_entry(4, NUM_PORTS'(1) << 3, 0, 0, 4));
        write_entry(3, 1, w, 1000 + w * 2500, 300, sweep_vl(w));
      end
      set_bank(3, 1, CYCLE_NS, SWEEP_WINDOWS);
      start_ns = start_after(10000.0);
      enable_sched(3, start_ns);
      cycle = real'(start_ns) + real'(CYCLE_NS);
      for (int k = 0; k < SWEEP_TRIALS / SWEEP_WINDOWS + 1; k++) begin
        for (int w = 0; w < SWEEP_WINDOWS; w++) begin
          send_local(make_frame(4, critical_da(sweep_vl(w)), 100),
                     cycle + real'(k * CYCLE_NS + 1000 + w * 2500) - 4000.0);
          launches++;
        end
      end
      wr(REG_STEP_LO, 32'd1);
      nk_tb_top.u_axil.max_delay = 0;
      for (int k = 0; k < SWEEP_TRIALS / SWEEP_WINDOWS; k++) begin
        for (int w = 0; w < SWEEP_WINDOWS; w++) begin
          real window = cycle + real'(k * CYCLE_NS + 1000 + w * 2500);
          wait_local(window - L_TT_NS - 12.0 * CORE_NS + real'(trial) * CORE_NS);
          wr(REG_STEP_HI, 32'd0);
          trial++;
          wait_local(window + 300.0);
        end
      end
      nk_tb_top.u_axil.max_delay = 3;
      wait_local(cycle + real'((SWEEP_TRIALS / SWEEP_WINDOWS + 1) * CYCLE_NS));
      check(guard.steps() == index + SWEEP_TRIALS,
            $sformatf("sweep: %0d steps applied, %0d requested", guard.steps() - index,
                      SWEEP_TRIALS));

      // A step applied well inside a staging interval moved a staged frame
      for (int s = index; s < guard.steps(); s++) begin
        real at = guard.step_before[s];
        real staging = cycle + 2500.0 * $floor((at - cycle) / 2500.0 + 0.5);
        note($sformatf("sweep step %0d applied %.1f ns after a staging instant", s - index,
                       at - staging));
        for (int k = 0; k <= SWEEP_TRIALS / SWEEP_WINDOWS; k++) begin
          for (int w = 0; w < SWEEP_WINDOWS; w++) begin
            real window = cycle + real'(k * CYCLE_NS + 1000 + w * 2500);
            check(!(at > window - L_TT_NS + 40.0 * CORE_NS && at < window),
                  $sformatf("sweep: step applied at local %.1f while the frame of the window at %.1f was staged",
                            at, window));
          end
        end
      end
    endtask

    static task run();
      longint start_ns;
      real    cycle;
      start_guard();
      launches = 0;
      set_vl(host_vl(), tt_entry(4, NUM_PORTS'(1) << 1, 0, 0, 2));
      set_vl(sync_vl(), tt_entry(4, NUM_PORTS'(1) << 1, 0, 0, 2));
      write_entry(1, 1, 0, HOST_WIN, 300, host_vl());
      write_entry(1, 1, 1, SYNC_WIN, 300, sync_vl());
      set_bank(1, 1, CYCLE_NS, 2);
      configure_sync();
      set_free_run(1'b1);

      // Schedule cycles on the integration cycles of the synchronization unit
      start_ns = longint'($ceil((sm.local_now + 20000.0) / real'(CYCLE_NS))) * CYCLE_NS;
      enable_sched(1, start_ns);
      cycle = real'(start_ns);

      // Host step forward, then back, each with a frame staged. Cycle
      // boundaries stay where they are in local time.
      host_step(cycle, 2500, "host step +2,500 ns");
      cycle += 2.0 * real'(CYCLE_NS);
      host_step(cycle, -2500, "host step -2,500 ns");
      cycle += 2.0 * real'(CYCLE_NS);
      host_slew(cycle, 40, "host slew +40 ns");

      // Client steps forward on its first CP, then slews on the next
      enable_sync();
      cycle += 2.0 * real'(CYCLE_NS);
      sync_correction(cycle, -2500, 1'b0, "sync step forward");
      cycle += real'(CYCLE_NS);
      sync_correction(cycle, 6, 1'b1, "sync slew");

      // Back to INTEGRATE, then a backward step
      cycle += 2.0 * real'(CYCLE_NS);
      wait_local(cycle);
      enable_sync();
      cycle += 2.0 * real'(CYCLE_NS);
      sync_correction(cycle, 1800, 1'b0, "sync step backward");
      wr(SYREG_CTRL, 32'd0);

      sweep();
      wait_done(200);
      expect_reg(REG_STEP_COUNT, 32'(4 + SWEEP_TRIALS), '1, "STEP_COUNT after every step");
      check_dispatch(launches);
    endtask

  endclass

  // ==========================================================================
  // Weighted BE heads at the edge of the longest gap
  // ==========================================================================

  // Every BE queue of ports 1 and 7 is weighted. Window A is followed by the
  // longest gap of the cycle, whose usable part is exactly the reservation
  // of an edge frame of EDGE_LEN bytes, and every other gap misses that
  // reservation by 1 ns from the earliest start after a window. An edge head
  // that waits through A must leave in the long gap that follows it, before
  // window B. A head one step longer is dropped and counted, and the frames
  // behind it still leave. The second case lowers the quantum so that the
  // edge head needs several rounds, beside a second weighted queue.
  class guard_drr_test extends guard_bench;

    localparam int     EDGE_LEN     = 1500;
    localparam int     SHORT_LEN    = 200;
    localparam int     EDGE_QUEUE   = 1;
    localparam int     OTHER_QUEUE  = 3;
    localparam int     LOW_QUANTUM  = 400;
    localparam longint MIN_CYCLE_NS = 10000;
    localparam real    ROUNDING_NS  = 1.0;

    static longint cycle_len[NUM_NET_PORTS];
    static longint long_gap[NUM_NET_PORTS];
    static longint short_gap[NUM_NET_PORTS];
    static longint b_start[NUM_NET_PORTS];
    static int     windows[NUM_NET_PORTS];
    static int     launches;

    static function longint win_len(int port);
      return gmii(port) ? 1000 : 300;
    endfunction

    static function int tt_source(int port);
      return (port == 1) ? 4 : 5;
    endfunction

    static function int vl_of(int port, int index);
      return 'h3A0 + ((port == 7) ? 8 : 0) + index;
    endfunction

    // Shortest frame whose reservation passes that of the edge frame
    static function int outside_len(int port);
      int len = EDGE_LEN + 1;
      while (len < MAX_FRAME_BYTES && needed(port, len) <= needed(port, EDGE_LEN)) len++;
      return len;
    endfunction

    // Tagged BE frame, so that its PCP picks the BE queue
    static function nk_frame be_frame(int in_port, int port, int len, int queue);
      nk_frame     frame = new();
      logic [47:0] da = station(port, 1);
      logic [47:0] sa = station(in_port, 2);
      frame.id      = 100000 + int'(serial);
      frame.in_port = in_port;
      for (int i = 0; i < 6; i++) frame.data.push_back(da[47-8*i-:8]);
      for (int i = 0; i < 6; i++) frame.data.push_back(sa[47-8*i-:8]);
      frame.data.push_back(8'h81);
      frame.data.push_back(8'h00);
      frame.data.push_back({3'(queue), 1'b0, 4'(VID_ALL >> 8)});
      frame.data.push_back(8'(VID_ALL));
      frame.data.push_back(8'h88);
      frame.data.push_back(8'hB6);
      for (int i = 0; i < 4; i++) frame.data.push_back(serial[31-8*i-:8]);
      while (frame.data.size() < len - FCS_BYTES) frame.data.push_back(8'(frame.data.size()));
      serial++;
      return frame;
    endfunction

    // ------------------------------------------------------------------------
    // Schedule
    // ------------------------------------------------------------------------

    // A at 0 and B after the long gap, then windows at the short spacing
    // until the cycle reaches its shortest length. The gap across the cycle
    // boundary is a short one too.
    static task configure_port(int port);
      longint len = win_len(port);
      longint edge_ns = needed(port, EDGE_LEN);
      longint cycle;
      long_gap[port]  = longint'($ceil(sm.t_fix(port))) + longint'(gap_start_loss_ns(gmii(port))) +
                        edge_ns;
      short_gap[port] = longint'($floor(sm.t_fix(port))) + longint'(d_start(port)) + edge_ns - 1;
      b_start[port]   = len + long_gap[port];
      windows[port]   = 2;
      cycle           = b_start[port] + len + short_gap[port];
      while (cycle < MIN_CYCLE_NS) begin
        windows[port]++;
        cycle += len + short_gap[port];
      end
      cycle_len[port] = cycle;
      check(windows[port] <= 8, $sformatf("port %0d: %0d windows fit the VL range", port,
                                          windows[port]));
      for (int k = 0; k < windows[port]; k++) begin
        longint start = (k == 0) ? 0 : b_start[port] + (k - 1) * (len + short_gap[port]);
        set_vl(vl_of(port, k), tt_entry(tt_source(port), NUM_PORTS'(1) << port, 0, 0));
        write_entry(port, 1, k, start, len, vl_of(port, k));
      end
      set_bank(port, 1, cycle_len[port], windows[port]);
      set_port(port, PREG_BE_STRICT, 32'h00);
      note($sformatf("port %0d: long gap %0d ns, short gaps %0d ns, %0d windows in %0d ns, reservation %0d ns for %0d bytes and %0d ns for %0d",
                     port, long_gap[port], short_gap[port], windows[port], cycle_len[port], edge_ns,
                     EDGE_LEN, needed(port, outside_len(port)), outside_len(port)));
    endtask

    static task set_quantum(int port, int queue, int value);
      wr(port_reg(port, 8'(PREG_BE_QUANTUM0 + 4 * queue)), 32'(value));
    endtask

    static task send_tt(int port, real cycle);
      send_local(make_frame(tt_source(port), critical_da(vl_of(port, 0)), 64), cycle - 3500.0);
      send_local(make_frame(tt_source(port), critical_da(vl_of(port, 1)), 64),
                 cycle + real'(b_start[port]) - 3500.0);
      launches += 2;
    endtask

    // Frames queued back to back, the last one complete at ready
    static task send_burst(int port, nk_frame frames[$], real ready);
      real total = 0.0;
      foreach (frames[i]) total += rx_wire(partner(port), frames[i].len());
      foreach (frames[i]) send_local(frames[i], ready - total);
    endtask

    // ------------------------------------------------------------------------
    // Checks from the rule
    // ------------------------------------------------------------------------

    // Offset of a first word in the cycle that holds it, and that cycle
    static function real cycle_offset(int port, real first, real start_ns, output real cycle);
      real index = $floor((first - start_ns) / real'(cycle_len[port]));
      cycle = start_ns + index * real'(cycle_len[port]);
      return first - cycle;
    endfunction

    // Sent in a long gap: after A and ending before B
    static function void check_long_gap(int port, nk_frame frame, real start_ns, string what);
      real first = guard.first_word(port, frame, scoreboard);
      real cycle;
      real offset;
      check(first >= 0.0, $sformatf("port %0d %s: edge frame sent", port, what));
      if (first < 0.0) return;
      offset = cycle_offset(port, first, start_ns, cycle);
      check(offset >= real'(win_len(port)) &&
            offset + real'(needed(port, frame.len())) <= real'(b_start[port]),
            $sformatf("port %0d %s: edge frame starts %.1f ns into its cycle, inside the long gap from %0d to %0d",
                      port, what, offset, win_len(port), b_start[port] - needed(port, frame.len())));
    endfunction

    // ------------------------------------------------------------------------
    // Cases
    // ------------------------------------------------------------------------

    // One edge frame alone in its queue, with a quantum that covers it. The
    // round is at its queue, so it must be chosen within the choice bound
    // once A has ended, and its first word is then no later than A's end on
    // the pins plus the bound.
    static task edge_alone(int port, real cycle, real start_ns);
      nk_frame frame = be_frame(partner(port), port, EDGE_LEN, EDGE_QUEUE);
      nk_frame frames[$];
      nk_window a_window;
      real      first;
      real      a_end;

      note($sformatf("port %0d: edge frame alone, cycle at %.0f ns", port, cycle));
      set_quantum(port, EDGE_QUEUE, 2048);
      frames.push_back(frame);
      send_burst(port, frames, cycle - 1000.0);
      send_tt(port, cycle);
      wait_local(cycle + real'(cycle_len[port]));
      wait_arrived(frame, 100);
      a_window = guard.window_at(port, vl_of(port, 0), cycle);
      first    = guard.first_word(port, frame, scoreboard);
      check(a_window != null, $sformatf("port %0d: window A fired at %.0f", port, cycle));
      check(first >= 0.0, $sformatf("port %0d: edge frame alone sent", port));
      if (a_window == null || first < 0.0) return;
      a_end = guard.window_cont(a_window) + real'(win_len(port)) + sm.t_fix(port);
      note($sformatf("port %0d: edge frame alone starts %.1f ns after the end of A on the pins",
                     port, first - a_end));
      check(first >= a_end && first <= a_end + d_start(port) + CHOICE_LATE_NS + ROUNDING_NS,
            $sformatf("port %0d: edge frame alone starts %.1f ns after the end of A on the pins, bound %.0f",
                      port, first - a_end, d_start(port) + CHOICE_LATE_NS));
      check_long_gap(port, frame, start_ns, "alone");
    endtask

    // Edge frame behind a head that can never fit, with a short frame behind
    // it and short frames in a second weighted queue. The edge frame needs
    // several rounds of the lower quantum.
    static task edge_rounds(int port, real cycle, real start_ns);
      int      source = partner(port);
      nk_frame outside = be_frame(source, port, outside_len(port), EDGE_QUEUE);
      nk_frame edge_frame = be_frame(source, port, EDGE_LEN, EDGE_QUEUE);
      nk_frame behind = be_frame(source, port, SHORT_LEN, EDGE_QUEUE);
      nk_frame frames[$];
      int      dropped = ref_model.cnt[port][CNT_DROP_GUARD];

      note($sformatf("port %0d: edge frame behind a head that never fits, cycle at %.0f ns", port,
                     cycle));
      set_quantum(port, EDGE_QUEUE, LOW_QUANTUM);
      frames.push_back(outside);
      frames.push_back(be_frame(source, port, SHORT_LEN, OTHER_QUEUE));
      frames.push_back(edge_frame);
      frames.push_back(be_frame(source, port, SHORT_LEN, OTHER_QUEUE));
      frames.push_back(behind);
      send_burst(port, frames, cycle - 1000.0);
      send_tt(port, cycle);
      wait_done(300);
      check(ref_model.cnt[port][CNT_DROP_GUARD] == dropped + 1,
            $sformatf("port %0d: model drops the head of %0d bytes at the guard band", port,
                      outside_len(port)));
      check(guard.first_word(port, outside, scoreboard) < 0.0,
            $sformatf("port %0d: head of %0d bytes never on the wire", port, outside_len(port)));
      check(behind.arrived_copies == 1,
            $sformatf("port %0d: frame behind the edge frame sent", port));
      check_long_gap(port, edge_frame, start_ns, "after rounds");
    endtask

    static task run();
      longint start_ns;
      real    cycle;

      start_guard();
      launches = 0;
      configure_port(1);
      configure_port(7);
      for (int p = 1; p < NUM_NET_PORTS; p += 6) begin
        check(outside_len(p) < MAX_FRAME_BYTES,
              $sformatf("port %0d: a head of %0d bytes needs %0d ns, more than the usable gap of %0d ns",
                        p, outside_len(p), needed(p, outside_len(p)), needed(p, EDGE_LEN)));
      end
      set_free_run(1'b1);
      start_ns = start_after(20000.0);
      enable_sched(1, start_ns);
      enable_sched(7, start_ns);
      wait_local(real'(start_ns) + 100.0);

      // Each case a few cycles after the last, on XGMII and then GMII
      cycle = real'(start_ns) + 2.0 * real'(cycle_len[1]);
      edge_alone(1, cycle, real'(start_ns));
      cycle += 3.0 * real'(cycle_len[1]);
      edge_rounds(1, cycle, real'(start_ns));

      cycle = real'(start_ns) + $ceil((sm.local_now + 20000.0 - real'(start_ns)) /
                                      real'(cycle_len[7])) * real'(cycle_len[7]);
      edge_alone(7, cycle, real'(start_ns));
      cycle = real'(start_ns) + $ceil((sm.local_now + 20000.0 - real'(start_ns)) /
                                      real'(cycle_len[7])) * real'(cycle_len[7]);
      edge_rounds(7, cycle, real'(start_ns));

      expect_reg(counter_reg(1, CNT_DROP_GUARD), EN_STATISTICS ? 32'd1 : 32'd0, '1,
                 "port 1 CNT_DROP_GUARD after the head that never fits");
      expect_reg(counter_reg(7, CNT_DROP_GUARD), EN_STATISTICS ? 32'd1 : 32'd0, '1,
                 "port 7 CNT_DROP_GUARD after the head that never fits");
      check_guard_wire(1);
      check_guard_wire(7);
      check_dispatch(launches);
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_guard_test(string name, output bit found);
    found = 1;
    case (name)
      "guard_step":   guard_step_test::run();
      "guard_margin": guard_margin_test::run();
      "step_staged":  step_staged_test::run();
      "guard_drr":    guard_drr_test::run();
      default:        found = 0;
    endcase
  endtask
