// ============================================================================
// nk_tb_egress_tests.svh : held RC head and start delay under load
// ============================================================================

  // ==========================================================================
  // Held RC head beside short traffic
  // ==========================================================================

  // XGMII port 1 and GMII port 7 each have one gap per cycle that fits a long
  // RC frame, and short gaps that fit every short frame but never the long
  // one. Short RC and BE frames are offered at 80% of the line rate, more
  // than the short gaps can carry, and a stream of long RC frames in queue 7
  // waits for the long gap. Each long frame must leave no later than the
  // first long gap that opens once it is held, and first in that gap, while
  // every short gap in which a short head waits carries at least one short
  // frame. The long frame fits the long gap only from its opening, so it can
  // never follow another frame there.
  class rc_held_test extends guard_bench;

    localparam int  LONG_SOURCE  = 0;
    localparam int  TT_SOURCE    = 5;
    localparam int  SHORT_QUEUES = 6;
    localparam int  TT_LEAD_NS   = 4000;
    localparam real LEAD_NS      = 30000.0;
    localparam real RC_SHARE     = 0.2;
    localparam real BE_SHARE     = 0.6;

    // Bound from the last byte on the receive pins to the front of the
    // queue, and from a first word on the transmit pins to the next head of
    // its queue at the front. Both are far wider than the chip needs, and
    // neither moves a due gap, which lies a whole cycle away.
    localparam real COMMIT_NS    = 2000.0;
    localparam real FRONT_NS     = 200.0;

    // Every short gap in which a short head waits carries a short frame
    localparam real SHARE_EXPECTED = 1.0;
    localparam real WAIT_SHARE_MIN = 0.9;

    static nk_held_rule rule[2];
    static nk_frame     long_frames[2][$];
    static nk_frame     short_frames[2][$];
    static nk_frame     critical[$];
    static bit          recording;

    // Each short frame's latest instant at the front and its first word
    static real         short_ready[2][$];
    static realtime     short_leaves[2][$];

    // ------------------------------------------------------------------------
    // Plan of each port under test, 0 XGMII and 1 GMII
    // ------------------------------------------------------------------------

    static function int egress(int k);
      return (k == 0) ? 1 : 7;
    endfunction

    static function longint cycle_ns(int k);
      return (k == 0) ? 10100 : 22600;
    endfunction

    static function int windows(int k);
      return (k == 0) ? 11 : 6;
    endfunction

    static function longint window_ns(int k);
      return (k == 0) ? 200 : 800;
    endfunction

    static function longint short_gap(int k);
      return (k == 0) ? 640 : 2500;
    endfunction

    static function longint long_gap(int k);
      return (k == 0) ? 1500 : 5300;
    endfunction

    static function int long_after(int k);
      return (k == 0) ? 5 : 2;
    endfunction

    static function int long_len(int k);
      return (k == 0) ? 1500 : 600;
    endfunction

    static function int long_count(int k);
      return (k == 0) ? 6 : 4;
    endfunction

    static function int short_longest(int k);
      return (k == 0) ? 300 : 200;
    endfunction

    static function int tt_len(int k);
      return (k == 0) ? 100 : 64;
    endfunction

    static function int tt_vl(int k, int index);
      return ((k == 0) ? 'h420 : 'h460) + index;
    endfunction

    static function int long_vl(int k);
      return (k == 0) ? 'h430 : 'h470;
    endfunction

    static function int short_vl(int k, int queue);
      return ((k == 0) ? 'h431 : 'h471) + queue;
    endfunction

    static function int rc_source(int k);
      return (k == 0) ? 2 : 6;
    endfunction

    static function int be_source(int k);
      return (k == 0) ? 3 : 6;
    endfunction

    static function longint offset(int k, int window);
      return 300 + longint'(window) * (window_ns(k) + short_gap(k)) +
             ((window > long_after(k)) ? long_gap(k) - short_gap(k) : 0);
    endfunction

    // Load runs until every long frame is due, with a cycle to spare
    static function real load_ns(int k);
      return LEAD_NS + real'((2 * long_count(k) + 2) * cycle_ns(k));
    endfunction

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------

    static task configure(int k);
      int port = egress(k);
      for (int i = 0; i < windows(k); i++) begin
        set_vl(tt_vl(k, i), tt_entry(TT_SOURCE, NUM_PORTS'(1) << port, 0, 0));
        write_entry(port, 1, i, offset(k, i), window_ns(k), tt_vl(k, i));
      end
      set_bank(port, 1, cycle_ns(k), windows(k));
      set_vl(long_vl(k), rc_entry(LONG_SOURCE, NUM_PORTS'(1) << port, 7, 0, 0));
      for (int q = 0; q < SHORT_QUEUES; q++) begin
        set_vl(short_vl(k, q), rc_entry(rc_source(k), NUM_PORTS'(1) << port, q, 0, 0));
      end
    endtask

    // The sizes hold the rule's outcome to one answer for every gap
    static function void check_sizes(int k);
      int     port = egress(k);
      real    t_fix = sm.t_fix(port);
      longint long_need = needed(port, long_len(k));
      check(real'(long_need) <= real'(long_gap(k)) - $ceil(t_fix) - gap_start_loss_ns(gmii(port)) &&
            real'(long_need) > real'(short_gap(k)) - t_fix - d_start(port) &&
            real'(long_need + needed(port, 64)) > real'(long_gap(k)) - t_fix - d_start(port),
            $sformatf("port %0d: the long frame (%0d ns) fits the long gap of %0d ns from its opening only, and no short gap",
                      port, long_need, long_gap(k)));
      check(real'(needed(port, short_longest(k))) <=
            real'(short_gap(k)) - $ceil(t_fix) - gap_start_loss_ns(gmii(port)),
            $sformatf("port %0d: every short frame fits every gap", port));
      check(sm.ports[port].longest_gap(1) == real'(long_gap(k)) &&
            cycle_ns(k) - offset(k, windows(k) - 1) - window_ns(k) + offset(k, 0) == short_gap(k),
            $sformatf("port %0d: one long gap, and a short gap across the cycle boundary", port));
    endfunction

    // Short RC from one port and BE from another, or both from the GMII
    // neighbour, at their shares of the egress line rate
    static task feed_short(int k, longint start_ns);
      int  port = egress(k);
      real line = gmii(port) ? 8.0 : 0.8;
      real rc_cursor = real'(start_ns) + 500.0;
      real be_cursor = real'(start_ns) + 700.0;
      real finish = real'(start_ns) + load_ns(k);
      if (rc_source(k) == be_source(k)) begin
        while (rc_cursor < finish) begin
          bit      rc = $urandom_range(0, 99) < int'(100.0 * RC_SHARE / (RC_SHARE + BE_SHARE));
          int      len = $urandom_range(64, short_longest(k));
          nk_frame frame = make_frame(rc_source(k), rc ? critical_da(short_vl(k, $urandom_range(0,
                                      SHORT_QUEUES - 1))) : station(port, 1), len);
          send_local(frame, rc_cursor);
          if (rc) critical.push_back(frame);
          short_frames[k].push_back(frame);
          rc_cursor += real'(len + 20) * line / (RC_SHARE + BE_SHARE);
        end
        return;
      end
      while (rc_cursor < finish) begin
        int      len = $urandom_range(64, short_longest(k));
        nk_frame frame = make_frame(rc_source(k), critical_da(short_vl(k, $urandom_range(0,
                                    SHORT_QUEUES - 1))), len);
        send_local(frame, rc_cursor);
        critical.push_back(frame);
        short_frames[k].push_back(frame);
        rc_cursor += real'(len + 20) * line / RC_SHARE;
      end
      while (be_cursor < finish) begin
        int      len = $urandom_range(64, short_longest(k));
        nk_frame frame = make_frame(be_source(k), station(port, 1), len);
        send_local(frame, be_cursor);
        short_frames[k].push_back(frame);
        be_cursor += real'(len + 20) * line / BE_SHARE;
      end
    endtask

    // TT frames for the windows on both sides of each long gap, in the
    // order the one source port sends them
    static task feed_tt(longint start_ns, output int sent);
      real     instants[$];
      nk_frame frames[$];
      int      order[$];
      sent = 0;
      for (int k = 0; k < 2; k++) begin
        for (int c = 1; real'(c * cycle_ns(k)) < load_ns(k); c++) begin
          for (int i = long_after(k); i <= long_after(k) + 1; i++) begin
            instants.push_back(real'(start_ns + c * cycle_ns(k) + offset(k, i) - TT_LEAD_NS));
            frames.push_back(make_frame(TT_SOURCE, critical_da(tt_vl(k, i)), tt_len(k)));
          end
        end
      end
      foreach (instants[i]) order.push_back(i);
      order.sort() with (instants[item]);
      foreach (order[i]) begin
        send_local(frames[order[i]], instants[order[i]]);
        critical.push_back(frames[order[i]]);
        sent++;
      end
    endtask

    // Long frames from one port in the middle of a cycle of each egress
    static task feed_long(longint start_ns);
      real cursor = real'(start_ns) + LEAD_NS + 3000.0;
      for (int k = 0; k < 2; k++) begin
        for (int j = 0; j < long_count(k); j++) begin
          nk_frame frame = make_frame(LONG_SOURCE, critical_da(long_vl(k)), long_len(k));
          send_local(frame, cursor);
          long_frames[k].push_back(frame);
          critical.push_back(frame);
          cursor += rx_wire(LONG_SOURCE, long_len(k));
        end
      end
    endtask

    // The schedule model keeps its last 256 windows, so the gaps are taken
    // from it well within that
    static task record();
      while (recording) begin
        #(2us);
        for (int k = 0; k < 2; k++) rule[k].collect(sm.ports[egress(k)]);
      end
    endtask

    // ------------------------------------------------------------------------
    // Checks from the rule
    // ------------------------------------------------------------------------

    static function real first_local(int k, nk_frame frame);
      realtime t = rule[k].first_word(frame);
      return (t < 0) ? -1.0 : guard.local_of(t);
    endfunction

    // Each long frame against its due gap, from the latest instant it can
    // have reached the front of its queue
    static function void check_long(int k);
      int  port = egress(k);
      real head = guard.local_of(long_frames[k][0].t_end) + COMMIT_NS;
      int  used_gaps[$];
      int  long_gaps = 0;
      real from;
      real to;
      foreach (long_frames[k][j]) begin
        int used = rule[k].check_head(long_frames[k][j], head);
        if (used < 0) return;
        used_gaps.push_back(used);
        if (j + 1 < long_frames[k].size()) begin
          real committed = guard.local_of(long_frames[k][j+1].t_end) + COMMIT_NS;
          real front = first_local(k, long_frames[k][j]) + FRONT_NS;
          head = (committed > front) ? committed : front;
        end
      end
      from = rule[k].gaps[used_gaps[0]].start;
      to   = rule[k].gaps[used_gaps[$]].start;
      foreach (rule[k].gaps[g]) begin
        if (rule[k].gaps[g].start >= from && rule[k].gaps[g].start <= to &&
            rule[k].fit(g, long_len(k)) != FIT_NEVER) begin
          long_gaps++;
        end
      end
      note($sformatf("port %0d: %0d long frames in %0d long gaps from the first to the last they used",
                     port, used_gaps.size(), long_gaps));
      rule[k].report(long_len(k), guard.local_of(long_frames[k][0].t_end), to);
    endfunction

    // A short head waits through gap g when it was at its queue before the
    // gap opened and leaves after the gap closes
    static function bit short_waits(int k, int g);
      foreach (short_ready[k][i]) begin
        if (short_ready[k][i] > rule[k].opening(g)) continue;
        if (short_leaves[k][i] < 0 || short_leaves[k][i] >= rule[k].gaps[g].close) return 1;
      end
      return 0;
    endfunction

    // Every short gap that opens while long frames wait and in which a short
    // head waits carries a short frame
    static function void check_short(int k);
      int      port = egress(k);
      realtime from = long_frames[k][0].t_end;
      realtime to = rule[k].first_word(long_frames[k][$]);
      int      gaps = 0;
      int      waited = 0;
      int      filled = 0;
      real     busy = 0.0;
      real     length = 0.0;
      if (to < 0) return;
      foreach (short_frames[k][i]) begin
        short_ready[k].push_back(guard.local_of(short_frames[k][i].t_end) + COMMIT_NS);
        short_leaves[k].push_back(rule[k].first_word(short_frames[k][i]));
      end
      foreach (rule[k].gaps[g]) begin
        real busy_ns;
        int  count;
        if (rule[k].gaps[g].open < from || rule[k].gaps[g].close > to) continue;
        if (rule[k].fit(g, long_len(k)) != FIT_NEVER) continue;
        gaps++;
        if (!short_waits(k, g)) continue;
        waited++;
        count = rule[k].count_in(g, busy_ns);
        if (count > 0) filled++;
        busy   += busy_ns;
        length += rule[k].gaps[g].length();
        if (count == 0 && waited - filled <= 5) begin
          check(0, $sformatf("port %0d: short gap %0d at %.1f ns carried no frame while a short head waited",
                             port, g, rule[k].gaps[g].start));
        end
      end
      note($sformatf("port %0d: %0d short gaps while long frames waited, a short head waited in %0d, %0d carried short frames (%.1f%%), wire busy %.1f%% of them",
                     port, gaps, waited, filled, (waited == 0) ? 0.0 : 100.0 * filled / waited,
                     (length == 0.0) ? 0.0 : 100.0 * busy / length));
      check(gaps > 0 && real'(waited) >= WAIT_SHARE_MIN * real'(gaps),
            $sformatf("port %0d: a short head waited in %0d of %0d short gaps, at least %.0f%% offered",
                      port, waited, gaps, 100.0 * WAIT_SHARE_MIN));
      check(real'(filled) >= SHARE_EXPECTED * real'(waited),
            $sformatf("port %0d: %0d of %0d short gaps with a waiting head carried short frames, expected %.0f%%",
                      port, filled, waited, 100.0 * SHARE_EXPECTED));
    endfunction

    static task run();
      longint start_ns;
      int     tt_frames;
      int     lost = 0;

      start_guard();
      for (int k = 0; k < 2; k++) begin
        configure(k);
        check_sizes(k);
        rule[k] = new(scoreboard, egress(k), gmii(egress(k)), sm.t_fix(egress(k)),
                      real'(cycle_ns(k)));
      end
      set_free_run(1'b1);
      start_ns = start_after(10000.0);
      enable_sched(egress(0), start_ns);
      enable_sched(egress(1), start_ns);

      recording = 1;
      fork
        record();
      join_none
      feed_tt(start_ns, tt_frames);
      feed_short(0, start_ns);
      feed_short(1, start_ns);
      feed_long(start_ns);
      wait_done(600);
      recording = 0;
      #(2us);
      for (int k = 0; k < 2; k++) rule[k].collect(sm.ports[egress(k)]);

      // No TT or RC loss
      foreach (critical[i]) begin
        if (critical[i].dropped || critical[i].arrived_copies != 1) lost++;
      end
      check(lost == 0, $sformatf("%0d of %0d TT and RC frames lost or not predicted to arrive",
                                 lost, critical.size()));

      for (int k = 0; k < 2; k++) begin
        check_long(k);
        check_short(k);
        check_guard_wire(egress(k));
      end
      check_dispatch(tt_frames);
    endtask

  endclass

  // ==========================================================================
  // Start delay under read contention
  // ==========================================================================

  // Every network port runs a 20 us cycle whose window A ends at the same
  // local instant, except XGMII port 1 and GMII port 7, where A ends LAG_NS
  // later. During A every port receives one 1,500-byte BE frame, a flood
  // from port 0 and a unicast from port 2 to port 0, so each port chooses a
  // long frame as A ends and fetches its cells, and ports 1 and 7 ask for
  // their first cells while the six others are still fetching theirs. The
  // gap after A fits the frame from its opening only.
  //
  // The choice is not seen at the pins and no signal of the specification
  // shows it, so the first word is measured from the latest instant the
  // rule allows for the choice, the end of A on the pins plus
  // CHOICE_LATE_NS, and must lie within D_START of it. The host port is not
  // loaded, so at most six other ports read ahead of a measured one.
  class dstart_load_test extends guard_bench;

    localparam longint CYCLE_NS      = 20000;
    localparam longint A_NS          = 2500;
    localparam longint LAG_NS        = 50;
    localparam int     FRAME_LEN     = 1500;
    localparam int     CYCLES        = 8;
    localparam int     FLOOD_SOURCE  = 0;
    localparam int     SECOND_SOURCE = 2;
    localparam int     TT_SOURCE     = 4;
    localparam real    ROUNDING_NS   = 1.0;

    static int      launches;
    static nk_frame floods[$];
    static nk_frame seconds[$];
    static real     worst_early[2];
    static real     worst_late[2];
    static real     sum_early[2];
    static int      measures[2];

    static function bit measured(int port);
      return port == 1 || port == 7;
    endfunction

    static function longint a_len(int port);
      return A_NS + (measured(port) ? LAG_NS : 0);
    endfunction

    static function longint b_len(int port);
      return gmii(port) ? 1000 : 300;
    endfunction

    // Fits the frame from the opening of the gap, and never behind another
    static function longint gap_len(int port);
      return longint'($ceil(sm.t_fix(port))) + longint'(gap_start_loss_ns(gmii(port))) +
             needed(port, FRAME_LEN);
    endfunction

    static function int vl_of(int port, int index);
      return 'h380 + 2 * port + index;
    endfunction

    static function nk_frame vlan_frame(int in_port, logic [47:0] da, int len);
      nk_frame     frame = new();
      logic [47:0] sa = station(in_port, 2);
      frame.id      = 100000 + int'(serial);
      frame.in_port = in_port;
      for (int i = 0; i < 6; i++) frame.data.push_back(da[47-8*i-:8]);
      for (int i = 0; i < 6; i++) frame.data.push_back(sa[47-8*i-:8]);
      frame.data.push_back(8'h81);
      frame.data.push_back(8'h00);
      frame.data.push_back({4'h0, 4'(VID_ALL >> 8)});
      frame.data.push_back(8'(VID_ALL));
      frame.data.push_back(8'h88);
      frame.data.push_back(8'hB6);
      for (int i = 0; i < 4; i++) frame.data.push_back(serial[31-8*i-:8]);
      while (frame.data.size() < len - FCS_BYTES) frame.data.push_back(8'(frame.data.size()));
      serial++;
      return frame;
    endfunction

    static task configure_port(int port);
      longint b_start = a_len(port) + gap_len(port);
      for (int k = 0; k < 2; k++) begin
        set_vl(vl_of(port, k), tt_entry(TT_SOURCE, NUM_PORTS'(1) << port, 0, 0));
      end
      write_entry(port, 1, 0, 0, a_len(port), vl_of(port, 0));
      write_entry(port, 1, 1, b_start, b_len(port), vl_of(port, 1));
      set_bank(port, 1, CYCLE_NS, 2);
      check(b_start + b_len(port) <= CYCLE_NS &&
            real'(needed(port, FRAME_LEN) + needed(port, 64)) >
            real'(gap_len(port)) - sm.t_fix(port) - d_start(port),
            $sformatf("port %0d: the gap after A (%0d ns) fits the frame only from its opening",
                      port, gap_len(port)));
    endtask

    // ------------------------------------------------------------------------
    // Measurement of one cycle
    // ------------------------------------------------------------------------

    static function nk_frame frame_at(int port, int c);
      return (port == FLOOD_SOURCE) ? seconds[c] : floods[c];
    endfunction

    // First word after the end of A on the pins, or -1 if not measured
    static function real after_a(int port, int c, real cycle);
      nk_window a_window = guard.window_at(port, vl_of(port, 0), cycle);
      real      first = guard.first_word(port, frame_at(port, c), scoreboard);
      check(a_window != null && first >= 0.0,
            $sformatf("port %0d: window A of the cycle at %.0f fired and its frame was sent", port,
                      cycle));
      if (a_window == null || first < 0.0) return -1.0;
      return first - (guard.window_cont(a_window) + real'(a_len(port)) + sm.t_fix(port));
    endfunction

    static function void measure(int c, real cycle);
      real others_first = 1.0e9;
      real others_last = -1.0e9;
      for (int port = 0; port < NUM_NET_PORTS; port++) begin
        real early = after_a(port, c, cycle);
        real bound = d_start(port) + CHOICE_LATE_NS;
        int  k = gmii(port) ? 1 : 0;
        if (early < -1.0e8) continue;
        check(early >= -ROUNDING_NS && early <= bound + ROUNDING_NS,
              $sformatf("port %0d: first word %.1f ns after the end of A on the pins, bound %.0f",
                        port, early, bound));
        if (!measured(port)) begin
          if (early < others_first) others_first = early;
          if (early > others_last) others_last = early;
          continue;
        end
        note($sformatf("port %0d cycle %0d: first word %.1f ns after the end of A on the pins, %.1f ns after the latest choice",
                       port, c, early, early - CHOICE_LATE_NS));
        if (measures[k] == 0 || early > worst_early[k]) worst_early[k] = early;
        if (measures[k] == 0 || early - CHOICE_LATE_NS > worst_late[k]) begin
          worst_late[k] = early - CHOICE_LATE_NS;
        end
        sum_early[k] += early;
        measures[k]++;
      end
      note($sformatf("cycle %0d: the six other ports started %.1f to %.1f ns after the end of their own A",
                     c, others_first, others_last));
    endfunction

    static task run();
      longint start_ns;
      real    cycle;

      start_guard();
      launches = 0;
      for (int port = 0; port < NUM_NET_PORTS; port++) configure_port(port);
      set_free_run(1'b1);
      start_ns = start_after(20000.0);
      for (int port = 0; port < NUM_NET_PORTS; port++) enable_sched(port, start_ns);
      for (int k = 0; k < 2; k++) begin
        measures[k]    = 0;
        sum_early[k]   = 0.0;
        worst_early[k] = 0.0;
        worst_late[k]  = 0.0;
      end

      // Long frames received in A, and TT frames for B of the measured ports
      for (int c = 0; c < CYCLES; c++) begin
        cycle = real'(start_ns) + real'((c + 1) * CYCLE_NS);
        floods.push_back(vlan_frame(FLOOD_SOURCE, 48'hFFFF_FFFF_FFFF, FRAME_LEN));
        seconds.push_back(vlan_frame(SECOND_SOURCE, station(FLOOD_SOURCE, 1), FRAME_LEN));
        send_local(floods[c], cycle + 300.0);
        send_local(seconds[c], cycle + 300.0);
        for (int port = 1; port < NUM_NET_PORTS; port += 6) begin
          send_local(make_frame(TT_SOURCE, critical_da(vl_of(port, 1)), 64),
                     cycle + real'(a_len(port) + gap_len(port)) - 4000.0);
          launches++;
        end
      end
      wait_done(300);

      for (int c = 0; c < CYCLES; c++) measure(c, real'(start_ns) + real'((c + 1) * CYCLE_NS));
      for (int k = 0; k < 2; k++) begin
        check(measures[k] == CYCLES, $sformatf("%s: %0d of %0d cycles measured",
                                               k ? "GMII" : "XGMII", measures[k], CYCLES));
        note($sformatf("%s: first word after the end of A on the pins: mean %.1f ns, worst %.1f ns; after the latest choice: worst %.1f ns, D_START %.0f ns",
                       k ? "GMII" : "XGMII", (measures[k] == 0) ? 0.0 : sum_early[k] / measures[k],
                       worst_early[k], worst_late[k], d_start_ns(k)));
      end
      for (int port = 0; port < NUM_NET_PORTS; port++) check_guard_wire(port);
      check_dispatch(launches);
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_egress_test(string name, output bit found);
    found = 1;
    case (name)
      "rc_held":     rc_held_test::run();
      "dstart_load": dstart_load_test::run();
      default:       found = 0;
    endcase
  endtask
