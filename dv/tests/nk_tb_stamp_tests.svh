// ============================================================================
// nk_tb_stamp_tests.svh : receive stamps around clock steps
// ============================================================================

  // ==========================================================================
  // Local time trace and the stamp rule
  // ==========================================================================

  // The schedule model takes each TT stamp from a trace of local time at
  // every core edge, rather than extrapolating from the receive edge that
  // samples the start column, which can precede a step that the SFD follows.
  class stamp_sched_model extends nk_sched_model;

    localparam int  TRACE_EDGES = 8192;
    localparam real STEP_MIN_NS  = 5.0;
    localparam real SIDE_BAND_NS = 0.84;

    realtime trace_time[$];
    real     trace_value[$];
    realtime step_edge[$];
    real     step_size[$];

    function new(nk_model model, nk_scoreboard board, logic [NUM_NET_PORTS-1:0] port_gmii);
      super.new(model, board, port_gmii);
    endfunction

    // A rise other than the nominal increment is a step applied at that edge
    function void record(realtime edge_time, real value);
      if (trace_value.size() != 0) begin
        real jump = value - trace_value[$] - NOMINAL_NS;
        if (jump > STEP_MIN_NS || jump < -STEP_MIN_NS) begin
          step_edge.push_back(edge_time);
          step_size.push_back(jump);
        end
      end
      trace_time.push_back(edge_time);
      trace_value.push_back(value);
      if (trace_time.size() > TRACE_EDGES) begin
        void'(trace_time.pop_front());
        void'(trace_value.pop_front());
      end
    endfunction

    // Local time at an instant, interpolated between the values after the
    // core edges on either side. Section 6.5 leaves a step applied within
    // 0.84 ns of the instant free to be in the stamp or not, so split is set
    // for it and stepped gives the other reading. Only the two edges around
    // the instant can lie that close.
    function bit local_at_instant(realtime instant, output real reading, output real stepped,
                                  output bit split);
      reading = 0.0;
      stepped = 0.0;
      split   = 0;
      for (int k = trace_time.size() - 1; k >= 1; k--) begin
        real part;
        real rise;
        real jump_after;
        real jump_before;
        if (trace_time[k-1] > instant) continue;
        if (trace_time[k] <= instant) return 0;
        part        = (instant - trace_time[k-1]) / (trace_time[k] - trace_time[k-1]);
        rise        = trace_value[k] - trace_value[k-1];
        jump_after  = rise - NOMINAL_NS;
        jump_before = (k >= 2) ? trace_value[k-1] - trace_value[k-2] - NOMINAL_NS : 0.0;
        if (jump_after > STEP_MIN_NS || jump_after < -STEP_MIN_NS) begin
          reading = trace_value[k-1] + part * NOMINAL_NS;
          if (trace_time[k] - instant <= SIDE_BAND_NS) begin
            split   = 1;
            stepped = reading + jump_after;
          end
        end else begin
          reading = trace_value[k-1] + part * rise;
          if ((jump_before > STEP_MIN_NS || jump_before < -STEP_MIN_NS)
              && instant - trace_time[k-1] <= SIDE_BAND_NS) begin
            split   = 1;
            stepped = reading - jump_before;
          end
        end
        if (!split) stepped = reading;
        return 1;
      end
      return 0;
    endfunction

    function realtime sfd_instant(nk_frame frame);
      for (int i = sfd_sim[frame.in_port].size() - 1; i >= 0; i--) begin
        if (sfd_sim[frame.in_port][i] <= frame.t_end) return sfd_sim[frame.in_port][i];
      end
      return -1.0;
    endfunction

    // An egress copy whose stamp may fall on either side of a step is left
    // open, because its age then differs by the whole step
    virtual function void committed(nk_frame frame, int port);
      nk_tt_wait waiting;
      real       reading;
      real       stepped;
      bit        split;
      if (frame.cls != CLASS_TT) return;
      if (!local_at_instant(sfd_instant(frame), reading, stepped, split)) begin
        check(0, $sformatf("%s: SFD instant outside the local time trace", frame.describe()));
        reading = frame_sfd(frame);
      end
      frame.ts_local = reading;
      if (split) frame.may_mask[port] = 1;
      waiting             = new();
      waiting.frame       = frame;
      waiting.t_end_local = local_at(frame.t_end);
      waiting.maybe       = frame.may_drop || frame.may_mask[port];
      if (!ports[port].queue.exists(int'(frame.vl))) ports[port].queue[int'(frame.vl)] = new();
      ports[port].queue[int'(frame.vl)].items.push_back(waiting);
    endfunction

  endclass

  // ==========================================================================
  // One frame against one step
  // ==========================================================================

  class stamp_case;
    int      phase;
    int      port;
    longint  delta;
    real     target;
    realtime sfd;
    realtime planned_sfd;
    realtime step_at;
    real     lead;
    bit      traced;
    real     expected;
    real     expected_alt;
    bit      split;
    nk_frame frame;
    bit      seen_valid;
    real     seen;
    int      egress;
    real     window;
    bit      sent_seen;
  endclass

  // ==========================================================================
  // Stamps swept across steps
  // ==========================================================================

  // TT frames from XGMII port 0 and GMII port 6 reach the host port, each
  // placed so that a step applied by STEP_HI falls from 40 ns before its SFD
  // to 40 ns after it in 2 ns steps, for steps of +/-24 ns and +/-20 us. The
  // step instant is set by the core edge at which the write is presented,
  // with the latency measured first, and the SFD by the receive edge chosen
  // among the next sixteen. The host sees each stamp in the descriptor, which
  // must lie within 0.84 ns of local time at the SFD instant. A second phase
  // also sends the frames to a window of ports 1 and 7 that opens 3 to 4.25 us
  // after the SFD in the local time after the step, with a 10 us cycle. Across
  // a 20 us step the stamp then decides whether the frame is sent or dropped
  // as stale, and the frame seen on the wire is checked against that rule and
  // against the schedule model.
  class step_stamp_test extends sched_bench;

    localparam longint SMALL_STEP_NS   = 24;
    localparam longint LARGE_STEP_NS   = 20000;
    localparam real    LEAD_SPAN_NS    = 40.0;
    localparam real    LEAD_PITCH_NS   = 2.0;
    localparam real    EGRESS_PITCH_NS = 10.0;
    localparam real    STAMP_BOUND_NS  = 0.84;
    localparam real    CORE_NS         = 1000.0 / 600.0;
    localparam real    WRITE_AHEAD_NS  = 0.3;
    localparam int     EDGE_CHOICES    = 16;
    localparam int     XGMII_LEN       = 96;
    localparam int     GMII_LEN        = 64;
    localparam int     HOST_SLOTS      = 1024;
    localparam int     HOST_BUFFER     = 256;
    localparam longint CYCLE_NS        = 10000;
    localparam int     WINDOWS         = 8;
    localparam longint FIRST_WINDOW    = 1000;
    localparam longint WINDOW_PITCH    = 1250;
    localparam real    WINDOW_AFTER    = 3000.0;
    localparam int     HOST_VL_BASE    = 'h3A0;
    localparam int     XGMII_VL_BASE   = 'h3B0;
    localparam int     GMII_VL_BASE    = 'h3C0;

    static stamp_sched_model trace;
    static stamp_case        cases[$];
    static realtime          core_fall;
    static int               host_next;
    static longint           sched_start;
    static real              lag[longint];
    static bit               stepping;

    static function int source(int index);
      return index ? 6 : 0;
    endfunction

    static function int egress_of(int port);
      return port + 1;
    endfunction

    // ========================================================================
    // Start-up
    // ========================================================================

    static task record_edges();
      forever begin
        realtime rise;
        @(posedge nk_tb_top.core_clk);
        rise = $realtime;
        @(negedge nk_tb_top.core_clk);
        trace.record(rise, real'(nk_tb_top.u_sched_mon.i_now.ns) +
                           real'(nk_tb_top.u_sched_mon.i_now.frac) / 4294967296.0);
      end
    endtask

    static task start_stamp();
      start();
      configure_standard();
      trace = new(ref_model, scoreboard, PORT_GMII);
      trace.step_seen_ns = 5.0;
      sm = trace;
      sched_model = sm;
      ref_model.tt_hook = sm;
      scoreboard.check_priority = 0;
      serial = 0;
      nk_tb_top.u_axil.max_delay = 0;
      fork
        record_edges();
      join_none
      @(negedge nk_tb_top.core_clk);
      core_fall = $realtime;
      nk_tb_top.u_axil.idle_cycles(4);
    endtask

    // Receive ring 3 with every descriptor posted, and port 8 up
    static function logic [47:0] ring_base();
      return HOST_DESC_BASE + 48'(RING_RX_TT) * 48'h0010_0000;
    endfunction

    static task host_start();
      logic [47:0] base = ring_base();
      logic [31:0] status;
      int          polls = 0;
      for (int slot = 0; slot < HOST_SLOTS; slot++) begin
        logic [47:0] desc = base + 48'(32 * slot);
        logic [47:0] buffer = HOST_RX_BUFFERS + 48'(slot * HOST_BUFFER);
        nk_tb_top.u_host_mem.poke32(desc, buffer[31:0]);
        nk_tb_top.u_host_mem.poke32(desc + 4, {16'h0, buffer[47:32]});
        nk_tb_top.u_host_mem.poke32(desc + 8, 32'(HOST_BUFFER));
        for (int w = 3; w < 8; w++) nk_tb_top.u_host_mem.poke32(desc + 48'(4 * w), 32'h0);
      end
      wr(host_bench::ring_reg(RING_RX_TT, RING_BASE_LO), base[31:0]);
      wr(host_bench::ring_reg(RING_RX_TT, RING_BASE_HI), 32'(base[47:32]));
      wr(host_bench::ring_reg(RING_RX_TT, RING_SIZE), 32'(HOST_SLOTS));
      wr(host_bench::ring_reg(RING_RX_TT, RING_CTRL), 32'h1);
      wr(host_bench::ring_reg(RING_RX_TT, RING_PROD), 32'(HOST_SLOTS - 1));
      host_active = 1'b1;
      host_next   = 0;
      wr(REG_HOST_CTRL, 32'h1);
      ref_model.set_link(HOST_PORT, 1'b1, $realtime);
      do begin
        nk_tb_top.u_axil.idle_cycles(20);
        rd(REG_LINK_STATUS, status);
        polls++;
      end while (!status[HOST_PORT] && polls < 50);
      check(status[HOST_PORT], "host port up once HOST_CTRL.ENABLE is set");
      // No register access may delay a step write, so the ring is read
      // only between steps
      fork
        forever begin
          #(1us);
          if (!stepping) host_collect();
        end
      join_none
      #(4us);
    endtask

    // Descriptors below CONS in ring order, each matched to its frame and its
    // stamp kept for the case that sent the frame. DONE alone is not enough,
    // because the stamp is in the second beat of the write-back.
    static task host_collect();
      logic [47:0] base = ring_base();
      logic [31:0] cons;
      rd(host_bench::ring_reg(RING_RX_TT, RING_CONS), cons);
      while (host_next % HOST_SLOTS != int'(cons)) begin
        int              slot = host_next % HOST_SLOTS;
        logic [47:0]     desc = base + 48'(32 * slot);
        logic [31:0]     word[8];
        logic [79:0]     stamp;
        logic [47:0]     buffer;
        logic [31:0]     fcs;
        int              length;
        nk_bytes_t       bytes;
        longint unsigned key;
        nk_frame         frame;
        for (int w = 0; w < 8; w++) word[w] = nk_tb_top.u_host_mem.peek32(desc + 48'(4 * w));
        check(word[3][0], $sformatf("RX ring descriptor %0d below CONS has DONE set", slot));
        stamp  = {word[6][15:0], word[5], word[4]};
        buffer = HOST_RX_BUFFERS + 48'(slot * HOST_BUFFER);
        length = int'(word[2][13:0]);
        for (int i = 0; i < length; i++) bytes.push_back(nk_tb_top.u_host_mem.peek(buffer + 48'(i)));
        fcs = crc32(bytes);
        for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
        key = {8'(HOST_PORT), 24'(length), fcs};
        if (scoreboard.by_key.exists(key) && scoreboard.by_key[key].size() != 0) begin
          frame = scoreboard.by_key[key][0].frame;
        end
        scoreboard.observe(HOST_PORT, bytes, 1'b0, $realtime, $realtime);
        if (frame != null) begin
          check(int'(word[3][11:8]) == frame.in_port && word[3][27:16] == frame.vl,
                $sformatf("%s written back with port %0d and VL %03h", frame.describe(),
                          word[3][11:8], word[3][27:16]));
          foreach (cases[i]) begin
            if (cases[i].frame != frame) continue;
            cases[i].seen_valid = 1;
            cases[i].seen       = real'(stamp) / 65536.0;
          end
        end
        host_next++;
      end
    endtask

    // ========================================================================
    // Steps at a chosen core edge
    // ========================================================================

    static function realtime fall_nearest(realtime instant);
      return core_fall + $floor((instant - core_fall) / CORE_NS + 0.5) * CORE_NS;
    endfunction

    // The driver presents STEP_HI at the first falling edge after the call
    static task write_step_hi(longint delta, realtime fall);
      #(fall - WRITE_AHEAD_NS - $realtime);
      wr(REG_STEP_HI, delta[63:32]);
    endtask

    static task wait_step(int steps_before, longint delta, output realtime edge_time);
      realtime limit = $realtime + 20us;
      while (trace.step_edge.size() <= steps_before && $realtime < limit) #(20ns);
      check(trace.step_edge.size() == steps_before + 1,
            $sformatf("one step of %0d ns applied within 20 us (%0d seen)", delta,
                      trace.step_edge.size() - steps_before));
      edge_time = (trace.step_edge.size() > steps_before) ? trace.step_edge[steps_before] : $realtime;
      if (trace.step_size.size() > steps_before) begin
        check(trace.step_size[steps_before] > real'(delta) - 0.01 &&
              trace.step_size[steps_before] < real'(delta) + 0.01,
              $sformatf("local time stepped by %.3f ns for a step of %0d ns",
                        trace.step_size[steps_before], delta));
      end
    endtask

    // Latency from the falling edge that presents STEP_HI to the core edge
    // that applies the step, measured twice for each step size. While a
    // schedule runs, a forward step also waits for the egress to judge every
    // wire, which may take a cycle more or less, so the later value is kept
    // and each lead is measured anyway.
    static task calibrate(longint delta);
      real measured[2];
      for (int i = 0; i < 2; i++) begin
        realtime fall;
        realtime edge_time;
        int      steps_before = trace.step_edge.size();
        stepping = 1'b1;
        wr(REG_STEP_LO, delta[31:0]);
        fall = fall_nearest($realtime + 20.0);
        write_step_hi(delta, fall);
        wait_step(steps_before, delta, edge_time);
        stepping = 1'b0;
        measured[i] = edge_time - fall;
        #(2us);
      end
      lag[delta] = measured[1];
      note($sformatf("step of %0d ns applied %.3f and %.3f ns after STEP_HI is presented", delta,
                     measured[0], measured[1]));
    endtask

    // ========================================================================
    // Frames
    // ========================================================================

    static function realtime rx_period(int port);
      real ppm = (port == 0) ? nk_tb_top.g_clock[0].u_rx_clock.ppm :
                               nk_tb_top.g_clock[6].u_rx_clock.ppm;
      return (gmii(port) ? 8.0 : 6.4) * (1.0 + ppm * 1.0e-6);
    endfunction

    // SFD instant of a frame whose first column or byte the PHY drives at
    // falling receive edge n after the edge at origin
    static function realtime sfd_of_edge(int port, realtime origin, int n);
      realtime period = rx_period(port);
      if (gmii(port)) return origin + (n + 7) * period + period / 2.0;
      return origin + n * period + period / 2.0 + 5.6;
    endfunction

    // VL whose next window on the egress port starts 3 to 4.25 us after
    // the given local time
    static function int window_vl(int port, real anchor, output real window);
      real best = 1.0e18;
      int  index = 0;
      for (int i = 0; i < WINDOWS; i++) begin
        real offset = real'(sched_start) + real'(FIRST_WINDOW + i * WINDOW_PITCH);
        real start = offset + $ceil((anchor + WINDOW_AFTER - offset) / real'(CYCLE_NS)) *
                     real'(CYCLE_NS);
        if (start < best) begin
          best  = start;
          index = i;
        end
      end
      window = best;
      return (port == 0 ? XGMII_VL_BASE : GMII_VL_BASE) + index;
    endfunction

    // One step and one frame from each port. The primary port's frame is
    // placed on the receive edge whose SFD puts the nearest core edge closest
    // to the target lead, and the other port's frame on its edge nearest to
    // the same lead. Returns the later of the two egress windows.
    static task one_step(int phase, longint delta, real target, int primary, output real latest);
      realtime   origin[2];
      int        chosen[2];
      int        first = int'($ceil(200.0 / rx_period(source(primary))));
      realtime   fall = 0;
      realtime   step_at;
      real       best = 1.0e9;
      int        steps_before = trace.step_edge.size();
      stamp_case pair[2];
      real       step_lag = lag[delta];

      latest   = 0.0;
      stepping = 1'b1;
      wr(REG_STEP_LO, delta[31:0]);
      nk_tb_top.wait_rx_edge(0, 1'b0);
      origin[0] = $realtime;
      nk_tb_top.wait_rx_edge(6, 1'b0);
      origin[1] = $realtime;

      // Edges of the primary port, then the other port against the chosen step
      for (int n = first; n < first + EDGE_CHOICES; n++) begin
        realtime sfd = sfd_of_edge(source(primary), origin[primary], n);
        realtime candidate = fall_nearest(sfd + target - step_lag);
        real     miss = candidate + step_lag - sfd - target;
        if (candidate - WRITE_AHEAD_NS < $realtime + 30.0) continue;
        if (miss < 0) miss = -miss;
        if (miss < best) begin
          best = miss;
          fall = candidate;
          chosen[primary] = n;
        end
      end
      check(fall != 0, $sformatf("a receive edge for a lead of %.1f ns", target));
      if (fall == 0) begin
        stepping = 1'b0;
        return;
      end
      step_at = fall + step_lag;
      best = 1.0e9;
      for (int n = int'($ceil(40.0 / rx_period(source(1 - primary)))); n < 200; n++) begin
        real miss = step_at - sfd_of_edge(source(1 - primary), origin[1 - primary], n) - target;
        if (miss < 0) miss = -miss;
        if (miss < best) begin
          best = miss;
          chosen[1 - primary] = n;
        end
      end

      // Frames, each kept as a case before the host can write it back
      for (int i = 0; i < 2; i++) begin
        int      port = source(i);
        int      vl = HOST_VL_BASE + port;
        realtime edge_time = origin[i] + chosen[i] * rx_period(port);
        nk_frame frame;
        pair[i] = new();
        pair[i].phase       = phase;
        pair[i].port        = port;
        pair[i].delta       = delta;
        pair[i].target      = target;
        pair[i].planned_sfd = sfd_of_edge(port, origin[i], chosen[i]);
        pair[i].egress      = -1;
        if (phase == 2) begin
          real anchor = sm.local_at(pair[i].planned_sfd) + (delta > 0 ? real'(delta) : 0.0);
          vl = window_vl(port, anchor, pair[i].window);
          if (pair[i].window > latest) latest = pair[i].window;
          pair[i].egress = egress_of(port);
        end
        frame = make_frame(port, critical_da(vl), gmii(port) ? GMII_LEN : XGMII_LEN);
        frame.t_start = edge_time - cable_delay_ns[port] * 1ns - 1ps;
        pair[i].frame = frame;
        cases.push_back(pair[i]);
        send_mbx[port].put(frame);
      end

      write_step_hi(delta, fall);
      wait_step(steps_before, delta, step_at);
      stepping = 1'b0;

      // Measured lead and the stamp by the rule
      for (int i = 0; i < 2; i++) begin
        realtime limit = $realtime + 5us;
        while (pair[i].frame.t_end <= pair[i].frame.t_start && $realtime < limit) #(20ns);
        pair[i].sfd     = trace.sfd_instant(pair[i].frame);
        pair[i].step_at = step_at;
        pair[i].lead    = step_at - pair[i].sfd;
        pair[i].traced  = trace.local_at_instant(pair[i].sfd, pair[i].expected, pair[i].expected_alt,
                                                 pair[i].split);
        check(pair[i].traced, $sformatf("%s: SFD instant inside the local time trace",
                                        pair[i].frame.describe()));
        check(pair[i].sfd > pair[i].planned_sfd - 0.01 && pair[i].sfd < pair[i].planned_sfd + 0.01,
              $sformatf("%s: SFD at %.3f ns, planned %.3f ns", pair[i].frame.describe(),
                        pair[i].sfd, pair[i].planned_sfd));
      end
    endtask

    // ========================================================================
    // Phases
    // ========================================================================

    static task sweep(longint delta);
      calibrate(delta);
      for (real target = -LEAD_SPAN_NS; target <= LEAD_SPAN_NS + 0.01; target += LEAD_PITCH_NS) begin
        for (int primary = 0; primary < 2; primary++) begin
          real latest;
          one_step(1, delta, target, primary, latest);
          while (!phys_idle()) #(100ns);
          #(100ns);
        end
      end
    endtask

    // Frames on the egress wires, matched to their cases by their bytes, so
    // that a frame the model does not expect still counts as sent
    static task watch_egress(int port);
      forever begin
        nk_bytes_t bytes;
        if (port == 1) begin
          wait (nk_tb_top.g_phy[1].g_xgmii.u_phy.tx_active);
          wait (!nk_tb_top.g_phy[1].g_xgmii.u_phy.tx_active);
          bytes = nk_tb_top.g_phy[1].g_xgmii.u_phy.tx_bytes;
        end else begin
          wait (nk_tb_top.g_phy[7].g_gmii.u_phy.tx_active);
          wait (!nk_tb_top.g_phy[7].g_gmii.u_phy.tx_active);
          bytes = nk_tb_top.g_phy[7].g_gmii.u_phy.tx_bytes;
        end
        foreach (cases[i]) begin
          bit same = cases[i].egress == port && bytes.size() >= cases[i].frame.data.size();
          for (int k = 0; same && k < cases[i].frame.data.size(); k++) begin
            same = bytes[k] == cases[i].frame.data[k];
          end
          if (same) cases[i].sent_seen = 1;
        end
      end
    endtask

    static task configure_windows();
      for (int i = 0; i < WINDOWS; i++) begin
        longint offset = FIRST_WINDOW + i * WINDOW_PITCH;
        set_vl(XGMII_VL_BASE + i, tt_entry(0, (NUM_PORTS'(1) << HOST_PORT) | NUM_PORTS'(1 << 1),
                                           0, 0, 2));
        set_vl(GMII_VL_BASE + i, tt_entry(6, (NUM_PORTS'(1) << HOST_PORT) | NUM_PORTS'(1 << 7),
                                          0, 0, 2));
        write_entry(1, 1, i, offset, 400, XGMII_VL_BASE + i);
        write_entry(7, 1, i, offset, 1000, GMII_VL_BASE + i);
      end
      set_bank(1, 1, CYCLE_NS, WINDOWS);
      set_bank(7, 1, CYCLE_NS, WINDOWS);
      set_free_run(1'b1);
      fork
        watch_egress(1);
        watch_egress(7);
      join_none
      sched_start = start_after(20000.0);
      enable_sched(1, sched_start);
      enable_sched(7, sched_start);
      wait_local(real'(sched_start) + 2000.0);
    endtask

    // Each case waits until its frames' windows have passed, so that the
    // next step cannot move them. A backward step leaves local time 20 us
    // behind those windows.
    static task egress_cases();
      int count = 0;
      for (real target = -LEAD_SPAN_NS; target <= LEAD_SPAN_NS + 0.01; target += EGRESS_PITCH_NS) begin
        for (int direction = 0; direction < 2; direction++) begin
          longint delta = direction ? LARGE_STEP_NS : -LARGE_STEP_NS;
          real    latest;
          one_step(2, delta, target, count % 2, latest);
          wait_local(latest + 2500.0);
          #(1us);
          count++;
        end
      end
    endtask

    // ========================================================================
    // Verdicts
    // ========================================================================

    static function bit stamp_ok(stamp_case one);
      real miss_before = one.seen - one.expected;
      real miss_after = one.seen - one.expected_alt;
      if (!one.seen_valid || !one.traced) return 0;
      if (miss_before >= -STAMP_BOUND_NS && miss_before <= STAMP_BOUND_NS) return 1;
      return one.split && miss_after >= -STAMP_BOUND_NS && miss_after <= STAMP_BOUND_NS;
    endfunction

    // The frame is judged at the window chosen for it, and is stale when the
    // window start less its stamp exceeds the cycle
    static function bit stale(stamp_case one);
      return one.window - one.expected > real'(CYCLE_NS);
    endfunction

    static function string egress_text(stamp_case one, bit seen);
      if (one.egress < 0) return "-";
      if (seen) return one.sent_seen ? "sent" : "dropped";
      if (one.split) return "either";
      return stale(one) ? "stale" : "sent";
    endfunction

    // Every 2 ns bin of the sweep holds a measured lead for each port and size
    static task check_sweep(longint delta);
      for (int i = 0; i < 2; i++) begin
        int missing = 0;
        for (real target = -LEAD_SPAN_NS; target <= LEAD_SPAN_NS + 0.01; target += LEAD_PITCH_NS) begin
          bit found = 0;
          foreach (cases[c]) begin
            if (cases[c].phase == 1 && cases[c].port == source(i) && cases[c].delta == delta &&
                cases[c].lead >= target - LEAD_PITCH_NS / 2.0 &&
                cases[c].lead < target + LEAD_PITCH_NS / 2.0) begin
              found = 1;
            end
          end
          if (!found) missing++;
        end
        check(missing == 0, $sformatf("port %0d, step %0d ns: %0d of the 2 ns lead bins from -40 to 40 ns hold no case",
                                      source(i), delta, missing));
      end
    endtask

    static task write_cases();
      int fd = $fopen({out_folder, "/results.txt"}, "w");
      int failed = 0;
      int split = 0;
      int wrong_side = 0;
      if (fd == 0) begin
        check(0, "cannot open the results file");
        return;
      end
      foreach (cases[i]) begin
        real miss = cases[i].seen - cases[i].expected;
        if (!stamp_ok(cases[i])) failed++;
        if (cases[i].split) split++;
        if (cases[i].seen_valid && !cases[i].split &&
            (miss - real'(cases[i].delta) < 2.0 && miss - real'(cases[i].delta) > -2.0 ||
             miss + real'(cases[i].delta) < 2.0 && miss + real'(cases[i].delta) > -2.0)) begin
          wrong_side++;
        end
      end
      $fwrite(fd, "test-top-step_stamp: %0d frames, %0d stamps outside 0.84 ns of the rule, %0d of them on the wrong side of their step, %0d with the step within 0.84 ns of the SFD\n",
              cases.size(), failed, wrong_side, split);
      $fwrite(fd, "lead_ns is the step edge minus the SFD instant. expected_ns is local time at the SFD by the rule, and expected_alt_ns the other reading when the step lies within 0.84 ns of the SFD.\n");
      $fwrite(fd, "phase  port  step_ns  target_ns  lead_ns  sfd_sim_ns       expected_ns       expected_alt_ns   seen_ns           error_ns     stamp  egress_expected  egress_seen\n");
      foreach (cases[i]) begin
        stamp_case one = cases[i];
        $fwrite(fd, "%5d  %4d  %7d  %9.1f  %7.3f  %15.3f  %16.3f  %16s  %16s  %11s  %5s  %15s  %11s\n",
                one.phase, one.port, one.delta, one.target, one.lead, one.sfd, one.expected,
                one.split ? $sformatf("%.3f", one.expected_alt) : "-",
                one.seen_valid ? $sformatf("%.3f", one.seen) : "none",
                one.seen_valid ? $sformatf("%.3f", one.seen - one.expected) : "-",
                stamp_ok(one) ? "ok" : "FAIL", egress_text(one, 0), egress_text(one, 1));
      end
      $fclose(fd);
    endtask

    static task run();
      longint sizes[4] = '{SMALL_STEP_NS, -SMALL_STEP_NS, LARGE_STEP_NS, -LARGE_STEP_NS};
      int     sent_expected = 0;

      start_stamp();
      set_vl(HOST_VL_BASE, tt_entry(0, NUM_PORTS'(1) << HOST_PORT, 0, 0));
      set_vl(HOST_VL_BASE + 6, tt_entry(6, NUM_PORTS'(1) << HOST_PORT, 0, 0));
      host_start();

      // Phase 1: host stamps only, no schedule running
      foreach (sizes[i]) sweep(sizes[i]);

      // Phase 2: the egress judges each frame's age from its stamp
      configure_windows();
      calibrate(-LARGE_STEP_NS);
      calibrate(LARGE_STEP_NS);
      egress_cases();

      wait_done(200);
      host_collect();
      foreach (sizes[i]) check_sweep(sizes[i]);
      foreach (cases[i]) begin
        stamp_case one = cases[i];
        check(stamp_ok(one),
              $sformatf("port %0d, step %0d ns applied %.3f ns after the SFD: stamp %s ns, local time at the SFD %.3f ns%s",
                        one.port, one.delta, one.lead,
                        one.seen_valid ? $sformatf("%.3f", one.seen) : "missing", one.expected,
                        one.split ? $sformatf(" or %.3f ns", one.expected_alt) : ""));
        if (one.egress >= 0 && !one.split) begin
          check(one.sent_seen == !stale(one),
                $sformatf("port %0d, step %0d ns applied %.3f ns after the SFD: egress %0d %s the frame of window %.1f ns, %.1f ns after the stamp by the rule",
                          one.port, one.delta, one.lead, one.egress,
                          one.sent_seen ? "sent" : "did not send", one.window,
                          one.window - one.expected));
          if (!stale(one)) sent_expected++;
        end
      end
      write_cases();
      check_dispatch(sent_expected);
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_stamp_test(string name, output bit found);
    found = 1;
    case (name)
      "step_stamp": step_stamp_test::run();
      default:      found = 0;
    endcase
  endtask
