// ============================================================================
// nk_tb_reset_tests.svh : port resets and late port clocks
// ============================================================================

  // ==========================================================================
  // Port resets between core clock edges
  // ==========================================================================

  // One port reset at a time, with its instants and what the pins showed
  class reset_event;
    int      port;
    bit      tx;
    realtime assert_at;
    realtime release_at;
    real     assert_ps;
    real     release_ps;
    real     hold_ns;
    realtime lossy_from;
    realtime lossy_to;
    bit      sending;
    int      aborted;
    int      marked;
    int      busy_columns;
    real     link_up_ns;
    int      cut_frames;
  endclass

  // Every port carries BE, RC and TT both ways. The receive reset of each
  // port and the transmit reset of each port are asserted one at a time in
  // mid-traffic, each in the second half of its own port cycle and at a drawn
  // offset from the nearest rising core edge (within 5 ps of it in a third of
  // the draws, on it in a tenth), held for a drawn time and released the same
  // way. Frames that a receive reset overlaps are sorted afterwards by the
  // sampling edges of their start and end, as sections 4.1 and 12.2 of the
  // Interface Specification give their outcome.
  class reset_phase_test extends sched_bench;

    localparam longint CYCLE_NS         = 10000;
    localparam int     CYCLES           = 24;
    localparam real    TT_LEAD_NS       = 4200.0;
    localparam real    LOAD             = 0.8;
    localparam real    CORE_NS          = 1000.0 / 600.0;

    // A frame that ended this long before a receive reset has left the
    // crossing, so it must be forwarded
    localparam real    CROSSING_NS      = 1000.0;

    // Frames ending this long after a receive reset ends are past every
    // start that fell inside it
    localparam real    LOSSY_AFTER_NS   = 6000.0;

    // The model's link state follows a release this far ahead, so that a
    // frame committed around the link coming up may go either way
    localparam real    LINK_AHEAD_NS    = 2500.0;
    localparam real    LINK_UP_BOUND_NS = 3000.0;
    localparam real    RESUME_BOUND_NS  = 30000.0;

    static reset_event events[$];
    static nk_frame    fed[NUM_NET_PORTS][$];
    static realtime    core_edge;

    // Outcome classes of the frames that a receive reset overlaps
    static int unsigned sorted[6];

    static function int tt_vl(int port);
      return 'h300 + port;
    endfunction

    static function longint window_offset(int port);
      return 600 + longint'(port) * 1150;
    endfunction

    static function longint window_length(int port);
      return gmii(port) ? 1000 : 200;
    endfunction

    static function real period_ns(int port);
      return gmii(port) ? 8.0 : 6.4;
    endfunction

    // ========================================================================
    // Pins
    // ========================================================================

    static function bit tx_active(int port);
      case (port)
        0: return nk_tb_top.g_phy[0].g_xgmii.u_phy.tx_active;
        1: return nk_tb_top.g_phy[1].g_xgmii.u_phy.tx_active;
        2: return nk_tb_top.g_phy[2].g_xgmii.u_phy.tx_active;
        3: return nk_tb_top.g_phy[3].g_xgmii.u_phy.tx_active;
        4: return nk_tb_top.g_phy[4].g_xgmii.u_phy.tx_active;
        5: return nk_tb_top.g_phy[5].g_xgmii.u_phy.tx_active;
        6: return nk_tb_top.g_phy[6].g_gmii.u_phy.tx_active;
        default: return nk_tb_top.g_phy[7].g_gmii.u_phy.tx_active;
      endcase
    endfunction

    static function bit tx_idle(int port);
      if (gmii(port)) return !nk_tb_top.gmii_tx_en[port] && !nk_tb_top.gmii_tx_er[port];
      return nk_tb_top.xgmii_txd[port] == {8{8'h07}} && nk_tb_top.xgmii_txc[port] == 8'hFF;
    endfunction

    static function bit rx_in_frame(int port);
      return frames_taken[port] != frames_sent[port];
    endfunction

    // ========================================================================
    // Configuration and traffic
    // ========================================================================

    // One TT window per cycle on every port, fed by its partner
    static task configure();
      for (int q = 0; q < NUM_NET_PORTS; q++) begin
        set_vl(tt_vl(q), tt_entry(partner(q), NUM_PORTS'(1) << q, 0, 0, 3));
        write_entry(q, 1, 0, window_offset(q), window_length(q), tt_vl(q));
        set_bank(q, 1, CYCLE_NS, 1);
      end
      set_free_run(1'b1);
    endtask

    static function int background_len(int port, real room);
      int longest = gmii(port) ? 600 : 1518;
      int fits = gmii(port) ? int'($floor(room / 8.0)) - 21 : int'($floor(room / 0.8)) - 32;
      if (fits < longest) longest = fits;
      if (longest < 64) return 0;
      if ($urandom_range(0, 2) == 0) return $urandom_range(64, longest);
      return $urandom_range(64, (longest < 200) ? longest : 200);
    endfunction

    // Ingress timeline of one port at LOAD of its line rate: BE and RC to
    // its partner, and the TT frame of the partner's window 4.2 us ahead
    static task feed(int port, longint start_ns);
      int  target = partner(port);
      real cursor = real'(start_ns) + 100.0;
      for (int k = 0; k < CYCLES; k++) begin
        real send = real'(start_ns + longint'(k) * CYCLE_NS + window_offset(target)) - TT_LEAD_NS;
        int  len = gmii(target) ? $urandom_range(64, 90) : $urandom_range(64, 128);
        forever begin
          int      size = background_len(port, (send - 30.0 - cursor) * LOAD);
          nk_frame frame;
          if (size == 0) break;
          frame = make_frame(port, ($urandom_range(0, 4) == 0) ? critical_da(rc_vl(port)) :
                                                                 station(target, 1), size);
          send_local(frame, cursor);
          fed[port].push_back(frame);
          cursor += rx_wire(port, size) / LOAD;
        end
        if (send > cursor) cursor = send;
        fed[port].push_back(make_frame(port, critical_da(tt_vl(target)), len));
        send_local(fed[port][$], cursor);
        cursor += rx_wire(port, len);
      end
    endtask

    // ========================================================================
    // Placement between core edges
    // ========================================================================

    // Offset from the nearest rising core edge, in ps
    static function int draw_offset_ps();
      int pick = $urandom_range(0, 9);
      if (pick == 0) return 0;
      if (pick < 4) return $urandom_range(0, 10) - 5;
      return $urandom_range(0, 1666) - 833;
    endfunction

    static function real draw_hold_ns(int port);
      int pick = $urandom_range(0, 2);
      int cycles = (pick == 0) ? $urandom_range(1, 4) :
                   (pick == 1) ? $urandom_range(10, 150) : $urandom_range(500, 1000);
      return real'(cycles) * period_ns(port);
    endfunction

    static function real magnitude(real value);
      return (value < 0.0) ? -value : value;
    endfunction

    static function real core_offset_ps(realtime instant);
      real t = instant / 1ns;
      real nearest = CORE_NS * ($floor(t / CORE_NS - 0.5 + 0.5) + 0.5);
      return (t - nearest) * 1000.0;
    endfunction

    // Returns at offset_ps from a rising core edge, in the second half of a
    // cycle of the port's own clock, where the port's flops neither sample
    // nor launch
    static task place(int port, bit tx, int offset_ps);
      realtime edge_at;
      realtime target;
      real     period = period_ns(port);
      if (tx) nk_tb_top.wait_tx_edge(port, 1'b1);
      else nk_tb_top.wait_rx_edge(port, 1'b1);
      edge_at = $realtime;
      target  = core_edge;
      while (target + offset_ps * 1ps < edge_at + 0.55 * period * 1ns) target += CORE_NS * 1ns;
      check(target + offset_ps * 1ps <= edge_at + 0.95 * period * 1ns,
            $sformatf("port %0d reset instant inside the second half of its cycle", port));
      if (offset_ps == 0) begin
        #(target - $realtime - 0.2ns);
        @(posedge nk_tb_top.core_clk);
      end else begin
        #(target + offset_ps * 1ps - $realtime);
      end
    endtask

    static task set_reset(int port, bit tx, bit value);
      if (tx) nk_tb_top.tx_rst_n[port] = value;
      else nk_tb_top.rx_rst_n[port] = value;
    endtask

    // ========================================================================
    // One reset
    // ========================================================================

    static task watch_idle(reset_event event_);
      while (nk_tb_top.tx_rst_n[event_.port] == 1'b0) begin
        nk_tb_top.wait_tx_edge(event_.port, 1'b0);
        if (nk_tb_top.tx_rst_n[event_.port] == 1'b0 && !tx_idle(event_.port)) event_.busy_columns++;
      end
    endtask

    static task one_reset(int port, bit tx);
      reset_event  event_ = new();
      realtime     limit;
      realtime     model_up;
      logic [31:0] status;
      int unsigned aborted_before;
      int unsigned marked_before;
      int unsigned received_before;
      string       what = $sformatf("%s reset of port %0d", tx ? "transmit" : "receive", port);

      event_.port    = port;
      event_.tx      = tx;
      event_.hold_ns = draw_hold_ns(port);

      // Mid-traffic: a frame on the receive pins, or one being sent
      if (!tx) begin
        rx_lossy[port]    = 1'b1;
        event_.lossy_from = $realtime;
        #((CROSSING_NS + real'($urandom_range(0, 1500))) * 1ns);
      end else begin
        #(real'($urandom_range(0, 1500)) * 1ns);
      end
      limit = $realtime + 40us;
      if (tx) begin
        while (!tx_active(port) && $realtime < limit) #(5ns);
        #(real'($urandom_range(0, 120)) * 1ns);
      end else begin
        // At a drawn point of the frame the PHY has just taken, which starts
        // on the pins within a column and is sampled 10 ns later at most
        int unsigned taken = frames_taken[port];
        real         span;
        while (frames_taken[port] == taken && $realtime < limit) #(1ns);
        span = real'(fed[port][frames_taken[port] - 1].len() + 8) * period_ns(port) /
               (gmii(port) ? 1.0 : 8.0);
        #(real'($urandom_range(10, int'(span) - 20)) * 1ns);
      end
      check($realtime < limit, $sformatf("%s starts in mid-traffic", what));

      // Assertion
      progress($sformatf("%s: in mid-traffic", what));
      place(port, tx, draw_offset_ps());
      set_reset(port, tx, 1'b0);
      event_.assert_at = $realtime;
      event_.assert_ps = core_offset_ps($realtime);
      event_.sending   = tx_active(port);
      if (tx) tx_cut_ok[port] = 1'b1;
      aborted_before  = scoreboard.aborted[port];
      marked_before   = error_marked[port];
      ref_model.set_link(port, 1'b0, $realtime);
      scoreboard.link_down(port);
      sm.link_down(port);
      if (tx) begin
        fork
          watch_idle(event_);
        join_none
      end

      // Hold, with the link state read once in a long hold
      model_up = event_.assert_at + (event_.hold_ns - LINK_AHEAD_NS) * 1ns;
      if (event_.hold_ns > LINK_AHEAD_NS + 1000.0) begin
        #(500ns);
        rd(REG_LINK_STATUS, status);
        check(!status[port], $sformatf("%s: LINK_STATUS bit clear during the reset", what));
      end
      if (model_up > $realtime) #(model_up - $realtime);
      ref_model.set_link(port, 1'b1, $realtime);
      if (event_.assert_at + event_.hold_ns * 1ns > $realtime) begin
        #(event_.assert_at + event_.hold_ns * 1ns - $realtime);
      end

      // Release
      progress($sformatf("%s: asserted", what));
      place(port, tx, draw_offset_ps());
      set_reset(port, tx, 1'b1);
      event_.release_at = $realtime;
      event_.release_ps = core_offset_ps($realtime);
      received_before   = scoreboard.received[port];
      if (tx) begin
        repeat (2) nk_tb_top.wait_tx_edge(port, 1'b1);
        tx_cut_ok[port] = 1'b0;
      end

      // Link up again, and the port sends again
      limit = $realtime + LINK_UP_BOUND_NS * 1ns;
      do begin
        rd(REG_LINK_STATUS, status);
      end while (!status[port] && $realtime < limit);
      event_.link_up_ns = ($realtime - event_.release_at) / 1ns;
      check(status[port], $sformatf("%s: link up within %.0f ns of the release", what,
                                    LINK_UP_BOUND_NS));
      limit = event_.release_at + RESUME_BOUND_NS * 1ns;
      while (scoreboard.received[port] == received_before && $realtime < limit) #(100ns);
      check(scoreboard.received[port] > received_before,
            $sformatf("%s: port sends a whole frame within %.0f us of the release", what,
                      RESUME_BOUND_NS / 1000.0));
      if (!tx) begin
        if (event_.release_at + LOSSY_AFTER_NS * 1ns > $realtime) begin
          #(event_.release_at + LOSSY_AFTER_NS * 1ns - $realtime);
        end
        rx_lossy[port]  = 1'b0;
        event_.lossy_to = $realtime;
      end

      // The frame in flight is the only one cut. A transmit reset cuts it
      // on the pins, and the link down of a receive reset ends it with an
      // error unless its last column leaves first (sections 6.6 and 12.3).
      event_.aborted = int'(scoreboard.aborted[port] - aborted_before);
      event_.marked  = int'(error_marked[port] - marked_before);
      if (tx) begin
        check(event_.aborted == int'(event_.sending),
              $sformatf("%s: %0d frames cut on the pins, %0d in flight", what, event_.aborted,
                        event_.sending));
        check(event_.busy_columns == 0,
              $sformatf("%s: %0d columns other than idle during the reset", what,
                        event_.busy_columns));
      end else begin
        check(event_.aborted <= 1 && event_.marked == event_.aborted,
              $sformatf("%s: %0d frames cut, %0d of them with an error, %0d in flight", what,
                        event_.aborted, event_.marked, event_.sending));
      end
      note($sformatf("%s: asserted at %.3f ns (%.0f ps from a core edge), released at %.3f ns (%.0f ps), link up %.0f ns after, %0d cut on the pins",
                     what, event_.assert_at / 1ns, event_.assert_ps, event_.release_at / 1ns,
                     event_.release_ps, event_.link_up_ns, event_.aborted));
      events.push_back(event_);
    endtask

    // ========================================================================
    // Frames a receive reset overlaps
    // ========================================================================

    // Removes every copy of a frame that the chip may not send
    static function void discard(nk_frame frame);
      for (int q = 0; q < NUM_PORTS; q++) if (frame.mask[q]) sm.retract(frame, q);
      frame.dropped  = 1;
      frame.mask     = '0;
      frame.may_drop = 0;
      frame.rx_lossy = 0;
    endfunction

    // Forwarded: counted as a good frame, and every copy whose egress link
    // stayed up and did not drain it must be sent
    static function void forwarded(nk_frame frame);
      int port = frame.in_port;
      frame.rx_lossy = 0;
      ref_model.count(port, CNT_RX_FRAMES);
      ref_model.rx_bytes[port] += frame.len();
      if (frame.quota_may || frame.quota_pending || frame.other_may) return;
      frame.may_drop = 0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (!frame.mask[q] || frame.may_mask[q] || frame.hold_drained[q]) continue;
        foreach (scoreboard.pending[q][i]) begin
          if (scoreboard.pending[q][i].frame == frame) scoreboard.pending[q][i].may = 0;
        end
      end
    endfunction

    // Sampling edges of the frame's start and end on the receive pins. The
    // start of a GMII frame is its first preamble byte, and its SFD comes 7
    // cycles later; an XGMII SFD is in the start column or, after a start in
    // lane 4, the next one.
    static function void sort_frame(nk_frame frame, reset_event event_);
      int      port   = frame.in_port;
      real     period = period_ns(port);
      realtime start  = frame.t_start + 0.5 * period * 1ns;
      realtime last   = frame.t_end + 0.5 * period * 1ns;
      realtime sfd    = start + (gmii(port) ? 7.0 : 1.0) * period * 1ns;
      string   what   = $sformatf("%s around the receive reset at %.3f ns", frame.describe(),
                                  event_.assert_at / 1ns);
      int      kind;

      if (start > event_.release_at) kind = 0;
      else if (start > event_.assert_at) kind = 1;
      else if (last > event_.assert_at) kind = (sfd > event_.assert_at) ? 3 : 2;
      else if (last < event_.assert_at - CROSSING_NS * 1ns) kind = 4;
      else kind = 5;
      sorted[kind]++;
      if (kind == 2 || kind == 3) event_.cut_frames++;
      if (kind != 0 && kind != 4) begin
        note($sformatf("%s: start sampled %.1f ns and end %.1f ns from the assertion, %s", what,
                       (start - event_.assert_at) / 1ns, (last - event_.assert_at) / 1ns,
                       (kind == 1) ? "inside" : (kind == 2) ? "cut" : (kind == 3) ? "cut before its SFD" :
                       (frame.arrived_copies != 0) ? "just before, forwarded" : "just before, not forwarded"));
      end

      case (kind)
        // Start sampled in the first cycle after the reset or later
        0, 4: begin
          check(frame.arrived_copies >= $countones(frame.mask & ~frame.may_mask & ~frame.hold_drained),
                $sformatf("%s, %s, forwarded (%0d copies)", what,
                          (kind == 0) ? "started after it" : "ended before it",
                          frame.arrived_copies));
          forwarded(frame);
        end
        // Start inside the reset: ignored and counted nowhere
        1: begin
          check(frame.arrived_copies == 0, $sformatf("%s, started inside it, not forwarded", what));
          discard(frame);
        end
        // Cut after its SFD: ended with an error, counted CNT_RX_CODE_ERR
        2: begin
          check(frame.arrived_copies == 0, $sformatf("%s, cut by it, not forwarded", what));
          ref_model.count(port, CNT_RX_CODE_ERR);
          discard(frame);
        end
        // Started before the reset with its SFD inside it, which the
        // specification does not decide, so counted CNT_RX_CODE_ERR or nowhere
        3: begin
          check(frame.arrived_copies == 0, $sformatf("%s, cut before its SFD, not forwarded", what));
          ref_model.add_uncertain(port, 0, NUM_CNT'(1) << CNT_RX_CODE_ERR, 0, 1);
          discard(frame);
        end
        // Whole on the pins shortly before the reset: through the crossing
        // and forwarded, or cut in it and counted CNT_RX_CODE_ERR
        default: begin
          if (frame.arrived_copies != 0) begin
            forwarded(frame);
          end else begin
            ref_model.count(port, CNT_RX_CODE_ERR);
            discard(frame);
          end
        end
      endcase
    endfunction

    static task sort_frames();
      foreach (scoreboard.frames[i]) begin
        nk_frame frame = scoreboard.frames[i];
        bit      found = 0;
        if (!frame.rx_lossy) continue;
        foreach (events[j]) begin
          reset_event event_ = events[j];
          if (event_.tx || event_.port != frame.in_port) continue;
          if (frame.t_end < event_.lossy_from || frame.t_end > event_.lossy_to) continue;
          sort_frame(frame, event_);
          found = 1;
          break;
        end
        check(found, $sformatf("%s ended while its port was marked lossy", frame.describe()));
      end
    endtask

    // ========================================================================
    // Test
    // ========================================================================

    static task track_core();
      forever begin
        @(posedge nk_tb_top.core_clk);
        core_edge = $realtime;
      end
    endtask

    static function void progress(string what);
      note(what);
    endfunction

    static task run();
      longint  start_ns;
      int      order[$];
      int      near_edge = 0;
      int      on_edge = 0;

      start_sched();
      fork
        track_core();
      join_none
      configure();
      start_ns = start_after(5000.0);
      for (int q = 0; q < NUM_NET_PORTS; q++) enable_sched(q, start_ns);
      for (int p = 0; p < NUM_NET_PORTS; p++) feed(p, start_ns);
      for (int p = 0; p < NUM_NET_PORTS; p++) abort_allowed[p] = 1'b1;
      for (int i = 0; i < 2 * NUM_NET_PORTS; i++) order.push_back(i);
      order.shuffle();

      // Every reset alone, once traffic and the schedules run
      progress($sformatf("schedules start at %0d ns", start_ns));
      wait_local(real'(start_ns) + 12000.0);
      foreach (order[i]) begin
        progress($sformatf("%s reset of port %0d next", (order[i] % 2) ? "transmit" : "receive",
                           order[i] / 2));
        one_reset(order[i] / 2, order[i] % 2);
      end
      wait_done(CYCLES * 10 + 300);
      wait_idle();
      sort_frames();

      // Every frame cut on the pins lies in a reset of its port
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        int in_resets = 0;
        foreach (events[i]) if (events[i].port == p) in_resets += events[i].aborted;
        check(int'(scoreboard.aborted[p]) == in_resets,
              $sformatf("port %0d cut %0d frames, %0d of them in its resets", p,
                        scoreboard.aborted[p], in_resets));
      end

      // The draws reached what the test is for
      foreach (events[i]) begin
        if (magnitude(events[i].assert_ps) <= 5.0) near_edge++;
        if (magnitude(events[i].release_ps) <= 5.0) near_edge++;
        if (magnitude(events[i].assert_ps) < 0.001) on_edge++;
      end
      check(near_edge >= 4, $sformatf("%0d reset edges within 5 ps of a core edge", near_edge));
      foreach (events[i]) begin
        if (events[i].tx) continue;
        check(events[i].cut_frames == 1,
              $sformatf("receive reset of port %0d at %.3f ns cut %0d frames, placed inside one",
                        events[i].port, events[i].assert_at / 1ns, events[i].cut_frames));
      end
      note($sformatf("frames around receive resets: %0d started after, %0d inside, %0d cut, %0d cut before the SFD, %0d well before, %0d just before",
                     sorted[0], sorted[1], sorted[2], sorted[3], sorted[4], sorted[5]));
      note($sformatf("%0d reset edges within 5 ps of a core edge, %0d assertions on one, %.1f us simulated",
                     near_edge, on_edge, $realtime / 1us));
      check_dispatch(CYCLES * NUM_NET_PORTS / 2);
    endtask

  endclass

  // ==========================================================================
  // Port clocks that start after the core reset
  // ==========================================================================

  // No port clock runs from time zero until after the first core reset, as
  // on a board whose PHYs come up after the switch, and every port reset is
  // low from time zero. The core reset alone must clear the port side of
  // every crossing (Interface Specification, section 12.1). The receive and
  // transmit clocks of each port then start at drawn instants up to 20 us
  // after the core reset ends, each domain leaves its reset 8 of its own
  // cycles after its clock starts, and BE and RC frames cross every port
  // both ways.
  class clock_start_test extends bench;

    localparam int START_MIN_NS = 200;
    localparam int START_MAX_NS = 20000;

    static task run();
      int          start_ns[NUM_NET_PORTS][2];
      int unsigned expected[NUM_NET_PORTS];

      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        set_port_clock(p, 1'b0, 1'b0);
        set_port_clock(p, 1'b1, 1'b0);
      end

      load_case("reset");
      ref_model = new(EN_LEARNING, EN_HOSTPORT, EN_RC_POLICING, EN_RESIDENCE, EN_STATISTICS,
                      PORT_GMII, NUM_CELLS, BE_TABLE_SETS);
      env_init(ref_model);
      for (int p = 0; p < NUM_NET_PORTS; p++) ref_model.link_up[p] = 1'b1;
      ref_model.link_up[HOST_PORT] = 1'b0;
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        set_port_ppm(p, real'($urandom_range(0, 200)) - 100.0, real'($urandom_range(0, 200)) - 100.0);
        start_ns[p][0] = $urandom_range(START_MIN_NS, START_MAX_NS);
        start_ns[p][1] = $urandom_range(START_MIN_NS, START_MAX_NS);
      end

      #(100ns);
      nk_tb_top.reset_core(32);

      // Clocks start one at a time
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        for (int transmit = 0; transmit < 2; transmit++) begin
          fork
            automatic int port = p;
            automatic int tx = transmit;
            begin
              #(start_ns[port][tx] * 1ns);
              set_port_clock(port, tx[0], 1'b1);
              if (tx != 0) nk_tb_top.reset_tx(port, 8);
              else nk_tb_top.reset_rx(port, 8);
            end
          join_none
        end
      end
      wait fork;
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        note($sformatf("port %0d receive clock started %0d ns and transmit clock %0d ns after the core reset",
                       p, start_ns[p][0], start_ns[p][1]));
      end

      wait_init_done();
      pcap_open(out_folder);
      configure_standard();
      wait_link(9'h0FF);

      // Every port sends to its partner and receives from it
      foreach (case_frames[i]) begin
        if (case_frames[i].phase == 0) expected[partner(case_frames[i].in_port)]++;
      end
      send_phase(0);
      wait_done();
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        check(scoreboard.received[p] == expected[p],
              $sformatf("port %0d sent %0d frames after its clocks started late, expected %0d",
                        p, scoreboard.received[p], expected[p]));
      end
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_reset_test(string name, output bit found);
    found = 1;
    case (name)
      "reset_phase": reset_phase_test::run();
      "clock_start": clock_start_test::run();
      default:       found = 0;
    endcase
  endtask
