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
    int                   faults_may;
    int unsigned          vl_accepted[int];
    int unsigned          vl_window_drops[int];
    int unsigned          vl_police_drops[int];

    // Schedules, TT dispatch and the guard band
    nk_tt_hook            tt_hook;

    // Margins for outcomes that depend on timing
    real                  link_settle_ns = 3000.0;
    real                  police_margin_ns = 100.0;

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
      clear_counters();
      faults.delete();
      faults_may = 0;
    endfunction

    function void clear_counters();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CNT; c++) cnt[p][c] = 0;
        rx_bytes[p]        = 0;
        tx_bytes[p]        = 0;
        vl_accepted.delete();
        vl_window_drops.delete();
        vl_police_drops.delete();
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
        add_fault(FAULT_QUOTA_CONFIG, 0, 0);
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
    endfunction

    function void add_fault(nk_fault_e code, int port, logic [VL_W-1:0] vl);
      nk_fault_t fault;
      fault.code = code;
      fault.port = PORT_W'(port);
      fault.vl   = vl;
      faults.push_back(fault);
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

      // Quota, decided per frame at the ingress port
      if (quota[qclass_of(frame.cls)] == 0) begin
        drop(frame, port, CNT_DROP_QUOTA);
        if (frame.cls == CLASS_RC) add_fault(FAULT_QUOTA_RC, port, frame.vl);
        if (frame.cls inside {CLASS_TT, CLASS_SYNC}) add_fault(FAULT_QUOTA_TT, port, frame.vl);
        return;
      end
      if (quota_uncertain[qclass_of(frame.cls)]) frame.may_drop = 1;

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
        end else if (frame.cls == CLASS_TT && p < NUM_NET_PORTS &&
                     tt_hook.tt_limit_reached(frame, p)) begin
          mask[p] = 0;
          count(p, CNT_DROP_TT_LIMIT);
          add_fault(FAULT_TT_LIMIT, p, frame.vl);
        end
      end
      frame.mask = mask;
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
        add_fault(FAULT_VL_UNKNOWN, frame.in_port, vl);
        return;
      end
      if (int'(entry.in_port) != frame.in_port) begin
        drop(frame, frame.in_port, CNT_DROP_VL);
        add_fault(FAULT_VL_PORT, frame.in_port, vl);
        return;
      end
      if (da[15:12] != 0) begin
        drop(frame, frame.in_port, CNT_DROP_VL);
        add_fault(FAULT_VL_DA, frame.in_port, vl);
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
        add_fault(FAULT_TT_WINDOW, frame.in_port, vl);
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
                                      (NUM_CNT'(model.backlog_uncertain[p]) << CNT_DROP_BACKLOG) |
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
          if (frame.cls == CLASS_RC && model.quota_uncertain[QCLASS_RC]) model.faults_may++;
        end
      end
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
    endfunction

    // Link down drains the port, so every copy still waiting there may be lost
    function void link_down(int port);
      foreach (pending[port][i]) pending[port][i].may = 1;
    endfunction

    // Any copy, including those that may be lost, still waiting on a port
    function int unsigned waiting(bit must_only);
      int unsigned total = 0;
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
