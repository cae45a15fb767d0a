// ============================================================================
// nk_model_pkg.sv : transaction-level reference model and scoreboard
// ============================================================================

package nk_model_pkg;
  import nk_pkg::*;

  // ==========================================================================
  // Check counters
  // ==========================================================================

  int unsigned checks_passed;
  int unsigned checks_failed;

  function automatic void check(bit condition, string what);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("[%0t] FAIL %s", $realtime, what);
      $fflush();
    end
  endfunction

  function automatic void note(string what);
    $display("[%0t] %s", $realtime, what);
  endfunction

  // ==========================================================================
  // Frames
  // ==========================================================================

  typedef enum int {
    INJECT_NONE,
    INJECT_FCS,
    INJECT_CODE
  } nk_inject_e;

  typedef byte unsigned nk_bytes_t[$];

  function automatic logic [31:0] crc32(const ref nk_bytes_t bytes);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc = crc ^ 32'(bytes[i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  class nk_frame;
    int unsigned id;
    int          in_port;
    nk_bytes_t   data;
    nk_inject_e  inject;
    int          inject_pos;
    int          idle_before;
    int          phase;

    // Filled by the PHY model
    int unsigned seq;
    realtime     t_start;
    realtime     t_end;
    real         ts_local;

    // Filled by the model
    bit                   predicted;
    bit                   rx_lossy;
    int                   arrived_copies;
    bit                   dropped;
    bit                   may_drop;
    bit                   may_prune;
    nk_cnt_e              drop_cnt;
    int                   drop_port;
    nk_class_e            cls;
    logic [QUEUE_W-1:0]   queue;
    logic [VL_W-1:0]      vl;
    logic [NUM_PORTS-1:0] mask;
    logic [NUM_PORTS-1:0] may_mask;

    // Buffer hold, kept by the model from both sets of pins
    bit                   hold_added;
    nk_qclass_e           hold_class;
    int                   hold_cells;
    int                   hold_quota;
    realtime              hold_start;
    realtime              hold_end;
    bit                   hold_known;
    bit                   hold_gone;
    realtime              hold_until;
    realtime              hold_from;
    logic [NUM_PORTS-1:0] hold_open;
    logic [NUM_PORTS-1:0] hold_must;
    logic [NUM_PORTS-1:0] hold_drained;
    realtime              hold_port_end[NUM_PORTS];
    logic [NUM_PORTS-1:0] backlog_may;

    // Quota verdict left open at the end of reception
    bit                   quota_pending;
    bit                   quota_may;
    bit                   quota_passed;
    bit                   other_may;
    int                   ledger_port[$];
    nk_cnt_e              ledger_cnt[$];
    nk_fault_t            ledger_fault[$];

    function int len();
      return data.size() + FCS_BYTES;
    endfunction

    function logic [47:0] da();
      return {data[0], data[1], data[2], data[3], data[4], data[5]};
    endfunction

    function logic [47:0] sa();
      return {data[6], data[7], data[8], data[9], data[10], data[11]};
    endfunction

    // Bytes on the wire after the SFD, FCS included
    function nk_bytes_t wire_bytes();
      nk_bytes_t   bytes = data;
      logic [31:0] fcs = crc32(data);
      if (inject == INJECT_FCS) fcs = fcs ^ 32'h0000_0001;
      for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
      return bytes;
    endfunction

    function longint unsigned key(int port);
      return {8'(port), 24'(data.size()), crc32(data)};
    endfunction

    function string describe();
      return $sformatf("frame %0d (port %0d, %0d bytes, DA %012h)", id, in_port, len(), da());
    endfunction
  endclass

  // ==========================================================================
  // Expected copies on one egress port
  // ==========================================================================

  class nk_copy;
    nk_frame frame;
    int      port;
    bit      may;
    bit      arrived;
    bit      stale;
    int      stream;
    int      rank;
  endclass

  // ==========================================================================
  // Schedule hooks
  // ==========================================================================

  // Outcomes that depend on the schedules, given by the schedule model when a
  // test runs one. Without it no schedule runs.
  virtual class nk_tt_hook;
    pure virtual function bit window_inside(nk_frame frame, nk_vl_entry_t entry);
    pure virtual function bit tt_active(int port);
    pure virtual function bit tt_limit_reached(nk_frame frame, int port);
    pure virtual function bit guard_drop(nk_frame frame, int port);
    pure virtual function void committed(nk_frame frame, int port);
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================

  localparam int CNT_NONE = -1;

  class nk_model;

    // Build
    bit                       en_learning;
    bit                       en_hostport;
    bit                       en_policing;
    bit                       en_residence;
    bit                       en_statistics;
    logic [NUM_NET_PORTS-1:0] port_gmii;
    int                       num_cells;
    int                       be_sets;

    // Configuration mirror
    logic [31:0]          ct_marker;
    int                   quota[NUM_QCLASSES];
    logic [QUEUE_W-1:0]   pcp_map[NUM_PORTS][8];
    logic [PCP_W-1:0]     default_pcp[NUM_PORTS];
    logic [VID_W-1:0]     pvid[NUM_PORTS];
    int                   backlog_limit[NUM_PORTS][NUM_QCLASSES];
    logic [7:0]           be_strict[NUM_PORTS];
    nk_vl_entry_t         vl_table[int];
    logic [NUM_PORTS-1:0] vlan[int];
    int                   be_port[logic [59:0]];
    int                   be_set_used[int];
    bit                   learning;
    bit                   init_done;
    bit                   link_up[NUM_PORTS];
    bit                   port_enabled[NUM_PORTS];
    realtime              link_change[NUM_PORTS];

    // RC policing state, earliest next arrival in ns
    real                  police_next[int];

    // Forced outcomes for overload tests
    bit                   quota_uncertain[NUM_QCLASSES];
    bit                   backlog_uncertain[NUM_PORTS];

    // Counters and faults
    longint unsigned      cnt[NUM_PORTS][NUM_CNT];
    longint unsigned      rx_bytes[NUM_PORTS];
    longint unsigned      tx_bytes[NUM_PORTS];
    // Outcomes left to timing: group 0 at the ingress, group 1 at the egress
    logic [NUM_CNT-1:0]   group_cnt[NUM_PORTS][2];
    longint unsigned      group_min[NUM_PORTS][2];
    longint unsigned      group_max[NUM_PORTS][2];
    nk_fault_t            faults[$];
    real                  fault_after[$];
    int                   faults_may;
    int unsigned          vl_accepted[int];
    int unsigned          vl_window_drops[int];
    int unsigned          vl_police_drops[int];

    // Local time of a test that follows it: simulation time from the origin
    // plus every step applied. The chip's local time may start a few core
    // cycles after the origin, so it lags this by up to local_slack_ns.
    bit                   local_known;
    realtime              local_origin;
    real                  local_steps_ns;
    real                  local_peak_ns;
    real                  local_slack_ns = 10.0;

    // Schedules, TT dispatch and the guard band
    nk_tt_hook            tt_hook;

    // Margins for outcomes that depend on timing
    real                  link_settle_ns = 3000.0;
    real                  commit_lag_ns = 1000.0;
    real                  police_margin_ns = 100.0;

    // Buffer occupancy of each quota class, as bounds from the frames seen
    // at the receive and transmit pins
    real                  alloc_lag_ns     = 300.0;
    real                  release_ahead_ns[2] = '{400.0, 3700.0};
    real                  release_guard_ns = 100.0;
    real                  free_lag_ns      = 110.0;
    real                  settle_ns        = 4200.0;
    real                  start_slack_cells = 8.0;
    nk_frame              held[NUM_QCLASSES][$];
    nk_frame              receiving[NUM_PORTS];
    nk_frame              settling[$];
    int unsigned          quota_sure_drops[NUM_PORTS];
    int unsigned          quota_open_drops[NUM_PORTS];
    int unsigned          quota_late_admits;

    // Counts made at commit for a frame whose quota verdict is still open
    nk_frame              ledger_frame;

    function new(bit en_learning, bit en_hostport, bit en_policing, bit en_residence,
                 bit en_statistics, logic [NUM_NET_PORTS-1:0] port_gmii, int num_cells,
                 int be_sets);
      this.en_learning   = en_learning;
      this.en_hostport   = en_hostport;
      this.en_policing   = en_policing;
      this.en_residence  = en_residence;
      this.en_statistics = en_statistics;
      this.port_gmii     = port_gmii;
      this.num_cells     = num_cells;
      this.be_sets       = be_sets;
      reset();
    endfunction

    // ------------------------------------------------------------------------
    // Reset values
    // ------------------------------------------------------------------------

    function void reset();
      ct_marker = '0;
      quota[QCLASS_TT] = num_cells / 8;
      quota[QCLASS_RC] = num_cells / 4;
      quota[QCLASS_BE] = num_cells - num_cells / 8 - num_cells / 4;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < 8; i++) pcp_map[p][i] = QUEUE_W'(i);
        default_pcp[p] = '0;
        pvid[p]        = VID_W'(1);
        for (int c = 0; c < NUM_QCLASSES; c++) backlog_limit[p][c] = num_cells;
        be_strict[p]   = 8'hFF;
        link_change[p] = 0;
        backlog_uncertain[p] = 0;
        port_enabled[p] = 1'b1;
      end
      for (int c = 0; c < NUM_QCLASSES; c++) quota_uncertain[c] = 0;
      vl_table.delete();
      vlan.delete();
      be_port.delete();
      be_set_used.delete();
      police_next.delete();
      learning  = 0;
      init_done = 0;
      hold_reset();
      clear_counters();
      faults.delete();
      fault_after.delete();
      faults_may  = 0;
      local_known = 0;
    endfunction

    function void clear_counters();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CNT; c++) cnt[p][c] = 0;
        rx_bytes[p]        = 0;
        tx_bytes[p]        = 0;
        vl_accepted.delete();
        vl_window_drops.delete();
        vl_police_drops.delete();
        quota_sure_drops[p] = 0;
        quota_open_drops[p] = 0;
        for (int g = 0; g < 2; g++) begin
          group_cnt[p][g] = '0;
          group_min[p][g] = 0;
          group_max[p][g] = 0;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------

    function void set_link(int port, bit up, realtime now);
      if (link_up[port] != up) link_change[port] = now;
      link_up[port] = up;
    endfunction

    function logic [NUM_PORTS-1:0] vlan_members(logic [VID_W-1:0] vid);
      return vlan.exists(int'(vid)) ? vlan[int'(vid)] : {NUM_PORTS{1'b1}};
    endfunction

    function int be_set(logic [VID_W-1:0] vid, logic [47:0] mac);
      logic [59:0] key = {vid, mac};
      int          bits = $clog2(be_sets);
      int          index = 0;
      for (int lsb = 0; lsb < 60; lsb += bits) begin
        index = index ^ int'((key >> lsb) & ((60'd1 << bits) - 1));
      end
      return index;
    endfunction

    // Returns 1 when the insert is expected to succeed
    function bit be_insert(logic [VID_W-1:0] vid, logic [47:0] mac, int port);
      logic [59:0] key = {vid, mac};
      int          set = be_set(vid, mac);
      if (be_port.exists(key)) begin
        be_port[key] = port;
        return 1;
      end
      if (be_set_used.exists(set) && be_set_used[set] >= BE_WAYS) return 0;
      be_port[key] = port;
      be_set_used[set] = be_set_used.exists(set) ? be_set_used[set] + 1 : 1;
      return 1;
    endfunction

    function bit be_delete(logic [VID_W-1:0] vid, logic [47:0] mac);
      logic [59:0] key = {vid, mac};
      if (!be_port.exists(key)) return 0;
      be_port.delete(key);
      be_set_used[be_set(vid, mac)]--;
      return 1;
    endfunction

    function bit quota_write(nk_qclass_e qclass, int value);
      int sum = value;
      for (int c = 0; c < NUM_QCLASSES; c++) if (c != int'(qclass)) sum += quota[c];
      if (sum > num_cells) begin
        add_fault(FAULT_QUOTA_CONFIG, 0, 0, $realtime);
        return 0;
      end
      quota[qclass] = value;
      return 1;
    endfunction

    // ------------------------------------------------------------------------
    // Bookkeeping
    // ------------------------------------------------------------------------

    function void count(int port, nk_cnt_e counter);
      cnt[port][counter]++;
      if (ledger_frame != null) begin
        ledger_frame.ledger_port.push_back(port);
        ledger_frame.ledger_cnt.push_back(counter);
      end
    endfunction

    // The cause is the instant at which the case began (the start of the
    // frame, or the register write), or 0 when the model does not know it
    function void add_fault(nk_fault_e code, int port, logic [VL_W-1:0] vl, realtime cause = 0);
      nk_fault_t fault;
      fault.code = code;
      fault.port = PORT_W'(port);
      fault.vl   = vl;
      faults.push_back(fault);
      fault_after.push_back(fault_floor(cause));
      if (ledger_frame != null) ledger_frame.ledger_fault.push_back(fault);
    endfunction

    // ------------------------------------------------------------------------
    // Local time and fault record times
    // ------------------------------------------------------------------------

    function void follow_local(realtime origin);
      local_known    = 1;
      local_origin   = origin;
      local_steps_ns = 0.0;
      local_peak_ns  = 0.0;
    endfunction

    function real local_at(realtime t);
      return (t - local_origin) / 1ns + local_steps_ns;
    endfunction

    // A step seen applied at now. Local time may have reached its value at
    // now before a backward step, which keeps older records below the peak.
    function void local_step(longint delta, realtime now);
      if (local_at(now) > local_peak_ns) local_peak_ns = local_at(now);
      local_steps_ns += real'(delta);
    endfunction

    // Earliest local time of a record whose cause began at t, 0 when unknown
    function real fault_floor(realtime t);
      if (!local_known || t == 0) return 0.0;
      return local_at(t) - local_slack_ns;
    endfunction

    // Latest local time that a record can hold at now, or -1 when unknown
    function real fault_ceiling(realtime now);
      if (!local_known) return -1.0;
      return ((local_at(now) > local_peak_ns) ? local_at(now) : local_peak_ns) + local_slack_ns;
    endfunction

    // Takes back the commit counts of a frame that the quota dropped, or
    // leaves each to timing when the frame may have been dropped
    function void ledger_undo(nk_frame frame, bit may);
      foreach (frame.ledger_cnt[i]) begin
        cnt[frame.ledger_port[i]][frame.ledger_cnt[i]]--;
        if (may) add_uncertain(frame.ledger_port[i], 1, NUM_CNT'(1) << frame.ledger_cnt[i], 0, 1);
      end
      foreach (frame.ledger_fault[i]) begin
        foreach (faults[j]) begin
          if (faults[j] == frame.ledger_fault[i]) begin
            faults.delete(j);
            fault_after.delete(j);
            break;
          end
        end
        if (may) faults_may++;
      end
      frame.ledger_port.delete();
      frame.ledger_cnt.delete();
      frame.ledger_fault.delete();
    endfunction

    // A copy or frame that may be lost to timing adds to the sum of a group
    // of counters at that port rather than to one counter.
    function void add_uncertain(int port, int group, logic [NUM_CNT-1:0] counters,
                                int low, int high);
      group_cnt[port][group] |= counters;
      group_min[port][group] += low;
      group_max[port][group] += high;
    endfunction

    function bit uncertain(int port, nk_cnt_e counter);
      return group_cnt[port][0][counter] || group_cnt[port][1][counter];
    endfunction

    function nk_qclass_e qclass_of(nk_class_e cls);
      case (cls)
        CLASS_RC: return QCLASS_RC;
        CLASS_BE: return QCLASS_BE;
        default:  return QCLASS_TT;
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Buffer occupancy
    // ------------------------------------------------------------------------

    // The chip allocates a frame's cells while it is received and frees them
    // after the last port released it, so a quota or backlog verdict depends
    // on every frame on either set of pins at the time. Each frame keeps the
    // bounds of its own hold, and a verdict is sure only when the bounds of
    // every other frame settle it.

    function void hold_reset();
      for (int c = 0; c < NUM_QCLASSES; c++) held[c].delete();
      for (int p = 0; p < NUM_PORTS; p++) receiving[p] = null;
      foreach (settling[i]) settling[i].quota_pending = 0;
      settling.delete();
      quota_late_admits = 0;
    endfunction

    function real byte_ns(int port);
      if (port >= NUM_NET_PORTS) return 0.0;
      return port_gmii[port] ? 8.0 : 0.8;
    endfunction

    function int cells_stored(nk_frame frame);
      int stored = frame.data.size();
      if (stored > MAX_STORED_BYTES - 4) stored = MAX_STORED_BYTES - 4;
      return (stored + CELL_BYTES - 1) / CELL_BYTES;
    endfunction

    // Class before the verdict, for the cells of a frame still on the pins
    function nk_qclass_e class_guess(nk_frame frame);
      nk_vl_entry_t entry;
      logic [47:0]  da;
      if (frame.data.size() < 6) return QCLASS_BE;
      da = frame.da();
      if (da[47:16] != ct_marker || !vl_table.exists(int'(da[11:0]))) return QCLASS_BE;
      entry = vl_table[int'(da[11:0])];
      if (!entry.valid || entry.cls == CLASS_BE) return QCLASS_BE;
      return qclass_of(entry.cls);
    endfunction

    function void hold_begin(nk_frame frame, realtime start);
      frame.hold_added    = 0;
      frame.hold_class    = class_guess(frame);
      frame.hold_cells    = cells_stored(frame);
      frame.hold_quota    = 0;
      frame.hold_start    = start;
      frame.hold_end      = 0;
      frame.hold_known    = 0;
      frame.hold_gone     = 0;
      frame.hold_until    = 0;
      frame.hold_from     = 0;
      frame.hold_open     = '0;
      frame.hold_must     = '0;
      frame.hold_drained  = '0;
      frame.backlog_may   = '0;
      frame.quota_pending = 0;
      frame.quota_may     = 0;
      frame.quota_passed  = 0;
      frame.other_may     = 0;
      foreach (frame.hold_port_end[p]) frame.hold_port_end[p] = 0;
    endfunction

    // Called by a PHY model when the start of a frame is on the receive pins
    function void rx_started(nk_frame frame);
      hold_begin(frame, $realtime);
      receiving[frame.in_port] = frame;
    endfunction

    // The end of reception, or the entry of a host port frame
    function void hold_arrived(nk_frame frame);
      if (receiving[frame.in_port] == frame) receiving[frame.in_port] = null;
      else hold_begin(frame, $realtime);
      frame.hold_end = $realtime;
    endfunction

    // Registers a predicted frame with its final mask
    function void hold_add(nk_frame frame);
      if (ledger_frame == frame) ledger_frame = null;
      if (frame.hold_added) return;
      if (frame.hold_end == 0) hold_arrived(frame);
      frame.hold_added = 1;
      if (frame.dropped || frame.mask == '0) begin
        frame.hold_gone  = 1;
        frame.hold_until = frame.hold_end + (alloc_lag_ns + free_lag_ns) * 1ns;
      end else begin
        frame.hold_open  = frame.mask;
        frame.hold_must  = frame.mask & ~frame.may_mask;
        frame.hold_known = !frame.may_drop;
        frame.hold_until = frame.hold_end + (alloc_lag_ns + free_lag_ns) * 1ns;
      end
      held[frame.hold_class].push_back(frame);
    endfunction

    // Latest instant at which the frame may still hold a cell
    function realtime hold_last(nk_frame frame);
      if (frame.hold_gone) return frame.hold_until;
      if (frame.hold_end == 0 || frame.hold_open != '0) return 1.0e30 * 1ns;
      return frame.hold_until;
    endfunction

    // Cells whose first byte may have reached the receive pins by an
    // instant. The preamble is left out, because an XGMII column brings
    // eight bytes at once.
    function int cells_begun(nk_frame frame, realtime instant);
      real bt = byte_ns(frame.in_port);
      real bytes;
      int  cells;
      if (frame.hold_end != 0 && instant >= frame.hold_end) return frame.hold_cells;
      if (instant < frame.hold_start) return 0;
      if (bt == 0.0) return frame.hold_cells;
      bytes = (instant - frame.hold_start) / 1ns / bt;
      cells = int'($floor(bytes / real'(CELL_BYTES))) + 1;
      return (cells > frame.hold_cells) ? frame.hold_cells : cells;
    endfunction

    // Cells that the chip has surely allocated by an instant, the last one
    // only after the end of the frame
    function int cells_written(nk_frame frame, realtime instant);
      real bt = byte_ns(frame.in_port);
      real bytes;
      int  cells;
      if (frame.hold_end != 0 && instant >= frame.hold_end + alloc_lag_ns * 1ns) return frame.hold_cells;
      if (bt == 0.0) return 0;
      bytes = (instant - frame.hold_start) / 1ns - alloc_lag_ns;
      bytes = bytes / bt - 8.0;
      if (bytes < 0.0) return 0;
      cells = int'($floor(bytes / real'(CELL_BYTES)));
      return (cells > frame.hold_cells - 1) ? frame.hold_cells - 1 : cells;
    endfunction

    // How long before its last byte leaves the pins a copy may be released.
    // An untimed frame has been passed whole to the MAC, whose transmit FIFOs
    // hold at most D_AHEAD of wire time. A TT or sync copy may be dropped at
    // staging and port 8 has no pins, so neither bounds the release.
    function realtime release_ahead(nk_frame frame, int port);
      if (port >= NUM_NET_PORTS || frame.hold_class == QCLASS_TT) return 1.0e30 * 1ns;
      return (release_ahead_ns[port_gmii[port]] + release_guard_ns) * 1ns;
    endfunction

    // Earliest instant at which the last copy that must be sent may release
    // the frame, as far as known now
    function realtime first_release(nk_frame frame, realtime now);
      realtime earliest = frame.hold_from;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (frame.hold_must[p] && frame.hold_open[p] && now - release_ahead(frame, p) > earliest) begin
          earliest = now - release_ahead(frame, p);
        end
      end
      return earliest;
    endfunction

    // Most cells another frame may hold at any instant of [from, to]
    function int cells_high(nk_frame other, realtime from, realtime to);
      if (hold_last(other) <= from) return 0;
      return cells_begun(other, to);
    endfunction

    // Cells another frame surely holds through all of [from, to]
    function int cells_low(nk_frame other, realtime from, realtime to, realtime now);
      if (!other.hold_known || other.hold_gone || other.hold_end == 0) return 0;
      if (first_release(other, now) <= to) return 0;
      return cells_written(other, from);
    endfunction

    // Sure fit at the end of reception, from every cell that may be held
    function bit quota_fits_now(nk_frame frame);
      real total = real'(frame.hold_cells);
      foreach (held[frame.hold_class][i]) begin
        nk_frame other = held[frame.hold_class][i];
        if (hold_last(other) > frame.hold_start) total += real'(other.hold_cells);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (receiving[p] == null) total += start_slack_cells;
        else if (receiving[p].hold_class == frame.hold_class) total += real'(receiving[p].hold_cells);
      end
      return total <= real'(frame.hold_quota);
    endfunction

    // Verdict of a frame once every release before its last cell is known:
    // 1 every cell surely allocated, -1 a cell surely refused, 0 either
    function int quota_settle(nk_frame frame, realtime now);
      nk_frame others[$];
      bit      sure_fit = 1;
      bit      sure_drop = 0;
      realtime last_end = frame.hold_end + alloc_lag_ns * 1ns;

      foreach (held[frame.hold_class][i]) begin
        nk_frame other = held[frame.hold_class][i];
        if (other != frame && hold_last(other) > frame.hold_start && other.hold_start < last_end) begin
          others.push_back(other);
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (receiving[p] != null && receiving[p] != frame &&
            receiving[p].hold_class == frame.hold_class && receiving[p].hold_start < last_end) begin
          others.push_back(receiving[p]);
        end
      end

      // Cell k is allocated between its first byte on the pins and its last
      // byte plus the allocation lag
      for (int k = 0; k < frame.hold_cells; k++) begin
        real     bt = byte_ns(frame.in_port);
        realtime from = frame.hold_start + real'(CELL_BYTES * k) * bt * 1ns;
        realtime to = frame.hold_start + (8.0 + real'(CELL_BYTES * (k + 1))) * bt * 1ns;
        int      high = k;
        int      low = k;
        if (bt == 0.0) from = frame.hold_end;
        if (k == frame.hold_cells - 1 || to > frame.hold_end) to = frame.hold_end;
        to += alloc_lag_ns * 1ns;
        foreach (others[i]) begin
          high += cells_high(others[i], from, to);
          low  += cells_low(others[i], from, to, now);
        end
        if (high >= frame.hold_quota) sure_fit = 0;
        if (low >= frame.hold_quota) sure_drop = 1;
      end
      return sure_drop ? -1 : (sure_fit ? 1 : 0);
    endfunction

    function void quota_drop(nk_frame frame);
      drop(frame, frame.in_port, CNT_DROP_QUOTA);
      quota_sure_drops[frame.in_port]++;
      if (frame.cls == CLASS_RC) add_fault(FAULT_QUOTA_RC, frame.in_port, frame.vl);
      if (frame.cls inside {CLASS_TT, CLASS_SYNC}) add_fault(FAULT_QUOTA_TT, frame.in_port, frame.vl);
      frame.hold_known = 0;
      frame.hold_gone  = 1;
      frame.hold_until = frame.hold_end + (alloc_lag_ns + free_lag_ns) * 1ns;
    endfunction

    // Sure fit under the backlog limit of a port at commit
    function bit backlog_fits(nk_frame frame, int port);
      int limit = backlog_limit[port][frame.hold_class];
      int total = frame.hold_cells;
      if (limit >= frame.hold_quota) return 1;
      foreach (held[frame.hold_class][i]) begin
        nk_frame other = held[frame.hold_class][i];
        if (other.hold_gone) continue;
        if (other.hold_open[port] ||
            other.hold_port_end[port] + (release_guard_ns + free_lag_ns) * 1ns > frame.hold_end) begin
          total += other.hold_cells;
        end
      end
      return total <= limit;
    endfunction

    // A copy seen whole on the transmit pins
    function void copy_seen(nk_frame frame, int port, realtime t_end);
      realtime release_from = t_end - release_ahead(frame, port);
      realtime free_until = t_end + (release_guard_ns + free_lag_ns) * 1ns;
      if (!frame.hold_added) return;
      if (!frame.hold_known && !frame.hold_gone) frame.hold_known = 1;
      frame.hold_open[port]     = 0;
      frame.hold_port_end[port] = t_end;
      if (free_until > frame.hold_until) frame.hold_until = free_until;
      if (frame.hold_must[port] && release_from > frame.hold_from) frame.hold_from = release_from;
    endfunction

    // A copy that may be lost was passed on its port by a later frame of its
    // queue, so it is gone from that port. A frame that may have been
    // dropped at the ingress and had no other reason to lose the copy was
    // dropped there.
    function void copy_passed(nk_frame frame, int port, realtime now);
      if (!frame.hold_added || !frame.hold_open[port]) return;
      if (!frame.hold_known && !frame.hold_gone && frame.may_drop && !frame.may_mask[port] &&
          !frame.hold_drained[port]) begin
        frame.quota_passed = 1;
        frame.hold_gone    = 1;
        frame.hold_until   = frame.hold_end + (alloc_lag_ns + free_lag_ns) * 1ns;
        return;
      end
      frame.hold_open[port] = 0;
      frame.hold_must[port] = 0;
      if (now + free_lag_ns * 1ns > frame.hold_until) frame.hold_until = now + free_lag_ns * 1ns;
    endfunction

    // A copy dropped at its port without being sent, such as a TT head
    // dropped at staging
    function void copy_released(nk_frame frame, int port, realtime now);
      if (!frame.hold_added || !frame.hold_open[port]) return;
      frame.hold_open[port] = 0;
      frame.hold_must[port] = 0;
      if (now + free_lag_ns * 1ns > frame.hold_until) frame.hold_until = now + free_lag_ns * 1ns;
    endfunction

    // A copy that link down may drain at once
    function void copy_drained(nk_frame frame, int port);
      frame.hold_drained[port] = 1;
      frame.hold_must[port]    = 0;
    endfunction

    // Frames freed before anything still to be decided began
    function void hold_expire(realtime now);
      realtime horizon = now;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (receiving[p] != null && receiving[p].hold_start < horizon) horizon = receiving[p].hold_start;
      end
      foreach (settling[i]) begin
        if (settling[i].quota_pending && settling[i].hold_start < horizon) horizon = settling[i].hold_start;
      end
      horizon -= (alloc_lag_ns + free_lag_ns) * 1ns;
      for (int c = 0; c < NUM_QCLASSES; c++) begin
        nk_frame kept[$];
        foreach (held[c][i]) if (hold_last(held[c][i]) > horizon) kept.push_back(held[c][i]);
        held[c] = kept;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Prediction of one frame that entered a port
    // ------------------------------------------------------------------------

    function void drop(nk_frame frame, int port, nk_cnt_e counter);
      frame.dropped   = 1;
      frame.drop_cnt  = counter;
      frame.drop_port = port;
      frame.mask      = '0;
      count(port, counter);
    endfunction

    virtual function void predict(nk_frame frame);
      int                   port = frame.in_port;
      int                   len = frame.len();
      logic [47:0]          da;
      logic [NUM_PORTS-1:0] mask;

      frame.predicted = 1;
      frame.dropped   = 0;
      frame.may_drop  = 0;
      frame.may_prune = 0;
      frame.mask      = '0;
      frame.may_mask  = '0;
      ledger_frame    = null;
      hold_arrived(frame);

      // MAC receive checks, exactly one receive counter per frame
      if (len < MIN_FRAME_BYTES || len > MAX_FRAME_BYTES) begin
        drop(frame, port, CNT_RX_LEN_ERR);
        return;
      end
      if (frame.inject == INJECT_CODE) begin
        drop(frame, port, CNT_RX_CODE_ERR);
        return;
      end
      if (frame.inject == INJECT_FCS) begin
        drop(frame, port, CNT_RX_FCS_ERR);
        return;
      end
      if (frame.rx_lossy) begin
        frame.may_drop = 1;
      end else begin
        count(port, CNT_RX_FRAMES);
        rx_bytes[port] += len;
      end

      if (!init_done || !port_enabled[port]) begin
        drop(frame, port, CNT_DROP_NOT_READY);
        return;
      end

      // Classification and verdict
      da = frame.da();
      if (da[47:16] == ct_marker) predict_critical(frame, da);
      else predict_be(frame, da);
      if (frame.dropped) return;

      // Quota, decided per cell at the ingress port
      frame.hold_class = qclass_of(frame.cls);
      frame.hold_quota = quota[frame.hold_class];
      if (frame.hold_cells > frame.hold_quota) begin
        quota_drop(frame);
        return;
      end
      if (quota_uncertain[frame.hold_class]) begin
        frame.may_drop  = 1;
        frame.quota_may = 1;
      end else if (!quota_fits_now(frame)) begin
        frame.other_may     = frame.may_drop;
        frame.quota_pending = 1;
        frame.may_drop      = 1;
        ledger_frame        = frame;
        settling.push_back(frame);
      end

      // Commit pruning, first rule that applies
      mask = frame.mask;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!mask[p]) continue;
        if (frame.t_end - link_change[p] <= link_settle_ns * 1ns) begin
          frame.may_mask[p] = 1;
        end else if (!link_up[p]) begin
          mask[p] = 0;
          count(p, CNT_DROP_LINK);
        end else if (frame.cls == CLASS_TT && p < NUM_NET_PORTS &&
                     (tt_hook == null || !tt_hook.tt_active(p))) begin
          mask[p] = 0;
          count(p, CNT_DROP_TT_STOP);
        end else if (backlog_limit[p][qclass_of(frame.cls)] == 0) begin
          mask[p] = 0;
          count(p, CNT_DROP_BACKLOG);
        end else if (backlog_uncertain[p] && frame.cls == CLASS_BE) begin
          frame.may_mask[p] = 1;
        end else if (!backlog_fits(frame, p)) begin
          frame.may_mask[p]    = 1;
          frame.backlog_may[p] = 1;
        end else if (frame.cls == CLASS_TT && p < NUM_NET_PORTS &&
                     tt_hook.tt_limit_reached(frame, p)) begin
          mask[p] = 0;
          count(p, CNT_DROP_TT_LIMIT);
          add_fault(FAULT_TT_LIMIT, p, frame.vl);
        end
      end
      frame.mask = mask;
      if (mask == '0 && frame.quota_pending) begin
        // Freed as no one's or dropped for the quota, whichever came first
        frame.quota_pending = 0;
        frame.dropped       = 1;
        ledger_frame        = null;
        ledger_undo(frame, 1);
        add_uncertain(port, 0, (NUM_CNT'(1) << CNT_DROP_NO_DEST) | (NUM_CNT'(1) << CNT_DROP_QUOTA),
                      1, 1);
        if (frame.hold_class != QCLASS_BE) faults_may++;
        return;
      end
      if (mask == '0) begin
        drop(frame, port, CNT_DROP_NO_DEST);
        return;
      end
      if ((mask & ~frame.may_mask) == '0) frame.may_prune = 1;

      // Copies taken by the egress of each port
      if (tt_hook != null) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!mask[p] || p >= NUM_NET_PORTS) continue;
          if (tt_hook.guard_drop(frame, p)) begin
            frame.mask[p] = 0;
            count(p, CNT_DROP_GUARD);
          end else begin
            tt_hook.committed(frame, p);
          end
        end
      end
    endfunction

    function void predict_critical(nk_frame frame, logic [47:0] da);
      logic [VL_W-1:0] vl = da[11:0];
      nk_vl_entry_t    entry;
      real             arrival;
      real             earliest;

      // Checks in the order of the specification
      frame.vl = vl;
      entry = vl_table.exists(int'(vl)) ? vl_table[int'(vl)] : '0;
      if (!entry.valid || entry.cls == CLASS_BE) begin
        drop(frame, frame.in_port, CNT_DROP_VL);
        add_fault(FAULT_VL_UNKNOWN, frame.in_port, vl, frame.t_start);
        return;
      end
      if (int'(entry.in_port) != frame.in_port) begin
        drop(frame, frame.in_port, CNT_DROP_VL);
        add_fault(FAULT_VL_PORT, frame.in_port, vl, frame.t_start);
        return;
      end
      if (da[15:12] != 0) begin
        drop(frame, frame.in_port, CNT_DROP_VL);
        add_fault(FAULT_VL_DA, frame.in_port, vl, frame.t_start);
        return;
      end
      frame.cls   = entry.cls;
      frame.mask  = entry.mask & ~(NUM_PORTS'(1) << frame.in_port);
      frame.queue = (entry.cls == CLASS_RC) ? entry.rc_queue : '0;

      // TT acceptance window, outside when no schedule runs
      if (entry.cls == CLASS_TT && entry.win_enable &&
          (tt_hook == null || !tt_hook.window_inside(frame, entry))) begin
        drop(frame, frame.in_port, CNT_DROP_WINDOW);
        vl_window_drops[int'(vl)]++;
        add_fault(FAULT_TT_WINDOW, frame.in_port, vl, frame.t_start);
        return;
      end

      // RC policing on the monotonic count, N starts at 0
      if (entry.cls == CLASS_RC && en_policing) begin
        arrival  = frame.ts_local;
        earliest = (police_next.exists(int'(vl)) ? police_next[int'(vl)] : 0.0) -
                   real'(entry.rc_jitter);
        if (arrival < earliest - police_margin_ns) begin
          drop(frame, frame.in_port, CNT_DROP_POLICE);
          vl_police_drops[int'(vl)]++;
          return;
        end
        if (arrival < earliest + police_margin_ns) frame.may_drop = 1;
        if (!police_next.exists(int'(vl)) || arrival > police_next[int'(vl)]) begin
          police_next[int'(vl)] = arrival;
        end
        police_next[int'(vl)] += real'(entry.rc_gap);
      end

      // Policing comes first, so a frame with an empty mask still moves N
      if (frame.mask == '0) begin
        drop(frame, frame.in_port, CNT_DROP_NO_DEST);
        return;
      end
      vl_accepted[int'(vl)]++;
    endfunction

    function void predict_be(nk_frame frame, logic [47:0] da);
      int                   port = frame.in_port;
      bit                   has_tag;
      logic [PCP_W-1:0]     pcp;
      logic [VID_W-1:0]     vid;
      logic [NUM_PORTS-1:0] members;
      logic [59:0]          key;

      has_tag = {frame.data[12], frame.data[13]} == 16'h8100;
      pcp    = has_tag ? frame.data[14][7:5] : default_pcp[port];
      vid    = has_tag ? {frame.data[14][3:0], frame.data[15]} : '0;
      if (vid == 0) vid = pvid[port];

      frame.cls   = CLASS_BE;
      frame.queue = pcp_map[port][pcp];
      frame.vl    = '0;
      members     = vlan_members(vid);
      if (!members[port]) begin
        drop(frame, port, CNT_DROP_VLAN);
        return;
      end
      key = {vid, da};
      if (!da[40] && be_port.exists(key)) frame.mask = NUM_PORTS'(1) << be_port[key];
      else frame.mask = members;
      frame.mask &= ~(NUM_PORTS'(1) << port);
      if (frame.mask == '0) drop(frame, port, CNT_DROP_NO_DEST);
    endfunction

    // ------------------------------------------------------------------------
    // Delivery bookkeeping, called by the scoreboard at the end
    // ------------------------------------------------------------------------

    function void delivered(int port, nk_frame frame);
      count(port, CNT_TX_FRAMES);
      tx_bytes[port] += frame.len();
    endfunction

  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class nk_scoreboard;
    nk_model model;

    nk_copy        pending[NUM_PORTS][$];
    nk_copy        by_key[longint unsigned][$];
    nk_frame       frames[$];
    int unsigned   last_seq[int];
    int unsigned   received[NUM_PORTS];
    int unsigned   aborted[NUM_PORTS];
    int unsigned   unexpected[NUM_PORTS];
    longint unsigned wire_bytes[NUM_PORTS];
    realtime       first_start[NUM_PORTS];
    realtime       last_end[NUM_PORTS];

    // Wire idle while a frame committed long before was waiting for the port
    int unsigned   stalls[NUM_PORTS];
    real           stall_ns[NUM_PORTS];
    real           largest_stall_ns[NUM_PORTS];
    real           free_idle_ns[NUM_PORTS];
    real           stall_bound_ns = 2000.0;

    // Frames in the order each port sent them, with their first word
    nk_frame       sent_log[NUM_PORTS][$];
    realtime       sent_start[NUM_PORTS][$];

    // Bounds for the priority check, in ns
    real           ingress_bound_ns = 3000.0;
    real           lead_bytes = 8192.0;
    bit            check_priority = 1;

    function new(nk_model model);
      this.model = model;
      for (int p = 0; p < NUM_PORTS; p++) first_start[p] = -1;
    endfunction

    function int rank_of(nk_frame frame, int port);
      if (frame.cls == CLASS_RC) return 100;
      if (frame.cls == CLASS_BE && model.be_strict[port][frame.queue]) return int'(frame.queue);
      return -1;
    endfunction

    // Called once per frame that entered a port, after the model predicted it
    function void add(nk_frame frame);
      model.hold_add(frame);
      settle($realtime, 0);
      frames.push_back(frame);
      if (frame.dropped) return;
      for (int p = 0; p < NUM_PORTS; p++) begin
        nk_copy copy;
        if (!frame.mask[p]) continue;
        copy          = new();
        copy.frame    = frame;
        copy.port     = p;
        copy.may      = frame.may_drop || frame.may_mask[p];
        copy.stream   = frame.in_port * 64 + int'(frame.cls) * 8 + int'(frame.queue);
        if (frame.cls == CLASS_TT) copy.stream = 'h10000 + frame.in_port * 4096 + int'(frame.vl);
        copy.rank = rank_of(frame, p);
        pending[p].push_back(copy);
        by_key[frame.key(p)].push_back(copy);
      end
    endfunction

    function real line_ns_per_byte(int port);
      return (port < NUM_NET_PORTS && model.port_gmii[port]) ? 8.0 : 0.8;
    endfunction

    // A frame seen complete on the wire of an egress port
    function void observe(int port, nk_bytes_t bytes, bit error, realtime t_start,
                          realtime t_end);
      nk_bytes_t data;
      longint unsigned key;
      nk_copy    copy;
      logic [31:0] fcs;
      int        index;

      if (error) begin
        aborted[port]++;
        return;
      end
      check(bytes.size() >= MIN_FRAME_BYTES && bytes.size() <= MAX_FRAME_BYTES,
            $sformatf("port %0d sent a frame of %0d bytes", port, bytes.size()));
      if (bytes.size() < 5) return;
      data = bytes[0:bytes.size()-5];
      fcs  = {bytes[bytes.size()-1], bytes[bytes.size()-2], bytes[bytes.size()-3],
              bytes[bytes.size()-4]};
      check(fcs == crc32(data), $sformatf("port %0d sent a frame with a bad FCS", port));

      key = {8'(port), 24'(data.size()), fcs};
      if (by_key.exists(key) && by_key[key].size() != 0 && by_key[key][0].frame.data != data)
        key = '1;
      if (!by_key.exists(key) || by_key[key].size() == 0) begin
        unexpected[port]++;
        check(0, $sformatf("port %0d sent an unexpected frame of %0d bytes, DA %02x%02x%02x%02x%02x%02x",
                           port, data.size() + 4, data[0], data[1], data[2], data[3], data[4],
                           data[5]));
        return;
      end
      copy = by_key[key].pop_front();
      copy.arrived = 1;
      model.copy_seen(copy.frame, port, t_end);
      copy.frame.arrived_copies++;
      sent_log[port].push_back(copy.frame);
      sent_start[port].push_back(t_start);
      received[port]++;
      wire_bytes[port] += bytes.size();
      if (first_start[port] < 0) begin
        first_start[port] = t_start;
      end else begin
        real idle = (t_start - last_end[port]) / 1ns - 16.0 * line_ns_per_byte(port);
        if (idle > 50.0 && waited_since(port, last_end[port])) begin
          stalls[port]++;
          stall_ns[port] += idle;
          if (idle > largest_stall_ns[port]) largest_stall_ns[port] = idle;
        end else if (idle > 0.0) begin
          free_idle_ns[port] += idle;
        end
      end
      last_end[port] = t_end;
      check(1, "frame matched");

      // Order within the stream of an ingress port, class and queue
      index = -1;
      foreach (pending[port][i]) begin
        nk_copy other = pending[port][i];
        if (other == copy) begin
          index = i;
          break;
        end
        if (!other.arrived && other.may && other.stream == copy.stream) begin
          model.copy_passed(other.frame, port, t_end);
        end
        if (other.arrived || other.may) continue;
        if (other.stream == copy.stream) begin
          check(0, $sformatf("port %0d: %s sent before %s of the same stream", port,
                             copy.frame.describe(), other.frame.describe()));
          other.may = 1;
        end else if (check_priority && other.rank > copy.rank &&
                     other.frame.t_end + ingress_bound_ns * 1ns <
                     t_start - lead_bytes * line_ns_per_byte(port) * 1ns) begin
          check(0, $sformatf("port %0d: %s sent while %s of higher priority waited", port,
                             copy.frame.describe(), other.frame.describe()));
          other.rank = -1;
        end
      end
      if (index >= 0) pending[port].delete(index);
      if (!copy.stale) model.delivered(port, copy.frame);
    endfunction

    // End of test: every copy that must arrive did, and lost copies that were
    // allowed are added to the counters they may have gone to.
    function void finish();
      settle($realtime, 1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        foreach (pending[p][i]) begin
          nk_copy copy = pending[p][i];
          if (copy.arrived || copy.stale) continue;
          if (copy.frame.may_drop && !copy.frame.may_mask[p]) begin
            check(copy.frame.arrived_copies == 0,
                  $sformatf("port %0d lost one copy of %s", p, copy.frame.describe()));
          end else if (copy.may) begin
            model.add_uncertain(p, 1, (NUM_CNT'(1) << CNT_DROP_LINK) |
                                      (NUM_CNT'(1) << CNT_DROP_DRAIN) |
                                      (NUM_CNT'(1) << CNT_TX_FRAMES) |
                                      (NUM_CNT'(model.backlog_uncertain[p] ||
                                                copy.frame.backlog_may[p]) << CNT_DROP_BACKLOG) |
                                      (NUM_CNT'(copy.frame.cls == CLASS_TT) << CNT_DROP_TT_LATE),
                                1, 1);
            // A TT copy dropped at staging as over a cycle old is also logged
            if (copy.frame.cls == CLASS_TT) model.faults_may++;
          end else begin
            check(0, $sformatf("port %0d never sent %s", p, copy.frame.describe()));
          end
        end
        check(unexpected[p] == 0, $sformatf("port %0d sent %0d unexpected frames", p,
                                            unexpected[p]));
      end

      // Frames that may have been lost whole in the MAC or at the ingress
      foreach (frames[i]) begin
        nk_frame frame = frames[i];
        if (frame.dropped) continue;
        if (frame.rx_lossy) begin
          if (frame.arrived_copies != 0) begin
            model.count(frame.in_port, CNT_RX_FRAMES);
            model.rx_bytes[frame.in_port] += frame.len();
          end else begin
            model.add_uncertain(frame.in_port, 0, (NUM_CNT'(1) << CNT_RX_FRAMES) |
                                                  (NUM_CNT'(1) << CNT_RX_CODE_ERR), 0, 1);
          end
        end else if (frame.may_prune && frame.arrived_copies == 0) begin
          model.add_uncertain(frame.in_port, 0, NUM_CNT'(1) << CNT_DROP_NO_DEST, 0, 1);
        end else if (frame.may_drop && frame.arrived_copies == 0) begin
          model.add_uncertain(frame.in_port, 0, (NUM_CNT'(1) << CNT_DROP_QUOTA) |
                                                (NUM_CNT'(1) << CNT_DROP_POLICE), 1, 1);
          if (frame.quota_may) model.quota_open_drops[frame.in_port]++;
          if (frame.quota_may && frame.cls != CLASS_BE) model.faults_may++;
        end
      end
    endfunction

    // Quota verdicts left open at the end of reception, decided once every
    // release that could come before the frame's last cell has been seen
    function void settle(realtime now, bit all);
      model.hold_expire(now);
      while (model.settling.size() != 0) begin
        nk_frame frame = model.settling[0];
        int      verdict;
        if (frame.quota_pending && !all && frame.hold_end + model.settle_ns * 1ns > now) break;
        void'(model.settling.pop_front());
        if (!frame.quota_pending) continue;
        frame.quota_pending = 0;
        verdict = model.quota_settle(frame, now);
        if (verdict > 0) admit_late(frame);
        else if (verdict < 0) drop_late(frame);
        else begin
          frame.quota_may = 1;
          model.ledger_undo(frame, 1);
        end
      end
    endfunction

    function void admit_late(nk_frame frame);
      model.quota_late_admits++;
      check(!frame.quota_passed, $sformatf("%s fitted its quota but was passed by a later frame of its queue",
                                           frame.describe()));
      frame.hold_known = 1;
      frame.hold_gone  = 0;
      frame.ledger_port.delete();
      frame.ledger_cnt.delete();
      frame.ledger_fault.delete();
      if (frame.other_may) return;
      frame.may_drop = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!frame.mask[p] || frame.may_mask[p] || frame.hold_drained[p]) continue;
        foreach (pending[p][i]) if (pending[p][i].frame == frame) pending[p][i].may = 0;
      end
    endfunction

    function void drop_late(nk_frame frame);
      check(frame.arrived_copies == 0, $sformatf("%s was sent although its quota was surely exceeded",
                                                 frame.describe()));
      model.ledger_undo(frame, 0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint unsigned key;
        if (!frame.mask[p]) continue;
        key = frame.key(p);
        foreach (pending[p][i]) begin
          if (pending[p][i].frame == frame && !pending[p][i].arrived) begin
            pending[p].delete(i);
            break;
          end
        end
        if (by_key.exists(key)) begin
          foreach (by_key[key][i]) begin
            if (by_key[key][i].frame == frame) begin
              by_key[key].delete(i);
              break;
            end
          end
        end
      end
      model.quota_drop(frame);
    endfunction

    function bit waited_since(int port, realtime instant);
      foreach (pending[port][i]) begin
        nk_copy other = pending[port][i];
        if (!other.arrived && !other.may &&
            other.frame.t_end + stall_bound_ns * 1ns < instant) return 1;
      end
      return 0;
    endfunction

    // A core reset loses every frame in the chip and clears the counters
    function void core_reset();
      model.hold_reset();
      for (int p = 0; p < NUM_PORTS; p++) begin
        foreach (pending[p][i]) begin
          pending[p][i].may   = 1;
          pending[p][i].stale = 1;
        end
      end
      frames.delete();
    endfunction

    // Copies that may or may not be sent, for a frame whose fate the test
    // cannot decide
    function void tolerate(nk_frame frame, logic [NUM_PORTS-1:0] mask);
      frame.dropped  = 0;
      frame.mask     = mask;
      frame.may_mask = mask;
      for (int p = 0; p < NUM_PORTS; p++) begin
        nk_copy copy;
        if (!mask[p]) continue;
        copy        = new();
        copy.frame  = frame;
        copy.port   = p;
        copy.may    = 1;
        copy.stale  = 1;
        copy.stream = -1;
        copy.rank   = -1;
        pending[p].push_back(copy);
        by_key[frame.key(p)].push_back(copy);
      end
      model.hold_add(frame);
    endfunction

    // Link down drains the port, so every copy still waiting there may be
    // lost. A frame that ended shortly before may not be committed yet, and
    // may then be pruned from the port, which leaves its ingress no
    // destination.
    function void link_down(int port);
      foreach (pending[port][i]) begin
        nk_frame frame = pending[port][i].frame;
        pending[port][i].may = 1;
        model.copy_drained(frame, port);
        if (!pending[port][i].arrived && $realtime - frame.t_end <= model.commit_lag_ns * 1ns) begin
          frame.may_mask[port] = 1;
          if ((frame.mask & ~frame.may_mask) == '0) frame.may_prune = 1;
        end
      end
    endfunction

    // Any copy, including those that may be lost, still waiting on a port
    function int unsigned waiting(bit must_only);
      int unsigned total = 0;
      settle($realtime, 0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        foreach (pending[p][i]) begin
          if (!pending[p][i].arrived && (!must_only || !pending[p][i].may)) total++;
        end
      end
      return total;
    endfunction

    function int unsigned total_received();
      int unsigned total = 0;
      for (int p = 0; p < NUM_PORTS; p++) total += received[p];
      return total;
    endfunction
  endclass

  `include "dv/model/nk_model_host.svh"
  `include "dv/model/nk_model_order.svh"

endpackage
