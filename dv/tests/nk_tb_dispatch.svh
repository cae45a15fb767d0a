// ============================================================================
// nk_tb_dispatch.svh : schedule, TT dispatch and guard band tests
// ============================================================================

  import nk_sched_model_pkg::*;

  // ==========================================================================
  // Schedule helpers
  // ==========================================================================

  localparam logic [CSR_ADDR_W-1:0] SREG_CTRL           = 24'h00;
  localparam logic [CSR_ADDR_W-1:0] SREG_SWAP           = 24'h04;
  localparam logic [CSR_ADDR_W-1:0] SREG_STATUS         = 24'h08;
  localparam logic [CSR_ADDR_W-1:0] SREG_START_LO       = 24'h0C;
  localparam logic [CSR_ADDR_W-1:0] SREG_START_HI       = 24'h10;
  localparam logic [CSR_ADDR_W-1:0] SREG_CYCLE0         = 24'h14;
  localparam logic [CSR_ADDR_W-1:0] SREG_ENTRIES0       = 24'h1C;
  localparam logic [CSR_ADDR_W-1:0] SREG_CYCLE_COUNT    = 24'h24;
  localparam logic [CSR_ADDR_W-1:0] SREG_CYCLE_START_LO = 24'h28;
  localparam logic [CSR_ADDR_W-1:0] SREG_CYCLE_START_HI = 24'h2C;
  localparam logic [CSR_ADDR_W-1:0] SREG_ORDER          = 24'h30;
  localparam int                    SCHED_STRIDE        = 'h80;
  localparam int                    SCHED_BANK_ENTRIES  = 4096;

  localparam logic [CSR_ADDR_W-1:0] REG_ADJUST = BLK_TIME + 24'h1C;

  class sched_bench extends bench;

    static nk_sched_model sm;
    static int unsigned   serial;

    static function logic [CSR_ADDR_W-1:0] sched_reg(int port, logic [CSR_ADDR_W-1:0] offset);
      return BLK_SCHED + CSR_ADDR_W'(port * SCHED_STRIDE) + offset;
    endfunction

    static function logic [CSR_ADDR_W-1:0] entry_addr(int port, int bank, int index, int word);
      return TBL_SCHED + CSR_ADDR_W'((((port * 2 + bank) * SCHED_BANK_ENTRIES) + index) * 16 +
                                     4 * word);
    endfunction

    // Shifted rather than indexed, because a bit-select of a vector passed as
    // a bit comes through unmasked in this Verilator version
    static function bit gmii(int port);
      return ((int'(PORT_GMII) >> port) & 1) != 0;
    endfunction

    // ========================================================================
    // Start-up with the schedule model attached
    // ========================================================================

    static task start_sched();
      start();
      configure_standard();
      sm = new(ref_model, scoreboard, PORT_GMII);
      sched_model = sm;
      ref_model.tt_hook = sm;
      scoreboard.check_priority = 0;
      serial = 0;
      nk_tb_top.u_axil.idle_cycles(4);
    endtask

    static task set_free_run(bit value);
      wr(REG_CTRL, 32'(value));
      sm.set_free_run(value);
    endtask

    // ========================================================================
    // Schedule programming, written to the chip and to the model
    // ========================================================================

    static task write_entry(int port, int bank, int index, longint offset, longint length, int vl,
                            bit sync = 0);
      wr(entry_addr(port, bank, index, 0), 32'(offset));
      wr(entry_addr(port, bank, index, 1), 32'(length));
      wr(entry_addr(port, bank, index, 2), {15'd0, sync, 4'd0, 12'(vl)});
      wr(entry_addr(port, bank, index, 3), 32'd0);
      sm.write_entry(port, bank, index, '{offset, length, vl, sync});
    endtask

    static task set_bank(int port, int bank, longint cycle_len, int entries);
      wr(sched_reg(port, SREG_CYCLE0 + CSR_ADDR_W'(4 * bank)), 32'(cycle_len));
      wr(sched_reg(port, SREG_ENTRIES0 + CSR_ADDR_W'(4 * bank)), 32'(entries));
      sm.set_cycle(port, bank, cycle_len, entries);
    endtask

    // Writes to the active bank are refused, so every test writes bank 1
    // first and makes it active by a swap while the schedule is stopped
    static task enable_sched(int port, longint start_ns);
      if (sm.ports[port].active == 0) begin
        request_swap(port);
        expect_reg(sched_reg(port, SREG_STATUS), 32'h1, 32'h7, "bank 1 active at once while stopped");
      end
      wr(sched_reg(port, SREG_START_LO), start_ns[31:0]);
      wr(sched_reg(port, SREG_START_HI), start_ns[63:32]);
      wr(sched_reg(port, SREG_CTRL), 32'd1);
      sm.enable(port, real'(start_ns));
    endtask

    static task disable_sched(int port);
      wr(sched_reg(port, SREG_CTRL), 32'd0);
      sm.disable_port(port);
    endtask

    static task request_swap(int port);
      wr(sched_reg(port, SREG_SWAP), 32'd1);
      sm.swap(port);
    endtask

    // Start time a whole number of microseconds at least lead_ns ahead
    static function longint start_after(real lead_ns);
      return longint'($ceil((sm.local_now + lead_ns) / 1000.0)) * 1000;
    endfunction

    static task wait_local(real instant);
      while (sm.local_now < instant) begin
        if (instant - sm.local_now > 100.0) #((instant - sm.local_now - 50.0) * 1ns);
        else @(negedge nk_tb_top.core_clk);
      end
    endtask

    // ========================================================================
    // Virtual links and frames
    // ========================================================================

    static function nk_vl_entry_t tt_entry(int in_port, logic [NUM_PORTS-1:0] mask,
                                           longint win_offset, longint win_width,
                                           int limit = 0);
      nk_vl_entry_t entry = '0;
      entry.valid       = 1'b1;
      entry.cls         = CLASS_TT;
      entry.in_port     = 4'(in_port);
      entry.mask        = mask;
      entry.tt_limit    = 4'(limit);
      entry.win_enable  = (win_width != 0);
      entry.win_offset0 = 32'(win_offset);
      entry.win_width0  = 32'(win_width);
      entry.win_offset1 = 32'(win_offset);
      entry.win_width1  = 32'(win_width);
      return entry;
    endfunction

    static function logic [47:0] critical_da(int vl);
      return {CT_MARKER, 4'h0, 12'(vl)};
    endfunction

    // Frame of len bytes with the FCS, numbered in its payload
    static function nk_frame make_frame(int in_port, logic [47:0] da, int len);
      nk_frame     frame = new();
      logic [47:0] sa = station(in_port, 2);
      frame.id      = 100000 + int'(serial);
      frame.in_port = in_port;
      for (int i = 0; i < 6; i++) frame.data.push_back(da[47-8*i-:8]);
      for (int i = 0; i < 6; i++) frame.data.push_back(sa[47-8*i-:8]);
      frame.data.push_back(8'h88);
      frame.data.push_back(8'hB6);
      for (int i = 0; i < 4; i++) frame.data.push_back(serial[31-8*i-:8]);
      while (frame.data.size() < len - FCS_BYTES) frame.data.push_back(8'(frame.data.size()));
      serial++;
      return frame;
    endfunction

    // The PHY starts the frame at its first word clock edge after the instant
    static task send_local(nk_frame frame, real instant);
      frame.t_start = sm.sim_at(instant) - cable_delay_ns[frame.in_port] * 1ns;
      send_mbx[frame.in_port].put(frame);
    endtask

    // Receive wire time of a frame with a 12-byte gap, plus a lane margin
    static function real rx_wire(int port, int len);
      return gmii(port) ? real'(len + 20) * 8.0 + 8.0 : real'(len + 24) * 0.8 + 6.4;
    endfunction

    // ========================================================================
    // Drain
    // ========================================================================

    static function bit wire_busy();
      return nk_tb_top.g_phy[0].g_xgmii.u_phy.tx_active ||
             nk_tb_top.g_phy[1].g_xgmii.u_phy.tx_active ||
             nk_tb_top.g_phy[2].g_xgmii.u_phy.tx_active ||
             nk_tb_top.g_phy[3].g_xgmii.u_phy.tx_active ||
             nk_tb_top.g_phy[4].g_xgmii.u_phy.tx_active ||
             nk_tb_top.g_phy[5].g_xgmii.u_phy.tx_active ||
             nk_tb_top.g_phy[6].g_gmii.u_phy.tx_active ||
             nk_tb_top.g_phy[7].g_gmii.u_phy.tx_active;
    endfunction

    // Time for a port to send every copy still expected there. The wire time
    // is scaled by the share of the cycle in its longest gap, and doubled
    // because the guard band can leave the end of every gap unused.
    static function real drain_bound_ns(int port);
      nk_sched_port sched = sm.ports[port];
      real          bytes = 0.0;
      real          share = 1.0;
      real          cycle = 0.0;
      foreach (scoreboard.pending[port][i]) begin
        nk_copy copy = scoreboard.pending[port][i];
        if (!copy.arrived) bytes += real'(copy.frame.len() + 20);
      end
      if (sched.running) begin
        cycle = real'(sched.cycle_len[sched.active]);
        share = sched.longest_gap(sched.active) / cycle;
        if (share > 1.0) share = 1.0;
      end
      return 2.0 * bytes * sched.ns_per_byte() / share + 2.0 * cycle;
    endfunction

    // Waits until the buffer holds no frame and every transmit wire is idle,
    // with every expected copy seen or the same state found a poll later. A
    // buffer that does not empty within the slowest port's drain bound, counted
    // in core cycles, fails the test.
    static task wait_idle();
      localparam int POLL_CYCLES = 600;
      real             bound_ns = 0.0;
      longint unsigned bound_cycles;
      longint unsigned waited = 0;
      realtime         began = $realtime;
      logic [31:0]     used_tt;
      logic [31:0]     used_rc;
      logic [31:0]     used_be;
      logic [31:0]     free;
      bit              empty = 0;
      bit              quiet = 0;
      int unsigned     seen = 0;
      int unsigned     seen_before = 0;

      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        real port_ns = drain_bound_ns(p);
        if (port_ns > bound_ns) bound_ns = port_ns;
      end
      bound_cycles = longint'($ceil(bound_ns * 0.6)) + 64'(POLL_CYCLES);

      forever begin
        rd(REG_USED_TT, used_tt);
        rd(REG_USED_RC, used_rc);
        rd(REG_USED_BE, used_be);
        rd(REG_FREE_CELLS, free);
        empty = used_tt == 0 && used_rc == 0 && used_be == 0 && free == 32'(NUM_CELLS);

        // A frame may still wait in the transmit crossing or be on the wire
        // after its cells are freed, so an empty buffer must be seen twice
        // with no frame ended in between
        seen = scoreboard.total_received() + total_aborted();
        if (empty && !wire_busy() && (quiet && seen == seen_before ||
                                      scoreboard.waiting(1'b0) == 0)) begin
          break;
        end
        quiet       = empty && !wire_busy();
        seen_before = seen;
        if (waited >= bound_cycles) break;
        nk_tb_top.u_axil.idle_cycles(POLL_CYCLES);
        waited += POLL_CYCLES;
      end

      check(empty, $sformatf("buffer empty within %0d core cycles of the drain (USED %0d/%0d/%0d, FREE_CELLS %0d)",
                             bound_cycles, used_tt, used_rc, used_be, free));
      note($sformatf("drained in %.1f us, bound %.1f us; %0d copies not seen", ($realtime - began) / 1us,
                     bound_ns / 1000.0, scoreboard.waiting(1'b0)));
    endtask

    // ========================================================================
    // Results
    // ========================================================================

    static task check_dispatch(int min_launches);
      check(T_FIX_SPECIFIED, "T_FIX of both port types taken from the specification");
      check(sm.launches[0] + sm.launches[1] >= min_launches,
            $sformatf("%0d TT frames launched, at least %0d expected",
                      sm.launches[0] + sm.launches[1], min_launches));
      check(sm.window_violations == 0, $sformatf("%0d TT window violations",
                                                  sm.window_violations));
      sm.finish();
      sm.report(32'h8000_0001);
    endtask

    static task write_results(string title);
      int fd = $fopen({out_folder, "/results.txt"}, "w");
      if (fd == 0) begin
        check(0, "cannot open the results file");
        return;
      end
      $fwrite(fd, "%s\n", title);
      sm.report(fd);
      $fclose(fd);
    endtask

  endclass

  // ==========================================================================
  // Dispatch target
  // ==========================================================================

  // Every port receives at full load, and every egress port is offered more
  // RC and BE than its line rate beside its TT frames. The TT frames for the
  // windows of port q come from its partner, each 4.2 us ahead of its window
  // inside an acceptance window of 600 ns, which keeps every acceptance
  // window inside one ingress cycle. XGMII port p sends RC on a link to
  // ports p+1 and p+2 (mod 6), BE flooded in a VLAN of its own that holds
  // those ports, and short BE frames to one GMII port. The GMII ports send RC
  // and BE to each other, and the host floods short BE frames to every
  // network port. The overload run widens each VLAN to all six XGMII ports
  // and raises the host's share from 1.5 to 3 Gb/s, so that every XGMII port
  // gets flooded BE from five others and BE alone is offered at 150% or more.
  class dispatch_test extends sched_bench;

    localparam longint CYCLE_NS      = 10000;
    localparam int     XGMII_WINDOWS = 24;
    localparam int     GMII_WINDOWS  = 4;
    localparam longint FREE_NS       = 4400;
    localparam longint SPAN_NS       = 5400;
    localparam real    TT_LEAD_NS    = 4200.0;
    localparam int     TT_TARGET     = 10000;
    localparam int     FLOOD_VID     = 100;
    localparam int     HOST_LONGEST  = 400;

    static bit      overload;
    static int      rc_percent;
    static real     host_gbps;
    static bit      feeding;

    static function int windows_of(int port);
      return gmii(port) ? GMII_WINDOWS : XGMII_WINDOWS;
    endfunction

    static function longint window_offset(int port, int index);
      return FREE_NS + longint'(index) * SPAN_NS / windows_of(port) + longint'(port * 7);
    endfunction

    static function longint window_length(int port);
      return gmii(port) ? 1000 : 150;
    endfunction

    static function int tt_vl(int port, int index);
      return 'h200 + port * 32 + index;
    endfunction

    static function logic [NUM_PORTS-1:0] rc_mask(int port);
      return (NUM_PORTS'(1) << ((port + 1) % 6)) | (NUM_PORTS'(1) << ((port + 2) % 6));
    endfunction

    static function logic [NUM_PORTS-1:0] flood_mask(int port);
      logic [NUM_PORTS-1:0] mask = rc_mask(port);
      if (overload) mask = NUM_PORTS'(6'h3F) & ~(NUM_PORTS'(1) << port);
      return mask;
    endfunction

    // TT frame lengths that fit their windows with the margin
    static function int tt_len(int port);
      return gmii(port) ? $urandom_range(64, 90) : $urandom_range(64, 160);
    endfunction

    // Mostly short RC and BE frames, some up to the largest that fits
    static function int background_len(int port, real room, int longest);
      int fits = gmii(port) ? int'($floor(room / 8.0)) - 21 : int'($floor(room / 0.8)) - 32;
      if (fits < longest) longest = fits;
      if (longest < 64) return 0;
      if ($urandom_range(0, 3) == 0) return $urandom_range(64, longest);
      return $urandom_range(64, (longest < 256) ? longest : 256);
    endfunction

    // A tagged BE frame of len bytes with the FCS
    static function nk_frame make_tagged(int in_port, logic [47:0] da, int vid, int len);
      nk_frame frame = make_frame(in_port, da, len);
      frame.data.insert(12, 8'(vid));
      frame.data.insert(12, {4'h0, 4'(vid >> 8)});
      frame.data.insert(12, 8'h00);
      frame.data.insert(12, 8'h81);
      while (frame.data.size() > len - FCS_BYTES) void'(frame.data.pop_back());
      return frame;
    endfunction

    static task configure();
      for (int q = 0; q < NUM_NET_PORTS; q++) begin
        int source = partner(q);
        for (int i = 0; i < windows_of(q); i++) begin
          longint offset = window_offset(q, i);
          set_vl(tt_vl(q, i), tt_entry(source, NUM_PORTS'(1) << q,
                                       offset - longint'(TT_LEAD_NS) - 200, 600));
          write_entry(q, 1, i, offset, window_length(q), tt_vl(q, i));
        end
        set_bank(q, 1, CYCLE_NS, windows_of(q));
        set_port(q, PREG_BACKLOG_BE, 32'd256);
        ref_model.backlog_uncertain[q] = 1'b1;
      end
      for (int p = 0; p < 6; p++) begin
        set_vlan(FLOOD_VID + p, flood_mask(p) | (NUM_PORTS'(1) << p));
        set_vl(rc_vl(p), rc_entry(p, rc_mask(p), p % 8, 0, 0));
      end
      if (EN_HOSTPORT) begin
        set_vlan(HOST_VID, 9'h1FF);
        set_port(HOST_PORT, PREG_VLAN, 32'(HOST_VID));
      end
      ref_model.quota_uncertain[QCLASS_BE] = 1'b1;
      set_free_run(1'b1);
    endtask

    // One untimed frame of an ingress port that fits in room ns, or null
    static function nk_frame background(int port, real room);
      int pick = $urandom_range(0, 99);
      int len;
      if (gmii(port)) begin
        len = background_len(port, room, 400);
        if (len == 0) return null;
        return make_frame(port, (pick < rc_percent) ? critical_da(rc_vl(port)) :
                                                      station(partner(port), 1), len);
      end
      if (pick < rc_percent) begin
        len = background_len(port, room, 1518);
        if (len == 0) return null;
        return make_frame(port, critical_da(rc_vl(port)), len);
      end
      if (pick < rc_percent + 10) begin
        len = background_len(port, room, 256);
        if (len == 0) return null;
        return make_frame(port, station(6 + port % 2, 1), len);
      end
      len = background_len(port, room, 1518);
      if (len < 68) return null;
      return make_tagged(port, station(9, port), FLOOD_VID + port, len);
    endfunction

    // Ingress timeline of one port, in time order
    static task feed(int port, longint start_ns, int cycles);
      int  target = partner(port);
      real cursor = real'(start_ns) + 100.0;
      for (int k = 0; k <= cycles; k++) begin
        for (int i = 0; i < windows_of(target); i++) begin
          real     send = real'(start_ns + longint'(k) * CYCLE_NS + window_offset(target, i)) -
                          TT_LEAD_NS;
          int      len = tt_len(target);
          nk_frame frame;
          forever begin
            frame = background(port, send - 30.0 - cursor);
            if (frame == null) break;
            send_local(frame, cursor);
            cursor += rx_wire(port, frame.len());
          end
          frame = make_frame(port, critical_da(tt_vl(target, i)), len);
          send_local(frame, send);
          cursor = send + rx_wire(port, len);
        end
      end
    endtask

    // Broadcast BE frames from the host at host_gbps while the ports are fed
    static task host_feed();
      while (feeding) begin
        int      len = $urandom_range(64, HOST_LONGEST);
        nk_frame frame = host_bench::make_frame(HOST_PORT, 48'hFFFF_FFFF_FFFF, len - FCS_BYTES);
        host_bench::tx_send(RING_TX_BE, frame);
        #(real'(len + 20) * 8.0 / host_gbps * 1ns);
      end
    endtask

    static task run(bit heavy);
      longint start_ns;
      int     cycles;
      bit     up = 1'b1;
      overload   = heavy;
      rc_percent = heavy ? 10 : 20;
      host_gbps  = heavy ? 3.0 : 1.5;

      // The host bench's start-up, with the schedule model attached as in
      // start_sched
      host_bench::host_start();
      configure_standard();
      sm = new(ref_model, scoreboard, PORT_GMII);
      sched_model = sm;
      ref_model.tt_hook = sm;
      scoreboard.check_priority = 0;
      serial = 0;
      nk_tb_top.u_axil.idle_cycles(4);
      cycles = TT_TARGET / (6 * XGMII_WINDOWS + 2 * GMII_WINDOWS) + 1;
      configure();
      if (EN_HOSTPORT) begin
        host_bench::ring_setup(RING_TX_BE, 512);
        host_bench::host_enable(up);
        check(up, "host port up for its share of the load");
      end

      // The start is taken after the tables are written, which takes tens of us
      start_ns = start_after(20000.0);
      for (int q = 0; q < NUM_NET_PORTS; q++) enable_sched(q, start_ns);
      for (int p = 0; p < NUM_NET_PORTS; p++) feed(p, start_ns, cycles);
      if (EN_HOSTPORT && up) begin
        feeding = 1'b1;
        fork
          host_feed();
        join_none
        wait_local(real'(start_ns) + 100.0);
        wait_local(real'(start_ns + longint'(cycles + 1) * CYCLE_NS));
        feeding = 1'b0;
      end
      wait_done(cycles * 10 + 300);

      // The GMII ports still send their untimed backlog, and the counters are
      // read only once the chip is idle
      wait_idle();
      check_dispatch(TT_TARGET);
      write_results($sformatf("%s: %0d cycles of %0d ns, every egress port offered RC and BE over its line rate%s",
                              heavy ? "test-dispatch-overload" : "test-dispatch", cycles + 1,
                              CYCLE_NS, heavy ? ", BE at 150% or more" : ""));
      write_load(heavy);
    endtask

    // Offered load per egress port, measured from the frames as the PHYs and
    // the host sent them, with the destinations the model gives each frame.
    // Each frame counts its preamble, SFD and a 12-byte gap.
    static task write_load(bit heavy);
      int              fd = $fopen({out_folder, "/results.txt"}, "a");
      realtime         first = -1;
      realtime         last = 0;
      real             span;
      real             bytes[NUM_NET_PORTS][3];
      for (int q = 0; q < NUM_NET_PORTS; q++) for (int c = 0; c < 3; c++) bytes[q][c] = 0.0;
      foreach (scoreboard.frames[i]) begin
        nk_frame frame = scoreboard.frames[i];
        int      kind = (frame.cls == CLASS_TT) ? 0 : (frame.cls == CLASS_RC) ? 1 : 2;
        if (frame.in_port < NUM_NET_PORTS) begin
          if (first < 0 || frame.t_start < first) first = frame.t_start;
          if (frame.t_end > last) last = frame.t_end;
        end
        if (frame.dropped) continue;
        for (int q = 0; q < NUM_NET_PORTS; q++) begin
          if (frame.mask[q]) bytes[q][kind] += real'(frame.len() + 20);
        end
      end
      span = (last - first) / 1ns;
      $fwrite(fd, "offered load per egress port over %.1f us, Gb/s with preamble and 12-byte gap\n",
              span / 1000.0);
      $fwrite(fd, "port  line_gbps  tt_gbps  rc_gbps  be_gbps  rc_be_percent  be_percent  sent_gbps  sent_frames\n");
      for (int q = 0; q < NUM_NET_PORTS; q++) begin
        real line = gmii(q) ? 1.0 : 10.0;
        real tt = bytes[q][0] * 8.0 / span;
        real rc = bytes[q][1] * 8.0 / span;
        real be = bytes[q][2] * 8.0 / span;
        real sent = real'(scoreboard.wire_bytes[q] + 20 * scoreboard.received[q]) * 8.0 /
                    ((scoreboard.last_end[q] - scoreboard.first_start[q]) / 1ns);
        $fwrite(fd, "%4d  %9.1f  %7.3f  %7.3f  %7.3f  %13.1f  %10.1f  %9.3f  %11d\n", q, line, tt,
                rc, be, 100.0 * (rc + be) / line, 100.0 * be / line, sent, scoreboard.received[q]);
        check((rc + be) >= line, $sformatf("port %0d offered RC and BE at %.3f Gb/s, line rate %.1f",
                                           q, rc + be, line));
        if (heavy) check(be >= 1.5 * line, $sformatf("port %0d offered BE at %.3f Gb/s, 150%% of %.1f",
                                                     q, be, line));
      end
      $fclose(fd);
    endtask

  endclass

  // ==========================================================================
  // Acceptance window edges
  // ==========================================================================

  // Frames land a chosen fraction of a nanosecond from their window edge. The
  // receive clock of port 0 runs 100 ppm fast, so its edges sweep the
  // fraction, and each window is written once the frame's SFD instant is
  // known from that clock.
  class window_edge_test extends sched_bench;

    localparam real RX_PPM = 100.0;

    static realtime edge0;
    static realtime period;
    static longint  start_ns;

    // Local SFD instant of a frame whose /S/ column is driven at edge n
    static function real sfd_local(int n);
      return sm.local_at(edge0 + n * period + period / 2 + 5.6ns);
    endfunction

    // First edge after a local instant whose SFD lands at a fraction in [low, high)
    static function int edge_with_fraction(real after, real low, real high);
      int n = int'($ceil((sm.sim_at(after) - edge0) / period));
      forever begin
        real s = sfd_local(n);
        real fraction = s - $floor(s);
        if (fraction >= low && fraction < high) return n;
        n++;
      end
    endfunction

    // Case 0 lands 1 ns before its window, 1 in its first ns, 2 in its last
    // ns and 3 1 ns after it. Returns the SFD instant.
    static task one_frame(int vl, real after, real low, real high, int edge_case,
                          output real sfd);
      int      n = edge_with_fraction(after, low, high);
      real     cycle_start;
      real     s;
      longint  offset;
      longint  width = 300;
      nk_frame frame;
      sfd         = sfd_local(n);
      cycle_start = real'(start_ns) + $floor((sfd - real'(start_ns)) / 10000.0) * 10000.0;
      s           = sfd - cycle_start;
      case (edge_case)
        0:       offset = longint'($floor(s)) + 2;
        1:       offset = longint'($floor(s));
        2:       offset = longint'($floor(s)) + 1 - width;
        default: offset = longint'($floor(s)) - 1 - width;
      endcase
      set_vl(vl, tt_entry(0, NUM_PORTS'(1) << 1, offset, width));
      note($sformatf("VL %03h: SFD %.3f ns into its cycle, window [%0d, %0d)", vl, s, offset,
                     offset + width));
      frame = make_frame(0, critical_da(vl), 80);
      frame.t_start = edge0 + n * period - cable_delay_ns[0] * 1ns - 1ps;
      send_mbx[0].put(frame);
    endtask

    static task run();
      real sfd;
      start_sched();
      set_port_ppm(0, RX_PPM, 0.0);
      for (int i = 0; i < 4; i++) write_entry(1, 1, i, 9000 + 200 * i, 150, 'h300 + i);
      write_entry(0, 1, 0, 9000, 300, 'h3FF);
      set_bank(0, 1, 10000, 1);
      set_bank(1, 1, 10000, 4);
      set_free_run(1'b1);
      start_ns = start_after(20000.0);
      enable_sched(0, start_ns);
      enable_sched(1, start_ns);
      wait_local(real'(start_ns) + 100.0);
      @(negedge nk_tb_top.rx_clk[0]);
      edge0  = $realtime;
      period = 6.4ns * (1.0 + RX_PPM * 1.0e-6);

      // 1 ns before, first ns, last ns, 1 ns after
      one_frame('h300, real'(start_ns) + 1000.0, 0.90, 0.99, 0, sfd);
      one_frame('h301, sfd + 400.0, 0.88, 0.98, 1, sfd);
      one_frame('h302, sfd + 400.0, 0.02, 0.12, 2, sfd);
      one_frame('h303, sfd + 400.0, 0.01, 0.10, 3, sfd);
      wait_done(200);
      check(ref_model.cnt[0][CNT_DROP_WINDOW] == 2, "model drops the two frames outside");
      for (int vl = 'h300; vl < 'h304; vl++) check_vl_stats(vl);
      check_dispatch(0);
    endtask

  endclass

  // ==========================================================================
  // Swaps
  // ==========================================================================

  // Port 1 swaps from bank 1 to a bank whose first window is at offset 0 of
  // the new cycle, then back to a bank whose first window is at offset 1. Each swap is
  // requested 2 us into a cycle, too close to the next boundary, so it takes
  // effect at the one after.
  class sched_swap_test extends sched_bench;

    static task swap_once(int bank, longint first_offset, int first_vl, longint cycle_ns);
      nk_sched_port port = sm.ports[1];
      real          boundary;
      nk_frame      frame;

      // New bank: the tested window first, one more later in the cycle
      write_entry(1, bank, 0, first_offset, 300, first_vl);
      write_entry(1, bank, 1, 6000, 300, 'h311);
      set_bank(1, bank, cycle_ns, 2);
      wr(REG_IRQ_CAUSE, 32'(1 << IRQ_SCHED));
      wait_local(port.cycles[$] + 2000.0);
      request_swap(1);
      boundary = sm.swap_instant(1);
      check(boundary - port.cycles[$] > 10000.0 - 1.0, "swap request past the nearer boundary");
      expect_reg(sched_reg(1, SREG_STATUS), 32'h2, 32'h2, "swap pending");

      // One frame for each window of the new bank's first cycle
      frame = make_frame(0, critical_da(first_vl), 100);
      send_local(frame, boundary + real'(first_offset) - 5000.0);
      frame = make_frame(0, critical_da('h311), 100);
      send_local(frame, boundary + 6000.0 - 5000.0);
      wait_local(boundary - 10.0);
      expect_reg(REG_IRQ_CAUSE, 32'h0, 32'(1 << IRQ_SCHED), "IRQ_CAUSE.SCHED before the boundary");
      wait_local(boundary + 7000.0);
      expect_reg(sched_reg(1, SREG_STATUS), 32'(bank), 32'h3, "active bank after the swap");
      expect_reg(REG_IRQ_CAUSE, 32'(1 << IRQ_SCHED), 32'(1 << IRQ_SCHED),
                 "IRQ_CAUSE.SCHED after the boundary");
    endtask

    static task run();
      longint start_ns;
      start_sched();
      for (int vl = 'h310; vl < 'h314; vl++) set_vl(vl, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0));
      write_entry(1, 1, 0, 3000, 300, 'h312);
      write_entry(1, 1, 1, 8000, 300, 'h313);
      set_bank(1, 1, 10000, 2);
      set_free_run(1'b1);
      start_ns = start_after(10000.0);
      enable_sched(1, start_ns);
      wait_local(real'(start_ns) + 100.0);
      swap_once(0, 0, 'h310, 12000);
      swap_once(1, 1, 'h310, 10000);
      wait_done(100);
      check(sm.ports[1].swaps == 2, "two swaps in the model");
      check_dispatch(4);
    endtask

  endclass

  // Review finding R2: a swap requested while a 9,216-byte BE frame is on the
  // wire of an XGMII and of a GMII port. The new bank's window at offset 0
  // must find the wire free and launch on time.
  class sched_swap_long_frame_test extends sched_bench;

    static task swap_during_frame(int port, int source, int vl, realtime delay);
      real boundary;
      if (gmii(port)) begin
        while (!nk_tb_top.g_phy[7].g_gmii.u_phy.tx_active) #(10ns);
      end else begin
        while (!nk_tb_top.g_phy[1].g_xgmii.u_phy.tx_active) #(10ns);
      end
      #(delay);
      request_swap(port);
      boundary = sm.swap_instant(port);
      send_local(make_frame(source, critical_da(vl), 100), boundary - 5000.0);
    endtask

    static task run();
      longint start_ns;
      start_sched();
      set_vl('h320, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0));
      set_vl('h321, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0));
      set_vl('h330, tt_entry(6, NUM_PORTS'(1) << 7, 0, 0));
      set_vl('h331, tt_entry(6, NUM_PORTS'(1) << 7, 0, 0));

      // Old banks leave room for the long frame, new banks open at offset 0
      write_entry(1, 1, 0, 9000, 500, 'h320);
      set_bank(1, 1, 10000, 1);
      write_entry(1, 0, 0, 0, 500, 'h321);
      set_bank(1, 0, 10000, 1);
      write_entry(7, 1, 0, 95000, 2000, 'h330);
      set_bank(7, 1, 100000, 1);
      write_entry(7, 0, 0, 0, 2000, 'h331);
      set_bank(7, 0, 100000, 1);
      set_free_run(1'b1);
      start_ns = start_after(10000.0);
      enable_sched(1, start_ns);
      enable_sched(7, start_ns);

      // Long BE frames from ports 0 and 6, each swap 2 us or 20 us into its
      // frame on the wire
      send_local(make_frame(0, station(1, 1), MAX_FRAME_BYTES), real'(start_ns));
      send_local(make_frame(6, station(7, 1), MAX_FRAME_BYTES), real'(start_ns));
      fork
        swap_during_frame(1, 0, 'h321, 2us);
        swap_during_frame(7, 6, 'h331, 20us);
      join
      wait_done(450);
      check(sm.ports[1].swaps == 1 && sm.ports[7].swaps == 1, "one swap on each port");
      check_dispatch(2);
    endtask

  endclass

  // ==========================================================================
  // Guard band
  // ==========================================================================

  // A 9,216-byte BE frame is ready on GMII port 7 about 1 us before a TT
  // window. It is held back, the TT frame leaves on time, and the BE frame
  // follows the window.
  class guard_long_be_test extends sched_bench;

    static task run();
      longint  start_ns;
      nk_frame be;
      nk_frame tt;
      real     window;
      start_sched();
      set_vl('h340, tt_entry(5, NUM_PORTS'(1) << 7, 0, 0));
      write_entry(7, 1, 0, 80000, 1000, 'h340);
      set_bank(7, 1, 100000, 1);
      set_free_run(1'b1);
      start_ns = start_after(5000.0);
      enable_sched(7, start_ns);
      window = real'(start_ns) + 80000.0;
      be = make_frame(6, station(7, 1), MAX_FRAME_BYTES);
      send_local(be, window - 1000.0 - rx_wire(6, MAX_FRAME_BYTES));
      tt = make_frame(5, critical_da('h340), 100);
      send_local(tt, window - 5000.0);
      wait_done(300);
      check(be.arrived_copies == 1 && tt.arrived_copies == 1, "TT and long BE frame both sent");
      check(nk_tb_top.g_phy[7].g_gmii.u_phy.tx_start > sm.sim_at(window + 1000.0),
            "long BE frame started after the TT window");
      check_dispatch(1);
    endtask

  endclass

  // Review finding R3: untimed heads longer than the longest gap are dropped
  // and counted, and the frames behind them are sent.
  class guard_never_fits_test extends sched_bench;

    static task run();
      longint start_ns;
      start_sched();
      for (int i = 0; i < 10; i++) set_vl('h350 + i, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0));
      for (int i = 0; i < 10; i++) write_entry(1, 1, i, 1000 * i + 100, 200, 'h350 + i);
      set_bank(1, 1, 10000, 10);
      set_free_run(1'b1);
      start_ns = start_after(5000.0);
      enable_sched(1, start_ns);

      // Longest gap 800 ns: 1,000 bytes never fit, 600 bytes do
      for (int i = 0; i < 4; i++) begin
        send_local(make_frame(0, station(1, 1), (i % 2) ? 600 : 1000),
                   real'(start_ns) + 500.0);
        send_local(make_frame(0, critical_da(rc_vl(0)), (i % 2) ? 1000 : 600),
                   real'(start_ns) + 500.0);
      end
      for (int i = 0; i < 20; i++) begin
        send_local(make_frame(0, critical_da('h350 + (i % 10)), 100),
                   real'(start_ns) + 1000.0 + real'(i) * 1000.0);
      end
      wait_done(100);
      check(ref_model.cnt[1][CNT_DROP_GUARD] == 4, "model drops four heads at the guard band");
      check_dispatch(20);
    endtask

  endclass

  // Review finding R11: an idle wire and a BE frame ready a few hundred ns
  // before a TT window. It may start only if it ends before the window when
  // started at now plus D_START.
  class guard_start_delay_test extends sched_bench;

    static task run();
      longint start_ns;
      start_sched();
      for (int i = 0; i < 5; i++) set_vl('h360 + i, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0));
      for (int i = 0; i < 5; i++) write_entry(1, 1, i, 2000 * i + 1500, 300, 'h360 + i);
      set_bank(1, 1, 10000, 5);
      set_free_run(1'b1);
      start_ns = start_after(5000.0);
      enable_sched(1, start_ns);

      // One window in two, a TT frame 3.2 us ahead and a 220-byte BE frame
      // that ends its reception 450 to 70 ns before the window
      for (int i = 0; i < 80; i++) begin
        real window = real'(start_ns) + 10000.0 + real'(i) * 4000.0 + 1500.0;
        real ready = window - 450.0 + real'(i % 20) * 20.0;
        send_local(make_frame(0, critical_da('h360 + (i * 2) % 5), 100), window - 3200.0);
        send_local(make_frame(0, station(1, 1), 220), ready - rx_wire(0, 220));
      end
      wait_done(400);
      check_dispatch(80);
    endtask

  endclass

  // ==========================================================================
  // TT queue rules
  // ==========================================================================

  // Review finding R4: heads older than one cycle at their window and heads
  // longer than their window are dropped at the staging instant.
  class tt_stale_test extends sched_bench;

    static task run();
      longint start_ns;
      real    window;
      start_sched();
      set_vl('h370, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0, 3));
      set_vl('h371, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0));
      write_entry(1, 1, 0, 4000, 300, 'h370);
      write_entry(1, 1, 1, 7000, 150, 'h371);
      set_bank(1, 1, 10000, 2);
      set_free_run(1'b1);
      start_ns = start_after(5000.0);
      enable_sched(1, start_ns);

      // Two frames of VL 370 before window k and one after it. The first
      // leaves at k, the second is over a cycle old at k+1, the third leaves
      // at k+1. A frame of VL 371 needs 178.4 ns with the margin, more than
      // its 150 ns window, and the next one fits.
      window = real'(start_ns) + 24000.0;
      send_local(make_frame(0, critical_da('h370), 100), window - 6000.0);
      send_local(make_frame(0, critical_da('h370), 120), window - 5000.0);
      send_local(make_frame(0, critical_da('h371), 200), window - 1000.0);
      send_local(make_frame(0, critical_da('h370), 140), window + 500.0);
      send_local(make_frame(0, critical_da('h371), 100), window + 9000.0);
      wait_done(100);
      check(ref_model.cnt[1][CNT_DROP_TT_LATE] == 2, "model drops one stale and one long head");
      check_dispatch(3);
    endtask

  endclass

  // TT queue limits at commit: a limit of 0 counts as 1, and a limit of 2
  // takes two frames
  class tt_limit_test extends sched_bench;

    static task run();
      longint start_ns;
      real    cycle;
      start_sched();
      set_vl('h380, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0, 0));
      set_vl('h381, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0, 2));
      write_entry(1, 1, 0, 4000, 300, 'h380);
      write_entry(1, 1, 1, 6000, 300, 'h381);
      set_bank(1, 1, 10000, 2);
      set_free_run(1'b1);
      start_ns = start_after(5000.0);
      enable_sched(1, start_ns);

      // All frames after the windows of cycle 1 and before those of cycle 2
      cycle = real'(start_ns) + 20000.0;
      for (int i = 0; i < 2; i++) begin
        send_local(make_frame(0, critical_da('h380), 100 + i), cycle - 3000.0 + i * 500.0);
      end
      for (int i = 0; i < 3; i++) begin
        send_local(make_frame(0, critical_da('h381), 100 + i), cycle - 1500.0 + i * 500.0);
      end
      wait_done(100);
      check(ref_model.cnt[1][CNT_DROP_TT_LIMIT] == 2, "model refuses one frame of each VL");
      check_dispatch(2);
    endtask

  endclass

  // Review finding R1: dispatch stops with a staged frame. The staged frame
  // is launched, queued TT frames are drained, later TT frames are pruned, and
  // a short BE frame passes while a TT frame is staged.
  class tt_sync_loss_test extends sched_bench;

    static task run();
      longint  start_ns;
      real     window;
      nk_frame be;
      start_sched();
      set_vl('h390, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0));
      set_vl('h391, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0));
      write_entry(1, 1, 0, 4000, 300, 'h390);
      write_entry(1, 1, 1, 8000, 300, 'h391);
      set_bank(1, 1, 10000, 2);
      set_free_run(1'b1);
      start_ns = start_after(5000.0);
      enable_sched(1, start_ns);

      // FREE_RUN cleared while the first frame is staged
      window = real'(start_ns) + 24000.0;
      send_local(make_frame(0, critical_da('h390), 100), window - 5000.0);
      send_local(make_frame(0, critical_da('h391), 100), window - 4000.0);
      be = make_frame(0, station(1, 1), 64);
      send_local(be, window - 950.0 - rx_wire(0, 64));
      wait_local(window - 600.0);
      set_free_run(1'b0);
      wait_local(window - 20.0);
      check(be.arrived_copies == 1, "short BE frame sent while a TT frame was staged");

      // TT frames while dispatch is inactive are pruned at commit
      send_local(make_frame(0, critical_da('h390), 100), sm.local_now + 1000.0);
      wait_done(50);

      // Dispatch again, then stopped by SCHED_CTRL with a frame staged
      set_free_run(1'b1);
      window = sm.ports[1].cycles[$] + 20000.0 + 4000.0;
      send_local(make_frame(0, critical_da('h390), 100), window - 5000.0);
      send_local(make_frame(0, critical_da('h391), 100), window - 4000.0);
      wait_local(window - 500.0);
      disable_sched(1);
      wait_done(50);
      check_dispatch(2);
    endtask

  endclass

  // ==========================================================================
  // Corrections across dispatch instants
  // ==========================================================================

  // Slews forward and back run across many windows of port 1. Steps forward
  // and back are requested while a frame is staged, so each waits for the
  // launch and neither misses nor repeats a window.
  class slew_dispatch_test extends sched_bench;

    static task step(longint delta);
      wr(REG_STEP_LO, delta[31:0]);
      wr(REG_STEP_HI, delta[63:32]);
    endtask

    static task run();
      longint      start_ns;
      int          sent = 0;
      logic [31:0] status;
      real         cycle;
      start_sched();
      set_vl('h3A0, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0));
      set_vl('h3A1, tt_entry(0, NUM_PORTS'(1) << 1, 0, 0));
      write_entry(1, 1, 0, 2000, 300, 'h3A0);
      write_entry(1, 1, 1, 7000, 300, 'h3A1);
      set_bank(1, 1, 10000, 2);
      set_free_run(1'b1);
      start_ns = start_after(5000.0);
      enable_sched(1, start_ns);

      // Slew by +30 ns, then by -30 ns, with a frame in every window
      wait_local(real'(start_ns) + 500.0);
      wr(REG_ADJUST, 32'd30);
      for (int k = 1; k <= 36; k++) begin
        cycle = real'(start_ns) + real'(k) * 10000.0;
        if (k == 19) wr(REG_ADJUST, -32'sd30);
        send_local(make_frame(0, critical_da('h3A0), 100), cycle - 2000.0);
        send_local(make_frame(0, critical_da('h3A1), 100), cycle + 3000.0);
        sent += 2;
        wait_local(cycle);
      end

      // Steps of +1,500 and -1,500 ns requested 500 ns before a launch
      for (int i = 0; i < 2; i++) begin
        cycle = sm.ports[1].cycles[$] + 10000.0;
        send_local(make_frame(0, critical_da('h3A0), 100), cycle + 2000.0 - 4000.0);
        wait_local(cycle + 2000.0 - 500.0);
        step(i ? -64'sd1500 : 64'sd1500);
        rd(REG_TIME_STATUS, status);
        check(status[0], "step waits while a frame is staged");
        wait_local(cycle + 5000.0);
        sent++;
      end
      wait_done(100);
      check(sm.steps_seen == 2, $sformatf("%0d steps seen on the time base", sm.steps_seen));
      check_dispatch(sent);
    endtask

  endclass

  // ==========================================================================
  // Link down and BE overload with schedules running
  // ==========================================================================

  // The link of port 2 goes down in the middle of a multicast RC frame while
  // TT runs on ports 1 to 3
  class tt_link_mc_test extends sched_bench;

    static task run();
      longint  start_ns;
      realtime limit;
      start_sched();
      set_vl(rc_vl(0), rc_entry(0, 9'h00E, 0, 0, 0));
      for (int q = 1; q < 4; q++) begin
        set_vl('h3B0 + q, tt_entry(4, NUM_PORTS'(1) << q, 0, 0));
        write_entry(q, 1, 0, 1000, 300, 'h3B0 + q);
        write_entry(q, 1, 1, 6000, 300, 'h3B0 + q);
        set_bank(q, 1, 10000, 2);
      end
      set_free_run(1'b1);
      start_ns = start_after(5000.0);
      for (int q = 1; q < 4; q++) enable_sched(q, start_ns);

      // TT in every window for 100 us, multicast RC frames of 1,500 bytes
      for (int k = 1; k < 11; k++) begin
        for (int w = 0; w < 2; w++) begin
          for (int q = 1; q < 4; q++) begin
            send_local(make_frame(4, critical_da('h3B0 + q), 100),
                       real'(start_ns + k * 10000 + w * 5000) + 1000.0 - 4000.0 + q * 200.0);
          end
        end
      end
      for (int i = 0; i < 40; i++) begin
        send_local(make_frame(0, critical_da(rc_vl(0)), 1500),
                   real'(start_ns) + 3000.0 + i * 2000.0);
      end

      // Port 2 down early in a frame it is sending
      limit = $realtime + 100us;
      while (!(nk_tb_top.g_phy[2].g_xgmii.u_phy.tx_active &&
               nk_tb_top.g_phy[2].g_xgmii.u_phy.tx_bytes.size() > 100 &&
               nk_tb_top.g_phy[2].g_xgmii.u_phy.tx_bytes.size() < 400) && $realtime < limit) begin
        #(1ns);
      end
      check($realtime < limit, "port 2 started a multicast frame before its link went down");
      abort_allowed[2] = 1'b1;
      link_cmd[2] = 1'b0;
      ref_model.set_link(2, 1'b0, $realtime);
      scoreboard.link_down(2);
      sm.link_down(2);
      wait_done(200);
      check(scoreboard.aborted[2] == 1, "frame in flight on port 2 aborted");
      link_cmd[2] = 1'b1;
      ref_model.set_link(2, 1'b1, $realtime);
      wait_link(9'h0FF);
      check_dispatch(40);
    endtask

  endclass

  // BE offered at three times the line rate of port 1 while TT and RC run,
  // and BE at half the line rate of port 5, which must lose nothing
  class be_overload_test extends sched_bench;

    static task run();
      longint start_ns;
      real    at;
      start_sched();
      for (int q = 0; q < NUM_NET_PORTS; q++) begin
        if (gmii(q)) continue;
        for (int i = 0; i < 5; i++) write_entry(q, 1, i, 1000 + 2000 * i, 200, 'h3C0 + q);
        set_bank(q, 1, 10000, 5);
      end
      set_vl('h3C1, tt_entry(6, NUM_PORTS'(1) << 1, 0, 0, 3));
      set_vl('h3C5, tt_entry(7, NUM_PORTS'(1) << 5, 0, 0, 3));
      set_vl(rc_vl(2), rc_entry(2, NUM_PORTS'(1) << 1, 2, 0, 0));
      set_port(1, PREG_BACKLOG_BE, 32'd512);
      ref_model.backlog_uncertain[1] = 1'b1;
      set_free_run(1'b1);
      start_ns = start_after(5000.0);
      for (int q = 0; q < NUM_NET_PORTS; q++) if (!gmii(q)) enable_sched(q, start_ns);

      // Ports 0, 2 and 3 flood port 1 with BE, and port 2 adds RC
      for (int p = 0; p < 4; p++) begin
        if (p == 1) continue;
        at = real'(start_ns) + 200.0;
        for (int i = 0; i < 300; i++) begin
          bit      rc = (p == 2 && i % 5 == 0);
          nk_frame frame = make_frame(p, rc ? critical_da(rc_vl(2)) : station(1, 1),
                                      rc ? 128 : $urandom_range(64, 1518));
          send_local(frame, at);
          at += rx_wire(p, frame.len());
        end
      end

      // TT to ports 1 and 5 from the GMII ports, in every window
      for (int k = 1; k < 30; k++) begin
        for (int i = 0; i < 5; i++) begin
          real window = real'(start_ns + k * 10000 + 1000 + 2000 * i);
          send_local(make_frame(6, critical_da('h3C1), 80), window - 4950.0);
          send_local(make_frame(7, critical_da('h3C5), 80), window - 4950.0);
        end
      end

      // Port 4 to port 5 at half the line rate
      at = real'(start_ns) + 300.0;
      for (int i = 0; i < 400; i++) begin
        send_local(make_frame(4, station(5, 1), 256), at);
        at += 2.0 * rx_wire(4, 256);
      end
      wait_done(600);
      check_dispatch(290);
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_sched_test(string name, output bit found);
    found = 1;
    case (name)
      "dispatch":              dispatch_test::run(1'b0);
      "dispatch_overload":     dispatch_test::run(1'b1);
      "window_edge":           window_edge_test::run();
      "sched_swap":            sched_swap_test::run();
      "sched_swap_long_frame": sched_swap_long_frame_test::run();
      "guard_long_be":         guard_long_be_test::run();
      "guard_never_fits":      guard_never_fits_test::run();
      "guard_start_delay":     guard_start_delay_test::run();
      "tt_stale":              tt_stale_test::run();
      "tt_limit":              tt_limit_test::run();
      "tt_sync_loss":          tt_sync_loss_test::run();
      "slew_dispatch":         slew_dispatch_test::run();
      "tt_link_mc":            tt_link_mc_test::run();
      "be_overload":           be_overload_test::run();
      default:                 found = 0;
    endcase
  endtask
