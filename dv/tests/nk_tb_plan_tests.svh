// ============================================================================
// nk_tb_plan_tests.svh : long-gap RC service and window swap tests
// ============================================================================

`include "dv/model/nk_model_plan.svh"

  // ==========================================================================
  // Long RC head and the one gap that fits it
  // ==========================================================================

  // Review finding S1. Port 1 has eleven TT windows per cycle, and only the
  // gap after window 5 fits a 1,500-byte RC frame. RC queues 0 to 6 hold
  // short frames beyond what the port can send, so at every long gap some
  // short head is ready to take it, and BE waits behind them. Four long RC
  // frames in queue 7 must each leave no later than the first long gap that
  // opens once they are held, and first in that gap. An RC and a BE head
  // longer than the longest gap are dropped.
  class rc_long_gap_test extends sched_bench;

    localparam int     EGRESS      = 1;
    localparam longint CYCLE_NS    = 10000;
    localparam int     WINDOWS     = 11;
    localparam longint WINDOW_NS   = 200;
    localparam longint FIRST_NS    = 300;
    localparam longint SHORT_GAP   = 640;
    localparam longint LONG_GAP    = 1500;
    localparam int     LONG_AFTER  = 5;
    localparam int     LONG_LEN    = 1500;
    localparam int     LONG_FRAMES = 4;
    localparam int     CONTROL_LEN = 2000;
    localparam int     BAND_LEN    = 1590;
    localparam int     TT_VL       = 'h420;
    localparam int     LONG_VL     = 'h430;
    localparam int     SHORT_VL    = 'h431;
    localparam int     CONTROL_VL  = 'h438;
    localparam int     TT_SOURCE   = 6;
    localparam real    LOAD_NS     = 130000.0;
    localparam real    LOAD_SHARE  = 0.22;
    localparam real    HEAD_NS     = 400.0;
    localparam int     GAP_CYCLES  = 24;

    static nk_held_rule rule;

    static function longint offset(int window);
      return FIRST_NS + longint'(window) * (WINDOW_NS + SHORT_GAP) +
             ((window > LONG_AFTER) ? LONG_GAP - SHORT_GAP : 0);
    endfunction

    // Wire time with margin on XGMII as the guard band counts it
    static function longint guard_ns(int len);
      longint duration = longint'($ceil(real'(8 + len + XGMII_GAP) * XGMII_NS_BYTE));
      return duration + (duration >> 10);
    endfunction

    // Short RC queue q is fed by one port
    static function int short_port(int queue);
      return 2 + queue % 4;
    endfunction

    // Pin span of each instance of the long gap, from the windows as they fire
    static task record_gaps(longint start_ns);
      nk_sched_port egress = sm.ports[EGRESS];
      for (int k = 0; k < GAP_CYCLES; k++) begin
        real     prior = real'(start_ns + k * CYCLE_NS + offset(LONG_AFTER));
        real     later = real'(start_ns + k * CYCLE_NS + offset(LONG_AFTER + 1));
        realtime open = -1;
        realtime close = -1;
        wait_local(prior + real'(WINDOW_NS) + 20.0);
        foreach (egress.past[i]) if (egress.past[i].start == prior) open = egress.past[i].t_start;
        wait_local(later + 20.0);
        foreach (egress.past[i]) if (egress.past[i].start == later) close = egress.past[i].t_start;
        check(open >= 0 && close >= 0, $sformatf("windows around long gap %0d fired", k));
        rule.add_gap(prior + real'(WINDOW_NS), later,
                     open + (T_FIX_XGMII_NS + real'(WINDOW_NS)) * 1ns, close + T_FIX_XGMII_NS * 1ns);
      end
    endtask

    // Short RC and BE frames at about LOAD_SHARE of the line rate per port
    static task feed(int port, longint start_ns);
      real cursor = real'(start_ns) + 500.0 + 97.0 * real'(port);
      while (cursor < real'(start_ns) + LOAD_NS) begin
        bit      rc = $urandom_range(0, 99) < 88;
        int      queue = port - 2;
        int      len;
        nk_frame frame;
        if (queue + 4 < 7 && $urandom_range(0, 1) == 1) queue += 4;
        len = rc ? $urandom_range(64, 300) : $urandom_range(64, 400);
        frame = make_frame(port, rc ? critical_da(SHORT_VL + queue) : station(EGRESS, 1), len);
        send_local(frame, cursor);
        cursor += rx_wire(port, len) / LOAD_SHARE;
      end
    endtask

    static task run();
      longint      start_ns;
      real         cursor;
      real         head;
      nk_frame     long_heads[$];
      int          tt_frames = 0;
      int          used;
      real         start_late;

      start_sched();
      rule = new(scoreboard, EGRESS, 1'b0, T_FIX_XGMII_NS, real'(CYCLE_NS));

      // Schedule and links
      for (int i = 0; i < WINDOWS; i++) begin
        set_vl(TT_VL + i, tt_entry(TT_SOURCE, NUM_PORTS'(1) << EGRESS, 0, 0));
        write_entry(EGRESS, 1, i, offset(i), WINDOW_NS, TT_VL + i);
      end
      set_bank(EGRESS, 1, CYCLE_NS, WINDOWS);
      set_vl(LONG_VL, rc_entry(0, NUM_PORTS'(1) << EGRESS, 7, 0, 0));
      set_vl(CONTROL_VL, rc_entry(0, NUM_PORTS'(1) << EGRESS, 6, 0, 0));
      for (int q = 0; q < 7; q++) begin
        set_vl(SHORT_VL + q, rc_entry(short_port(q), NUM_PORTS'(1) << EGRESS, q, 0, 0));
      end
      set_free_run(1'b1);

      // The stimulus is sized from the guard band rule. A head waiting for a
      // window end is taken with S from T_FIX + D_START to T_FIX + D_START +
      // CHOICE_LATE_NS after it, so the long frame fits the long gap from its
      // start but not behind the shortest frame.
      start_late = T_FIX_XGMII_NS + D_START_XGMII_NS + CHOICE_LATE_NS;
      check(sm.ports[EGRESS].longest_gap(1) == real'(LONG_GAP),
            $sformatf("longest gap of the bank %.0f ns", sm.ports[EGRESS].longest_gap(1)));
      check(guard_ns(LONG_LEN) > SHORT_GAP &&
            real'(guard_ns(LONG_LEN)) + start_late <= real'(LONG_GAP) &&
            real'(guard_ns(LONG_LEN) + guard_ns(64)) + T_FIX_XGMII_NS + D_START_XGMII_NS >
            real'(LONG_GAP),
            $sformatf("long frame needs %0d ns of a %0d ns gap", guard_ns(LONG_LEN), LONG_GAP));
      check(guard_ns(CONTROL_LEN) > LONG_GAP &&
            real'(guard_ns(400)) + start_late <= real'(SHORT_GAP),
            "control heads exceed the longest gap and short heads fit every gap");
      check(guard_ns(BAND_LEN) <= LONG_GAP &&
            real'(guard_ns(BAND_LEN)) + T_FIX_XGMII_NS + D_START_XGMII_NS > real'(LONG_GAP),
            $sformatf("band head needs %0d ns, within the longest gap but never after a window end",
                      guard_ns(BAND_LEN)));

      start_ns = start_after(10000.0);
      enable_sched(EGRESS, start_ns);
      fork
        record_gaps(start_ns);
      join_none

      // Load from ports 2 to 5, TT in the windows on either side of the long gap
      for (int p = 2; p < 6; p++) feed(p, start_ns);
      for (int k = 1; k < int'(LOAD_NS) / CYCLE_NS + 4; k++) begin
        for (int i = LONG_AFTER; i <= LONG_AFTER + 1; i++) begin
          send_local(make_frame(TT_SOURCE, critical_da(TT_VL + i), 100),
                     real'(start_ns + k * CYCLE_NS + offset(i)) - 5000.0);
          tt_frames++;
        end
      end

      // Control heads longer than the longest gap, then the long frames
      // in the middle of a cycle, well away from the long gap
      send_local(make_frame(0, critical_da(CONTROL_VL), CONTROL_LEN), real'(start_ns) + 30500.0);
      send_local(make_frame(0, station(EGRESS, 1), CONTROL_LEN),
                 real'(start_ns) + 30500.0 + rx_wire(0, CONTROL_LEN));

      // A head that fits the longest gap on paper but can never start in
      // time after a window end must be dropped too, not left at the head
      send_local(make_frame(0, station(EGRESS, 1), BAND_LEN),
                 real'(start_ns) + 30500.0 + 2.0 * rx_wire(0, CONTROL_LEN));
      cursor = real'(start_ns) + 48000.0;
      for (int j = 0; j < LONG_FRAMES; j++) begin
        nk_frame frame = make_frame(0, critical_da(LONG_VL), LONG_LEN);
        send_local(frame, cursor);
        long_heads.push_back(frame);
        cursor += rx_wire(0, LONG_LEN);
      end

      wait_done(400);

      // The first long frame is head from its commit, each later one from
      // the long gap in which the one before it left
      head = real'(start_ns) + 48000.0 + rx_wire(0, LONG_LEN) + HEAD_NS;
      foreach (long_heads[j]) begin
        used = rule.check_head(long_heads[j], head);
        if (used < 0) break;
        head = rule.gaps[used].start + HEAD_NS;
      end
      rule.report(LONG_LEN, real'(start_ns) + 48000.0, head);
      check(ref_model.cnt[EGRESS][CNT_DROP_GUARD] == 3,
            "model drops the two control heads and the band head, and no long RC frame");
      expect_reg(counter_reg(EGRESS, CNT_DROP_GUARD),
                 EN_STATISTICS ? 32'(ref_model.cnt[EGRESS][CNT_DROP_GUARD]) : 0, '1,
                 "CNT_DROP_GUARD unchanged by the long RC frames");
      check_dispatch(tt_frames);
    endtask

  endclass

  // ==========================================================================
  // Acceptance windows moved by a swap
  // ==========================================================================

  // Review finding S5. Ports 0, 2, 3 and 4 run the same schedule, bank 1 with
  // 10 us cycles and bank 0 with 12 us cycles, and swap twice at the same
  // boundaries. Every TT frame goes to port 1, whose windows are spaced so
  // that an accepted frame leaves within a cycle. The verdict of each frame
  // depends on the bank of the cycle that holds its SFD, and each frame's VL
  // entry is written before the swap is requested with the other bank's
  // window placed so that the wrong bank, or the wrong cycle start, gives the
  // opposite verdict.
  //
  // SFD instants are placed through the receive clock of the port, 6.4 ns run
  // 100 ppm fast, so the fraction of a ns at which the SFD lands moves by
  // 0.4 ns and 0.64 ps per clock edge. Edge frames are placed 0.88 to 0.98 ns
  // inside a window edge, or 1.01 to 1.10 ns outside it, against the
  // +/-0.84 ns bound of the receive timestamps.
  class window_swap_test extends sched_bench;

    localparam real    RX_PPM     = 100.0;
    localparam int     EGRESS     = 1;
    localparam longint EGRESS_CYCLE = 10000;
    localparam int     SLOTS      = 34;
    localparam longint SLOT_FIRST = 150;
    localparam longint SLOT_PITCH = 280;
    localparam longint SLOT_NS    = 150;
    localparam int     MOVE_SLOT0 = 3;
    localparam int     MOVE_SLOT1 = 20;
    localparam int     POOL_VL    = 'h400;
    localparam int     MOVE_VL    = 'h440;
    localparam int     PORT_VL    = 'h448;
    localparam int     FRAME_LEN  = 80;
    localparam longint WIDTH      = 300;
    localparam real    NEAR_NS    = 25.0;
    localparam real    LEAD_MIN   = 3300.0;
    localparam real    LEAD_MAX   = 9800.0;
    localparam longint FAR_OFFSET = 3000;

    typedef enum int {
      CASE_FIRST,
      CASE_LAST,
      CASE_BEFORE,
      CASE_AFTER,
      CASE_HOLD,
      CASE_REFUSE,
      CASE_LENGTH_IN,
      CASE_LENGTH_OUT,
      CASE_MOVE
    } case_e;

    // One planned frame
    typedef struct {
      int     port;
      case_e  kind;
      real    target;
      real    low;
      real    high;
      real    limit;
      int     clock_edge;
      real    sfd;
      real    cycle_start;
      int     bank;
      bit     accept;
      int     vl;
    } plan_t;

    static longint  cycle_len[2];
    static longint  move_offset[2];
    static int      ports[4] = '{0, 2, 3, 4};
    static realtime edge0[NUM_NET_PORTS];
    static realtime period[NUM_NET_PORTS];
    static longint  start_ns;
    static real     vl_free[int];
    static plan_t   plans[$];
    static nk_frame frames[$];
    static int      accepted;

    // ------------------------------------------------------------------------
    // Receive edges and SFD instants
    // ------------------------------------------------------------------------

    static function real local_of(realtime t);
      return sm.local_now + (t - sm.edge_now) / 1ns;
    endfunction

    static function real sfd_at(int port, int n);
      return local_of(edge0[port] + n * period[port] + period[port] / 2 + 5.6ns);
    endfunction

    // First edge from local time from whose SFD lands at a fraction in
    // [low, high), or -1 when none comes before limit
    static function int hunt(int port, real from, real low, real high, real limit);
      int n = int'($ceil((sm.sim_at(from) - edge0[port]) / period[port]));
      forever begin
        real s = sfd_at(port, n);
        real fraction = s - $floor(s);
        if (s >= limit) return -1;
        if (s >= from && fraction >= low && fraction < high) return n;
        n++;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Port 1 windows
    // ------------------------------------------------------------------------

    static function longint slot_offset(int slot);
      return SLOT_FIRST + longint'(slot) * SLOT_PITCH;
    endfunction

    static function int slot_vl(int slot);
      return (slot == MOVE_SLOT0 || slot == MOVE_SLOT1) ? MOVE_VL : POOL_VL + slot;
    endfunction

    // First window of a slot at least lead ns after local time t
    static function real slot_window(int slot, real t);
      real base = real'(start_ns + slot_offset(slot));
      return base + $ceil((t + LEAD_MIN - base) / real'(EGRESS_CYCLE)) * real'(EGRESS_CYCLE);
    endfunction

    // A free VL whose port 1 window comes early enough after the SFD, and
    // not so late that the frame is over a cycle old there
    static function int pick_vl(real sfd, real now, bit accept);
      int  best = -1;
      real best_window = 0.0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        int  vl = slot_vl(slot);
        real window = slot_window(slot, sfd);
        if (vl == MOVE_VL || window - sfd >= LEAD_MAX) continue;
        if (vl_free.exists(vl) && vl_free[vl] > now) continue;
        if (best < 0 || window < best_window) begin
          best        = vl;
          best_window = window;
        end
      end
      check(best >= 0, $sformatf("a free VL for the frame at %.1f ns", sfd));
      if (best >= 0) vl_free[best] = accept ? best_window + 500.0 : sfd + 2000.0;
      return best;
    endfunction

    // ------------------------------------------------------------------------
    // Planning one swap
    // ------------------------------------------------------------------------

    static function void add(int port, case_e kind, real target);
      plan_t plan;
      plan.port   = port;
      plan.kind   = kind;
      plan.target = target;
      plan.low    = 0.0;
      plan.high   = 1.0;
      plan.limit  = target + 1500.0;
      case (kind)
        CASE_FIRST:  begin plan.low = 0.88; plan.high = 0.98; end
        CASE_LAST:   begin plan.low = 0.02; plan.high = 0.12; end
        CASE_BEFORE: begin plan.low = 0.90; plan.high = 0.99; end
        CASE_AFTER:  begin plan.low = 0.01; plan.high = 0.10; end
        CASE_HOLD, CASE_REFUSE: plan.limit = target + 30.0;
        default: ;
      endcase
      plan.vl = -1;
      plans.push_back(plan);
    endfunction

    static function void plan_swap(real boundary, int old_bank, bit tail);
      int     new_bank = old_bank ^ 1;
      real    old_start = boundary - real'(cycle_len[old_bank]);
      longint shorter = (cycle_len[0] < cycle_len[1]) ? cycle_len[0] : cycle_len[1];

      // Last cycle of the old bank
      add(0, CASE_MOVE, old_start + real'(move_offset[old_bank]) + 200.0);
      add(0, CASE_MOVE, old_start + real'(move_offset[new_bank]) + 200.0);
      add(0, CASE_FIRST, boundary - 4000.0);
      add(0, CASE_LAST, boundary - 3300.0);
      add(0, CASE_BEFORE, boundary - 2600.0);
      add(0, CASE_AFTER, boundary - 1900.0);
      add(0, CASE_HOLD, boundary - NEAR_NS - 15.0);
      add(3, CASE_REFUSE, boundary - NEAR_NS - 15.0);

      // First cycle of the new bank
      add(2, CASE_HOLD, boundary + NEAR_NS - 15.0);
      add(4, CASE_REFUSE, boundary + NEAR_NS - 15.0);
      add(0, CASE_MOVE, boundary + real'(move_offset[old_bank]) + 200.0);
      add(0, CASE_MOVE, boundary + real'(move_offset[new_bank]) + 200.0);
      add(0, CASE_FIRST, boundary + 6000.0);
      add(0, CASE_LAST, boundary + 6700.0);
      add(0, CASE_BEFORE, boundary + 7400.0);
      add(0, CASE_AFTER, boundary + 8100.0);

      // Past the boundary that the old cycle length would give
      add(0, CASE_LENGTH_IN, boundary + real'(shorter) + 500.0);
      add(2, CASE_LENGTH_OUT, boundary + real'(shorter) + 500.0);

      // The moved window stays in the next cycle
      if (tail) begin
        real next = boundary + real'(cycle_len[new_bank]);
        add(0, CASE_MOVE, next + real'(move_offset[old_bank]) + 200.0);
        add(0, CASE_MOVE, next + real'(move_offset[new_bank]) + 200.0);
      end
    endfunction

    // Places the frames of plans[from:$] on their edges, port by port in time
    // order, and works out their cycle, bank and verdict
    static function void place(int from, real boundary, int old_bank);
      real cursor[NUM_NET_PORTS];
      real cycle_start;
      for (int p = 0; p < NUM_NET_PORTS; p++) cursor[p] = 0.0;
      for (int i = from; i < plans.size(); i++) begin
        for (int j = i + 1; j < plans.size(); j++) begin
          if (plans[j].target < plans[i].target) begin
            plan_t swap = plans[i];
            plans[i] = plans[j];
            plans[j] = swap;
          end
        end
      end
      for (int i = from; i < plans.size(); i++) begin
        int  port = plans[i].port;
        real from_ns = (plans[i].target > cursor[port]) ? plans[i].target : cursor[port];
        plans[i].clock_edge = hunt(port, from_ns, plans[i].low, plans[i].high, plans[i].limit);
        check(plans[i].clock_edge >= 0, $sformatf("an edge of port %0d for case %s near %.1f ns",
                                                  port, plans[i].kind.name(), plans[i].target));
        if (plans[i].clock_edge < 0) begin
          plans[i].clock_edge = hunt(port, from_ns, 0.0, 1.0, from_ns + 100.0);
        end
        plans[i].sfd = sfd_at(port, plans[i].clock_edge);
        cursor[port] = plans[i].sfd + rx_wire(port, FRAME_LEN) + 100.0;
        plans[i].bank = bank_across_swap(plans[i].sfd, boundary, cycle_len[old_bank],
                                         cycle_len[old_bank ^ 1], old_bank, cycle_start);
        plans[i].cycle_start = cycle_start;
        check(plans[i].bank >= 0, $sformatf("case %s at %.1f ns in the last old cycle or later",
                                            plans[i].kind.name(), plans[i].sfd));
      end
    endfunction

    // VL entry of one planned frame: its own bank's window and the other's
    static function nk_vl_entry_t entry_of(plan_t plan, int old_bank, output bit accept);
      nk_vl_entry_t entry = tt_entry(plan.port, NUM_PORTS'(1) << EGRESS, 0, 1);
      real          position = plan.sfd - plan.cycle_start;
      longint       whole = longint'($floor(position));
      longint       own;
      longint       other;
      longint       wrong;
      int           bank = plan.bank;

      other = FAR_OFFSET;
      case (plan.kind)
        CASE_FIRST:  own = whole;
        CASE_LAST:   own = whole + 1 - WIDTH;
        CASE_BEFORE: begin own = whole + 2;         other = whole - 100; end
        CASE_AFTER:  begin own = whole - 1 - WIDTH; other = whole - 100; end
        CASE_HOLD:   own = (whole > 200) ? whole - 200 : 0;
        CASE_REFUSE: begin own = FAR_OFFSET; other = (whole > 200) ? whole - 200 : 0; end
        CASE_LENGTH_IN: own = whole - 100;
        default: begin
          // Position the wrong cycle length would give, a whole old cycle away
          wrong = (cycle_len[old_bank ^ 1] > cycle_len[old_bank]) ?
                  whole - cycle_len[old_bank] : whole + cycle_len[old_bank ^ 1];
          own = wrong - 100;
        end
      endcase
      if (bank) begin
        entry.win_offset1 = 32'(own);
        entry.win_width1  = 32'(WIDTH);
        entry.win_offset0 = 32'(other);
        entry.win_width0  = 32'(WIDTH);
      end else begin
        entry.win_offset0 = 32'(own);
        entry.win_width0  = 32'(WIDTH);
        entry.win_offset1 = 32'(other);
        entry.win_width1  = 32'(WIDTH);
      end
      accept = window_holds(position, own, WIDTH);
      return entry;
    endfunction

    // Writes every VL of the planned frames and queues the frames at their PHYs
    static task issue(int from, real boundary, int old_bank);
      for (int i = from; i < plans.size(); i++) begin
        if (plans[i].kind == CASE_MOVE) begin
          plans[i].vl     = MOVE_VL;
          plans[i].accept = window_holds(plans[i].sfd - plans[i].cycle_start,
                                         move_offset[plans[i].bank], 400);
        end else begin
          nk_vl_entry_t entry;
          bit           accept;
          entry = entry_of(plans[i], old_bank, accept);
          plans[i].accept = accept;
          plans[i].vl     = pick_vl(plans[i].sfd, sm.local_now, accept);
          set_vl(plans[i].vl, entry);
        end
        note($sformatf("port %0d case %s VL %03h: SFD %.3f ns, %.3f ns into a bank %0d cycle, %s",
                       plans[i].port, plans[i].kind.name(), plans[i].vl, plans[i].sfd,
                       plans[i].sfd - plans[i].cycle_start, plans[i].bank,
                       plans[i].accept ? "accepted" : "dropped"));
      end
      for (int i = from; i < plans.size(); i++) begin
        int      port = plans[i].port;
        nk_frame frame = make_frame(port, critical_da(plans[i].vl), FRAME_LEN);
        check(sm.sim_at(plans[i].sfd) > $realtime + 200ns,
              $sformatf("case %s planned ahead of its SFD", plans[i].kind.name()));
        frame.t_start = edge0[port] + plans[i].clock_edge * period[port] -
                        cable_delay_ns[port] * 1ns - 1ps;
        send_mbx[port].put(frame);
        frames.push_back(frame);
        if (plans[i].accept) accepted++;
      end
    endtask

    // ------------------------------------------------------------------------
    // Swap of the four ingress schedules
    // ------------------------------------------------------------------------

    static task swap_all(int old_bank, bit tail, output real boundary);
      int from = plans.size();
      foreach (ports[i]) request_swap(ports[i]);
      boundary = sm.swap_instant(0);
      foreach (ports[i]) begin
        check(sm.swap_instant(ports[i]) == boundary,
              $sformatf("port %0d swaps at %.1f ns", ports[i], sm.swap_instant(ports[i])));
      end
      note($sformatf("swap from bank %0d requested at %.1f ns, boundary %.1f ns", old_bank,
                     sm.local_now, boundary));
      plan_swap(boundary, old_bank, tail);
      place(from, boundary, old_bank);
      issue(from, boundary, old_bank);
    endtask

    static task check_bank(int bank);
      foreach (ports[i]) begin
        expect_reg(sched_reg(ports[i], SREG_STATUS), 32'(bank), 32'h3,
                   $sformatf("port %0d on bank %0d with no swap pending", ports[i], bank));
      end
    endtask

    static task run();
      real          boundary;
      real          second;
      nk_vl_entry_t move;

      start_sched();
      plans.delete();
      frames.delete();
      vl_free.delete();
      accepted       = 0;
      cycle_len[1]   = 10000;
      cycle_len[0]   = 12000;
      move_offset[1] = 2000;
      move_offset[0] = 5000;

      // Ingress schedules, one window each on their own idle egress
      foreach (ports[i]) begin
        set_port_ppm(ports[i], RX_PPM, 0.0);
        set_vl(PORT_VL + i, tt_entry(5, NUM_PORTS'(1) << ports[i], 0, 0));
        for (int bank = 0; bank < 2; bank++) begin
          write_entry(ports[i], bank, 0, 9000, 100, PORT_VL + i);
          set_bank(ports[i], bank, cycle_len[bank], 1);
        end
      end

      // Port 1 windows, the VL with the moving window in two of them
      for (int slot = 0; slot < SLOTS; slot++) begin
        write_entry(EGRESS, 1, slot, slot_offset(slot), SLOT_NS, slot_vl(slot));
      end
      set_bank(EGRESS, 1, EGRESS_CYCLE, SLOTS);
      move = tt_entry(0, NUM_PORTS'(1) << EGRESS, 0, 1);
      move.win_offset1 = 32'(move_offset[1]);
      move.win_width1  = 32'd400;
      move.win_offset0 = 32'(move_offset[0]);
      move.win_width0  = 32'd400;
      set_vl(MOVE_VL, move);
      set_free_run(1'b1);

      start_ns = start_after(20000.0);
      enable_sched(EGRESS, start_ns);
      foreach (ports[i]) enable_sched(ports[i], start_ns);
      wait_local(real'(start_ns) + 100.0);
      foreach (ports[i]) begin
        wait (nk_tb_top.rx_clk[ports[i]] === 1'b1);
        wait (nk_tb_top.rx_clk[ports[i]] === 1'b0);
        edge0[ports[i]]  = $realtime;
        period[ports[i]] = 6.4ns * (1.0 + RX_PPM * 1.0e-6);
      end

      // Bank 1 to bank 0, requested in the middle of the second cycle
      wait_local(real'(start_ns) + 12000.0);
      swap_all(1, 1'b0, boundary);
      wait_local(boundary + 300.0);
      check_bank(0);

      // Bank 0 back to bank 1, requested 5 us into the first new cycle
      wait_local(boundary + 5000.0);
      swap_all(0, 1'b1, second);
      wait_local(boundary + 11000.0);
      check_faults();
      wait_local(second + 300.0);
      check_bank(1);
      wait_done(200);

      // The model judges every frame from the SFD seen on the pins
      foreach (frames[i]) begin
        real miss = frames[i].ts_local - plans[i].sfd;
        check(frames[i].predicted && miss < 0.02 && miss > -0.02,
              $sformatf("case %s of port %0d: SFD at %.3f ns, planned %.3f ns",
                        plans[i].kind.name(), plans[i].port, frames[i].ts_local, plans[i].sfd));
        check(frames[i].dropped == !plans[i].accept &&
              (plans[i].accept || frames[i].drop_cnt == CNT_DROP_WINDOW),
              $sformatf("case %s of port %0d: model %s, specification %s", plans[i].kind.name(),
                        plans[i].port, frames[i].dropped ? "drops" : "accepts",
                        plans[i].accept ? "accepts" : "drops"));
      end
      foreach (vl_free[vl]) check_vl_stats(vl);
      check_vl_stats(MOVE_VL);
      check_dispatch(accepted);
    endtask

  endclass
