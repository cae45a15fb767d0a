// ============================================================================
// nk_tb_link_tests.svh : XGMII local and remote fault tests
// ============================================================================

  // ==========================================================================
  // Received link faults
  // ==========================================================================

  // Port 2 receives fault ordered sets from its PHY. A local fault takes the
  // link down and makes the chip send remote fault, a remote fault takes it
  // down and makes the chip send idles, and the link comes back 128 columns
  // after the last set. Runs of three sets, or of sets of both types, start
  // no fault.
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
