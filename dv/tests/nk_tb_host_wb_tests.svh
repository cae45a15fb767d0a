// ============================================================================
// nk_tb_host_wb_tests.svh : receive write-back errors and ring stop
// ============================================================================

  // Short frames arrive back to back for one receive ring, and the host
  // memory answers the write-back of one descriptor with SLVERR and the
  // write-back of the next descriptor gap cycles later with OKAY. The ring
  // must stop with CONS on the failed descriptor, count no frame of the
  // attempt from there on as sent, and count each of them CNT_DROP_HOST_RING.
  // A restart must take frames again from that descriptor.
  class host_wb_test extends host_bench;

    localparam int WB_RING_SIZE   = 16;
    localparam int WB_FRAME_BYTES = 60;
    localparam int WB_POST_BYTES  = 128;
    localparam int WB_WRITE_DELAY = 200;
    localparam int WB_RESTART     = 3;
    localparam int WB_STOP_US     = 60;

    typedef struct {
      int ring;
      int source;
      int position;
      int frames;
      int taken;
    } wb_case_t;

    // A 64-byte frame (FCS included) for the receive ring of its class
    static function nk_frame ring_frame(int ring, int source);
      case (ring)
        RING_RX_TT: return make_frame(source, vl_da(host_tt_in(source)), WB_FRAME_BYTES);
        RING_RX_RC: return make_frame(source, vl_da(host_rc_in(source)), WB_FRAME_BYTES);
        default:    return make_frame(source, station(HOST_PORT, 1), WB_FRAME_BYTES, HOST_VID);
      endcase
    endfunction

    static function logic [47:0] desc_addr(int ring, int slot);
      return ring_base[ring] + 48'(32 * (slot % WB_RING_SIZE));
    endfunction

    static function logic [31:0] stopped_bit(int ring);
      return 32'(1) << (ring + 1);
    endfunction

    // Every frame sent and every copy that must arrive taken, then a short
    // wait for the counters
    static task settle_traffic();
      realtime limit = $realtime + 60us;
      while (!(phys_idle() && scoreboard.waiting(1'b1) == 0) && $realtime < limit) #(1us);
      #(3us);
      check(phys_idle() && scoreboard.waiting(1'b1) == 0,
            $sformatf("traffic finished within 60 us (%0d copies still expected)",
                      scoreboard.waiting(1'b1)));
    endtask

    static task read_counter(int counter, output int unsigned value);
      logic [31:0] data;
      rd(counter_reg(HOST_PORT, counter), data);
      value = data;
    endtask

    // Frames taken normally until the host has seen CONS reach position
    static task move_cons(int ring, int source, int position, string what);
      int      count = (position - ring_cons[ring] + WB_RING_SIZE) % WB_RING_SIZE;
      realtime limit;
      for (int i = 0; i < count; i++) net_send(ring_frame(ring, source));
      settle_traffic();
      limit = $realtime + 20us;
      while (ring_cons[ring] != position && $realtime < limit) #(1us);
      expect_reg(ring_reg(ring, RING_CONS), position, '1, {what, ": CONS before the attempt"});
    endtask

    // Software posts the descriptors from CONS on again before a restart,
    // because a write-back may have reached them after the error
    static task repost_from(int ring, int slot);
      for (int s = slot; s != ring_prod[ring]; s = (s + 1) % WB_RING_SIZE) begin
        logic [47:0] addr = slot_addr[ring][s];
        logic [47:0] desc = desc_addr(ring, s);
        for (logic [47:0] a = addr - CANARY_BYTES; a < addr + 48'(slot_size[ring][s] + CANARY_BYTES);
             a++) begin
          nk_tb_top.u_host_mem.poke(a, canary(a));
        end
        nk_tb_top.u_host_mem.poke32(desc, addr[31:0]);
        nk_tb_top.u_host_mem.poke32(desc + 4, {16'h0, addr[47:32]});
        nk_tb_top.u_host_mem.poke32(desc + 8, 32'(slot_size[ring][s]));
        for (int w = 3; w < 8; w++) nk_tb_top.u_host_mem.poke32(desc + 48'(4 * w), 32'h0);
      end
    endtask

    // One record, an AXI error of port 8 with VL 0
    static task expect_one_axi_fault(string what);
      logic [31:0] status;
      logic [31:0] info;
      rd(REG_FAULT_STATUS, status);
      check(status[4:0] == 1, $sformatf("%s: %0d fault records, expected 1", what, status[4:0]));
      for (int i = 0; i < int'(status[4:0]); i++) begin
        rd(REG_FAULT_INFO, info);
        check(info[7:0] == FAULT_AXI_ERROR && info[11:8] == HOST_PORT && info[27:16] == 0,
              $sformatf("%s: fault record %08h is FAULT_AXI_ERROR of port 8 with VL 0", what,
                        info));
        wr(REG_FAULT_POP, 32'h1);
      end
    endtask

    static task attempt(wb_case_t wb, int gap);
      int          fail_slot = (wb.position + wb.taken) % WB_RING_SIZE;
      int          lost = wb.frames - wb.taken;
      int          rx_bit = 4 + wb.ring - RING_RX_TT;
      int unsigned tx_before;
      int unsigned drop_before;
      int unsigned tx_after;
      int unsigned drop_after;
      longint      model_tx;
      longint      model_drop;
      int unsigned frames_before;
      logic [31:0] status;
      realtime     limit;
      nk_frame     frames[$];
      string       what = $sformatf("ring %0d, %0d frames from CONS %0d, write-back %0d failed",
                                    wb.ring, wb.frames, wb.position, fail_slot);

      note($sformatf("case: %s, next answered %0d cycles later", what, gap));
      move_cons(wb.ring, wb.source, wb.position, what);
      wr(REG_HOST_IRQ_CAUSE, 32'h0000_03FF);
      wr(REG_IRQ_CAUSE, 32'(1 << IRQ_HOST) | 32'(1 << IRQ_FAULT));
      read_counter(CNT_TX_FRAMES, tx_before);
      read_counter(CNT_DROP_HOST_RING, drop_before);
      model_tx   = hmodel.cnt[HOST_PORT][CNT_TX_FRAMES];
      model_drop = hmodel.cnt[HOST_PORT][CNT_DROP_HOST_RING];

      // The attempt
      nk_tb_top.u_host_mem.pair_error(desc_addr(wb.ring, fail_slot),
                                      desc_addr(wb.ring, fail_slot + 1), AXI_SLVERR, gap);
      for (int i = 0; i < wb.frames; i++) begin
        nk_frame frame = ring_frame(wb.ring, wb.source);
        frames.push_back(frame);
        net_send(frame);
      end
      for (int i = wb.taken; i < wb.frames; i++) failed_rx(frames[i]);
      limit = $realtime + WB_STOP_US * 1us;
      do begin
        #(1us);
        rd(REG_HOST_STATUS, status);
      end while ((status & stopped_bit(wb.ring)) == 0 && $realtime < limit);
      wait_done();

      // The two write-backs were answered as planned
      check(nk_tb_top.u_host_mem.pair_taken[0] != 0 &&
            nk_tb_top.u_host_mem.pair_taken[1] == nk_tb_top.u_host_mem.pair_taken[0] + gap,
            $sformatf("%s: write-backs answered in cycles %0d and %0d, %0d apart expected", what,
                      nk_tb_top.u_host_mem.pair_taken[0], nk_tb_top.u_host_mem.pair_taken[1],
                      gap));

      // Ring state
      expect_host_status(stopped_bit(wb.ring), {what, ": only its ring stopped"});
      expect_reg(ring_reg(wb.ring, RING_CTRL), 32'h3, '1, {what, ": RING_CTRL ENABLE and STOPPED"});
      expect_reg(ring_reg(wb.ring, RING_CONS), fail_slot, '1,
                 {what, ": CONS stays on the descriptor whose write-back failed"});
      expect_reg(REG_HOST_IRQ_CAUSE, 32'h100 | (wb.taken != 0 ? 32'(1) << rx_bit : 32'h0),
                 32'h100 | (32'(1) << rx_bit),
                 {what, ": HOST_IRQ_CAUSE AXI error, ring bit only if CONS advanced"});
      expect_reg(REG_IRQ_CAUSE, 32'(1 << IRQ_HOST), 32'(1 << IRQ_HOST), {what, ": IRQ_CAUSE.HOST"});
      check(nk_tb_top.irq == 1'b1, {what, ": o_irq high"});
      expect_one_axi_fault(what);

      // Counters of port 8 against the model, which counts every frame of
      // the attempt from the failed descriptor on as lost
      read_counter(CNT_TX_FRAMES, tx_after);
      read_counter(CNT_DROP_HOST_RING, drop_after);
      model_tx   = hmodel.cnt[HOST_PORT][CNT_TX_FRAMES] - model_tx;
      model_drop = hmodel.cnt[HOST_PORT][CNT_DROP_HOST_RING] - model_drop;
      check(model_tx == wb.taken && model_drop == lost,
            $sformatf("%s: model counts %0d sent and %0d lost, expected %0d and %0d", what,
                      model_tx, model_drop, wb.taken, lost));
      check(tx_after - tx_before == (EN_STATISTICS ? model_tx : 0),
            $sformatf("%s: CNT_TX_FRAMES of port 8 rose by %0d, expected %0d", what,
                      tx_after - tx_before, EN_STATISTICS ? model_tx : 0));
      check(drop_after - drop_before == (EN_STATISTICS ? model_drop : 0),
            $sformatf("%s: CNT_DROP_HOST_RING of port 8 rose by %0d, expected %0d", what,
                      drop_after - drop_before, EN_STATISTICS ? model_drop : 0));

      // A frame for the stopped ring is released and counted
      hmodel.rx_stopped[wb.ring - RING_RX_TT] = 1;
      net_send(ring_frame(wb.ring, wb.source));
      settle_traffic();
      hmodel.rx_stopped[wb.ring - RING_RX_TT] = 0;
      expect_reg(ring_reg(wb.ring, RING_CONS), fail_slot, '1, {what, ": CONS while stopped"});

      // Restart at the failed descriptor
      nk_tb_top.u_host_mem.clear_errors();
      repost_from(wb.ring, fail_slot);
      wr(REG_HOST_IRQ_CAUSE, 32'h0000_03FF);
      wr(REG_IRQ_CAUSE, 32'(1 << IRQ_HOST) | 32'(1 << IRQ_FAULT));
      wr(ring_reg(wb.ring, RING_CTRL), 32'h3);
      expect_host_status(0, {what, ": running after the restart"});
      frames_before = rx_frames[wb.ring];
      for (int i = 0; i < WB_RESTART; i++) net_send(ring_frame(wb.ring, wb.source));
      settle_traffic();
      limit = $realtime + 10us;
      while (rx_frames[wb.ring] != frames_before + WB_RESTART && $realtime < limit) #(1us);
      check(rx_frames[wb.ring] == frames_before + WB_RESTART,
            $sformatf("%s: %0d frames taken after the restart, expected %0d", what,
                      rx_frames[wb.ring] - frames_before, WB_RESTART));
      expect_reg(ring_reg(wb.ring, RING_CONS), (fail_slot + WB_RESTART) % WB_RING_SIZE, '1,
                 {what, ": CONS after the restart"});
      settle_optional();
    endtask

    static task run(int gap);
      bit       up;
      wb_case_t cases[$];

      host_start();
      host_configure();
      if (!EN_HOSTPORT) begin
        host_absent();
        return;
      end
      irq_hold = 1;
      poll_us  = 1.0;

      // Long write answers, so that the data writes of the frames behind
      // come ahead of the first write-back on the one write ID
      nk_tb_top.u_host_mem.write_latency = WB_WRITE_DELAY;
      for (int r = RING_RX_TT; r <= RING_RX_BE; r++) begin
        ring_setup(r, WB_RING_SIZE);
        rx_repost[r]    = 1;
        rx_post_size[r] = WB_POST_BYTES;
        rx_post(r, WB_RING_SIZE - 1, WB_POST_BYTES);
      end
      // RC frames back to back on a VL with no gap lie within the model's
      // policing margin of each other, so the jitter allowance settles them
      set_vl(host_rc_in(3), rc_entry(3, NUM_PORTS'(1) << HOST_PORT, 3, 0, 1000));
      host_enable(up);
      if (!up) return;

      // Ring, source port, CONS, frames, frames answered before the failure
      cases.push_back('{RING_RX_BE, 1, 0, 2, 0});
      cases.push_back('{RING_RX_RC, 3, 6, 3, 1});
      cases.push_back('{RING_RX_BE, 1, WB_RING_SIZE - 1, 4, 0});
      if (gap == 1) begin
        cases.push_back('{RING_RX_TT, 2, 9, 4, 0});
        cases.push_back('{RING_RX_BE, 0, $urandom_range(0, WB_RING_SIZE - 1),
                          $urandom_range(3, 4), 1});
      end
      foreach (cases[i]) attempt(cases[i], gap);

      check(nk_tb_top.u_host_mem.error_responses == cases.size(),
            $sformatf("%0d error responses given, %0d planned",
                      nk_tb_top.u_host_mem.error_responses, cases.size()));
      host_checks();
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_host_wb_test(string name, output bit found);
    found = 1;
    case (name)
      "host_wb_error": host_wb_test::run(1);
      "host_wb_stop":  host_wb_test::run(40);
      default:         found = 0;
    endcase
  endtask
