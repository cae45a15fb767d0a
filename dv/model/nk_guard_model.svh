// ============================================================================
// nk_guard_model.svh : guard band rule and clock step record
// ============================================================================

  // Local time continued across clock steps. Every step seen on the time base
  // is kept with its size, so that instants on both sides of a step can be
  // compared as the guard band compares them after it moves F by the step.
  class nk_guard_model;

    localparam int  SAMPLE_EVERY = 8;
    localparam real STEP_SEEN_NS = 0.5;

    nk_sched_model sm;

    // Continued local time, sampled at core clock edges
    realtime sample_sim[$];
    real     sample_cont[$];

    // Steps: edge at which local time moved, local time just before, size
    realtime step_sim[$];
    real     step_before[$];
    real     step_delta[$];

    real     offset;
    real     last_local;
    real     last_increment;
    realtime last_edge;
    bit      started;
    bit      have_increment;
    int      since_sample;

    // Increments of the last core cycles, for the rate checks
    real     increment_sum;
    int      increment_count;

    int unsigned wire_checks;
    int unsigned wire_failures;

    function new(nk_sched_model sm);
      this.sm        = sm;
      offset         = 0.0;
      started        = 0;
      have_increment = 0;
      since_sample   = 0;
      wire_checks    = 0;
      wire_failures  = 0;
      increment_sum  = 0.0;
      increment_count = 0;
    endfunction

    // ========================================================================
    // Guard band arithmetic of the specification
    // ========================================================================

    // Wire time W in whole ns, rounded up: preamble, frame and largest gap
    static function longint wire_ns(bit gmii, int len);
      if (gmii) return longint'(8 + len + 12) * 8;
      return (longint'(8 + len + 15) * 4 + 4) / 5;
    endfunction

    // W + (W >> 10), what the guard band reserves for an untimed frame
    static function longint needed_ns(bit gmii, int len);
      longint w = wire_ns(gmii, len);
      return w + (w >> 10);
    endfunction

    // Longest frame whose reservation is at most the given time
    static function int longest_within(bit gmii, longint budget);
      int len = MAX_FRAME_BYTES;
      while (len > MIN_FRAME_BYTES && needed_ns(gmii, len) > budget) len--;
      return len;
    endfunction

    // ========================================================================
    // Time base record, called at every core clock edge
    // ========================================================================

    function void observe(realtime edge_time, real local_time);
      real increment;
      if (!sm.tracking || (started && edge_time == last_edge)) return;
      if (started) begin
        increment = local_time - last_local;
        if (have_increment && (increment - last_increment > STEP_SEEN_NS ||
                               increment - last_increment < -STEP_SEEN_NS)) begin
          step_sim.push_back(edge_time);
          step_before.push_back(last_local + last_increment);
          step_delta.push_back(increment - last_increment);
          offset += increment - last_increment;
          since_sample = SAMPLE_EVERY;
        end else begin
          last_increment = increment;
          have_increment = 1;
          increment_sum += increment;
          increment_count++;
        end
      end
      started    = 1;
      last_edge  = edge_time;
      last_local = local_time;
      if (++since_sample >= SAMPLE_EVERY) begin
        sample_sim.push_back(edge_time);
        sample_cont.push_back(local_time - offset);
        since_sample = 0;
      end
    endfunction

    function void clear_increments();
      increment_sum   = 0.0;
      increment_count = 0;
    endfunction

    // Continued local time at a simulation instant
    function real cont_at(realtime t);
      int low = 0;
      int high = sample_sim.size() - 1;
      if (high < 0) return 0.0;
      if (t <= sample_sim[0]) return sample_cont[0] + (t - sample_sim[0]) / 1ns;
      if (t >= sample_sim[high]) return sample_cont[high] + (t - sample_sim[high]) / 1ns;
      while (high - low > 1) begin
        int middle = (low + high) / 2;
        if (sample_sim[middle] <= t) low = middle;
        else high = middle;
      end
      return sample_cont[low] + (sample_cont[high] - sample_cont[low]) *
             ((t - sample_sim[low]) / (sample_sim[high] - sample_sim[low]));
    endfunction

    // Sum of the steps applied up to a simulation instant
    function real offset_at(realtime t);
      real total = 0.0;
      foreach (step_sim[i]) if (step_sim[i] <= t) total += step_delta[i];
      return total;
    endfunction

    function real local_of(realtime t);
      return cont_at(t) + offset_at(t);
    endfunction

    // ========================================================================
    // Untimed frames on the wire against the next window
    // ========================================================================

    // Continued local time of a window start: fired windows from the instant
    // they fired, others from the time base as it stands
    function real window_cont(nk_window window);
      if (window.started) return cont_at(window.t_start);
      return window.start - offset;
    endfunction

    // Every untimed frame must fit before the next window that opens after its
    // first word, as S + W + (W >> 10) <= T_next requires with S no earlier
    // than the first word. The PHY samples half a port clock after the edge
    // that drives the first word.
    function void check_port(int port, nk_scoreboard board, real tolerance_ns);
      nk_sched_port sched = sm.ports[port];
      real          half = sched.gmii ? 4.0 : 3.2;
      for (int i = 0; i < board.sent_log[port].size(); i++) begin
        nk_frame  frame = board.sent_log[port][i];
        realtime  first = board.sent_start[port][i] - half * 1ns;
        nk_window next = null;
        real      first_cont;
        real      room;
        longint   needed;
        if (frame.cls == CLASS_TT || frame.cls == CLASS_SYNC) continue;
        foreach (sched.past[w]) begin
          if (sched.past[w].t_start + sm.t_fix(port) * 1ns > first) begin
            next = sched.past[w];
            break;
          end
        end
        if (next == null && sched.upcoming.size() != 0) next = sched.upcoming[0];
        if (next == null) continue;
        first_cont = cont_at(first);
        room       = window_cont(next) - first_cont;
        needed     = needed_ns(sched.gmii, frame.len());
        wire_checks++;
        if (real'(needed) > room + tolerance_ns) begin
          wire_failures++;
          check(0, $sformatf("port %0d: %s starts %.1f ns before the window of VL %03h at %.1f and needs %0d ns",
                             port, frame.describe(), room, next.vl, next.start, needed));
        end else begin
          check(1, "untimed frame fits before the next window");
        end
      end
    endfunction

    // First word of a frame on a port in continued local time, or -1 if the
    // port never sent it
    function real first_word(int port, nk_frame frame, nk_scoreboard board);
      real half = sm.ports[port].gmii ? 4.0 : 3.2;
      foreach (board.sent_log[port][i]) begin
        if (board.sent_log[port][i] == frame) return cont_at(board.sent_start[port][i] - half * 1ns);
      end
      return -1.0;
    endfunction

    // Window of a VL at a local start, among those fired on a port
    function nk_window window_at(int port, int vl, real start);
      foreach (sm.ports[port].past[i]) begin
        nk_window window = sm.ports[port].past[i];
        if (window.vl == vl && window.start > start - 0.5 && window.start < start + 0.5) return window;
      end
      return null;
    endfunction

    function int steps();
      return step_sim.size();
    endfunction

  endclass
