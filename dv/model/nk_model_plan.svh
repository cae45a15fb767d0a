// ============================================================================
// nk_model_plan.svh : long-gap RC rule and acceptance bank model
// ============================================================================

  // ==========================================================================
  // Long gap of an egress port
  // ==========================================================================

  // One instance of the gap, by its local start and its span on the pins
  class nk_long_gap;
    real     start;
    realtime open;
    realtime close;
  endclass

  // An RC head skipped through a whole cycle goes first at the start of the
  // next gap long enough for it. A head that reached the front of its queue
  // at local time h must therefore be on the wire no later than the first
  // instance of the long gap that starts a cycle plus a margin after h, and
  // first in that instance if it waited for it.
  class nk_long_gap_rule;
    nk_scoreboard board;
    int           port;
    real          cycle_ns;
    real          margin_ns;
    nk_long_gap   gaps[$];

    function new(nk_scoreboard board, int port, real cycle_ns, real margin_ns);
      this.board     = board;
      this.port      = port;
      this.cycle_ns  = cycle_ns;
      this.margin_ns = margin_ns;
    endfunction

    function void add_gap(real start, realtime open, realtime close);
      nk_long_gap gap = new();
      gap.start = start;
      gap.open  = open;
      gap.close = close;
      gaps.push_back(gap);
    endfunction

    function int deadline(real head);
      foreach (gaps[k]) if (gaps[k].start >= head + cycle_ns + margin_ns) return k;
      return -1;
    endfunction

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

    function realtime first_word(nk_frame frame);
      foreach (board.sent_log[port][i]) begin
        if (board.sent_log[port][i] == frame) return board.sent_start[port][i];
      end
      return -1;
    endfunction

    // Checks one long head against the rule and returns the gap it went in
    function int check_head(nk_frame frame, real head);
      realtime t = first_word(frame);
      int      due = deadline(head);
      int      used;
      nk_frame first;
      if (t < 0) begin
        check(0, $sformatf("port %0d never sent the long head %s", port, frame.describe()));
        return -1;
      end
      used = gap_of(t);
      check(used >= 0, $sformatf("port %0d sent the long head %s at %t, outside the long gap",
                                 port, frame.describe(), t));
      check(due >= 0, $sformatf("long gap a cycle after %.1f ns recorded", head));
      if (used < 0 || due < 0) return used;
      check(used <= due, $sformatf("port %0d sent %s, head at %.1f ns, in long gap %0d, due in %0d",
                                   port, frame.describe(), head, used, due));
      if (used == due) begin
        first = first_in(used);
        check(first == frame, $sformatf("port %0d: %s first in long gap %0d, where %s was due",
                                        port, (first == null) ? "nothing" : first.describe(),
                                        used, frame.describe()));
      end
      return used;
    endfunction

    // Frames that opened each gap, for the log
    function void report(real from, real to);
      foreach (gaps[k]) begin
        nk_frame first;
        if (gaps[k].start < from || gaps[k].start > to) continue;
        first = first_in(k);
        if (first == null) begin
          note($sformatf("long gap %0d at %.1f ns: no frame", k, gaps[k].start));
        end else begin
          note($sformatf("long gap %0d at %.1f ns: %s, first word %.1f ns after the gap opens",
                         k, gaps[k].start, first.describe(),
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
