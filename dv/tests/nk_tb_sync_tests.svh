// ============================================================================
// nk_tb_sync_tests.svh : integration cycles across SYNC_PERIOD writes
// ============================================================================

  // A client in INTEGRATE runs on a period of 10,000 ns, then SYNC_PERIOD
  // is written to 20,000 ns and later to a shorter period, each write in
  // mid-cycle and clear of every close at both periods. After each write
  // INTEG_CYCLE must show the collection open at the new period within 100
  // core cycles, and the collections must close one period apart from then
  // on. Collection n closes on a client at n x SYNC_PERIOD + E_cp offset +
  // ACC_WINDOW + 1,000 ns, and the collection open is the first whose close
  // lies ahead.
  class sync_period_test extends sched_bench;

    localparam logic [CSR_ADDR_W-1:0] SYNC_REG_CTRL     = BLK_SYNC + 24'h00;
    localparam logic [CSR_ADDR_W-1:0] SYNC_REG_STATUS   = BLK_SYNC + 24'h04;
    localparam logic [CSR_ADDR_W-1:0] SYNC_REG_PERIOD   = BLK_SYNC + 24'h08;
    localparam logic [CSR_ADDR_W-1:0] SYNC_REG_MAX_TX   = BLK_SYNC + 24'h14;
    localparam logic [CSR_ADDR_W-1:0] SYNC_REG_ACC      = BLK_SYNC + 24'h18;
    localparam logic [CSR_ADDR_W-1:0] SYNC_REG_COMP     = BLK_SYNC + 24'h1C;
    localparam logic [CSR_ADDR_W-1:0] SYNC_REG_CYCLE    = BLK_SYNC + 24'h34;
    localparam logic [CSR_ADDR_W-1:0] SYNC_REG_OUTSIDE  = BLK_SYNC + 24'h3C;
    localparam logic [CSR_ADDR_W-1:0] SYNC_REG_REINTEG  = BLK_SYNC + 24'h40;

    localparam longint MAX_TX_NS   = 500;
    localparam longint ACC_NS      = 1000;
    localparam longint COMP_NS     = 4500;
    localparam longint CLOSE_NS    = 2 * MAX_TX_NS + COMP_NS + ACC_NS + 1000;
    localparam longint FIRST_NS    = 10000;
    localparam longint LONGER_NS   = 20000;
    localparam real    CLEAR_NS    = 1500.0;
    localparam int     TAKE_CYCLES = 100;

    // A close is looked for from WATCH_NS before its instant, and must show
    // in INTEG_CYCLE within CLOSE_LATE_NS after it
    localparam real    WATCH_NS      = 400.0;
    localparam real    CLOSE_LATE_NS = 300.0;

    static longint period;
    static real    closes[$];

    static function longint open_at(real local_ns, longint cycle_ns);
      return longint'($floor((local_ns - real'(CLOSE_NS)) / real'(cycle_ns))) + 1;
    endfunction

    static function real close_of(longint number, longint cycle_ns);
      return real'(number * cycle_ns + CLOSE_NS);
    endfunction

    static function real close_distance(real local_ns, longint cycle_ns);
      longint number = open_at(local_ns, cycle_ns);
      real    since = local_ns - close_of(number - 1, cycle_ns);
      real    ahead = close_of(number, cycle_ns) - local_ns;
      return (since < ahead) ? since : ahead;
    endfunction

    static task read_cycle(output longint number);
      logic [31:0] value;
      rd(SYNC_REG_CYCLE, value);
      number = longint'(value[15:0]);
    endtask

    // Reads INTEG_CYCLE around the close of collection number until it moves
    // on, and records the local time of the first read that shows it
    static task watch_close(longint number, string what);
      real    instant = close_of(number, period);
      real    seen = -1.0;
      real    started;
      longint value;

      wait_local(instant - WATCH_NS);
      read_cycle(value);
      check(value == number % 65536,
            $sformatf("%s: INTEG_CYCLE %0d at local %.0f, %.0f ns before the close of %0d",
                      what, value, sm.local_now, instant - sm.local_now, number));
      while (sm.local_now < instant + CLOSE_LATE_NS + 100.0) begin
        started = sm.local_now;
        read_cycle(value);
        if (value != number % 65536) begin
          seen = started;
          break;
        end
      end
      check(value == (number + 1) % 65536 && seen >= instant - 40.0 &&
            seen <= instant + CLOSE_LATE_NS,
            $sformatf("%s: collection %0d closed (INTEG_CYCLE %0d read from local %.0f), due at %.0f",
                      what, number, value, seen, instant));
      if (seen > 0.0) closes.push_back(seen);
    endtask

    // Closes of the collections open from now until local time end_ns
    static task watch_until(real end_ns, string what);
      longint number = open_at(sm.local_now + WATCH_NS, period);
      while (close_of(number, period) < end_ns) begin
        watch_close(number, what);
        number++;
      end
    endtask

    // First instant from a drawn point up to 6 us after earliest that lies
    // CLEAR_NS or more from every close at both periods
    static function real clear_instant(real earliest, longint old_ns, longint new_ns);
      real instant = earliest + real'($urandom_range(0, 6000));
      while (close_distance(instant, old_ns) < CLEAR_NS ||
             close_distance(instant, new_ns) < CLEAR_NS) begin
        instant += 100.0;
      end
      return instant;
    endfunction

    // Writes SYNC_PERIOD in mid-cycle and reads INTEG_CYCLE 100 core cycles
    // after the write is answered
    static task write_period(longint new_ns, real earliest, string what);
      real    instant = clear_instant(earliest, period, new_ns);
      real    written;
      longint expected;
      longint value;
      longint old_number = open_at(instant, period);

      wait_local(instant);
      wr(SYNC_REG_PERIOD, 32'(new_ns));
      written = sm.local_now;
      period = new_ns;
      nk_tb_top.u_axil.idle_cycles(TAKE_CYCLES);
      expected = open_at(sm.local_now, period);
      read_cycle(value);
      note($sformatf("%s: SYNC_PERIOD %0d written at local %.0f (collection %0d at the old period), INTEG_CYCLE %0d, expected %0d",
                     what, new_ns, instant, old_number, value, expected));
      check(close_distance(sm.local_now, period) > 1000.0,
            $sformatf("%s: write at local %.0f to %.0f clear of every close", what, instant,
                      written));
      check(value == expected % 65536,
            $sformatf("%s: INTEG_CYCLE %0d %0d core cycles after the write, expected %0d", what,
                      value, TAKE_CYCLES, expected));
      expect_reg(SYNC_REG_PERIOD, 32'(new_ns), '1, {what, ": SYNC_PERIOD"});
    endtask

    // Spacing of the closes seen since index first
    static function void check_spacing(int first, longint cycle_ns, string what);
      for (int i = first + 1; i < closes.size(); i++) begin
        real spacing = closes[i] - closes[i-1];
        check(spacing > real'(cycle_ns) - CLOSE_LATE_NS - 40.0 &&
              spacing < real'(cycle_ns) + CLOSE_LATE_NS + 40.0,
              $sformatf("%s: closes %.0f ns apart, period %0d", what, spacing, cycle_ns));
      end
      check(closes.size() - first >= 3,
            $sformatf("%s: %0d closes seen", what, closes.size() - first));
    endfunction

    static task run();
      real    enabled;
      real    integrate_ns = 1000.0 * real'($urandom_range(30, 60));
      longint shorter_ns = 10000 + 2500 * longint'($urandom_range(0, 2));
      int     first;

      start_sched();
      wr(SYNC_REG_MAX_TX, 32'(MAX_TX_NS));
      wr(SYNC_REG_ACC, 32'(ACC_NS));
      wr(SYNC_REG_COMP, 32'(COMP_NS));
      wr(SYNC_REG_PERIOD, 32'(FIRST_NS));
      period = FIRST_NS;
      wr(SYNC_REG_CTRL, 32'h1);
      enabled = sm.local_now;
      nk_tb_top.u_axil.idle_cycles(TAKE_CYCLES);
      expect_reg(SYNC_REG_STATUS, 32'd0, 32'h3, "client in INTEGRATE after ENABLE");
      note($sformatf("client enabled at local %.0f, INTEGRATE for %.0f ns, shorter period %0d",
                     enabled, integrate_ns, shorter_ns));

      // Closes at the first period
      watch_until(enabled + integrate_ns, "period 10,000");
      check_spacing(0, FIRST_NS, "period 10,000");

      // Longer period
      first = closes.size();
      write_period(LONGER_NS, (enabled + integrate_ns > sm.local_now + 500.0) ?
                   enabled + integrate_ns : sm.local_now + 500.0, "to 20,000");
      watch_until(sm.local_now + 3.0 * real'(LONGER_NS), "period 20,000");
      check_spacing(first, LONGER_NS, "period 20,000");

      // Shorter period
      first = closes.size();
      write_period(shorter_ns, sm.local_now + 500.0, "to a shorter period");
      watch_until(sm.local_now + 3.5 * real'(shorter_ns), "shorter period");
      check_spacing(first, shorter_ns, "shorter period");

      // No CP was sent, so the client stayed in INTEGRATE and counted nothing
      expect_reg(SYNC_REG_STATUS, 32'd0, 32'h3, "client still in INTEGRATE");
      expect_reg(SYNC_REG_OUTSIDE, 32'd0, '1, "SYNC_OUTSIDE");
      expect_reg(SYNC_REG_REINTEG, 32'd0, '1, "REINTEGRATIONS");
      wr(SYNC_REG_CTRL, 32'h0);
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_sync_test(string name, output bit found);
    found = 1;
    case (name)
      "sync_period": sync_period_test::run();
      default:       found = 0;
    endcase
  endtask
