// ============================================================================
// nk_tb_drain_tests.svh : queue drain across short link downs
// ============================================================================

  // ==========================================================================
  // Short link downs
  // ==========================================================================

  // Common steps of the drain tests. A short transmit reset takes the port
  // down, and the models drain every copy waiting there at once, because
  // each of them was committed long before the reset. Such a copy must never
  // be sent, and counts CNT_DROP_DRAIN once (Interface Specification,
  // sections 6.6 and 12.3).
  class drain_bench extends sched_bench;

    localparam real CORE_NS        = 1000.0 / 600.0;
    localparam real LINK_UP_NS     = 3000.0;
    localparam int  DOWN_CYCLES    = 192;
    localparam real WALK_BOUND_NS  = 4200.0 * CORE_NS;
    localparam int  RC_VL_BASE     = 'h280;

    static nk_frame drained[$];
    static int      drained_port[$];
    static nk_frame kept[$];
    static int      kept_port[$];
    static int      episode_drains;
    static realtime last_up;
    static real     ignored;

    static function bit tx_active(int port);
      return reset_phase_test::tx_active(port);
    endfunction

    static function int rc_link(int in_port, int queue);
      return RC_VL_BASE + in_port * 8 + queue;
    endfunction

    // RC links from every network port to the port, one per queue
    static task rc_links_to(int port);
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        for (int q = 0; q < 8; q++) begin
          set_vl(rc_link(p, q), rc_entry(p, NUM_PORTS'(1) << port, q, 0, 0));
        end
      end
    endtask

    static function nk_frame rc_frame(int in_port, int port, int queue, int len);
      return make_frame(in_port, critical_da(rc_link(in_port, queue)), len);
    endfunction

    static function nk_frame be_frame(int in_port, int port, int len);
      return make_frame(in_port, station(port, 1), len);
    endfunction

    // Frames sent back to back from a local time on, and the local time
    // after the last
    static task send_train(nk_frame frames[$], real from, output real last);
      real cursor = from;
      foreach (frames[i]) begin
        send_local(frames[i], cursor);
        cursor += rx_wire(frames[i].in_port, frames[i].len());
      end
      last = cursor;
    endtask

    static function int waiting_at(int port);
      int count = 0;
      foreach (scoreboard.pending[port][i]) if (!scoreboard.pending[port][i].arrived) count++;
      return count;
    endfunction

    // ========================================================================
    // Model side of a link down
    // ========================================================================

    static function void drain_copies(int port, string what);
      nk_frame untimed[$];
      nk_frame timed[$];
      int      left;

      foreach (scoreboard.pending[port][i]) begin
        nk_copy copy = scoreboard.pending[port][i];
        if (copy.arrived) continue;
        check($realtime - copy.frame.t_end > ref_model.commit_lag_ns * 1ns,
              $sformatf("%s: %s committed before the link down", what, copy.frame.describe()));
        if (copy.frame.cls == CLASS_TT) timed.push_back(copy.frame);
        else untimed.push_back(copy.frame);
      end

      foreach (untimed[i]) begin
        sm.retract(untimed[i], port);
        ref_model.copy_drained(untimed[i], port);
        ref_model.copy_released(untimed[i], port, $realtime);
        ref_model.count(port, CNT_DROP_DRAIN);
        drained.push_back(untimed[i]);
        drained_port.push_back(port);
      end
      episode_drains += untimed.size();

      // The schedule model drains the TT queues and counts them
      sm.link_down(port);
      foreach (timed[i]) begin
        bit still = 0;
        foreach (scoreboard.pending[port][j]) if (scoreboard.pending[port][j].frame == timed[i]) still = 1;
        if (still) continue;
        drained.push_back(timed[i]);
        drained_port.push_back(port);
        episode_drains++;
      end
      left = waiting_at(port);
      check(left == 0, $sformatf("%s: %0d copies at port %0d left undecided by the models", what,
                                 left, port));
      note($sformatf("%s: %0d untimed and %0d TT copies drained at port %0d", what,
                     untimed.size(), timed.size(), port));
    endfunction

    // TT copies committed since the last return, which the port drains as
    // well (section 6.6, fourth return)
    static function void drain_tt_since(int port, string what);
      nk_frame timed[$];
      foreach (scoreboard.pending[port][i]) begin
        nk_copy copy = scoreboard.pending[port][i];
        if (!copy.arrived && copy.frame.cls == CLASS_TT) timed.push_back(copy.frame);
      end
      sm.drain_tt(port);
      foreach (timed[i]) begin
        bit still = 0;
        foreach (scoreboard.pending[port][j]) if (scoreboard.pending[port][j].frame == timed[i]) still = 1;
        check(!still, $sformatf("%s: %s drained by the model", what, timed[i].describe()));
        drained.push_back(timed[i]);
        drained_port.push_back(port);
        episode_drains++;
      end
    endfunction

    // ========================================================================
    // One short transmit reset
    // ========================================================================

    // Held for port_cycles falling edges of the port clock, or for
    // core_cycles rising core edges when port_cycles is 0
    static task short_down(int port, int port_cycles, int core_cycles, string what);
      logic [31:0] status;
      realtime     asserted;
      realtime     limit;
      int unsigned aborted_before = scoreboard.aborted[port];
      bit          sending;

      nk_tb_top.wait_tx_edge(port, 1'b0);
      abort_allowed[port] = 1'b1;
      tx_cut_ok[port]     = 1'b1;
      sending             = tx_active(port);
      nk_tb_top.tx_rst_n[port] = 1'b0;
      asserted = $realtime;
      drain_copies(port, what);
      if (port_cycles > 0) begin
        repeat (port_cycles) nk_tb_top.wait_tx_edge(port, 1'b0);
      end else begin
        repeat (core_cycles) @(posedge nk_tb_top.core_clk);
        #(0.3ns);
      end
      nk_tb_top.tx_rst_n[port] = 1'b1;
      note($sformatf("%s: transmit reset of port %0d held %.3f ns", what, port,
                     ($realtime - asserted) / 1ns));

      // Down for at least 192 core cycles, then up within 3 us
      nk_tb_top.u_axil.idle_cycles(16);
      rd(REG_LINK_STATUS, status);
      check(!status[port], $sformatf("%s: LINK_STATUS bit %0d clear after the short reset", what,
                                     port));
      repeat (2) nk_tb_top.wait_tx_edge(port, 1'b1);
      tx_cut_ok[port] = 1'b0;
      limit = asserted + LINK_UP_NS * 1ns;
      do begin
        rd(REG_LINK_STATUS, status);
      end while (!status[port] && $realtime < limit);
      check(status[port], $sformatf("%s: port %0d link up within %.0f ns", what, port, LINK_UP_NS));
      check($realtime - asserted >= real'(DOWN_CYCLES) * CORE_NS * 1ns,
            $sformatf("%s: port %0d down %.0f ns, at least %0d core cycles", what, port,
                      ($realtime - asserted) / 1ns, DOWN_CYCLES));
      last_up = $realtime;

      // Only the frame on the pins is cut
      #(200ns);
      check(scoreboard.aborted[port] - aborted_before == sending,
            $sformatf("%s: port %0d cut %0d frames, %0d on the pins at the reset", what, port,
                      scoreboard.aborted[port] - aborted_before, sending));
    endtask

    // ========================================================================
    // Checks
    // ========================================================================

    static task expect_drain_count(int port, logic [31:0] start_value, int count, string what);
      logic [31:0] value;
      rd(counter_reg(port, CNT_DROP_DRAIN), value);
      check(value - start_value == (EN_STATISTICS ? 32'(count) : 32'd0),
            $sformatf("%s: CNT_DROP_DRAIN of port %0d rose by %0d, expected %0d", what, port,
                      value - start_value, EN_STATISTICS ? count : 0));
    endtask

    static task read_drain(int port, output logic [31:0] value);
      rd(counter_reg(port, CNT_DROP_DRAIN), value);
    endtask

    // A drained copy that is sent fails in the scoreboard as unexpected, and
    // every kept one must go out once
    static function void check_fates();
      foreach (kept[i]) begin
        int seen = 0;
        foreach (scoreboard.sent_log[kept_port[i]][j]) begin
          if (scoreboard.sent_log[kept_port[i]][j] == kept[i]) seen++;
        end
        check(seen == 1, $sformatf("%s committed after the return, sent %0d times at port %0d",
                                   kept[i].describe(), seen, kept_port[i]));
      end
    endfunction

    // Frames committed after the return leave each port in commit order
    // within their stream
    static function void check_kept_order(int port);
      int last_index[int];
      foreach (scoreboard.sent_log[port][j]) begin
        nk_frame frame = scoreboard.sent_log[port][j];
        int      stream;
        int      rank = -1;
        foreach (kept[i]) if (kept[i] == frame && kept_port[i] == port) rank = i;
        if (rank < 0) continue;
        stream = frame.in_port * 64 + int'(frame.cls) * 8 + int'(frame.queue);
        if (frame.cls == CLASS_TT) stream = 'h10000 + int'(frame.vl);
        if (last_index.exists(stream)) begin
          check(rank > last_index[stream], $sformatf("port %0d: %s sent in commit order", port,
                                                      frame.describe()));
        end
        last_index[stream] = rank;
      end
    endfunction

    static function void keep(nk_frame frames[$], int port);
      foreach (frames[i]) begin
        kept.push_back(frames[i]);
        kept_port.push_back(port);
      end
    endfunction

    static task begin_test();
      start_sched();
      drained.delete();
      drained_port.delete();
      kept.delete();
      kept_port.delete();
      set_free_run(1'b1);
    endtask

    static task end_test(int min_launches);
      wait_done(300);
      wait_idle();
      check_fates();
      for (int p = 0; p < NUM_NET_PORTS; p++) check_kept_order(p);
      note($sformatf("%0d copies drained, %0d kept across the link downs", drained.size(),
                     kept.size()));
      check_dispatch(min_launches);
    endtask

  endclass

  // ==========================================================================
  // RC and BE queues across a short transmit reset
  // ==========================================================================

  // A long BE frame is on the pins of the port and RC and BE frames from
  // four other ports wait behind it in three RC queues and two BE queues, one
  // of them behind a second long frame. A transmit reset of one port cycle,
  // or of six core cycles, cuts the frame on the pins and drains every queued
  // frame. Frames of the same streams committed after the link returns are
  // sent in order. Run on XGMII port 0 and GMII port 6.
  class drain_rc_be_test extends drain_bench;

    static task episode(int port, int port_cycles, int core_cycles);
      string       what = $sformatf("port %0d, reset of %0d port cycles or %0d core cycles", port,
                                    port_cycles, core_cycles);
      int          sources[4] = '{1, 2, 3, 4};
      int          long_len = gmii(port) ? 2000 : 9000;
      nk_frame     trains[4][$];
      nk_frame     after[4][$];
      logic [31:0] drains_before;
      realtime     limit;
      real         now;
      real         later;
      real         longest = 0.0;

      rc_links_to(port);
      read_drain(port, drains_before);
      episode_drains = 0;

      // Two long frames reach BE queue 0 together, and the short frames
      // come once one of them is on the pins
      trains[0].push_back(be_frame(sources[0], port, long_len));
      trains[3].push_back(be_frame(sources[3], port, long_len));
      for (int k = 0; k < 6; k++) trains[0].push_back(be_frame(sources[0], port, 64 + 40 * k));
      for (int s = 1; s < 4; s++) begin
        for (int k = 0; k < 8; k++) begin
          int len = 64 + ((k * 37 + s * 11) % 200);
          if (k % 2 == 0) trains[s].push_back(rc_frame(sources[s], port, s * 2 - 1, len));
          else trains[s].push_back(be_frame(sources[s], port, len));
        end
      end
      now   = sm.local_now + 500.0;
      later = now + rx_wire(sources[0], long_len) + 600.0;
      for (int s = 0; s < 4; s++) begin
        real last;
        send_train(trains[s], (s == 1 || s == 2) ? later : now, last);
        if (last > longest) longest = last;
      end

      // Reset while the first long frame is on the pins, every frame behind
      // it committed
      wait_local(longest + 1200.0);
      check(tx_active(port), $sformatf("%s: long frame still on the pins at the reset", what));
      short_down(port, port_cycles, core_cycles, what);
      check(episode_drains == 2 + 6 + 3 * 8, $sformatf("%s: %0d copies waiting at the reset, expected %0d",
                                                       what, episode_drains, 2 + 6 + 3 * 8));

      // The same streams again once the link is back
      now = sm.local_now + 50.0;
      for (int s = 0; s < 4; s++) begin
        for (int k = 0; k < 4; k++) begin
          int len = 64 + ((k * 53 + s * 7) % 300);
          if (s > 0 && k % 2 == 0) after[s].push_back(rc_frame(sources[s], port, s * 2 - 1, len));
          else after[s].push_back(be_frame(sources[s], port, len));
        end
        send_train(after[s], now, ignored);
        keep(after[s], port);
      end
      limit = $realtime + 100us;
      #(10us);
      while (waiting_at(port) != 0 && $realtime < limit) #(1us);
      check(waiting_at(port) == 0, $sformatf("%s: every frame committed after the return sent", what));
      expect_drain_count(port, drains_before, episode_drains, what);
    endtask

    static task run();
      begin_test();
      set_port(3, PREG_VLAN, 32'h0000_5001);
      episode(0, 1, 0);
      episode(0, 0, 6);
      episode(6, 1, 0);
      episode(6, 0, 6);
      end_test(0);
    endtask

  endclass

  // ==========================================================================
  // TT queues of many VLs across a short transmit reset
  // ==========================================================================

  // Sixteen VLs to XGMII port 0 and eight to GMII port 6, spread over the
  // whole VL range, each with two TT frames queued ahead of its window. A
  // short transmit reset drains them all. Right after the link returns, a
  // TT frame is committed for the VL with the highest number, whose window
  // comes first and before a walk of the TT queues could reach it, and for
  // two others. Each must be sent in its window this cycle, behind the old
  // frames of its own queue.
  class drain_tt_test extends drain_bench;

    localparam longint CYCLE_NS = 20000;

    static int vls[NUM_NET_PORTS][$];

    static function longint window_at(int port, int index);
      return gmii(port) ? 9000 + longint'(index) * 1100 : 9000 + longint'(index) * 600;
    endfunction

    static function longint window_width(int port);
      return gmii(port) ? 1000 : 300;
    endfunction

    static function int frame_len(int port, int index);
      return gmii(port) ? 64 + (index % 3) * 6 : 80 + (index % 5) * 8;
    endfunction

    static function int source(int index);
      return 1 + index % 5;
    endfunction

    static task configure(int port, int count);
      vls[port].delete();
      vls[port].push_back(NUM_VLS - 1 - port);
      for (int k = 1; k < count; k++) begin
        vls[port].push_back(16 + port + (k - 1) * ((NUM_VLS - 64) / (count - 1)));
      end
      for (int k = 0; k < count; k++) begin
        set_vl(vls[port][k], tt_entry(source(k), NUM_PORTS'(1) << port, 0, 0, 4));
        write_entry(port, 1, k, window_at(port, k), window_width(port), vls[port][k]);
      end
      set_bank(port, 1, CYCLE_NS, count);
    endtask

    static task episode(int port, real cycle_start, int port_cycles, int core_cycles);
      string       what = $sformatf("TT of port %0d, reset of %0d port cycles or %0d core cycles",
                                    port, port_cycles, core_cycles);
      nk_frame     trains[5][$];
      nk_frame     fresh[$];
      int          picks[3];
      logic [31:0] drains_before;
      real         now;

      read_drain(port, drains_before);
      episode_drains = 0;

      // Two frames for each VL, received early in the cycle
      for (int k = 0; k < vls[port].size(); k++) begin
        for (int n = 0; n < 2; n++) begin
          trains[k % 5].push_back(make_frame(source(k), critical_da(vls[port][k]),
                                             frame_len(port, k)));
        end
      end
      wait_local(cycle_start + 200.0);
      for (int s = 0; s < 5; s++) send_train(trains[s], cycle_start + 500.0, ignored);

      // Reset 5 us into the cycle, with no window staged
      wait_local(cycle_start + 5000.0);
      short_down(port, port_cycles, core_cycles, what);
      check(episode_drains == 2 * vls[port].size(),
            $sformatf("%s: %0d TT copies queued at the reset, expected %0d", what, episode_drains,
                      2 * vls[port].size()));
      check(sm.local_now < cycle_start + real'(window_at(port, 0)) - 3000.0,
            $sformatf("%s: link back 3 us ahead of the first window", what));

      // VLs of the first, second and last window
      picks = '{0, 1, vls[port].size() - 1};
      now = sm.local_now + 50.0;
      foreach (picks[i]) begin
        int k = picks[i];
        fresh.push_back(make_frame(source(k), critical_da(vls[port][k]), frame_len(port, k)));
        send_local(fresh[i], now);
      end
      keep(fresh, port);
      wait_local(cycle_start + real'(CYCLE_NS) - 200.0);
      expect_drain_count(port, drains_before, episode_drains, what);
    endtask

    static task run();
      longint start_ns;
      begin_test();
      configure(0, 16);
      configure(6, 8);
      start_ns = start_after(5000.0);
      enable_sched(0, start_ns);
      enable_sched(6, start_ns);
      episode(0, real'(start_ns) + real'(CYCLE_NS), 1, 0);
      episode(6, real'(start_ns) + 2.0 * real'(CYCLE_NS), 0, 6);
      wait_local(real'(start_ns) + 3.5 * real'(CYCLE_NS));
      end_test(6);
    endtask

  endclass

  // ==========================================================================
  // Short link downs in quick succession
  // ==========================================================================

  // XGMII port 0 goes down three, four and five times in a row, each time
  // for a transmit reset of one port cycle, so that every return comes
  // before a walk of the TT queues could end. TT, RC and BE frames queued at
  // the first down are drained. Right after the last return a TT frame of
  // one VL and RC and BE frames are committed. After three returns that TT
  // frame is kept and sent in its window. After four or five, the TT queues
  // stay drained until a walk has read them all, so it is drained, and TT
  // frames of that VL and another committed well after the walk bound are
  // sent (section 6.6). RC and BE frames committed after the last return
  // are always kept.
  class drain_repeat_test extends drain_bench;

    localparam longint CYCLE_NS = 20000;
    localparam int     TT_VLS   = 8;

    static int vls[$];

    static function longint window_at(int index);
      return 1000 + longint'(index) * 600;
    endfunction

    static function int source(int index);
      return 2 + index % 3;
    endfunction

    static task configure();
      vls.delete();
      for (int k = 0; k < TT_VLS; k++) vls.push_back(k * (NUM_VLS / TT_VLS) + 40 + k);
      for (int k = 0; k < TT_VLS; k++) begin
        set_vl(vls[k], tt_entry(source(k), NUM_PORTS'(1), 0, 0, 4));
        write_entry(0, 1, k, window_at(k), 300, vls[k]);
      end
      set_bank(0, 1, CYCLE_NS, TT_VLS);
      rc_links_to(0);
    endtask

    static task episode(real cycle_start, int downs);
      string       what = $sformatf("%0d short downs of port 0", downs);
      nk_frame     old_be[$];
      nk_frame     old_rc[$];
      nk_frame     old_tt[$];
      nk_frame     early[$];
      nk_frame     late[$];
      nk_frame     fresh_be[$];
      nk_frame     fresh_rc[$];
      logic [31:0] drains_before;
      real         now;
      int          index_a = downs % TT_VLS;
      int          index_b = (downs + 3) % TT_VLS;
      int          old_count;

      read_drain(0, drains_before);
      episode_drains = 0;

      // Queued at the first down: a long BE frame on the pins, then BE, RC
      // and a TT frame of every VL behind it
      old_be.push_back(be_frame(1, 0, 4000));
      for (int k = 0; k < 5; k++) old_be.push_back(be_frame(1, 0, 64 + 50 * k));
      for (int k = 0; k < 6; k++) old_rc.push_back(rc_frame(5, 0, k % 3, 70 + 30 * k));
      for (int k = 0; k < TT_VLS; k++) old_tt.push_back(make_frame(source(k), critical_da(vls[k]), 96));
      wait_local(cycle_start + 5800.0);
      send_train(old_be, cycle_start + 6000.0, ignored);
      send_train(old_rc, cycle_start + 9600.0, ignored);
      for (int k = 0; k < TT_VLS; k++) send_local(old_tt[k], cycle_start + 9600.0 + real'(k / 3) * 150.0);
      old_count = old_be.size() + old_rc.size() + old_tt.size();

      wait_local(cycle_start + 11800.0);
      check(tx_active(0), $sformatf("%s: long frame on the pins at the first down", what));
      for (int d = 0; d < downs; d++) begin
        short_down(0, 1, 0, $sformatf("%s, down %0d", what, d + 1));
        if (d == 0) begin
          check(episode_drains == old_count,
                $sformatf("%s: %0d copies drained at the first down, expected %0d", what,
                          episode_drains, old_count));
        end
      end
      check(sm.local_now < cycle_start + 11800.0 + 0.5 * WALK_BOUND_NS,
            $sformatf("%s: every return within half a walk bound of the first down", what));

      // Right after the last return
      now = sm.local_now + 50.0;
      early.push_back(make_frame(source(index_a), critical_da(vls[index_a]), 100));
      send_local(early[0], now);
      for (int k = 0; k < 3; k++) fresh_be.push_back(be_frame(1, 0, 64 + 90 * k));
      for (int k = 0; k < 3; k++) fresh_rc.push_back(rc_frame(5, 0, k % 3, 80 + 20 * k));
      send_train(fresh_be, now, ignored);
      send_train(fresh_rc, now, ignored);
      keep(fresh_be, 0);
      keep(fresh_rc, 0);
      #(1.5us);
      if (downs >= 4) drain_tt_since(0, what);
      else keep(early, 0);

      // After every window of the next cycle, both VLs again
      wait_local(cycle_start + real'(CYCLE_NS) + 6000.0);
      check(($realtime - last_up) > (WALK_BOUND_NS + 2000.0) * 1ns,
            $sformatf("%s: late frames past the walk bound", what));
      late.push_back(make_frame(source(index_a), critical_da(vls[index_a]), 104));
      late.push_back(make_frame(source(index_b), critical_da(vls[index_b]), 108));
      foreach (late[i]) send_local(late[i], sm.local_now + 50.0);
      keep(late, 0);
      wait_local(cycle_start + 3.0 * real'(CYCLE_NS) - 500.0);
      expect_drain_count(0, drains_before, episode_drains, what);
    endtask

    static task run();
      longint start_ns;
      begin_test();
      configure();
      start_ns = start_after(5000.0);
      enable_sched(0, start_ns);
      episode(real'(start_ns), 3);
      episode(real'(start_ns) + 3.0 * real'(CYCLE_NS), 4);
      episode(real'(start_ns) + 6.0 * real'(CYCLE_NS), 5);
      end_test(6);
    endtask

  endclass

  // ==========================================================================
  // Host port queues across a short link down
  // ==========================================================================

  // Port 8 is link down while HOST_CTRL.ENABLE is clear (section 3.2). With
  // the AXI4 write address channel held, TT, RC and BE frames from three
  // ports queue at port 8, long after the descriptors of their rings were
  // fetched. HOST_CTRL.ENABLE is cleared and set again by two register
  // writes. A frame has begun its write once its last word has reached the
  // host port, so the first frames that port 8 takes, at most eight, must
  // complete into the next descriptors of their rings and count as sent,
  // and every other waiting frame must be drained and counted. Frames of the
  // same streams committed right after port 8 is back, while the channel
  // stays held 1 to 4 us more, must all be written to the host, in order,
  // into the descriptors after those.
  class drain_host_test extends host_bench;

    localparam int  SOURCES   = 3;
    localparam int  PER_CLASS = 3;

    // Port 8 passes a frame taken before the link down whole to the host
    // port within this time of its commit, for each of up to eight frames
    // taken: every cell waits at most two turns of the buffer read arbiter
    // (36 core cycles). The fixed part allows for the choice and the egress
    // pipeline.
    localparam real CELL_PASS_NS = 36.0 * 1000.0 / 600.0;
    localparam real PASS_BASE_NS = 1000.0;

    static function nk_frame host_frame(int port, int cls, int len);
      case (cls)
        0:       return make_frame(port, vl_da(host_tt_in(port)), len);
        1:       return make_frame(port, vl_da(host_rc_in(port)), len);
        default: return make_frame(port, station(HOST_PORT, 1), len, HOST_VID);
      endcase
    endfunction

    // Descriptors of a receive ring, from its next one on and no further
    // than PROD, whose fetch was answered between two instants
    static function int fetched_from(int ring, int next, realtime after, realtime upto);
      bit covered[int];
      int count = 0;
      int posted = (ring_prod[ring] - next + ring_size[ring]) % ring_size[ring];
      foreach (nk_tb_top.u_host_mem.read_answers[i]) begin
        logic [47:0] addr = nk_tb_top.u_host_mem.read_answers[i].addr;
        int          first;
        if (nk_tb_top.u_host_mem.read_answers[i].at <= after ||
            nk_tb_top.u_host_mem.read_answers[i].at > upto) continue;
        if (addr < ring_base[ring] || addr >= ring_base[ring] + 48'(32 * ring_size[ring])) continue;
        first = int'((addr - ring_base[ring]) / 32);
        for (int d = 0; d < int'(nk_tb_top.u_host_mem.read_answers[i].beats) / 2; d++) begin
          covered[(first + d) % ring_size[ring]] = 1;
        end
      end
      while (count < posted && covered.exists((next + count) % ring_size[ring])) count++;
      return count;
    endfunction

    static function bit among(nk_frame frames[$], nk_frame frame);
      foreach (frames[i]) if (frames[i] == frame) return 1;
      return 0;
    endfunction

    static task run();
      bit          up;
      nk_frame     old[$];
      nk_frame     fresh[$];
      nk_frame     completed[$];
      int          completed_slot[$];
      int          begun[$];
      int          offers_from;
      int          hold_ns;
      int          next_slot[HOST_RINGS];
      int          fetched_early[HOST_RINGS];
      int          fetched[HOST_RINGS];
      int          most_cells = 0;
      logic [31:0] status;
      logic [31:0] cons;
      logic [31:0] drains_before;
      realtime     limit;
      realtime     posted_at;
      realtime     down_at;
      realtime     settled;
      int          written = 0;
      int          drained = 0;
      int          sure_begun = 0;
      int          sure_not = 0;

      host_start();
      host_configure();
      if (!EN_HOSTPORT) begin
        host_absent();
        return;
      end
      for (int r = RING_RX_TT; r <= RING_RX_BE; r++) begin
        ring_setup(r, 64);
        rx_repost[r]    = 1;
        rx_post_size[r] = 2048;
        rx_post(r, 48, 2048);
      end
      posted_at = $realtime;
      host_enable(up);
      if (!up) return;
      rd(counter_reg(HOST_PORT, CNT_DROP_DRAIN), drains_before);

      // Frames queue at port 8 behind a held write address channel
      offers_from = nk_tb_top.u_host_mem.write_offers.size();
      nk_tb_top.u_host_mem.aw_ready_pct = 0;
      for (int p = 1; p <= SOURCES; p++) begin
        for (int k = 0; k < PER_CLASS; k++) begin
          for (int c = 0; c < 3; c++) begin
            old.push_back(host_frame(p, c, 100 + 40 * k + 8 * c));
            net_send(old[$]);
          end
        end
      end
      limit = $realtime + 40us;
      while (!phys_idle() && $realtime < limit) #(200ns);
      #(5us);
      check(phys_idle(), "every frame for port 8 received before the link down");
      foreach (scoreboard.pending[HOST_PORT][i]) begin
        nk_copy copy = scoreboard.pending[HOST_PORT][i];
        check(!copy.arrived, $sformatf("%s waits at port 8", copy.frame.describe()));
      end
      check(scoreboard.pending[HOST_PORT].size() == old.size(),
            $sformatf("%0d copies wait at port 8, %0d sent", scoreboard.pending[HOST_PORT].size(),
                      old.size()));

      // No write can end while the channel is held, so CONS is each ring's
      // next descriptor at the link down
      for (int r = 0; r < HOST_RINGS; r++) begin
        rd(ring_reg(RING_RX_TT + r, RING_CONS), cons);
        next_slot[r] = int'(cons);
      end

      // Down for two register writes
      wr(REG_HOST_CTRL, 32'h0);
      down_at = $realtime;
      hmodel.host_link_down(scoreboard);
      foreach (old[i]) begin
        int cells = (old[i].data.size() + 63) / 64;
        if (cells > most_cells) most_cells = cells;
      end
      settled = down_at - (PASS_BASE_NS + real'(HOST_BEGUN_MAX * most_cells) * CELL_PASS_NS) * 1ns;
      for (int r = 0; r < HOST_RINGS; r++) begin
        fetched_early[r] = fetched_from(RING_RX_TT + r, next_slot[r], posted_at, settled);
        fetched[r]       = fetched_from(RING_RX_TT + r, next_slot[r], posted_at, down_at);
        note($sformatf("RX ring %0d: next descriptor %0d, %0d fetched %.0f ns before the link down, %0d by it",
                       RING_RX_TT + r, next_slot[r], fetched_early[r], (down_at - settled) / 1ns,
                       fetched[r]));
      end
      hmodel.host_down_plan(settled, fetched_early, fetched);
      check(hmodel.down_begun_min == hmodel.down_begun_max,
            $sformatf("frames begun at the link down decided by the model, %0d to %0d",
                      hmodel.down_begun_min, hmodel.down_begun_max));
      foreach (hmodel.down_must[i]) sure_begun += hmodel.down_must[i];
      foreach (hmodel.down_never[i]) sure_not += hmodel.down_never[i];
      note($sformatf("model: %0d to %0d of %0d waiting frames begun, %0d surely, %0d surely not",
                     hmodel.down_begun_min, hmodel.down_begun_max, hmodel.host_down_waiting(),
                     sure_begun, sure_not));
      rx_writes_offered(offers_from, down_at, begun);
      check(begun.size() <= HOST_BEGUN_MAX,
            $sformatf("%0d receive descriptors with a write offered at the link down, at most %0d",
                      begun.size(), HOST_BEGUN_MAX));
      rx_writes_offered(offers_from, settled, begun);
      note($sformatf("%0d write addresses offered while frames queued, AWVALID %0b at the link down",
                     nk_tb_top.u_host_mem.write_offers.size() - offers_from, nk_tb_top.axi_awvalid));
      foreach (begun[i]) begin
        note($sformatf("write to RX ring %0d descriptor %0d offered before the frames settled",
                       begun[i] / MAX_RING_SIZE, begun[i] % MAX_RING_SIZE));
      end
      wr(REG_HOST_CTRL, 32'h1);
      rd(REG_LINK_STATUS, status);
      note($sformatf("LINK_STATUS %03h right after HOST_CTRL.ENABLE was set again", status[8:0]));
      limit = $realtime + 5us;
      do begin
        rd(REG_LINK_STATUS, status);
      end while (!status[HOST_PORT] && $realtime < limit);
      check(status[HOST_PORT], "port 8 up again within 5 us of HOST_CTRL.ENABLE set");

      // The same streams at once, with the write channel held 1 to 4 us more
      hold_ns = $urandom_range(1000, 4000);
      note($sformatf("write address channel held %0d ns after the return", hold_ns));
      for (int p = 1; p <= SOURCES; p++) begin
        for (int k = 0; k < 2; k++) begin
          for (int c = 0; c < 3; c++) begin
            fresh.push_back(host_frame(p, c, 90 + 30 * k + 8 * c));
            net_send(fresh[$]);
          end
        end
      end
      #(hold_ns * 1ns);
      nk_tb_top.u_host_mem.aw_ready_pct = 75;
      wait_done(200);
      #(10us);

      // Waiting frames fill the next descriptors of each ring, and the
      // frames committed after the return follow them
      for (int r = 0; r < HOST_RINGS; r++) begin
        int ring = RING_RX_TT + r;
        int fresh_ring = 0;
        int fresh_seen = 0;
        int old_ring = 0;
        foreach (fresh[i]) if (fresh[i].predicted && hmodel.rx_ring(fresh[i].cls) == r) fresh_ring++;
        foreach (old[i]) if (hmodel.rx_ring(old[i].cls) == r) old_ring++;
        for (int k = 0; k < old_ring + fresh_ring; k++) begin
          int      slot = (next_slot[r] + k) % ring_size[ring];
          nk_frame frame = slot_frame[ring][slot];
          if (frame == null && fresh_seen == fresh_ring) break;
          if (frame != null && among(old, frame)) begin
            check(fresh_seen == 0,
                  $sformatf("RX ring %0d descriptor %0d holds %s, which waited at the link down, after a frame committed after the return",
                            ring, slot, frame.describe()));
            completed.push_back(frame);
            completed_slot.push_back(ring * MAX_RING_SIZE + slot);
          end else if (frame != null && among(fresh, frame)) begin
            fresh_seen++;
          end else begin
            check(0, $sformatf("RX ring %0d descriptor %0d holds %s", ring, slot,
                               frame == null ? "no frame" : frame.describe()));
            break;
          end
        end
        check(fresh_seen == fresh_ring,
              $sformatf("RX ring %0d: %0d of %0d frames committed after the return in the descriptors after the completed ones",
                        ring, fresh_seen, fresh_ring));
      end

      foreach (completed[i]) begin
        note($sformatf("RX ring %0d descriptor %0d: %s of class %0d, waiting at the link down",
                       completed_slot[i] / MAX_RING_SIZE, completed_slot[i] % MAX_RING_SIZE,
                       completed[i].describe(), completed[i].cls));
      end

      // A write offered once the frames had settled began with a frame
      // that completed into that buffer
      foreach (begun[i]) begin
        bit found = 0;
        foreach (completed_slot[j]) if (completed_slot[j] == begun[i]) found = 1;
        check(found, $sformatf("write offered before the link down to RX ring %0d descriptor %0d completed with a waiting frame",
                               begun[i] / MAX_RING_SIZE, begun[i] % MAX_RING_SIZE));
      end

      // How many completed, and which
      check(completed.size() >= hmodel.down_begun_min && completed.size() <= hmodel.down_begun_max,
            $sformatf("%0d waiting frames completed after the link down, model %0d to %0d",
                      completed.size(), hmodel.down_begun_min, hmodel.down_begun_max));
      for (int r = 0; r < HOST_RINGS; r++) begin
        int count = 0;
        foreach (completed[i]) if (hmodel.rx_ring(completed[i].cls) == r) count++;
        check(count <= fetched[r],
              $sformatf("RX ring %0d: %0d waiting frames completed, %0d descriptors fetched by the link down",
                        RING_RX_TT + r, count, fetched[r]));
      end
      foreach (hmodel.down_copies[i]) begin
        nk_frame frame = hmodel.down_copies[i].frame;
        bit      done = among(completed, frame);
        if (hmodel.down_must[i]) begin
          check(done, $sformatf("%s among the first frames port 8 took, completed after the link down",
                                frame.describe()));
        end
        if (hmodel.down_never[i]) begin
          check(!done, $sformatf("%s behind %0d frames that port 8 took first, drained",
                                 frame.describe(), hmodel.down_begun_max));
        end
      end

      // Port 8 takes frames in the order of section 6.1, so no frame that
      // it surely took after a drained one completes, and completed frames
      // of one ring hold its descriptors in the order they were taken
      foreach (old[i]) begin
        if (among(completed, old[i])) continue;
        foreach (completed[j]) begin
          check(!hmodel.host_taken_before(old[i], completed[j]),
                $sformatf("%s completed after the link down while %s, taken before it, was drained",
                          completed[j].describe(), old[i].describe()));
        end
      end
      foreach (completed[i]) begin
        for (int j = i + 1; j < completed.size(); j++) begin
          if (completed_slot[i] / MAX_RING_SIZE != completed_slot[j] / MAX_RING_SIZE) continue;
          check(!hmodel.host_taken_before(completed[j], completed[i]),
                $sformatf("%s written to a descriptor before %s, which port 8 took first",
                          completed[i].describe(), completed[j].describe()));
        end
      end

      // Fates of the frames that waited at the link down
      foreach (old[i]) begin
        bit done = among(completed, old[i]);
        if (old[i].arrived_copies == 0) begin
          drained++;
          continue;
        end
        written++;
        check(done && old[i].arrived_copies == 1,
              $sformatf("%s waited at the link down and was written %0d times, %s the next descriptors of its ring",
                        old[i].describe(), old[i].arrived_copies, done ? "into" : "not into"));
      end
      check(written == completed.size() && drained == hmodel.host_down_waiting() - completed.size(),
            $sformatf("%0d of %0d frames waiting at port 8 written after its link down and %0d drained, %0d completed",
                      written, old.size(), drained, completed.size()));
      hmodel.host_down_settle(completed);
      foreach (fresh[i]) begin
        check(fresh[i].arrived_copies == 1, $sformatf("%s committed after port 8 came back written %0d times",
                                                      fresh[i].describe(), fresh[i].arrived_copies));
      end
      expect_reg(counter_reg(HOST_PORT, CNT_DROP_DRAIN),
                 EN_STATISTICS ? drains_before + 32'(old.size() - completed.size()) : 0, '1,
                 "CNT_DROP_DRAIN of port 8");
      note($sformatf("port 8: %0d waiting frames drained, %0d completed, %0d later frames written",
                     drained, completed.size(), fresh.size()));
      host_checks();
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_drain_test(string name, output bit found);
    found = 1;
    case (name)
      "drain_rc_be":  drain_rc_be_test::run();
      "drain_tt":     drain_tt_test::run();
      "drain_repeat": drain_repeat_test::run();
      "drain_host":   drain_host_test::run();
      default:        found = 0;
    endcase
  endtask
