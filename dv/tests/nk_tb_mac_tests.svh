// ============================================================================
// nk_tb_mac_tests.svh : MAC transmit tests at the chip pins
// ============================================================================

  // ==========================================================================
  // Short frame behind a long one
  // ==========================================================================

  // Pairs of a long frame and a 64 or 100-byte frame behind it, from one port
  // to its partner, on an XGMII and a GMII egress port at once. The short
  // frame reaches the transmit side while the long one is still on the wire,
  // and must follow it with nothing after it to push it out. Each pair must
  // have left both ports before the next is sent.
  class mac_tx_short_test extends sched_bench;

    localparam int  PAIRS         = 16;
    localparam real PAIR_LIMIT_NS = 40000.0;

    // Stored lengths of 33 and 2 words, or 32 and 3, so each pair moves the
    // port's count of stored words on by one modulo 8, and the short frames
    // of sixteen pairs start at every phase of the transmit prefetch twice
    localparam int  LONG_LEN[2]   = '{1044, 1028};
    localparam int  SHORT_LEN[2]  = '{64, 100};

    localparam int  INGRESS[2]    = '{0, 6};
    localparam int  EGRESS[2]     = '{1, 7};

    static task send(nk_frame frame);
      frame.t_start = $realtime;
      send_mbx[frame.in_port].put(frame);
    endtask

    static function bit pair_out(int unsigned start_count[2]);
      for (int side = 0; side < 2; side++) begin
        if (scoreboard.received[EGRESS[side]] < start_count[side] + 2) return 0;
      end
      return 1;
    endfunction

    static task run();
      start();
      configure_standard();
      #(2us);

      for (int pair = 0; pair < PAIRS; pair++) begin
        int unsigned start_count[2];
        realtime     sent = $realtime;

        for (int side = 0; side < 2; side++) begin
          start_count[side] = scoreboard.received[EGRESS[side]];
          send(make_frame(INGRESS[side], station(EGRESS[side], 1), LONG_LEN[pair%2]));
          send(make_frame(INGRESS[side], station(EGRESS[side], 1), SHORT_LEN[pair%2]));
        end

        while (!pair_out(start_count) && ($realtime - sent) / 1ns < PAIR_LIMIT_NS) #(100ns);
        for (int side = 0; side < 2; side++) begin
          check(scoreboard.received[EGRESS[side]] == start_count[side] + 2,
                $sformatf("pair %0d: port %0d sent %0d of its %0d and %0d-byte frames within %.0f ns",
                          pair, EGRESS[side], scoreboard.received[EGRESS[side]] - start_count[side],
                          LONG_LEN[pair%2], SHORT_LEN[pair%2], PAIR_LIMIT_NS));
        end
        #(1us);
      end

      wait_done();
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_mac_test(string name, output bit found);
    found = 1;
    case (name)
      "mac_tx_short": mac_tx_short_test::run();
      default:        found = 0;
    endcase
  endtask
