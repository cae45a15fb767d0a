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

    // Copies waiting at port 8 when its link went down, and the bounds on
    // how many of them had begun their write to host memory. A copy in
    // down_must has surely begun and one in down_never surely has not.
    nk_copy down_copies[$];
    bit     down_must[$];
    bit     down_never[$];
    int     down_begun_min;
    int     down_begun_max;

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
    // drains every other frame committed before the return. Which frames
    // those are depends on the commit order between ports, so the waiting
    // copies stay open until the settle.
    function void host_link_down(nk_scoreboard board);
      down_copies.delete();
      down_must.delete();
      down_never.delete();
      down_begun_min = 0;
      down_begun_max = 0;
      foreach (board.pending[HOST_PORT][i]) begin
        nk_copy copy = board.pending[HOST_PORT][i];
        if (copy.arrived) continue;
        copy.may   = 1;
        copy.stale = 1;
        copy_drained(copy.frame, HOST_PORT);
        down_copies.push_back(copy);
        down_must.push_back(0);
        down_never.push_back(0);
      end
    endfunction

    function int host_down_waiting();
      return down_copies.size();
    endfunction

    // Queue of a frame at port 8: its one TT queue, the sync queue, or an
    // RC or BE queue
    function int host_queue(nk_frame frame);
      case (frame.cls)
        CLASS_TT:   return 0;
        CLASS_SYNC: return 1;
        CLASS_RC:   return 8 + int'(frame.queue);
        default:    return 16 + int'(frame.queue);
      endcase
    endfunction

    // Class order of section 6.1 among TT, RC and BE, or -1 for sync
    function int host_rank(nk_frame frame);
      case (frame.cls)
        CLASS_TT: return 2;
        CLASS_RC: return 1;
        CLASS_BE: return 0;
        default:  return -1;
      endcase
    endfunction

    // Frames of one ingress port commit in their order of reception. Across
    // ports the order is known only once the last cell's check, which comes
    // between the last byte on the pins and alloc_lag_ns after it, leaves
    // no overlap.
    function bit committed_before(nk_frame first, nk_frame second);
      if (first.in_port == second.in_port) return first.t_end < second.t_end;
      return first.t_end + alloc_lag_ns * 1ns < second.t_end;
    endfunction

    // Port 8 surely takes first before second when both share a queue, or
    // when first is of a higher class and was queued before second came
    function bit host_taken_before(nk_frame first, nk_frame second);
      if (!committed_before(first, second)) return 0;
      if (host_queue(first) == host_queue(second)) return 1;
      return host_rank(second) >= 0 && host_rank(first) > host_rank(second);
    endfunction

    // The frames that have begun at the link down are the first that port 8
    // takes, up to HOST_BEGUN_MAX, because a frame waits for its descriptor
    // at its first word and the next frame is taken only after its last
    // word. A frame committed by settled has been passed whole if it was
    // taken. fetched_early gives the descriptors of each ring fetched
    // before settled, and fetched those fetched before the link down.
    function void host_down_plan(realtime settled, int fetched_early[HOST_RINGS],
                                 int fetched[HOST_RINGS]);
      int  waiting[HOST_RINGS];
      int  ready = 0;
      int  room = 0;
      bit  enough = 1;

      foreach (waiting[r]) waiting[r] = 0;
      foreach (down_copies[i]) begin
        nk_frame frame = down_copies[i].frame;
        waiting[rx_ring(frame.cls)]++;
        if (frame.t_end + alloc_lag_ns * 1ns <= settled) ready++;
      end
      foreach (waiting[r]) begin
        int need = (waiting[r] < HOST_BEGUN_MAX) ? waiting[r] : HOST_BEGUN_MAX;
        room += (fetched[r] < waiting[r]) ? fetched[r] : waiting[r];
        if (fetched_early[r] < need) enough = 0;
      end
      down_begun_max = (room < HOST_BEGUN_MAX) ? room : HOST_BEGUN_MAX;
      down_begun_min = !enough ? 0 : (ready < HOST_BEGUN_MAX) ? ready : HOST_BEGUN_MAX;
      if (down_begun_min > down_begun_max) down_begun_min = down_begun_max;

      // A frame that at least down_begun_max frames surely precede has not
      // begun, and one that fewer than down_begun_min frames can precede has
      foreach (down_copies[i]) begin
        nk_frame frame = down_copies[i].frame;
        int      ahead = 0;
        int      may_ahead = 0;
        foreach (down_copies[j]) begin
          if (j == i) continue;
          if (host_taken_before(down_copies[j].frame, frame)) ahead++;
          if (!host_taken_before(frame, down_copies[j].frame)) may_ahead++;
        end
        down_never[i] = ahead >= down_begun_max;
        down_must[i]  = may_ahead < down_begun_min;
      end
    endfunction

    // Counts the outcome of the link down once every begun write has ended.
    // completed holds the waiting frames found written to host memory.
    function void host_down_settle(nk_frame completed[$]);
      foreach (completed[i]) begin
        count(HOST_PORT, CNT_TX_FRAMES);
        tx_bytes[HOST_PORT] += completed[i].len();
      end
      for (int i = completed.size(); i < down_copies.size(); i++) count(HOST_PORT, CNT_DROP_DRAIN);
      foreach (down_copies[i]) copy_released(down_copies[i].frame, HOST_PORT, $realtime);
      down_copies.delete();
      down_must.delete();
      down_never.delete();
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
