// ============================================================================
// nk_model_host.svh : host port (port 8) part of the reference model
// ============================================================================

  // Receive rings of port 8, in the order TT, RC, BE
  localparam int HOST_RINGS = 3;

  // Frames that port 8 may have begun to write to host memory
  localparam int HOST_BEGUN_MAX = 8;

  class nk_host_model extends nk_model;

    // Descriptors the host has posted and the port has not used, as buffer
    // sizes in ring order. A ring is counted exactly only while the host does
    // not post during the traffic, otherwise it is taken to have room.
    bit   rx_stopped[HOST_RINGS];
    bit   rx_counted[HOST_RINGS];
    int   rx_free[HOST_RINGS][$];
    int   rx_ring_drops[HOST_RINGS];

    // Copies waiting at port 8 when its link went down, and the writes to
    // host memory that had begun then, as seen on the AXI4 bus
    nk_copy down_copies[$];
    int     down_begun;

    // Receive timestamps are within 0.84 ns of the SFD instant, so any two
    // differ from the model by amounts at most 1.68 ns apart. The model's
    // local time starts at the first core edge after reset, and the chip's
    // may start a few cycles later, so that constant offset is only bounded.
    real  ts_spread_ns = 1.68;
    real  ts_offset_limit_ns = 10.0;
    real  ts_error_min;
    real  ts_error_max;
    int   ts_count;

    function new(bit en_learning, bit en_hostport, bit en_policing, bit en_residence,
                 bit en_statistics, logic [NUM_NET_PORTS-1:0] port_gmii, int num_cells,
                 int be_sets);
      super.new(en_learning, en_hostport, en_policing, en_residence, en_statistics, port_gmii,
                num_cells, be_sets);
      for (int r = 0; r < HOST_RINGS; r++) begin
        rx_stopped[r]    = 0;
        rx_counted[r]    = 0;
        rx_ring_drops[r] = 0;
      end
      ts_count = 0;
    endfunction

    // Returns 0 when a timestamp is outside the offset bound
    function bit ts_record(real seen_ns, real model_ns);
      real error = seen_ns - model_ns;
      if (ts_count == 0 || error < ts_error_min) ts_error_min = error;
      if (ts_count == 0 || error > ts_error_max) ts_error_max = error;
      ts_count++;
      return error > -ts_offset_limit_ns && error < ts_offset_limit_ns;
    endfunction

    function int rx_ring(nk_class_e cls);
      case (cls)
        CLASS_RC: return 1;
        CLASS_BE: return 2;
        default:  return 0;
      endcase
    endfunction

    // Port 8 is up while the host port is built and enabled
    function void host_enable(bit enable, realtime now);
      set_link(HOST_PORT, enable && en_hostport, now);
    endfunction

    // Copies for port 8 are taken by the receive ring of their class
    virtual function void predict(nk_frame frame);
      super.predict(frame);
      if (frame.dropped || !frame.mask[HOST_PORT] || frame.may_mask[HOST_PORT]) return;
      predict_host_rx(frame);
    endfunction

    function void predict_host_rx(nk_frame frame);
      int ring = rx_ring(frame.cls);
      int stored = frame.data.size();
      if (!rx_stopped[ring] && !rx_counted[ring]) return;
      if (rx_stopped[ring] || rx_free[ring].size() == 0 || stored > rx_free[ring][0]) begin
        frame.mask[HOST_PORT] = 0;
        count(HOST_PORT, CNT_DROP_HOST_RING);
        rx_ring_drops[ring]++;
        return;
      end
      void'(rx_free[ring].pop_front());
    endfunction

    // ------------------------------------------------------------------------
    // Link down of port 8
    // ------------------------------------------------------------------------

    // Port 8 completes the frames whose write to host memory has begun when
    // its link goes down, at most HOST_BEGUN_MAX, counts them as sent and
    // drains every other frame committed before the return. A begun write is
    // known by its buffer, and the frame it carries only once that buffer is
    // written back, so the waiting copies stay open until the settle.
    function void host_link_down(nk_scoreboard board, int begun);
      down_copies.delete();
      down_begun = (begun > HOST_BEGUN_MAX) ? HOST_BEGUN_MAX : begun;
      foreach (board.pending[HOST_PORT][i]) begin
        nk_copy copy = board.pending[HOST_PORT][i];
        if (copy.arrived) continue;
        copy.may   = 1;
        copy.stale = 1;
        copy_drained(copy.frame, HOST_PORT);
        down_copies.push_back(copy);
      end
    endfunction

    function int host_down_waiting();
      return down_copies.size();
    endfunction

    function int host_down_drains();
      return down_copies.size() - down_begun;
    endfunction

    // Counts the outcome of the link down once every begun write has ended.
    // completed holds the frames found in the buffers of the begun writes.
    function void host_down_settle(nk_frame completed[$]);
      for (int i = 0; i < down_begun; i++) begin
        count(HOST_PORT, CNT_TX_FRAMES);
        if (i < completed.size()) tx_bytes[HOST_PORT] += completed[i].len();
      end
      for (int i = 0; i < host_down_drains(); i++) count(HOST_PORT, CNT_DROP_DRAIN);
      foreach (down_copies[i]) copy_released(down_copies[i].frame, HOST_PORT, $realtime);
      down_copies.delete();
      down_begun = 0;
    endfunction

    // Fields of the receive descriptor written back for a frame
    function logic [VL_W-1:0] host_vl(nk_frame frame);
      return (frame.cls == CLASS_BE) ? '0 : frame.vl;
    endfunction

    // A host frame entering the ingress, stamped with the time of entry
    function void host_sent(nk_frame frame, real now_ns);
      frame.in_port  = HOST_PORT;
      frame.ts_local = now_ns;
      predict(frame);
    endfunction

  endclass
