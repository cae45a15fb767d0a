// ============================================================================
// nk_model_plan.svh : held RC head rule and acceptance bank model
// ============================================================================

  // ==========================================================================
  // Gaps of an egress port and the held RC head
  // ==========================================================================

  typedef enum int {
    FIT_NEVER  = 0,
    FIT_EITHER = 1,
    FIT_SURE   = 2
  } nk_fit_e;

  // One gap between two fired windows: its local start (the end of the
  // window before it), T_next, and its span on the pins
  class nk_gap;
    real     start;
    real     next;
    realtime open;
    realtime close;

    function real length();
      return next - start;
    endfunction
  endclass

  // An RC head becomes held a whole cycle after the guard band first passes
  // it over, and is then chosen first in the first gap that fits it. The
  // count starts and the hold takes effect up to HOLD_LATE_NS late, and a
  // choice that close to either instant may see the head held or not.
  class nk_held_rule;

    localparam real HOLD_LATE_NS = 20.0;

    nk_scoreboard board;
    int           port;
    bit           gmii;
    real          t_fix_ns;
    real          cycle_ns;
    nk_gap        gaps[$];
    nk_window     last_window;

    function new(nk_scoreboard board, int port, bit gmii, real t_fix_ns, real cycle_ns);
      this.board    = board;
      this.port     = port;
      this.gmii     = gmii;
      this.t_fix_ns = t_fix_ns;
      this.cycle_ns = cycle_ns;
    endfunction

    function void add_gap(real start, real next, realtime open, realtime close);
      nk_gap gap = new();
      gap.start = start;
      gap.next  = next;
      gap.open  = open;
      gap.close = close;
      gaps.push_back(gap);
    endfunction

    // Gaps between the TT windows fired since the last call. The schedule
    // model keeps its last 256 windows, so this must run at least that often.
    function void collect(nk_sched_port sched);
      int from = 0;
      if (last_window != null) begin
        from = -1;
        for (int i = sched.past.size() - 1; i >= 0; i--) begin
          if (sched.past[i] == last_window) begin
            from = i;
            break;
          end
        end
        check(from >= 0, $sformatf("port %0d: windows recorded without a break", port));
        if (from < 0) from = 0;
      end
      for (int i = from + 1; i < sched.past.size(); i++) begin
        nk_window prior = sched.past[i-1];
        nk_window later = sched.past[i];
        if (prior.sync || later.sync || !prior.started || !later.started) continue;
        add_gap(prior.start + prior.length, later.start,
                prior.t_start + (t_fix_ns + prior.length) * 1ns, later.t_start + t_fix_ns * 1ns);
      end
      if (sched.past.size() != 0) last_window = sched.past[$];
    endfunction

    // ------------------------------------------------------------------------
    // Guard band of a head at the opening of a gap
    // ------------------------------------------------------------------------

    function longint needed(int len);
      longint w = gmii ? longint'(8 + len + 12) * 8 : (longint'(8 + len + 15) * 4 + 4) / 5;
      return w + (w >> 10);
    endfunction

    // Sure within the usable part, counted as for the longest gap, and never
    // beyond the gap less T_FIX and D_START
    function nk_fit_e fit(int k, int len);
      real reserved = real'(needed(len));
      if (reserved <= gaps[k].length() - $ceil(t_fix_ns) - gap_start_loss_ns(gmii)) return FIT_SURE;
      if (reserved > gaps[k].length() - t_fix_ns - d_start_ns(gmii)) return FIT_NEVER;
      return FIT_EITHER;
    endfunction

    // The gap opens when local time reaches the end of the window on the pins
    function real opening(int k);
      return gaps[k].start + t_fix_ns;
    endfunction

    // Latest instant at which a head at the front of its queue by head_latest,
    // and failing there, has become held
    function real held_by(real head_latest);
      return head_latest + HOLD_LATE_NS + cycle_ns + HOLD_LATE_NS;
    endfunction

    // First gap that surely fits the head and opens more than HOLD_LATE_NS
    // after the head is surely held, or -1 if none was recorded
    function int due(int len, real head_latest);
      real held = held_by(head_latest);
      foreach (gaps[k]) begin
        if (opening(k) > held + HOLD_LATE_NS && fit(k, len) == FIT_SURE) return k;
      end
      return -1;
    endfunction

    // ------------------------------------------------------------------------
    // Frames seen on the pins
    // ------------------------------------------------------------------------

    function int gap_of(realtime t);
      foreach (gaps[k]) if (t >= gaps[k].open && t < gaps[k].close) return k;
      return -1;
    endfunction

    // First untimed frame whose first word lies in gap k
    function nk_frame first_in(int k);
      foreach (board.sent_log[port][i]) begin
        nk_frame frame = board.sent_log[port][i];
        realtime t = board.sent_start[port][i];
        if (frame.cls == CLASS_TT || t < gaps[k].open) continue;
        return (t < gaps[k].close) ? frame : null;
      end
      return null;
    endfunction

    // Untimed frames whose first word lies in gap k, and their wire time
    function int count_in(int k, output real busy_ns);
      int count = 0;
      busy_ns = 0.0;
      foreach (board.sent_log[port][i]) begin
        nk_frame frame = board.sent_log[port][i];
        realtime t = board.sent_start[port][i];
        if (frame.cls == CLASS_TT || t < gaps[k].open || t >= gaps[k].close) continue;
        busy_ns += real'(8 + frame.len() + 12) * (gmii ? 8.0 : 0.8);
        count++;
      end
      return count;
    endfunction

    function realtime first_word(nk_frame frame);
      foreach (board.sent_log[port][i]) begin
        if (board.sent_log[port][i] == frame) return board.sent_start[port][i];
      end
      return -1;
    endfunction

    // A held RC head must leave no later than its due gap, and first there.
    // Returns the gap it left in.
    function int check_head(nk_frame frame, real head_latest);
      realtime t = first_word(frame);
      int      last = due(frame.len(), head_latest);
      int      used;
      nk_frame first;
      if (t < 0) begin
        check(0, $sformatf("port %0d never sent the held head %s", port, frame.describe()));
        return -1;
      end
      used = gap_of(t);
      check(used >= 0, $sformatf("port %0d sent the held head %s at %t, in no gap",
                                 port, frame.describe(), t));
      check(last >= 0, $sformatf("port %0d: a gap that fits %s recorded after %.1f ns", port,
                                 frame.describe(), held_by(head_latest)));
      if (used < 0 || last < 0) return used;
      check(fit(used, frame.len()) != FIT_NEVER,
            $sformatf("port %0d sent %s in gap %0d, which never fits it", port, frame.describe(),
                      used));
      check(used <= last, $sformatf("port %0d sent %s, at the front by %.1f ns, in gap %0d at %.1f ns, due in gap %0d at %.1f ns",
                                    port, frame.describe(), head_latest, used, gaps[used].start,
                                    last, gaps[last].start));
      if (used == last) begin
        first = first_in(used);
        check(first == frame, $sformatf("port %0d: %s first in gap %0d, where the held head %s was due",
                                        port, (first == null) ? "nothing" : first.describe(),
                                        used, frame.describe()));
      end
      return used;
    endfunction

    // Frames that opened each gap that fits a head of len bytes, for the log
    function void report(int len, real from, real to);
      foreach (gaps[k]) begin
        nk_frame first;
        if (gaps[k].start < from || gaps[k].start > to || fit(k, len) == FIT_NEVER) continue;
        first = first_in(k);
        if (first == null) begin
          note($sformatf("port %0d gap %0d at %.1f ns: no frame", port, k, gaps[k].start));
        end else begin
          note($sformatf("port %0d gap %0d at %.1f ns: %s, first word %.1f ns after the gap opens",
                         port, k, gaps[k].start, first.describe(),
                         (first_word(first) - gaps[k].open) / 1ns));
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Acceptance window bank across a swap
  // ==========================================================================

  // The cycle of an ingress port that holds local time t, and its bank, for a
  // port that runs bank old_bank until boundary b and new_bank from there.
  // Returns -1 when t lies before the last cycle of the old bank.
  function automatic int bank_across_swap(real t, real b, longint old_len, longint new_len,
                                          int old_bank, output real cycle_start);
    if (t >= b) begin
      cycle_start = b + $floor((t - b) / real'(new_len)) * real'(new_len);
      return old_bank ^ 1;
    end
    cycle_start = b - real'(old_len);
    return (t >= cycle_start) ? old_bank : -1;
  endfunction

  // Acceptance of a TT frame whose SFD lies at position in its cycle
  function automatic bit window_holds(real position, longint offset, longint width);
    return position >= real'(offset) && position < real'(offset + width);
  endfunction
