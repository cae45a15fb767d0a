// ============================================================================
// nk_tb_step_tests.svh : clock steps under load and untimed look-ahead
// ============================================================================

  // ==========================================================================
  // Clock steps against windows
  // ==========================================================================

  // The schedules and traffic of the dispatch target without acceptance
  // windows, fed one window at a time a few us ahead so that the feed follows
  // local time across each step. Steps of a few ns and of tens of us, forward
  // and back, are written at random instants. The model skips every window
  // whose start a forward step passes, keeps its frame for the VL's next
  // window and drops it there when it is over a cycle old.
  class step_load_test extends dispatch_test;

    localparam int  TT_LIMIT     = 4;
    localparam real FEED_AHEAD   = 12000.0;
    localparam int  STEP_WAIT_US = 400;

    static bit      running;
    static int      steps_requested;
    static int      steps_replaced;
    static int      tt_fed;
    static real     step_applied_ns[$];
    static realtime step_delay[$];
    static realtime step_seen_at[$];

    static task configure_steps();
      for (int q = 0; q < NUM_NET_PORTS; q++) begin
        int source = partner(q);
        for (int i = 0; i < windows_of(q); i++) begin
          set_vl(tt_vl(q, i), tt_entry(source, NUM_PORTS'(1) << q, 0, 0, TT_LIMIT));
          write_entry(q, 1, i, window_offset(q, i), window_length(q), tt_vl(q, i));
        end
        set_bank(q, 1, CYCLE_NS, windows_of(q));
        set_port(q, PREG_BACKLOG_BE, 32'd256);
        ref_model.backlog_uncertain[q] = 1'b1;
      end
      for (int p = 0; p < 6; p++) begin
        set_vlan(FLOOD_VID + p, flood_mask(p) | (NUM_PORTS'(1) << p));
        set_vl(rc_vl(p), rc_entry(p, rc_mask(p), p % 8, 0, 0));
      end
      ref_model.quota_uncertain[QCLASS_BE] = 1'b1;
      set_free_run(1'b1);
    endtask

    static task send_sim(nk_frame frame, realtime at);
      frame.t_start = at - cable_delay_ns[frame.in_port] * 1ns;
      send_mbx[frame.in_port].put(frame);
    endtask

    // RC and BE on the ingress wire from cursor up to limit
    static task fill_to(int port, ref realtime cursor, input realtime limit);
      nk_frame frame;
      if (cursor < $realtime) cursor = $realtime;
      forever begin
        frame = background(port, (limit - cursor) / 1ns - 30.0);
        if (frame == null) break;
        send_sim(frame, cursor);
        cursor += rx_wire(port, frame.len()) * 1ns;
      end
    endtask

    // Each TT frame reaches its ingress TT_LEAD_NS ahead of its window in the
    // local time of the moment it is fed, and RC and BE fill the ingress wire
    // in between, kept in simulation time so that a step leaves no hole
    static task feed_live(int port);
      int      target = partner(port);
      realtime cursor = $realtime + 1us;
      real     last_fed = sm.local_now;
      while (running) begin
        real cycle_start;
        real window = 1.0e18;
        int  index = -1;
        void'(sm.ports[target].cycle_of(sm.local_now, cycle_start));
        for (int k = 0; k < 8 && index < 0; k++) begin
          for (int i = 0; i < windows_of(target); i++) begin
            real t = cycle_start + real'(k) * real'(CYCLE_NS) + real'(window_offset(target, i));
            if (t > last_fed && t - TT_LEAD_NS > sm.local_now + 200.0) begin
              window = t;
              index = i;
              break;
            end
          end
        end
        if (index < 0) begin
          fill_to(port, cursor, $realtime + FEED_AHEAD * 1ns);
          #(1us);
          continue;
        end

        // Only RC and BE while the window is far ahead, after a backward step
        while (running && sm.sim_at(window - TT_LEAD_NS) > $realtime + FEED_AHEAD * 1ns) begin
          fill_to(port, cursor, $realtime + FEED_AHEAD * 1ns);
          #(1us);
        end
        if (!running) break;
        begin
          realtime send = sm.sim_at(window - TT_LEAD_NS);
          int      len = tt_len(target);
          nk_frame frame;
          fill_to(port, cursor, send);
          frame = make_frame(port, critical_da(tt_vl(target, index)), len);
          if (send < cursor) send = cursor;
          send_sim(frame, send);
          tt_fed++;
          cursor   = send + rx_wire(port, len) * 1ns;
          last_fed = window;
        end
      end
    endtask

    static task request_step(longint delta);
      wr(REG_STEP_LO, delta[31:0]);
      wr(REG_STEP_HI, delta[63:32]);
      steps_requested++;
    endtask

    // Waits for a requested step to be applied: STEP_PENDING clears, STEP_COUNT
    // goes up by one and local time jumps once by the amount last requested
    static task wait_applied(longint delta, int unsigned steps_before, logic [31:0] count_before,
                             realtime asked);
      logic [31:0] status;
      logic [31:0] count;
      realtime     limit = $realtime + STEP_WAIT_US * 1us;
      do begin
        int unsigned seen;
        #(500ns);
        seen = sm.steps_seen;
        rd(REG_TIME_STATUS, status);
        if (status[0]) begin
          check(seen == steps_before, "local time does not jump while STEP_PENDING is set");
        end
      end while (status[0] && $realtime < limit);
      check(!status[0], $sformatf("step of %0d ns applied within %0d us of its request", delta,
                                  STEP_WAIT_US));
      rd(REG_STEP_COUNT, count);
      check(count == count_before + 1, $sformatf("STEP_COUNT %0d after a step, %0d before", count,
                                                 count_before));
      check(sm.steps_seen == steps_before + 1,
            $sformatf("%0d jumps of local time for one step", sm.steps_seen - steps_before));
      check(sm.last_step_ns > real'(delta) - 0.01 && sm.last_step_ns < real'(delta) + 0.01,
            $sformatf("local time jumped by %.3f ns for a step of %0d ns", sm.last_step_ns, delta));
      step_applied_ns.push_back(real'(delta));
      step_delay.push_back($realtime - asked);
      step_seen_at.push_back($realtime);
      check_cycles(delta);
    endtask

    // Once the catch-up has ended, every port is in the cycle that the model
    // gives: the one holding the new local time after a forward step, and
    // the same as before after a backward one. A read near a boundary may
    // see the cycle on either side of it.
    static task check_cycles(longint delta);
      #(2us);
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        nk_sched_port sched = sm.ports[p];
        longint       start_before = longint'(sched.current_start);
        longint       count_before = sched.current_count;
        logic [31:0]  count;
        logic [31:0]  start_lo;
        logic [31:0]  start_hi;
        longint       start_after;
        longint       count_after;
        longint       start_seen;
        rd(sched_reg(p, SREG_CYCLE_COUNT), count);
        rd(sched_reg(p, SREG_CYCLE_START_LO), start_lo);
        rd(sched_reg(p, SREG_CYCLE_START_HI), start_hi);
        start_after = longint'(sched.current_start);
        count_after = sched.current_count;
        start_seen  = longint'({start_hi, start_lo});
        check(sched.current_known && (start_seen == start_before || start_seen == start_after),
              $sformatf("port %0d: CYCLE_START %0d after a step of %0d ns to local time %.1f, model %0d",
                        p, start_seen, delta, sm.local_now, start_after));
        check(count == 32'(count_before) || count == 32'(count_after),
              $sformatf("port %0d: CYCLE_COUNT %0d after a step of %0d ns, model %0d", p, count,
                        delta, count_after));
      end
    endtask

    // Local time inside the free part of every port's cycle, where the wires
    // carry RC and BE
    static task wait_free_part();
      real cycle_start;
      forever begin
        real position;
        void'(sm.ports[0].cycle_of(sm.local_now, cycle_start));
        position = sm.local_now - cycle_start;
        if (position > 600.0 && position < 2400.0) break;
        #(200ns);
      end
    endtask

    // A window of every port fired after simulation time instant. Local
    // times cannot be compared here, because a backward step repeats them.
    static task wait_window_after(realtime instant);
      realtime limit = $realtime + 100us;
      forever begin
        bit every = 1'b1;
        for (int p = 0; p < NUM_NET_PORTS; p++) begin
          nk_sched_port sched = sm.ports[p];
          if (sched.past.size() == 0 || sched.past[$].t_start <= instant) every = 1'b0;
        end
        if (every || $realtime > limit) break;
        #(500ns);
      end
      check($realtime <= limit, "a window on every port within 100 us of the last step");
    endtask

    static function bit gmii_tx_active(int port);
      return (port == 6) ? nk_tb_top.g_phy[6].g_gmii.u_phy.tx_active :
                           nk_tb_top.g_phy[7].g_gmii.u_phy.tx_active;
    endfunction

    static function realtime gmii_tx_began(int port);
      return (port == 6) ? nk_tb_top.g_phy[6].g_gmii.u_phy.tx_start :
                           nk_tb_top.g_phy[7].g_gmii.u_phy.tx_start;
    endfunction

    // A frame that began on GMII port 6 or 7 less than 100 ns ago, so that
    // at least 470 ns of it are left
    static task wait_gmii_start(output int port, output realtime began);
      realtime limit = $realtime + 50us;
      port = -1;
      while (port < 0 && $realtime < limit) begin
        for (int p = 6; p < 8; p++) begin
          if (port < 0 && gmii_tx_active(p) && $realtime - gmii_tx_began(p) < 100ns) port = p;
        end
        if (port < 0) #(8ns);
      end
      check(port >= 0, "a frame starts on a GMII wire within 50 us");
      if (port < 0) port = 6;
      began = gmii_tx_began(port);
    endtask

    static task run();
      longint      start_ns;
      logic [31:0] status;
      logic [31:0] count;
      longint      sizes[$];
      int          order[$];

      overload   = 1'b0;
      rc_percent = 20;
      start_sched();
      sm.step_seen_ns = 0.5;
      configure_steps();
      start_ns = start_after(20000.0);
      for (int q = 0; q < NUM_NET_PORTS; q++) enable_sched(q, start_ns);
      rd(REG_STEP_COUNT, count);
      check(count == 0, $sformatf("STEP_COUNT %0d before any step", count));
      rd(REG_TIME_STATUS, status);
      check(!status[0], "STEP_PENDING clear before any step");

      running = 1'b1;
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        fork
          automatic int port = p;
          feed_live(port);
        join_none
      end
      wait_local(real'(start_ns) + 30000.0);

      // Four of each kind, in an order and at instants drawn from the seed.
      // Each size is used once each way, so local time ends where it would
      // have been, and fault and counter times stay comparable.
      for (int i = 0; i < 4; i++) begin
        longint short_step = longint'($urandom_range(1, 9));
        longint long_step = longint'($urandom_range(12000, 45000));
        sizes.push_back(short_step);
        sizes.push_back(-short_step);
        sizes.push_back(long_step);
        sizes.push_back(-long_step);
      end
      for (int i = 0; i < sizes.size(); i++) order.push_back(i);
      order.shuffle();
      foreach (order[n]) begin
        longint      delta = sizes[order[n]];
        int unsigned seen = sm.steps_seen;
        realtime     asked;
        #($urandom_range(3000, 25000) * 1ns);
        rd(REG_STEP_COUNT, count);
        asked = $realtime;
        request_step(delta);
        wait_applied(delta, seen, count, asked);
      end

      // A request that replaces one still waiting. Untimed traffic is held
      // after a step until the schedule shows its next window, so the test
      // first waits for a window on every port. The first request is then
      // written just after a frame starts on a GMII wire, which holds a
      // forward step of 20 us for at least the rest of that frame, far longer
      // than the three accesses up to the second request.
      begin
        int unsigned seen;
        realtime     asked;
        int          held;
        realtime     began;
        wait_window_after(step_seen_at[$]);
        wait_free_part();
        wait_gmii_start(held, began);
        seen = sm.steps_seen;
        rd(REG_STEP_COUNT, count);
        asked = $realtime;
        request_step(64'sd20000);
        rd(REG_TIME_STATUS, status);
        check(status[0], "STEP_PENDING set while a forward step waits for busy wires");
        request_step(64'sd15000);
        check(gmii_tx_active(held) && gmii_tx_began(held) == began,
              $sformatf("port %0d: the frame on the wire at the first request is still there at the second (%.1f ns later)",
                        held, ($realtime - asked) / 1ns));
        check(sm.steps_seen == seen, "no step applied before the replacing request");
        steps_replaced++;
        wait_applied(64'sd15000, seen, count, asked);
        #(10us);
        seen = sm.steps_seen;
        rd(REG_STEP_COUNT, count);
        asked = $realtime;
        request_step(-64'sd15000);
        wait_applied(-64'sd15000, seen, count, asked);
      end

      // Traffic stops, and every frame left must come out as the model says
      #(30us);
      running = 1'b0;
      wait_done(400);
      wait_idle();
      check_dispatch(1000);
      write_results($sformatf("test-top-step_load: %0d steps requested, %0d applied, %0d replaced while waiting",
                              steps_requested, step_applied_ns.size(), steps_replaced));
      write_steps();
    endtask

    static task write_steps();
      int fd = $fopen({out_folder, "/results.txt"}, "a");
      $fwrite(fd, "TT frames fed %0d, windows skipped by forward steps %0d\n", tt_fed,
              sm.windows_skipped);
      $fwrite(fd, "TT drops at the egress per port (late):");
      for (int p = 0; p < NUM_NET_PORTS; p++) $fwrite(fd, " %0d", ref_model.cnt[p][CNT_DROP_TT_LATE]);
      $fwrite(fd, "\nstep_ns  wait_us\n");
      foreach (step_applied_ns[i]) begin
        $fwrite(fd, "%9.0f  %7.3f\n", step_applied_ns[i], step_delay[i] / 1us);
      end
      $fclose(fd);
    endtask

  endclass

  // ==========================================================================
  // Step sizes on an idle chip
  // ==========================================================================

  // Host steps whose low 16 ns bits are all ones, beside their neighbours,
  // each checked against the move of local time from the monotonic count.
  // Reading both counters takes some tens of ns, which the tolerance covers.
  // The forward steps come first so that local time never goes below zero.
  class step_sizes_test extends bench;

    localparam longint TOLERANCE_NS = 200;

    static task offset_from_mono(output longint offset);
      logic [31:0] low;
      logic [31:0] high;
      longint      mono;
      rd(REG_MONO_NS_LO, low);
      rd(REG_MONO_NS_HI, high);
      mono = {high, low};
      rd(REG_TIME_NS_LO, low);
      rd(REG_TIME_NS_HI, high);
      offset = longint'({high, low}) - mono;
    endtask

    static task run();
      longint      sizes[$] = '{65535, 65536, 262144, 64'sh0000_0000_FFFF_FFFF,
                                64'sh0000_0001_0000_0000, 16, -1, -2, 1, -16, -65535, -65536,
                                -65537, -131071, -64'sh0000_0001_0000_0000,
                                -64'sh0000_0001_0000_0001};
      logic [31:0] status;
      logic [31:0] count;

      start();
      foreach (sizes[i]) begin
        longint offset_before;
        longint offset_after;
        longint moved;
        int     polls = 0;

        offset_from_mono(offset_before);
        wr(REG_STEP_LO, sizes[i][31:0]);
        wr(REG_STEP_HI, sizes[i][63:32]);
        do begin
          rd(REG_TIME_STATUS, status);
          polls++;
        end while (status[0] && polls < 100);
        check(!status[0], $sformatf("step of %0d ns applied", sizes[i]));
        rd(REG_STEP_COUNT, count);
        check(count == 32'(i + 1), $sformatf("STEP_COUNT %0d after %0d steps", count, i + 1));

        offset_from_mono(offset_after);
        moved = offset_after - offset_before;
        check(moved > sizes[i] - TOLERANCE_NS && moved < sizes[i] + TOLERANCE_NS,
              $sformatf("step of %0d ns (0x%016h) moved local time by %0d ns", sizes[i], sizes[i],
                        moved));
        #(2us);
      end
    endtask

  endclass

  // ==========================================================================
  // Untimed look-ahead
  // ==========================================================================

  // 9,216-byte BE frames keep XGMII port 1 and GMII port 7 busy, and short RC
  // frames from ports 0 and 6 reach them while a BE frame is on its wire, at a
  // chosen time before its wire-free instant F. The order model predicts
  // from T_RC and the line rate whether each RC frame goes before the next BE
  // frame or behind it. A frame is at the head of its queue no earlier than the end
  // of its reception, and the test takes it to be there at most COMMIT_NS
  // later, far beyond the store-and-forward pipeline of a 128-byte frame.
  class lookahead_test extends bench;

    localparam real COMMIT_NS = 1500.0;
    localparam int  BE_LEN    = 9216;
    localparam int  RC_VL_1G  = 'h140;

    static int      trials[NUM_NET_PORTS];
    static int      checked[NUM_NET_PORTS][3];
    static real     worst_latency[NUM_NET_PORTS][3];
    static real     worst_excess[NUM_NET_PORTS][3];
    static bit      feeding;
    static int unsigned serial;

    static function bit gmii(int port);
      return ((int'(PORT_GMII) >> port) & 1) != 0;
    endfunction

    static function real ns_per_byte(int port);
      return gmii(port) ? 8.0 : 0.8;
    endfunction

    static function real port_clock(int port);
      return gmii(port) ? 8.0 : 6.4;
    endfunction

    static function real rx_time(int port, int len);
      return real'(8 + len) * ns_per_byte(port);
    endfunction

    static function nk_frame frame_of(int in_port, logic [47:0] da, int len);
      nk_frame     frame = new();
      logic [47:0] sa = station(in_port, 4);
      logic [31:0] number = 32'h0030_0000 + serial++;
      frame.id      = int'(number);
      frame.in_port = in_port;
      for (int i = 0; i < 6; i++) frame.data.push_back(da[47-8*i-:8]);
      for (int i = 0; i < 6; i++) frame.data.push_back(sa[47-8*i-:8]);
      frame.data.push_back(8'h88);
      frame.data.push_back(8'hB6);
      for (int i = 0; i < 4; i++) frame.data.push_back(number[31-8*i-:8]);
      while (frame.data.size() < len - FCS_BYTES) frame.data.push_back(8'(frame.data.size() ^ number));
      return frame;
    endfunction

    // BE frames from two ports, one after the other on each ingress wire
    static task feed_be(int port, int egress, real every_ns);
      while (feeding) begin
        nk_frame frame = frame_of(port, station(egress, 1), BE_LEN);
        frame.t_start = $realtime;
        send_mbx[port].put(frame);
        #(every_ns * 1ns);
      end
    endtask

    static function bit tx_busy(int port);
      case (port)
        1: return nk_tb_top.g_phy[1].g_xgmii.u_phy.tx_active;
        7: return nk_tb_top.g_phy[7].g_gmii.u_phy.tx_active;
        default: return 0;
      endcase
    endfunction

    static function realtime tx_began(int port);
      case (port)
        1: return nk_tb_top.g_phy[1].g_xgmii.u_phy.tx_start;
        7: return nk_tb_top.g_phy[7].g_gmii.u_phy.tx_start;
        default: return 0;
      endcase
    endfunction

    static function int tx_count(int port);
      case (port)
        1: return nk_tb_top.g_phy[1].g_xgmii.u_phy.tx_bytes.size();
        7: return nk_tb_top.g_phy[7].g_gmii.u_phy.tx_bytes.size();
        default: return 0;
      endcase
    endfunction

    // One RC frame placed lead_ns before the end of the BE frame now on the
    // wire, and its outcome checked once the frames after it are out
    static function logic [47:0] critical(int vl);
      return {CT_MARKER, 4'h0, 12'(vl)};
    endfunction

    static task trial(int ingress, int egress, int vl, real lead_ns);
      realtime   began;
      realtime   free_at;
      realtime   limit = $realtime + 400us;
      int        index;
      int        len = $urandom_range(64, 128);
      nk_frame   frame;
      nk_ahead_e expected;
      int        kind;

      // A long frame that has started on the wire
      forever begin
        while (tx_busy(egress) && $realtime < limit) #(5ns);
        while (!tx_busy(egress) && $realtime < limit) #(1ns);
        #(300.0 * ns_per_byte(egress) * 1ns);
        if (tx_busy(egress) && tx_count(egress) > 200) break;
        if ($realtime >= limit) break;
      end
      check($realtime < limit, $sformatf("port %0d keeps sending 9,216-byte BE frames", egress));
      if ($realtime >= limit) return;
      began   = tx_began(egress);
      index   = scoreboard.received[egress];
      free_at = began + real'(8 + BE_LEN + 12) * ns_per_byte(egress) * 1ns;

      frame = frame_of(ingress, critical(vl), len);
      frame.t_start = free_at - (lead_ns + rx_time(ingress, len) + cable_delay_ns[ingress]) * 1ns;
      if (frame.t_start < $realtime) frame.t_start = $realtime;
      send_mbx[ingress].put(frame);
      while ((frame.t_end == 0 || frame.t_end < frame.t_start) && $realtime < limit) #(10ns);

      // Its outcome once two more frames have left
      expected = ahead_order(gmii(egress), frame.t_end / 1ns, frame.t_end / 1ns + COMMIT_NS,
                             (free_at / 1ns) - 12.0 * ns_per_byte(egress));
      kind = int'(expected);
      while (scoreboard.received[egress] < index + 3 && $realtime < limit + 400us) #(100ns);
      trials[egress]++;
      begin
        int      at = -1;
        realtime first;
        real     latency;
        real     bound;
        for (int i = index; i < scoreboard.sent_log[egress].size(); i++) begin
          if (scoreboard.sent_log[egress][i] == frame) at = i;
        end
        check(at >= 0, $sformatf("port %0d: RC frame %0d sent", egress, frame.id));
        if (at < 0) return;
        first   = scoreboard.sent_start[egress][at];
        latency = (first - frame.t_end) / 1ns;

        // The frame before it ends its wire time at most a port clock and
        // the largest gap before the RC frame starts
        bound = (free_at - frame.t_end) / 1ns + 15.0 * ns_per_byte(egress) +
                2.0 * port_clock(egress);
        if (at == index + 2) bound += real'(8 + BE_LEN + 15) * ns_per_byte(egress);
        case (expected)
          AHEAD_BEFORE: check(at == index + 1,
                              $sformatf("port %0d: RC frame %0d at the head %.0f ns before F goes before the next BE frame (position %0d after the BE frame on the wire)",
                                        egress, frame.id, (free_at - frame.t_end) / 1ns, at - index));
          AHEAD_BEHIND: check(at == index + 2 && scoreboard.sent_log[egress][index + 1].cls == CLASS_BE,
                              $sformatf("port %0d: RC frame %0d at the head %.0f ns before F goes behind the next BE frame (position %0d)",
                                        egress, frame.id, (free_at - frame.t_end) / 1ns, at - index));
          default:      check(at == index + 1 || at == index + 2,
                              $sformatf("port %0d: RC frame %0d goes before or behind the next BE frame (position %0d)",
                                        egress, frame.id, at - index));
        endcase
        check(latency <= bound, $sformatf("port %0d: RC frame %0d latency %.1f ns, bound %.1f ns",
                                          egress, frame.id, latency, bound));
        checked[egress][kind]++;
        if (latency > worst_latency[egress][kind]) worst_latency[egress][kind] = latency;
        if (latency - bound > worst_excess[egress][kind] || checked[egress][kind] == 1) begin
          worst_excess[egress][kind] = latency - bound;
        end
      end
    endtask

    // Leads before F for a frame before, either side of, and behind the
    // next BE frame
    static task trials_on(int ingress, int egress, int vl, int count);
      real leads[3];
      leads = gmii(egress) ? '{6000.0, 2500.0, -60.0} : '{2500.0, 220.0, -60.0};
      for (int i = 0; i < count; i++) begin
        trial(ingress, egress, vl, leads[i % 3] + real'($urandom_range(0, 20)));
      end
    endtask

    static task run();
      int fd;
      string kinds[3] = '{"before", "behind", "either"};
      start();
      configure_standard();
      set_vl(rc_vl(0), rc_entry(0, NUM_PORTS'(1) << 1, 0, 0, 0));
      set_vl(RC_VL_1G, rc_entry(6, NUM_PORTS'(1) << 7, 1, 0, 0));
      set_port(1, PREG_BACKLOG_BE, 32'd1024);
      set_port(7, PREG_BACKLOG_BE, 32'd1024);
      ref_model.backlog_uncertain[1] = 1'b1;
      ref_model.backlog_uncertain[7] = 1'b1;
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        trials[p] = 0;
        for (int k = 0; k < 3; k++) begin
          checked[p][k]       = 0;
          worst_latency[p][k] = 0.0;
          worst_excess[p][k]  = 0.0;
        end
      end

      feeding = 1'b1;
      fork
        feed_be(2, 1, rx_time(2, BE_LEN) + 9.6);
        feed_be(3, 1, rx_time(3, BE_LEN) + 9.6);
        feed_be(4, 7, 40000.0);
        feed_be(5, 7, 40000.0);
      join_none
      #(20us);
      fork
        trials_on(0, 1, rc_vl(0), 30);
        trials_on(6, 7, RC_VL_1G, 6);
      join
      feeding = 1'b0;
      wait_done(900);

      // The BE backlogs of ports 1 and 7 still leave, and the counters are
      // read only once the buffer is empty and both wires are idle
      begin
        realtime     limit = $realtime + 1500us;
        logic [31:0] used_be;
        logic [31:0] free;
        do begin
          #(5us);
          rd(REG_USED_BE, used_be);
          rd(REG_FREE_CELLS, free);
        end while ((used_be != 0 || free != 32'(NUM_CELLS) || tx_busy(1) || tx_busy(7)) &&
                   $realtime < limit);
        check(used_be == 0 && free == 32'(NUM_CELLS),
              $sformatf("buffer empty within 1,500 us of the last trial (USED_BE %0d, FREE_CELLS %0d)",
                        used_be, free));
        #(20us);
      end

      fd = $fopen({out_folder, "/results.txt"}, "w");
      $fwrite(fd, "RC frames behind 9,216-byte BE frames, D_AHEAD %.0f ns and T_RC %.0f ns on XGMII, %.0f ns and %.0f ns on GMII\n",
              D_AHEAD_XGMII_NS, T_RC_XGMII_NS, D_AHEAD_GMII_NS, T_RC_GMII_NS);
      $fwrite(fd, "port  order   frames  worst_latency_ns  worst_against_bound_ns\n");
      foreach (kinds[k]) begin
        for (int p = 0; p < NUM_NET_PORTS; p++) begin
          if (p != 1 && p != 7) continue;
          $fwrite(fd, "%4d  %-6s  %6d  %16.1f  %22.1f\n", p, kinds[k], checked[p][k],
                  worst_latency[p][k], worst_excess[p][k]);
        end
      end
      $fclose(fd);
      check(checked[1][0] >= 8 && checked[1][1] >= 8 && checked[7][0] >= 2 && checked[7][1] >= 2,
            $sformatf("frames before and behind checked on both ports (%0d/%0d on port 1, %0d/%0d on port 7)",
                      checked[1][0], checked[1][1], checked[7][0], checked[7][1]));
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_step_test(string name, output bit found);
    found = 1;
    case (name)
      "step_load": step_load_test::run();
      "lookahead": lookahead_test::run();
      "step_sizes": step_sizes_test::run();
      default:     found = 0;
    endcase
  endtask
