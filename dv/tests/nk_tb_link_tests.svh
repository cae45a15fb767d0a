// ============================================================================
// nk_tb_link_tests.svh : XGMII local and remote fault tests
// ============================================================================

  // ==========================================================================
  // Received link faults
  // ==========================================================================

  // Port 2 receives fault ordered sets from its PHY. A local fault takes the
  // link down and makes the chip send remote fault, a remote fault takes it
  // down and makes the chip send idles, and the link comes back 128 columns
  // after the last set. A fault changes type after four sets of the other
  // type. Runs of three sets, or of sets of both types, start no fault.
  class link_fault_test extends sched_bench;

    localparam int  PORT      = 2;
    localparam int  OTHER     = 3;
    localparam real COLUMN_NS = 6.4;
    localparam int  QUIET     = 128;

    static int      local_faults;
    static int      remote_faults;

    // ========================================================================
    // Traffic
    // ========================================================================

    // BE frames both ways between the port and its partner
    static task exchange(int count);
      for (int i = 0; i < count; i++) begin
        nk_frame frame = make_frame(OTHER, station(PORT, 1), 64 + 41 * i);
        frame.t_start = $realtime;
        send_mbx[OTHER].put(frame);
        frame = make_frame(PORT, station(OTHER, 1), 72 + 37 * i);
        frame.t_start = $realtime;
        send_mbx[PORT].put(frame);
      end
      wait_done();
    endtask

    // Frames to the port while it is down, which the commit prunes
    static task send_to_down_port(int count);
      for (int i = 0; i < count; i++) begin
        nk_frame frame = make_frame(OTHER, station(PORT, 1), 64 + 53 * i);
        frame.t_start = $realtime;
        send_mbx[OTHER].put(frame);
      end
      wait_done();
    endtask

    // ========================================================================
    // Checks
    // ========================================================================

    static task expect_fault_counts(string when);
      expect_reg(counter_reg(PORT, CNT_LOCAL_FAULT), EN_STATISTICS ? local_faults : 0, '1,
                 $sformatf("port %0d CNT_LOCAL_FAULT %s", PORT, when));
      expect_reg(counter_reg(PORT, CNT_REMOTE_FAULT), EN_STATISTICS ? remote_faults : 0, '1,
                 $sformatf("port %0d CNT_REMOTE_FAULT %s", PORT, when));
    endtask

    static task expect_link_irq(bit expected, string when);
      expect_reg(REG_IRQ_CAUSE, 32'(expected) << IRQ_LINK, 32'(1 << IRQ_LINK),
                 $sformatf("IRQ_CAUSE.LINK %s", when));
      wr(REG_IRQ_CAUSE, 32'(1 << IRQ_LINK));
    endtask

    // Ordered sets and frames the chip sends on the port over a while
    static task expect_transmit(int unsigned remote_min, int unsigned remote_max, string when);
      int unsigned local_before  = local_seen[PORT];
      int unsigned remote_before = remote_seen[PORT];
      int unsigned frames_before = scoreboard.received[PORT];
      int unsigned errors_before = wire_errors[PORT];
      #(2us);
      check(local_seen[PORT] == local_before,
            $sformatf("%s: port %0d sent %0d local fault sets", when, PORT,
                      local_seen[PORT] - local_before));
      check(remote_seen[PORT] - remote_before >= remote_min &&
            remote_seen[PORT] - remote_before <= remote_max,
            $sformatf("%s: port %0d sent %0d remote fault sets in 2 us, expected %0d to %0d", when,
                      PORT, remote_seen[PORT] - remote_before, remote_min, remote_max));
      check(scoreboard.received[PORT] == frames_before && wire_errors[PORT] == errors_before,
            $sformatf("%s: port %0d sent %0d frames and %0d characters other than idle", when,
                      PORT, scoreboard.received[PORT] - frames_before,
                      wire_errors[PORT] - errors_before));
    endtask

    // ========================================================================
    // Fault episodes
    // ========================================================================

    static task fault_begin(byte unsigned code);
      fault_code[PORT] = code;
      fault_sets[PORT] = -1;
      ref_model.set_link(PORT, 1'b0, $realtime);
      scoreboard.link_down(PORT);
      wait_link(9'h0FF & ~(9'h001 << PORT));
      if (code == SEQ_LOCAL_FAULT) local_faults++;
      else remote_faults++;
    endtask

    // The link must stay down for 128 columns after the last set and come
    // back within a few port and core cycles of that
    static task fault_end(string what);
      logic [31:0] status;
      realtime     last;
      real         quiet_ns = real'(QUIET) * COLUMN_NS * (1.0 - 1.0e-4);
      realtime     limit;
      fault_sets[PORT] = 0;
      #(20ns);
      last  = fault_last[PORT];
      limit = last + 5us;
      do rd(REG_LINK_STATUS, status); while (!status[PORT] && $realtime < limit);
      check(status[PORT], $sformatf("%s: port %0d link up again", what, PORT));
      check(($realtime - last) / 1ns >= quiet_ns,
            $sformatf("%s: link up %.1f ns after the last set, before %0d columns", what,
                      ($realtime - last) / 1ns, QUIET));
      check(($realtime - last) / 1ns <= quiet_ns + 250.0,
            $sformatf("%s: link up %.1f ns after the last set, more than %0d columns and 250 ns",
                      what, ($realtime - last) / 1ns, QUIET));
      ref_model.set_link(PORT, 1'b1, $realtime);
      #(4us);
    endtask

    // The PHY goes on sending sets, now of the other type
    static task change_type(byte unsigned code);
      logic [31:0] status;
      fault_code[PORT] = code;
      if (code == SEQ_LOCAL_FAULT) local_faults++;
      else remote_faults++;
      #(1us);
      rd(REG_LINK_STATUS, status);
      check(!status[PORT], $sformatf("port %0d down after the fault changed to %s", PORT,
                                     (code == SEQ_LOCAL_FAULT) ? "local" : "remote"));
    endtask

    // A burst of sets of one type, sent back to back after any burst before
    static task burst(byte unsigned code, int sets);
      wait (fault_sets[PORT] == 0);
      fault_code[PORT] = code;
      fault_sets[PORT] = sets;
    endtask

    // ========================================================================
    // Test
    // ========================================================================

    static task run();
      start();
      configure_standard();
      local_faults  = 0;
      remote_faults = 0;
      #(2us);
      exchange(4);
      expect_fault_counts("after reset");
      wr(REG_IRQ_CAUSE, 32'(1 << IRQ_LINK));

      // Local fault: link down, remote fault sent, frames to the port pruned
      fault_begin(SEQ_LOCAL_FAULT);
      expect_link_irq(1'b1, "at a local fault");
      expect_fault_counts("during a local fault");
      expect_transmit(600, 630, "local fault");
      #(2us);
      send_to_down_port(3);
      fault_end("local fault");
      expect_link_irq(1'b1, "after a local fault");
      expect_transmit(0, 0, "after a local fault");
      exchange(4);

      // Remote fault: link down, idles only
      fault_begin(SEQ_REMOTE_FAULT);
      expect_link_irq(1'b1, "at a remote fault");
      expect_fault_counts("during a remote fault");
      expect_transmit(0, 0, "remote fault");
      #(2us);
      send_to_down_port(3);
      fault_end("remote fault");
      expect_link_irq(1'b1, "after a remote fault");
      exchange(4);

      // A change of type during a fault: four sets of the other type end the
      // fault in force and begin their own, and the link stays down
      fault_begin(SEQ_LOCAL_FAULT);
      expect_link_irq(1'b1, "at a local fault before a change of type");
      change_type(SEQ_REMOTE_FAULT);
      expect_transmit(0, 0, "remote fault after a local fault");
      expect_fault_counts("after a change from local to remote fault");
      send_to_down_port(2);
      change_type(SEQ_LOCAL_FAULT);
      expect_transmit(600, 630, "local fault after a remote fault");
      expect_fault_counts("after a change from remote to local fault");
      expect_link_irq(1'b0, "while the fault changed type");
      fault_end("local fault after two changes of type");
      expect_link_irq(1'b1, "after a fault that changed type");
      exchange(4);

      // Three sets of one type, then runs broken by a set of the other type
      burst(SEQ_LOCAL_FAULT, 3);
      wait (fault_sets[PORT] == 0);
      #(2us);
      burst(SEQ_REMOTE_FAULT, 3);
      burst(SEQ_LOCAL_FAULT, 1);
      burst(SEQ_REMOTE_FAULT, 3);
      burst(SEQ_LOCAL_FAULT, 3);
      wait (fault_sets[PORT] == 0);
      #(2us);
      expect_link_irq(1'b0, "after runs of fewer than four sets");
      expect_fault_counts("after runs of fewer than four sets");
      exchange(2);

      // Exactly four remote fault sets start a fault that ends by itself
      burst(SEQ_REMOTE_FAULT, 4);
      remote_faults++;
      ref_model.set_link(PORT, 1'b0, $realtime);
      #(200ns);
      expect_link_irq(1'b1, "at four remote fault sets");
      fault_end("four remote fault sets");
      expect_fault_counts("after four remote fault sets");
      exchange(4);

      // The model counts each fault that began
      for (int i = 0; i < local_faults; i++) ref_model.count(PORT, CNT_LOCAL_FAULT);
      for (int i = 0; i < remote_faults; i++) ref_model.count(PORT, CNT_REMOTE_FAULT);
    endtask

  endclass

  // ==========================================================================
  // Frames refused by a full receive crossing
  // ==========================================================================

  // Every port receives 69-byte frames back to back on a receive clock three
  // times its nominal rate. Each frame takes two cells, so the six XGMII
  // ports offer more than twice the write bandwidth of the buffer, and their
  // receive crossings fill. Each frame that the chip never forwards must
  // count CNT_RX_OVERFLOW at its ingress port and nothing else, and every
  // other frame is received and forwarded. The clocks are taken out of their
  // tolerance on purpose, because at line rate the crossings never fill.
  //
  // Assertions are off from the first frame until the chip has drained. The
  // ingress asserts that it never holds the receive stream, which is true at
  // line rate only, and $assertoff in this Verilator version ignores its scope.
  class rx_overflow_test extends sched_bench;

    localparam real OVERCLOCK_PPM = -1.0e6 * 2.0 / 3.0;
    localparam int  XGMII_BURST   = 200;
    localparam int  GMII_BURST    = 20;

    static task run();
      nk_frame     burst[$];
      int unsigned lost[NUM_NET_PORTS];
      int unsigned lost_total = 0;

      start();
      configure_standard();
      for (int p = 0; p < NUM_NET_PORTS; p++) set_port_ppm(p, OVERCLOCK_PPM, 0.0);
      #(2us);

      // BE frames from every port to its partner
      $assertoff;
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        rx_lossy[p] = 1'b1;
        lost[p]     = 0;
        for (int i = 0; i < (gmii(p) ? GMII_BURST : XGMII_BURST); i++) begin
          nk_frame frame = make_frame(p, station(partner(p), 1), 69);
          frame.t_start = $realtime;
          send_mbx[p].put(frame);
          burst.push_back(frame);
        end
      end
      while (!phys_idle()) #(1us);
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        rx_lossy[p] = 1'b0;
        set_port_ppm(p, 0.0, 0.0);
      end
      wait_done();
      #(20us);
      $asserton;

      // A frame the chip forwarded was received good, and one it lost was
      // refused or cut by the crossing
      foreach (burst[i]) begin
        nk_frame frame = burst[i];
        frame.rx_lossy = 1'b0;
        if (frame.arrived_copies != 0) begin
          ref_model.count(frame.in_port, CNT_RX_FRAMES);
          ref_model.rx_bytes[frame.in_port] += frame.len();
        end else begin
          ref_model.count(frame.in_port, CNT_RX_OVERFLOW);
          frame.dropped = 1'b1;
          lost[frame.in_port]++;
          lost_total++;
        end
      end
      note($sformatf("frames lost to the receive crossings per port: %p", lost));
      check(lost_total > 0, "the receive crossings refused frames");

      // Traffic at the nominal rate is lossless again
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        for (int i = 0; i < 4; i++) begin
          nk_frame frame = make_frame(p, station(partner(p), 1), 64 + 100 * i);
          frame.t_start = $realtime;
          send_mbx[p].put(frame);
        end
      end
      wait_done();
    endtask

  endclass

  // ==========================================================================
  // Receive timestamps at the rate limit
  // ==========================================================================

  // TT frames land between 0.86 and 0.98 ns from an edge of their acceptance
  // window, inside or outside it, while RATE is at +500 ppm and then at -500
  // ppm. With timestamps within 0.84 ns of the SFD instant in local time,
  // each verdict is fixed. Port 0 (XGMII, receive clock 100 ppm fast) and
  // port 6 (GMII, 100 ppm slow) send, and ports 1 and 7 launch the frames
  // that pass.
  class rx_ts_rate_test extends sched_bench;

    localparam logic [CSR_ADDR_W-1:0] REG_RATE = BLK_TIME + 24'h14;
    localparam logic [31:0]           RATE_MAX = 32'h0036_9D03;
    localparam longint                CYCLE_NS = 10000;
    localparam longint                WIDTH_NS = 300;
    localparam int                    VL_FIRST = 'h3D0;

    static longint  start_ns;
    static realtime edge0[NUM_NET_PORTS];
    static realtime period[NUM_NET_PORTS];
    static nk_frame frames[$];
    static real     planned[$];

    // Local SFD instant of a frame whose first column or byte is driven at
    // falling edge n of the port's receive clock
    static function real sfd_local(int port, int n);
      if (gmii(port)) return sm.local_at(edge0[port] + (n + 7) * period[port] + period[port] / 2);
      return sm.local_at(edge0[port] + n * period[port] + period[port] / 2 + 5.6ns);
    endfunction

    static function real into_cycle(real t);
      return t - real'(start_ns) - $floor((t - real'(start_ns)) / real'(CYCLE_NS)) * real'(CYCLE_NS);
    endfunction

    static function real egress_offset(int vl);
      return real'(1000 + 1000 * ((vl - VL_FIRST) % 8));
    endfunction

    // First edge after a local instant whose SFD falls at a fraction of a ns
    // in [low, high), with its acceptance window inside the cycle. The frame
    // must also be queued between 0.3 and 6.5 us after its egress window, so
    // that it is neither stale nor close to the staging instant of the next.
    static function int edge_with_fraction(int port, int vl, real after, real low, real high);
      int n = int'($ceil((sm.sim_at(after) - edge0[port]) / period[port]));
      forever begin
        real s = sfd_local(port, n);
        real into = into_cycle(s);
        real behind = into_cycle(s - egress_offset(vl));
        real fraction = s - $floor(s);
        if (fraction >= low && fraction < high && into > 400.0 && into < 9600.0 &&
            behind > 300.0 && behind < 6500.0) begin
          return n;
        end
        n++;
      end
    endfunction

    // Case 0 lands before the window start, 1 after it, 2 before the window
    // end and 3 after it. Returns the planned SFD instant.
    static task one_frame(int port, int vl, real after, int edge_case, output real sfd);
      bit      low_fraction = (edge_case == 0 || edge_case == 2);
      int      n;
      real     s;
      longint  whole;
      longint  offset;
      nk_frame frame;
      n     = edge_with_fraction(port, vl, after, low_fraction ? 0.02 : 0.86,
                                 low_fraction ? 0.14 : 0.98);
      sfd   = sfd_local(port, n);
      s     = into_cycle(sfd);
      whole = longint'($floor(s));
      case (edge_case)
        0:       offset = whole + 1;
        1:       offset = whole;
        2:       offset = whole + 1 - WIDTH_NS;
        default: offset = whole - WIDTH_NS;
      endcase
      set_vl(vl, tt_entry(port, NUM_PORTS'(1) << partner(port), offset, WIDTH_NS));
      frame = make_frame(port, critical_da(vl), 80);
      frame.t_start = edge0[port] + n * period[port] - cable_delay_ns[port] * 1ns - 1ps;
      send_mbx[port].put(frame);
      frames.push_back(frame);
      planned.push_back(sfd);
    endtask

    static task edges(int port);
      case (port)
        0:       @(negedge nk_tb_top.rx_clk[0]);
        default: @(negedge nk_tb_top.rx_clk[6]);
      endcase
      edge0[port] = $realtime;
    endtask

    static task four_cases(int port, int first_vl);
      real sfd = sm.local_now + 1000.0;
      for (int c = 0; c < 4; c++) one_frame(port, first_vl + c, sfd + 1500.0, c, sfd);
    endtask

    static task run();
      logic [31:0] rate;
      start_sched();
      set_port_ppm(0, 100.0, 0.0);
      set_port_ppm(6, -100.0, 0.0);
      period[0] = 6.4ns * (1.0 + 100.0e-6);
      period[6] = 8.0ns * (1.0 - 100.0e-6);
      frames.delete();
      planned.delete();

      // Windows for every VL on the egress ports, a schedule on the ingress
      // ports so that they have cycles
      for (int i = 0; i < 8; i++) begin
        write_entry(1, 1, i, 1000 + 1000 * i, 150, VL_FIRST + i);
        write_entry(7, 1, i, 1000 + 1000 * i, 900, VL_FIRST + 8 + i);
      end
      write_entry(0, 1, 0, 9500, 300, 'h3FF);
      write_entry(6, 1, 0, 9500, 300, 'h3FF);
      set_bank(1, 1, CYCLE_NS, 8);
      set_bank(7, 1, CYCLE_NS, 8);
      set_bank(0, 1, CYCLE_NS, 1);
      set_bank(6, 1, CYCLE_NS, 1);
      set_free_run(1'b1);
      start_ns = start_after(20000.0);
      foreach (sm.ports[p]) if (p inside {0, 1, 6, 7}) enable_sched(p, start_ns);

      for (int phase = 0; phase < 2; phase++) begin
        wr(REG_RATE, phase ? -RATE_MAX : RATE_MAX);
        rd(REG_RATE, rate);
        check(rate == (phase ? -RATE_MAX : RATE_MAX), $sformatf("RATE reads %08h", rate));
        wait_local(real'(start_ns) + real'(phase) * 40000.0 + 200.0);
        edges(0);
        edges(6);
        four_cases(0, VL_FIRST + 4 * phase);
        four_cases(6, VL_FIRST + 8 + 4 * phase);
        wait_done(100);
      end

      // The stimulus must have landed where it was planned
      foreach (frames[i]) begin
        check(frames[i].ts_local > planned[i] - 0.01 && frames[i].ts_local < planned[i] + 0.01,
              $sformatf("%s SFD at %.3f ns in local time, planned %.3f ns", frames[i].describe(),
                        frames[i].ts_local, planned[i]));
      end
      check(ref_model.cnt[0][CNT_DROP_WINDOW] == 4 && ref_model.cnt[6][CNT_DROP_WINDOW] == 4,
            "model drops two frames per port and rate");
      for (int vl = VL_FIRST; vl < VL_FIRST + 16; vl++) check_vl_stats(vl);
      check_dispatch(8);
    endtask

  endclass
