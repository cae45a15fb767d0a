// ============================================================================
// nk_sched_model.sv : schedule, TT dispatch and guard band model
// ============================================================================

package nk_sched_model_pkg;
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_tb_pkg::*;

  // ==========================================================================
  // Constants of the specification
  // ==========================================================================

  localparam real L_TT_NS        = 1000.0;
  localparam real T_LOOKAHEAD_NS = 1000.0;
  localparam real L_STEP_NS      = 400.0;
  localparam real L_STEP_SPAN_NS = 12.0;
  localparam real XGMII_NS_BYTE  = 0.8;
  localparam real GMII_NS_BYTE   = 8.0;
  localparam int  XGMII_GAP      = 15;
  localparam int  GMII_GAP       = 12;
  localparam real XGMII_CLOCK_NS = 6.4;
  localparam real NOMINAL_NS     = 1000.0 / 600.0;
  localparam real GMII_CLOCK_NS  = 8.0;

  // Fixed dispatch latency per port type, from the launch latency section of
  // the specification
  localparam bit  T_FIX_SPECIFIED   = 1'b1;
  localparam real T_FIX_XGMII_NS    = 36.4;
  localparam real T_FIX_GMII_NS     = 43.5;

  // Worst delay from an untimed choice to the first word on the pins, per
  // port type. A head that waits for a window end is taken with S up to
  // CHOICE_LATE_NS past the earliest, and a gap loses CHOICE_LOSS_NS beyond
  // D_START to the choice delay and its rounding.
  localparam real D_START_XGMII_NS  = 190.0;
  localparam real D_START_GMII_NS   = 200.0;
  localparam real CHOICE_LATE_NS    = 38.0;
  localparam real CHOICE_LOSS_NS    = 41.0;

  function automatic real d_start_ns(bit gmii);
    return gmii ? D_START_GMII_NS : D_START_XGMII_NS;
  endfunction

  // Part of a gap after T_FIX rounded up that no head can use
  function automatic real gap_start_loss_ns(bit gmii);
    return d_start_ns(gmii) + CHOICE_LOSS_NS;
  endfunction

  // Frames whose commit or age falls this close to a decision instant may go
  // either way, so the model accepts both outcomes
  localparam real COMMIT_BOUND_NS = 2000.0;
  localparam real TS_BOUND_NS     = 1.0;

  // The egress takes a window up to 8 core cycles after its staging instant,
  // and a head dropped there is released in that cycle
  localparam real TAKE_LAG_NS     = 8.0 * NOMINAL_NS;

  // ==========================================================================
  // Schedule state
  // ==========================================================================

  typedef struct {
    longint offset;
    longint length;
    int     vl;
    bit     sync;
  } nk_entry_s;

  // One window of one cycle, as the scheduler should fire it
  class nk_window;
    int      port;
    real     start;
    real     length;
    int      vl;
    bit      sync;
    bit      staged;
    bit      started;
    bit      skipped;
    realtime t_start;
    nk_frame frame;
    bit      maybe;
    bit      either;
    bit      open;
    real     commit_local;
    bit      launched;
    realtime t_first;
  endclass

  // A TT copy waiting in the queue of its VL on one egress port
  class nk_tt_wait;
    nk_frame frame;
    real     t_end_local;
    bit      maybe;
  endclass

  class nk_tt_queue;
    nk_tt_wait items[$];
  endclass

  class nk_sched_port;
    int        port;
    bit        gmii;
    longint    cycle_len[2];
    nk_entry_s table_entries[2][int];
    int        count[2];

    // Usable entries of each bank, rebuilt after the bank is written, so
    // that a bank of thousands of entries is not walked at every core edge
    nk_entry_s usable[2][$];
    bit        usable_known[2];
    int        active;
    bit        enabled;
    bit        running;
    real       start_ns;

    bit        swap_pending;
    real       swap_request;
    real       swap_boundary;
    int        swaps;

    // Window generator: cycle start, its bank and the next entry
    real       gen_cycle;
    int        gen_bank;
    int        gen_entry;
    longint    gen_count;
    real       cycles[$];
    int        cycle_bank[$];
    longint    cycle_count[$];

    // Cycle the scheduler is in, which a backward step leaves in place
    real       current_start;
    longint    current_count;
    bit        current_known;
    nk_window  upcoming[$];
    nk_window  past[$];
    nk_window  staged[$];
    nk_tt_queue queue[int];

    function new(int port, int gmii_flag);
      this.port = port;
      gmii      = (gmii_flag != 0);
      for (int b = 0; b < 2; b++) begin
        cycle_len[b]    = 10000;
        count[b]        = 0;
        usable_known[b] = 0;
      end
      active = 0;
    endfunction

    // Entries of a bank that the scheduler uses, in order
    function void valid_entries(int bank, ref nk_entry_s list[$]);
      longint last = -1;
      list.delete();
      for (int i = 0; i < count[bank]; i++) begin
        nk_entry_s entry = table_entries[bank].exists(i) ? table_entries[bank][i] :
                           '{0, 0, 0, 0};
        if (entry.offset <= last || entry.offset >= cycle_len[bank]) continue;
        list.push_back(entry);
        last = entry.offset;
      end
    endfunction

    function void refresh(int bank);
      nk_entry_s list[$];
      if (usable_known[bank]) return;
      valid_entries(bank, list);
      usable[bank]       = list;
      usable_known[bank] = 1;
    endfunction

    function int order_errors(int bank);
      nk_entry_s list[$];
      valid_entries(bank, list);
      return count[bank] - list.size();
    endfunction

    // Longest gap between windows, the one across the boundary included
    function real longest_gap(int bank);
      nk_entry_s list[$];
      real       gap;
      valid_entries(bank, list);
      if (list.size() == 0) return 1.0e18;
      gap = real'(cycle_len[bank] - (list[$].offset + list[$].length) + list[0].offset);
      for (int i = 0; i + 1 < list.size(); i++) begin
        real inner = real'(list[i+1].offset - (list[i].offset + list[i].length));
        if (inner > gap) gap = inner;
      end
      return gap;
    endfunction

    function real ns_per_byte();
      return gmii ? GMII_NS_BYTE : XGMII_NS_BYTE;
    endfunction

    // Preamble, frame and the largest gap of the port
    function real wire_time(int len);
      return real'(8 + len + (gmii ? GMII_GAP : XGMII_GAP)) * ns_per_byte();
    endfunction

    function real with_margin(real duration);
      longint whole = longint'($floor(duration));
      return duration + real'(whole >> 10);
    endfunction

    // W in whole ns rounded up, as the guard band counts it, in integers so
    // that no product such as 100 x 0.8 rounds up by a float error
    function longint guard_wire(int len);
      longint bytes = longint'(8 + len + (gmii ? GMII_GAP : XGMII_GAP));
      return gmii ? bytes * 8 : (bytes * 4 + 4) / 5;
    endfunction

    // W + (W >> 10), what the guard band reserves for a frame
    function real guard_needed(int len);
      longint whole = guard_wire(len);
      return real'(whole + (whole >> 10));
    endfunction

    function real max_wire();
      return wire_time(MAX_FRAME_BYTES);
    endfunction

    // Cycle start and bank of the cycle that holds local time t, from the
    // cycles the generator has reached; -1 when t is before them
    function int cycle_of(real t, output real cycle_start);
      for (int i = cycles.size() - 1; i >= 0; i--) begin
        if (cycles[i] <= t) begin
          cycle_start = cycles[i];
          return cycle_bank[i];
        end
      end
      cycle_start = 0;
      return -1;
    endfunction

    function void start_cycle(real at, int bank, longint number);
      gen_cycle = at;
      gen_bank  = bank;
      gen_entry = 0;
      gen_count = number;
      cycles.push_back(at);
      cycle_bank.push_back(bank);
      cycle_count.push_back(number);
      if (cycles.size() > 8) begin
        void'(cycles.pop_front());
        void'(cycle_bank.pop_front());
        void'(cycle_count.pop_front());
      end
    endfunction

    // The latest cycle that local time t has reached, never an earlier one
    function void follow(real t);
      for (int i = cycles.size() - 1; i >= 0; i--) begin
        if (cycles[i] > t) continue;
        if (!current_known || cycles[i] > current_start) begin
          current_start = cycles[i];
          current_count = cycle_count[i];
          current_known = 1;
        end
        return;
      end
    endfunction

    // Windows up to local time horizon
    function void generate_to(real horizon);
      if (!running) return;
      forever begin
        refresh(gen_bank);
        if (gen_entry >= usable[gen_bank].size()) begin
          real next = gen_cycle + real'(cycle_len[gen_bank]);
          int  bank = gen_bank;
          if (next > horizon) return;
          if (swap_pending && next >= swap_boundary) begin
            bank         = gen_bank ^ 1;
            swap_pending = 0;
            active       = bank;
            swaps++;
          end
          start_cycle(next, bank, gen_count + 1);
          continue;
        end
        begin
          nk_window window = new();
          window.port   = port;
          window.start  = gen_cycle + real'(usable[gen_bank][gen_entry].offset);
          window.length = real'(usable[gen_bank][gen_entry].length);
          window.vl     = usable[gen_bank][gen_entry].vl;
          window.sync   = usable[gen_bank][gen_entry].sync;
          if (window.start > horizon) return;
          upcoming.push_back(window);
          gen_entry++;
        end
      end
    endfunction

    // Next window start after local time t among the generated ones
    function real next_window(real t);
      foreach (upcoming[i]) if (upcoming[i].start >= t) return upcoming[i].start;
      return 1.0e18;
    endfunction
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================

  class nk_sched_model extends nk_tt_hook;
    nk_model      model;
    nk_scoreboard board;
    nk_sched_port ports[NUM_NET_PORTS];
    bit           free_run;

    // Local time, tracked from the time base at each core clock edge
    real          local_now;
    real          local_prev;
    realtime      edge_now;
    realtime      edge_prev;
    bit           tracking;

    // SFD instants seen on the receive pins, in local time
    realtime      sfd_sim[NUM_NET_PORTS][$];
    real          sfd_local[NUM_NET_PORTS][$];
    bit           sfd_ahead[NUM_NET_PORTS][$];

    // Dispatch measurement per port type (0 XGMII, 1 GMII)
    int unsigned  launches[2];
    real          error_sum[2];
    real          error_min[2];
    real          error_max[2];
    real          offset_min[2];
    real          offset_max[2];
    real          offset_sum[2];
    int unsigned  late_launches;
    int unsigned  window_violations;
    int unsigned  window_misses;
    int unsigned  port_violations[NUM_NET_PORTS];
    int unsigned  steps_seen;
    int unsigned  windows_skipped;
    int unsigned  either_waited;
    real          last_step_ns;

    real          tolerance_scale = 1.0;

    // A change of local time per core cycle this far from the nominal
    // increment counts as a step. Tests of small steps lower it.
    real          step_seen_ns = 100.0;

    function new(nk_model model, nk_scoreboard board, logic [NUM_NET_PORTS-1:0] port_gmii);
      this.model = model;
      this.board = board;
      for (int p = 0; p < NUM_NET_PORTS; p++) ports[p] = new(p, (int'(port_gmii) >> p) & 1);
      for (int k = 0; k < 2; k++) begin
        launches[k]   = 0;
        error_sum[k]  = 0;
        error_min[k]  = 1.0e9;
        error_max[k]  = -1.0e9;
        offset_min[k] = 1.0e9;
        offset_max[k] = -1.0e9;
        offset_sum[k] = 0;
      end
      free_run = 0;
      tracking = 0;
      for (int p = 0; p < NUM_NET_PORTS; p++) port_violations[p] = 0;
    endfunction

    function real t_fix(int port);
      return ports[port].gmii ? T_FIX_GMII_NS : T_FIX_XGMII_NS;
    endfunction

    function real port_clock(int port);
      return ports[port].gmii ? GMII_CLOCK_NS : XGMII_CLOCK_NS;
    endfunction

    // ------------------------------------------------------------------------
    // Local time and simulation time
    // ------------------------------------------------------------------------

    function real local_at(realtime t);
      real rate = 1.0;
      if (tracking && edge_now > edge_prev && local_now > local_prev &&
          local_now - local_prev < 10.0) begin
        rate = (local_now - local_prev) / ((edge_now - edge_prev) / 1ns);
      end
      return local_now + (t - edge_now) / 1ns * rate;
    endfunction

    function realtime sim_at(real local_time);
      return edge_now + (local_time - local_now) * 1ns;
    endfunction

    // Receive SFD instant of one port. The monitor reports an XGMII SFD from
    // the column that holds it, up to 5.6 ns ahead, so an instant after the
    // last core edge is converted at the edge that follows it. A step on that
    // edge is then left out only when the SFD came before the edge.
    function void sfd_seen(int port, realtime t);
      sfd_sim[port].push_back(t);
      sfd_local[port].push_back(local_at(t));
      sfd_ahead[port].push_back(t > edge_now);
      if (sfd_sim[port].size() > 64) begin
        void'(sfd_sim[port].pop_front());
        void'(sfd_local[port].pop_front());
        void'(sfd_ahead[port].pop_front());
      end
    endfunction

    function void sfd_settle(bit jumped);
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        for (int i = sfd_sim[p].size() - 1; i >= 0; i--) begin
          if (!sfd_ahead[p][i]) break;
          if (sfd_sim[p][i] > edge_now) continue;
          sfd_ahead[p][i] = 0;
          if (jumped && sfd_sim[p][i] < edge_now) begin
            sfd_local[p][i] = local_prev + (sfd_sim[p][i] - edge_prev) / 1ns;
          end else begin
            sfd_local[p][i] = local_now - (edge_now - sfd_sim[p][i]) / 1ns;
          end
        end
      end
    endfunction

    // SFD of a frame: the last one on its port before its end
    function real frame_sfd(nk_frame frame);
      for (int i = sfd_sim[frame.in_port].size() - 1; i >= 0; i--) begin
        if (sfd_sim[frame.in_port][i] <= frame.t_end) return sfd_local[frame.in_port][i];
      end
      check(0, $sformatf("no SFD instant recorded for %s", frame.describe()));
      return frame.ts_local;
    endfunction

    // ------------------------------------------------------------------------
    // Register writes mirrored by the tests
    // ------------------------------------------------------------------------

    function void write_entry(int port, int bank, int index, nk_entry_s entry);
      ports[port].table_entries[bank][index] = entry;
      ports[port].usable_known[bank]          = 0;
    endfunction

    function void set_cycle(int port, int bank, longint cycle_len, int entries);
      ports[port].cycle_len[bank] = cycle_len;
      ports[port].count[bank]     = entries;
      ports[port].usable_known[bank] = 0;
    endfunction

    // Schedule start, caught up to the current cycle when START has passed
    function void enable(int port, real start_ns);
      nk_sched_port sched = ports[port];
      real          at = start_ns;
      longint       number = 0;
      sched.start_ns      = start_ns;
      sched.enabled       = 1;
      sched.running       = 1;
      sched.current_known = 0;
      sched.cycles.delete();
      sched.cycle_bank.delete();
      sched.cycle_count.delete();
      while (at + real'(sched.cycle_len[sched.active]) <= local_now) begin
        at += real'(sched.cycle_len[sched.active]);
        number++;
      end
      sched.start_cycle(at, sched.active, number);
      sched.generate_to(local_now + 3.0 * L_TT_NS);
      while (sched.upcoming.size() != 0 && sched.upcoming[0].start < local_now) begin
        void'(sched.upcoming.pop_front());
      end
    endfunction

    // A stop drains the TT queues of the port, and a staged frame still leaves
    function void disable_port(int port);
      nk_sched_port sched = ports[port];
      sched.enabled = 0;
      sched.running = 0;
      sched.upcoming.delete();
      drain_tt(port);
    endfunction

    function void set_free_run(bit value);
      bit was = free_run;
      free_run = value;
      if (was && !value) for (int p = 0; p < NUM_NET_PORTS; p++) drain_tt(p);
    endfunction

    // Swap request: immediate while stopped, else at the first boundary far
    // enough away
    function void swap(int port);
      nk_sched_port sched = ports[port];
      if (!sched.running) begin
        sched.active ^= 1;
        return;
      end
      sched.swap_pending  = 1;
      sched.swap_request  = local_now;
      sched.swap_boundary = local_now + T_LOOKAHEAD_NS + sched.max_wire();
    endfunction

    // ------------------------------------------------------------------------
    // Hooks of the frame model
    // ------------------------------------------------------------------------

    virtual function bit window_inside(nk_frame frame, nk_vl_entry_t entry);
      nk_sched_port sched = ports[frame.in_port];
      real          t = frame_sfd(frame);
      real          cycle_start;
      int           bank;
      real          offset;
      real          width;
      real          position;
      frame.ts_local = t;
      if (!sched.running) return 0;
      bank = sched.cycle_of(t, cycle_start);
      if (bank < 0) return 0;
      offset   = real'(bank ? entry.win_offset1 : entry.win_offset0);
      width    = real'(bank ? entry.win_width1 : entry.win_width0);
      position = t - cycle_start;
      if ((position > offset - TS_BOUND_NS && position < offset + TS_BOUND_NS) ||
          (position > offset + width - TS_BOUND_NS && position < offset + width + TS_BOUND_NS)) begin
        note($sformatf("%s lands %.3f ns into its cycle, within 1 ns of its window [%0.0f, %0.0f)",
                       frame.describe(), position, offset, offset + width));
      end
      if (!(position >= offset && position < offset + width) && window_misses++ < 10) begin
        note($sformatf("%s lands %.3f ns into its cycle, outside its window [%0.0f, %0.0f)",
                       frame.describe(), position, offset, offset + width));
      end
      return position >= offset && position < offset + width;
    endfunction

    virtual function bit tt_active(int port);
      return ports[port].running && free_run;
    endfunction

    // Frames of the VL not yet taken for staging at commit
    virtual function bit tt_limit_reached(nk_frame frame, int port);
      nk_vl_entry_t entry = model.vl_table[int'(frame.vl)];
      int           limit = (entry.tt_limit == 0) ? 1 : int'(entry.tt_limit);
      int           vl = int'(frame.vl);
      int           waiting = 0;
      nk_tt_queue   list;
      if (!ports[port].queue.exists(vl)) return 0;
      list = ports[port].queue[vl];
      for (int i = 0; i < list.items.size(); i++) if (!list.items[i].maybe) waiting++;
      return waiting >= limit;
    endfunction

    // An untimed head longer than the usable part of the longest gap of the
    // active bank: the gap less T_FIX rounded up and the start delay
    virtual function bit guard_drop(nk_frame frame, int port);
      nk_sched_port sched = ports[port];
      real          usable;
      if (frame.cls == CLASS_TT || !sched.running) return 0;
      usable = sched.longest_gap(sched.active) - $ceil(t_fix(port)) - gap_start_loss_ns(sched.gmii);
      return sched.guard_needed(frame.len()) > usable;
    endfunction

    virtual function void committed(nk_frame frame, int port);
      nk_tt_wait waiting;
      if (frame.cls != CLASS_TT) return;
      if (frame.ts_local == 0 || !model.vl_table[int'(frame.vl)].win_enable) begin
        frame.ts_local = frame_sfd(frame);
      end
      waiting             = new();
      waiting.frame       = frame;
      waiting.t_end_local = local_at(frame.t_end);
      waiting.maybe       = frame.may_drop || frame.may_mask[port];
      if (fill_open(port, waiting)) return;
      if (!ports[port].queue.exists(int'(frame.vl))) ports[port].queue[int'(frame.vl)] = new();
      ports[port].queue[int'(frame.vl)].items.push_back(waiting);
    endfunction

    // A frame committed after the staging instant of an idle window of its VL
    // but before its start may still be sent there, or wait for the next one
    function bit fill_open(int port, nk_tt_wait waiting);
      foreach (ports[port].staged[i]) begin
        nk_window window = ports[port].staged[i];
        if (!window.open || window.vl != int'(waiting.frame.vl) || window.started) continue;
        if (waiting.t_end_local >= window.start) continue;
        window.open         = 0;
        window.frame        = waiting.frame;
        window.commit_local = waiting.t_end_local;

        // A copy that may be lost is not waited for at the next window
        if (waiting.maybe) begin
          window.either = 0;
          window.maybe  = 1;
        end
        return 1;
      end
      return 0;
    endfunction

    // ------------------------------------------------------------------------
    // Copies that leave the scoreboard's expectations
    // ------------------------------------------------------------------------

    function void retract(nk_frame frame, int port);
      longint unsigned key = frame.key(port);
      nk_copy          copies[$];
      for (int i = 0; i < board.pending[port].size(); i++) begin
        if (board.pending[port][i].frame == frame) begin
          board.pending[port].delete(i);
          break;
        end
      end
      if (board.by_key.exists(key)) begin
        copies = board.by_key[key];
        for (int i = 0; i < copies.size(); i++) begin
          if (copies[i].frame == frame) begin
            copies.delete(i);
            break;
          end
        end
        board.by_key[key] = copies;
      end
    endfunction

    function void may_lose(nk_frame frame, int port);
      for (int i = 0; i < board.pending[port].size(); i++) begin
        if (board.pending[port][i].frame == frame) board.pending[port][i].may = 1;
      end
    endfunction

    // Link down: the staged frame may be lost and the TT queues are drained
    function void link_down(int port);
      foreach (ports[port].staged[i]) begin
        ports[port].staged[i].maybe = 1;
        if (ports[port].staged[i].frame != null) may_lose(ports[port].staged[i].frame, port);
      end
      drain_tt(port);
    endfunction

    // First cycle boundary at which a pending swap takes effect
    function real swap_instant(int port);
      nk_sched_port sched = ports[port];
      real          boundary = sched.cycles[sched.cycles.size() - 1];
      while (boundary < sched.swap_boundary) boundary += real'(sched.cycle_len[sched.active]);
      return boundary;
    endfunction

    // A frame that may have been committed after the link went down, and so
    // after the drain, stays in its queue as one that may be sent or lost
    function void drain_tt(int port);
      foreach (ports[port].queue[vl]) begin
        nk_tt_queue list = ports[port].queue[vl];
        nk_tt_wait  kept[$];
        for (int i = 0; i < list.items.size(); i++) begin
          nk_tt_wait waiting = list.items[i];
          if (waiting.frame.may_mask[port]) begin
            waiting.maybe = 1;
            kept.push_back(waiting);
            may_lose(waiting.frame, port);
          end else if (waiting.maybe) begin
            may_lose(waiting.frame, port);
          end else begin
            model.count(port, CNT_DROP_DRAIN);
            retract(waiting.frame, port);
          end
        end
        list.items = kept;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Staging at L_TT before each window
    // ------------------------------------------------------------------------

    // After a forward step the heads are examined once the catch-up has
    // ended, so a head committed up to COMMIT_BOUND_NS before the step may
    // be taken or wait
    function void stage(nk_window window, bit after_step = 0);
      nk_sched_port sched = ports[window.port];
      real          instant = window.start - L_TT_NS;
      nk_tt_queue   list;
      window.staged = 1;
      if (window.sync) return;
      requeue_missed(window.port, window.vl);
      if (!sched.queue.exists(window.vl)) sched.queue[window.vl] = new();
      list = sched.queue[window.vl];
      while (list.items.size() != 0) begin
        nk_tt_wait waiting = list.items[0];
        nk_frame   frame = waiting.frame;
        real       needed = sched.guard_needed(frame.len());
        real       age = window.start - frame.ts_local;
        bit        age_close = age > real'(sched.cycle_len[sched.active]) - TS_BOUND_NS &&
                               age < real'(sched.cycle_len[sched.active]) + TS_BOUND_NS;
        bit        commit_after = after_step ? waiting.t_end_local > local_now - COMMIT_BOUND_NS :
                                               waiting.t_end_local > instant;
        bit        commit_close = !after_step && !commit_after &&
                                  waiting.t_end_local > instant - COMMIT_BOUND_NS;
        void'(list.items.pop_front());

        // A copy the model cannot decide may be sent here or later, or lost
        if (waiting.maybe || age_close) begin
          may_lose(frame, window.port);
          window.maybe        = 1;
          window.frame        = frame;
          window.commit_local = waiting.t_end_local;
          sched.staged.push_back(window);
          return;
        end

        // A stale head is dropped here, or at the next window if the egress
        // took this one before its commit, so a late commit does not save it
        if (age > real'(sched.cycle_len[sched.active])) begin
          model.count(window.port, CNT_DROP_TT_LATE);
          model.add_fault(FAULT_TT_STALE, window.port, frame.vl);
          retract(frame, window.port);
          model.copy_released(frame, window.port, $realtime + TAKE_LAG_NS * 1ns);
          continue;
        end
        if (commit_close) begin
          may_lose(frame, window.port);
          window.maybe        = 1;
          window.frame        = frame;
          window.commit_local = waiting.t_end_local;
          sched.staged.push_back(window);
          return;
        end
        if (needed > window.length) begin
          model.count(window.port, CNT_DROP_TT_LATE);
          model.add_fault(FAULT_TT_LONG, window.port, frame.vl);
          retract(frame, window.port);
          model.copy_released(frame, window.port, $realtime + TAKE_LAG_NS * 1ns);
          continue;
        end

        // A frame committed less than L_TT before the window start goes in
        // this window or waits for the next one
        if (commit_after) begin
          if (instant < local_now - 20.0) begin
            note($sformatf("port %0d: window %.1f of VL %03h taken late at %.1f, frame %0d received at %.1f may wait",
                           window.port, window.start, window.vl, local_now, frame.id,
                           waiting.t_end_local));
          end
          window.either = 1;
        end
        window.frame        = frame;
        window.commit_local = waiting.t_end_local;
        sched.staged.push_back(window);
        return;
      end

      // An empty queue leaves the window idle unless a frame is committed
      // before its start
      window.open   = 1;
      window.either = 1;
      sched.staged.push_back(window);
    endfunction

    // A frame that could go in its window or the next goes back to the head
    // of its queue once that window has passed without it
    function void give_back(nk_window window);
      nk_sched_port sched = ports[window.port];
      nk_tt_wait    waiting;
      if (window.frame == null) return;
      waiting             = new();
      waiting.frame       = window.frame;
      waiting.t_end_local = 0;
      waiting.maybe       = 0;
      if (!sched.queue.exists(window.vl)) sched.queue[window.vl] = new();
      sched.queue[window.vl].items.push_front(waiting);
      either_waited++;
    endfunction

    // Either-way windows of a VL that started long enough ago for their
    // launch to have shown on the pins
    function void requeue_missed(int port, int vl);
      nk_sched_port sched = ports[port];
      for (int i = 0; i < sched.staged.size(); i++) begin
        nk_window window = sched.staged[i];
        if (window.vl != vl || !window.either || !window.started) continue;
        if (local_now < window.start + window.length + t_fix(port) + 300.0) continue;
        sched.staged.delete(i);
        i--;
        give_back(window);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Advance at every core clock edge
    // ------------------------------------------------------------------------

    function void tick(realtime edge_time, real value);
      bit jumped;
      edge_prev  = edge_now;
      local_prev = local_now;
      edge_now   = edge_time;
      local_now  = value;
      jumped     = tracking && (local_now - local_prev > NOMINAL_NS + step_seen_ns ||
                                local_now - local_prev < NOMINAL_NS - step_seen_ns ||
                                local_now < local_prev);
      if (jumped) begin
        steps_seen++;
        last_step_ns = local_now - local_prev - NOMINAL_NS;
        note($sformatf("local time stepped from %.3f to %.3f ns (%.3f ns)", local_prev, local_now,
                       last_step_ns));
      end
      tracking   = 1;
      sfd_settle(jumped);

      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        nk_sched_port sched = ports[p];

        // A frame staged before a stop still leaves at its instant
        if (!sched.running) begin
          foreach (sched.staged[i]) begin
            nk_window window = sched.staged[i];
            if (window.started || window.start > local_now) continue;
            window.started = 1;
            window.t_start = edge_prev + (window.start - local_prev) /
                             (local_now - local_prev) * (edge_now - edge_prev);
            sched.past.push_back(window);
          end
          continue;
        end
        sched.generate_to(local_now + 2.0 * L_TT_NS + 100.0);
        sched.follow(local_now);

        // Held commit instants move with a step, as the egress moves its own
        if (jumped) begin
          foreach (sched.queue[vl]) begin
            foreach (sched.queue[vl].items[i]) sched.queue[vl].items[i].t_end_local += last_step_ns;
          end
        end

        // Windows that fire, or that a forward step passes, before staging,
        // so that a skipped window examines no head
        while (sched.upcoming.size() != 0 && sched.upcoming[0].start <= local_now) begin
          nk_window window = sched.upcoming.pop_front();

          // A forward step that passes over a window start skips the window.
          // A start that the nominal increment would also have reached may go
          // either way. An empty window there is left unchecked, and the
          // frame of a staged one is sent there or at the VL's next window.
          if (jumped && local_prev < window.start - 2.0) begin
            window.skipped = 1;
            windows_skipped++;
            if (window.staged && window.frame != null) begin
              note($sformatf("port %0d: window %.1f of VL %03h skipped by the step, frame %0d back at the head",
                             p, window.start, window.vl, window.frame.id));
            end
            if (window.staged) unstage(window);
            continue;
          end
          if (jumped && local_prev < window.start && window.frame == null) begin
            window.skipped = 1;
            continue;
          end
          if (!window.staged) stage(window);
          if (jumped && local_prev < window.start && window.frame != null && !window.maybe) begin
            window.either = 1;
          end
          window.started = 1;
          window.t_start = edge_prev + (window.start - local_prev) /
                           (local_now - local_prev) * (edge_now - edge_prev);
          sched.past.push_back(window);
          if (sched.past.size() > 256) void'(sched.past.pop_front());
        end

        // A forward step drops every window taken and not yet open, and the
        // egress takes each again once the catch-up has ended
        if (jumped && last_step_ns > 0.0) begin
          foreach (sched.upcoming[i]) if (sched.upcoming[i].staged) retake(sched.upcoming[i]);
        end
        foreach (sched.upcoming[i]) begin
          nk_window window = sched.upcoming[i];
          if (window.start - L_TT_NS > local_now) break;
          if (window.staged) continue;
          if (jumped && last_step_ns > 0.0) stage_after_step(window);
          else stage(window);
        end
      end
    endfunction

    function void retake(nk_window window);
      nk_frame frame = window.frame;
      unstage(window);
      if (frame != null && window.commit_local != 0.0) begin
        ports[window.port].queue[window.vl].items[0].t_end_local = window.commit_local + last_step_ns;
      end
      window.staged       = 0;
      window.frame        = null;
      window.open         = 0;
      window.either       = 0;
      window.maybe        = 0;
      window.commit_local = 0.0;
    endfunction

    // A window whose staging instant the step passed sends no frame when it
    // starts less than L_STEP after the step, and its heads wait for the VL's
    // next window. From L_STEP plus the span on it is staged as any other,
    // whatever the size of the step, the cycle length and the bank.
    function void stage_after_step(nk_window window);
      real lead = window.start - local_now;
      if (!window.sync && lead < L_STEP_NS) begin
        window.staged = 1;
        note($sformatf("port %0d: window %.1f of VL %03h starts %.1f ns after the step and sends no frame",
                       window.port, window.start, window.vl, lead));
        return;
      end
      stage(window, 1);
      if (window.frame == null || window.maybe) return;
      if (lead < L_STEP_NS + L_STEP_SPAN_NS) window.either = 1;
    endfunction

    // A skipped or dropped window's frame goes back to the head of its queue
    function void unstage(nk_window window);
      nk_sched_port sched = ports[window.port];
      nk_tt_wait    waiting;
      foreach (sched.staged[i]) begin
        if (sched.staged[i] == window) begin
          sched.staged.delete(i);
          break;
        end
      end
      if (window.frame == null) return;
      waiting             = new();
      waiting.frame       = window.frame;
      waiting.t_end_local = 0;
      waiting.maybe       = window.maybe;
      if (!sched.queue.exists(window.vl)) sched.queue[window.vl] = new();
      sched.queue[window.vl].items.push_front(waiting);
    endfunction

    // ------------------------------------------------------------------------
    // Wire events from the monitor
    // ------------------------------------------------------------------------

    // First word of a TT frame on the pins of a port
    function void tt_launch(int port, int vl, realtime t_first);
      nk_sched_port sched = ports[port];
      int           kind = sched.gmii ? 1 : 0;
      while (sched.staged.size() != 0) begin
        nk_window window = sched.staged[0];
        real      offset;
        real      error;
        if (!window.started) break;
        void'(sched.staged.pop_front());
        if (window.vl != vl) begin
          if (window.either) begin
            give_back(window);
            continue;
          end
          check(window.maybe, $sformatf("port %0d: no TT frame of VL %03h at its window %.1f ns",
                                        port, window.vl, window.start));
          continue;
        end

        // A window of the same VL that passed without its frame, which link
        // down may have drained, cannot take a launch a cycle later
        if ((window.maybe || window.either) &&
            (t_first - window.t_start) / 1ns > t_fix(port) + port_clock(port) + L_TT_NS) begin
          if (window.either && !window.maybe) give_back(window);
          continue;
        end
        check(window.frame != null || window.maybe,
              $sformatf("port %0d: TT frame of VL %03h launched in its window %.1f, which had no frame committed before its start",
                        port, vl, window.start));
        window.launched = 1;
        window.t_first  = t_first;
        offset = (t_first - window.t_start) / 1ns;
        error  = offset - t_fix(port);
        launches[kind]++;
        offset_sum[kind] += offset;
        if (offset < offset_min[kind]) offset_min[kind] = offset;
        if (offset > offset_max[kind]) offset_max[kind] = offset;
        error_sum[kind] += error;
        if (error < error_min[kind]) error_min[kind] = error;
        if (error > error_max[kind]) error_max[kind] = error;
        if (T_FIX_SPECIFIED && (error > port_clock(port) || error < -port_clock(port))) begin
          late_launches++;
          check(0, $sformatf("port %0d: VL %03h first word %.3f ns after its window start %.1f, T_FIX %.1f",
                             port, vl, offset, window.start, t_fix(port)));
        end
        return;
      end
      check(0, $sformatf("port %0d: TT frame of VL %03h launched with none staged", port, vl));
      if (sched.queue.exists(vl)) begin
        foreach (sched.queue[vl].items[i]) begin
          note($sformatf("  waiting %0d: frame %0d, reception end %.1f, SFD %.1f, local time %.1f",
                         i, sched.queue[vl].items[i].frame.id, sched.queue[vl].items[i].t_end_local,
                         sched.queue[vl].items[i].frame.ts_local, local_now));
        end
      end
    endfunction

    // Every frame on the wire against the TT windows of its port
    // A frame cut before its DA may be the window's own TT frame when it
    // starts at the window's launch instant
    function void wire_frame(int port, int vl, bit tt, realtime t_first, realtime t_last,
                             bit headless = 0);
      nk_sched_port sched = ports[port];
      for (int i = sched.past.size() - 1; i >= 0; i--) begin
        nk_window window = sched.past[i];
        realtime  open;
        realtime  close;
        open  = window.t_start + t_fix(port) * 1ns;
        close = open + window.length * 1ns;
        if (close < t_first) break;
        if (window.sync || tt && vl == window.vl) continue;
        if (headless && t_first > open - port_clock(port) * 1ns &&
            t_first < open + port_clock(port) * 1ns) begin
          continue;
        end
        if (t_last > open && t_first < close) begin
          window_violations++;
          port_violations[port]++;
          if (window_violations > 20) begin
            checks_failed++;
          end else begin
            check(0, $sformatf("port %0d: %s on the wire from %t to %t in the TT window of VL %03h (%t to %t)",
                               port, (vl < 0) ? "untimed BE frame" :
                               $sformatf("%s frame of VL %03h", tt ? "TT" : "critical", vl),
                               t_first, t_last, window.vl, open, close));
          end
        end
      end
    endfunction

    // A TT window that is open on the pins of a port at simulation time t
    function int open_window(int port, realtime t);
      for (int i = ports[port].past.size() - 1; i >= 0; i--) begin
        nk_window window = ports[port].past[i];
        realtime  open = window.t_start + t_fix(port) * 1ns;
        if (window.sync || open > t) continue;
        return (t < open + window.length * 1ns) ? window.vl : -1;
      end
      return -1;
    endfunction

    // Staged windows whose start passed long ago without a launch
    function void finish();
      int unsigned missed = 0;
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        foreach (ports[p].staged[i]) begin
          nk_window window = ports[p].staged[i];
          if (window.maybe || window.either || !window.started) continue;
          missed++;
          if (missed <= 20) begin
            check(0, $sformatf("port %0d: TT frame of VL %03h never launched at %.1f ns", p,
                               window.vl, window.start));
          end
        end
      end
      check(missed == 0, $sformatf("%0d staged TT frames never launched", missed));
    endfunction

    function void report(int fd);
      string name[2] = '{"XGMII", "GMII"};
      for (int k = 0; k < 2; k++) begin
        if (launches[k] == 0) begin
          $fwrite(fd, "%-6s frames 0\n", name[k]);
          continue;
        end
        $fwrite(fd, "%-6s frames %0d  first word after window start: mean %.3f ns, min %.3f ns, max %.3f ns\n",
                name[k], launches[k], offset_sum[k] / launches[k], offset_min[k], offset_max[k]);
        $fwrite(fd, "%-6s T_FIX %.3f ns (%s)  error against it: min %.3f ns, max %.3f ns, worst %.3f ns, limit %.1f ns\n",
                name[k], k ? T_FIX_GMII_NS : T_FIX_XGMII_NS,
                T_FIX_SPECIFIED ? "specified" : "not specified", error_min[k], error_max[k],
                (error_max[k] > -error_min[k]) ? error_max[k] : -error_min[k],
                k ? GMII_CLOCK_NS : XGMII_CLOCK_NS);
      end
      $fwrite(fd, "TT drops predicted per port (window at ingress, limit, late):");
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        $fwrite(fd, " %0d/%0d/%0d", model.cnt[p][CNT_DROP_WINDOW], model.cnt[p][CNT_DROP_TT_LIMIT],
                model.cnt[p][CNT_DROP_TT_LATE]);
      end
      $fwrite(fd, "\n");
      if (either_waited != 0) begin
        $fwrite(fd, "TT frames committed less than L_TT before their window that waited for the next %0d\n",
                either_waited);
      end
      $fwrite(fd, "window violations %0d (per port", window_violations);
      for (int p = 0; p < NUM_NET_PORTS; p++) $fwrite(fd, " %0d", port_violations[p]);
      $fwrite(fd, ")\n");
    endfunction
  endclass

  // The monitor reaches the model of the running test through this handle
  nk_sched_model sched_model;

endpackage
