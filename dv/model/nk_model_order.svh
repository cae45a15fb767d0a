// ============================================================================
// nk_model_order.svh : egress service order and address learning
// ============================================================================

  // ==========================================================================
  // Service order of one egress port
  // ==========================================================================

  // Chooses frames one at a time in the order of the service order section:
  // RC round robin, strict BE queues from the highest, then deficit round
  // robin over the weighted BE queues. Its state runs from reset, so every
  // frame the port sends must pass through it.
  class nk_order_model;
    int          port;
    logic [7:0]  strict;
    int          quantum[NUM_CLASS_QUEUES];
    int          deficit[NUM_CLASS_QUEUES];
    int          round_queue;
    bit          visit_open;
    int          rc_next;
    nk_frame     rc_fifo[NUM_CLASS_QUEUES][$];
    nk_frame     be_fifo[NUM_CLASS_QUEUES][$];
    int unsigned visits;

    function new(int port, logic [7:0] strict);
      this.port   = port;
      this.strict = strict;
      for (int q = 0; q < NUM_CLASS_QUEUES; q++) begin
        quantum[q] = 2048;
        deficit[q] = 0;
      end
      round_queue = 0;
      visit_open  = 0;
      rc_next     = 0;
      visits      = 0;
    endfunction

    // A frame enters the queue the reference model gave it
    function void push(nk_frame frame);
      if (frame.cls == CLASS_RC) rc_fifo[int'(frame.queue)].push_back(frame);
      else be_fifo[int'(frame.queue)].push_back(frame);
    endfunction

    function int waiting();
      int total = 0;
      for (int q = 0; q < NUM_CLASS_QUEUES; q++) total += rc_fifo[q].size() + be_fifo[q].size();
      return total;
    endfunction

    function bit weighted_waiting();
      for (int q = 0; q < NUM_CLASS_QUEUES; q++) begin
        if (!strict[q] && be_fifo[q].size() != 0) return 1;
      end
      return 0;
    endfunction

    // Next frame on the wire, or null when every queue is empty
    function nk_frame choose();
      for (int i = 0; i < NUM_CLASS_QUEUES; i++) begin
        int q = (rc_next + i) % NUM_CLASS_QUEUES;
        if (rc_fifo[q].size() != 0) begin
          rc_next = (q + 1) % NUM_CLASS_QUEUES;
          return rc_fifo[q].pop_front();
        end
      end

      for (int q = NUM_CLASS_QUEUES - 1; q >= 0; q--) begin
        if (strict[q] && be_fifo[q].size() != 0) return be_fifo[q].pop_front();
      end

      if (!weighted_waiting()) return null;

      // A visit serves the queue while its head fits the deficit. Every
      // queue has a quantum above zero here, so the loop ends.
      forever begin
        int q = round_queue;
        if (visit_open) begin
          if (be_fifo[q].size() != 0 && be_fifo[q][0].data.size() <= deficit[q]) begin
            deficit[q] -= be_fifo[q][0].data.size();
            return be_fifo[q].pop_front();
          end
          if (be_fifo[q].size() == 0) deficit[q] = 0;
          visit_open  = 0;
          round_queue = (q + 1) % NUM_CLASS_QUEUES;
        end else if (!strict[q] && be_fifo[q].size() != 0) begin
          deficit[q] += quantum[q];
          visit_open = 1;
          visits++;
        end else begin
          if (!strict[q]) deficit[q] = 0;
          round_queue = (q + 1) % NUM_CLASS_QUEUES;
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Reference model with address learning
  // ==========================================================================

  // The BE table of the base model holds every key. This model adds the
  // learning rules, the static flag and the age of each entry.
  class nk_learn_model extends nk_host_model;
    bit          be_static[logic [59:0]];
    int          be_age[logic [59:0]];
    int unsigned learn_fail;
    int unsigned learned;
    int unsigned moved;

    function new(bit en_learning, bit en_hostport, bit en_policing, bit en_residence,
                 bit en_statistics, logic [NUM_NET_PORTS-1:0] port_gmii, int num_cells,
                 int be_sets);
      super.new(en_learning, en_hostport, en_policing, en_residence, en_statistics, port_gmii,
                num_cells, be_sets);
      learn_fail = 0;
      learned    = 0;
      moved      = 0;
      race_open  = 0;
    endfunction

    // Host insert: a static entry over the key's own way or the lowest free one
    function bit host_insert(logic [VID_W-1:0] vid, logic [47:0] mac, int port);
      logic [59:0] key = {vid, mac};
      bit          ok = be_insert(vid, mac, port);
      if (ok) begin
        be_static[key] = 1;
        be_age[key]    = 0;
      end
      return ok;
    endfunction

    function bit host_delete(logic [VID_W-1:0] vid, logic [47:0] mac);
      logic [59:0] key = {vid, mac};
      be_static.delete(key);
      be_age.delete(key);
      return be_delete(vid, mac);
    endfunction

    // Entries written before the model was attached are the host's own
    function void mark_static();
      foreach (be_port[key]) be_static[key] = 1;
    endfunction

    function bit present(logic [VID_W-1:0] vid, logic [47:0] mac);
      return be_port.exists({vid, mac});
    endfunction

    // VID of a BE frame as the ingress takes it
    function logic [VID_W-1:0] frame_vid(nk_frame frame);
      bit               has_tag = {frame.data[12], frame.data[13]} == 16'h8100;
      logic [VID_W-1:0] vid = has_tag ? {frame.data[14][3:0], frame.data[15]} : '0;
      return (vid == 0) ? pvid[frame.in_port] : vid;
    endfunction

    // Frames to one key while a host command on it may meet their lookup
    // may take the old or the new port, and must take exactly one of them
    logic [59:0]          race_key;
    logic [NUM_PORTS-1:0] race_mask;
    bit                   race_open;
    nk_frame              raced[$];

    virtual function void predict(nk_frame frame);
      super.predict(frame);
      learn(frame);
      if (race_open && !frame.dropped && frame.da()[47:16] != ct_marker &&
          {frame_vid(frame), frame.da()} == race_key) begin
        frame.mask     = race_mask & ~(NUM_PORTS'(1) << frame.in_port);
        frame.may_mask = frame.mask;
        raced.push_back(frame);
      end
    endfunction

    // Learning request of a frame that ended good, was classified as BE and
    // passed the VLAN check, with a unicast SA
    function void learn(nk_frame frame);
      logic [47:0]      da = frame.da();
      logic [47:0]      sa = frame.sa();
      logic [VID_W-1:0] vid;
      logic [59:0]      key;
      int               set;

      if (!en_learning || !learning || !init_done || !port_enabled[frame.in_port]) return;
      if (frame.rx_lossy || frame.inject != INJECT_NONE) return;
      if (frame.len() < MIN_FRAME_BYTES || frame.len() > MAX_FRAME_BYTES) return;
      if (da[47:16] == ct_marker || sa[40]) return;
      if (frame.dropped && frame.drop_cnt == CNT_DROP_VLAN) return;

      vid = frame_vid(frame);
      key = {vid, sa};
      if (be_port.exists(key)) begin
        if (be_static.exists(key)) return;
        if (be_port[key] != frame.in_port) moved++;
        be_port[key] = frame.in_port;
        be_age[key]  = 0;
        return;
      end
      set = be_set(vid, sa);
      if (be_set_used.exists(set) && be_set_used[set] >= BE_WAYS) begin
        learn_fail++;
        return;
      end
      be_port[key]     = frame.in_port;
      be_age[key]      = 0;
      be_set_used[set] = be_set_used.exists(set) ? be_set_used[set] + 1 : 1;
      learned++;
    endfunction

    // A dynamic entry removed by the aging sweep
    function void age_out(logic [VID_W-1:0] vid, logic [47:0] mac);
      logic [59:0] key = {vid, mac};
      if (!be_port.exists(key) || be_static.exists(key)) return;
      void'(be_delete(vid, mac));
      be_age.delete(key);
    endfunction
  endclass

  // ==========================================================================
  // Untimed look-ahead
  // ==========================================================================

  // The next untimed frame is chosen no earlier than D_AHEAD before the last
  // byte of the frame ahead leaves the pins, so an RC head present T_RC
  // before that byte goes before the next BE frame. No latest instant of the
  // choice is given, only that back-to-back frames leave at line rate, so an
  // RC head is known to go behind only once the next BE frame has begun on
  // the pins, at most the largest gap after that byte.
  localparam real D_AHEAD_XGMII_NS = 400.0;
  localparam real D_AHEAD_GMII_NS  = 3700.0;
  localparam real T_RC_XGMII_NS    = 450.0;
  localparam real T_RC_GMII_NS     = 3750.0;

  typedef enum int {
    AHEAD_BEFORE = 0,
    AHEAD_BEHIND = 1,
    AHEAD_EITHER = 2
  } nk_ahead_e;

  function automatic real t_rc_ns(bit gmii);
    return gmii ? T_RC_GMII_NS : T_RC_XGMII_NS;
  endfunction

  function automatic real d_ahead_ns(bit gmii);
    return gmii ? D_AHEAD_GMII_NS : D_AHEAD_XGMII_NS;
  endfunction

  // Order of an RC frame against the BE frame that follows the one on the
  // wire, from the earliest and latest instants at which the RC frame can
  // have reached the head of its queue and the instant at which the last
  // byte of the frame on the wire leaves the pins
  function automatic nk_ahead_e ahead_order(bit gmii, real head_earliest, real head_latest,
                                            real last_byte_at);
    real largest_gap_ns = gmii ? 12.0 * 8.0 : 15.0 * 0.8;
    if (head_latest <= last_byte_at - t_rc_ns(gmii)) return AHEAD_BEFORE;
    if (head_earliest > last_byte_at + largest_gap_ns) return AHEAD_BEHIND;
    return AHEAD_EITHER;
  endfunction
