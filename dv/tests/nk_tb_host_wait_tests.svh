// ============================================================================
// nk_tb_host_wait_tests.svh : receive rings behind a held AXI4 channel
// ============================================================================

  // ==========================================================================
  // Receive rings that wait for the bus
  // ==========================================================================

  // Descriptors are posted to an empty receive ring while the AXI4 slave
  // holds ARREADY (the descriptor fetch) or AWREADY (the frame writes) low,
  // and one to five frames of the ring's class arrive at once. The ring is
  // active and has free descriptors, so each frame must wait until the held
  // channel moves, 1.5 to 3 us later, then be written and count
  // CNT_TX_FRAMES at port 8, with no CNT_DROP_HOST_RING. Every receive ring
  // is run with each channel held, in a drawn order. The rest of the posted
  // descriptors then take frames with the bus open, and two more frames find
  // the ring with no free descriptor, so they are released and counted
  // CNT_DROP_HOST_RING while no descriptor is posted. Last, a ring stopped by
  // a write error releases and counts its frames, and takes frames again once
  // it is restarted.
  class host_ring_wait_test extends host_bench;

    localparam int WAIT_RING_SIZE  = 16;
    localparam int WAIT_POSTED     = 8;
    localparam int WAIT_POST_BYTES = 2048;
    localparam int WAIT_EXTRA      = 2;
    localparam int WAIT_BOUND_US   = 30;

    typedef struct {
      int ring;
      bit fetch;
      int hold_ns;
      int frames;
      int source;
    } wait_case_t;

    // Counters of port 8 and their model values at the start of a step
    static logic [31:0] chip_tx;
    static logic [31:0] chip_drops;
    static longint      model_drops;

    static function nk_frame ring_frame(int ring, int source);
      int stored = $urandom_range(60, 300);
      case (ring)
        RING_RX_TT: return make_frame(source, vl_da(host_tt_in(source)), stored);
        RING_RX_RC: return make_frame(source, vl_da(host_rc_in(source)), stored);
        default:    return make_frame(source, station(HOST_PORT, 1), stored, HOST_VID);
      endcase
    endfunction

    static function logic [31:0] stopped_bit(int ring);
      return 32'(1) << (ring + 1);
    endfunction

    static task mark();
      rd(counter_reg(HOST_PORT, CNT_TX_FRAMES), chip_tx);
      rd(counter_reg(HOST_PORT, CNT_DROP_HOST_RING), chip_drops);
      model_drops = hmodel.cnt[HOST_PORT][CNT_DROP_HOST_RING];
    endtask

    // Every frame sent and predicted, and every copy that must arrive taken
    static task settle(string what);
      realtime limit = $realtime + WAIT_BOUND_US * 1us;
      while (!(phys_idle() && scoreboard.waiting(1'b1) == 0) && $realtime < limit) #(1us);
      #(3us);
      check(phys_idle() && scoreboard.waiting(1'b1) == 0,
            $sformatf("%s: traffic finished within %0d us (%0d copies still expected)", what,
                      WAIT_BOUND_US, scoreboard.waiting(1'b1)));
    endtask

    // Each frame written once where the model keeps its copy for port 8 and
    // never where the model releases it, and the counters of port 8 since
    // mark against the model. The model's verdicts must match the plan.
    static task expect_fates(nk_frame frames[$], int plan_written, string what);
      logic [31:0] tx;
      logic [31:0] drops;
      int          written = 0;
      longint      model_drop_rise = hmodel.cnt[HOST_PORT][CNT_DROP_HOST_RING] - model_drops;

      foreach (frames[i]) begin
        bit keep = frames[i].predicted && !frames[i].dropped && frames[i].mask[HOST_PORT];
        check(frames[i].predicted, $sformatf("%s: %s predicted", what, frames[i].describe()));
        check(frames[i].arrived_copies == int'(keep),
              $sformatf("%s: %s written %0d times, model %0d", what, frames[i].describe(),
                        frames[i].arrived_copies, keep));
        written += keep;
      end
      check(written == plan_written && model_drop_rise == frames.size() - plan_written,
            $sformatf("%s: model writes %0d and releases %0d of %0d frames, planned %0d and %0d",
                      what, written, model_drop_rise, frames.size(), plan_written,
                      frames.size() - plan_written));
      rd(counter_reg(HOST_PORT, CNT_TX_FRAMES), tx);
      rd(counter_reg(HOST_PORT, CNT_DROP_HOST_RING), drops);
      check(tx - chip_tx == (EN_STATISTICS ? 32'(written) : 0),
            $sformatf("%s: CNT_TX_FRAMES of port 8 rose by %0d, model %0d", what, tx - chip_tx,
                      EN_STATISTICS ? written : 0));
      check(drops - chip_drops == (EN_STATISTICS ? 32'(model_drop_rise) : 0),
            $sformatf("%s: CNT_DROP_HOST_RING of port 8 rose by %0d, model %0d", what,
                      drops - chip_drops, EN_STATISTICS ? model_drop_rise : 0));
      expect_reg(REG_FREE_CELLS, NUM_CELLS, '1, {what, ": every cell back on the free list"});
    endtask

    // The host has taken every descriptor up to CONS, and CONS is on PROD
    static task expect_ring_empty(int ring, string what);
      realtime limit = $realtime + 10us;
      while (ring_cons[ring] != ring_prod[ring] && $realtime < limit) #(1us);
      expect_reg(ring_reg(ring, RING_CONS), ring_prod[ring], '1, {what, ": CONS on PROD"});
      check(ring_cons[ring] == ring_prod[ring],
            $sformatf("%s: host took descriptors up to %0d, PROD %0d", what, ring_cons[ring],
                      ring_prod[ring]));
    endtask

    // A ring that an earlier failure left with free descriptors is set up
    // again, empty, so that the next step does not inherit the failure
    static task empty_ring(int ring, string what);
      logic [31:0] cons;
      rd(ring_reg(ring, RING_CONS), cons);
      if (int'(cons) == ring_prod[ring] && ring_cons[ring] == ring_prod[ring]) return;
      note($sformatf("%s: RX ring %0d set up again, CONS %0d, PROD %0d", what, ring, cons,
                     ring_prod[ring]));
      service_on = 0;
      while (service_busy) #(100ns);
      wr(ring_reg(ring, RING_CTRL), 32'h0);
      ring_setup(ring, WAIT_RING_SIZE);
      hmodel.rx_free[ring - RING_RX_TT].delete();
      service_on = 1;
    endtask

    // ========================================================================
    // Descriptors posted behind a held channel
    // ========================================================================

    static task episode(wait_case_t wc);
      string   what = $sformatf("RX ring %0d, %s held %0d ns, %0d frames from port %0d", wc.ring,
                                wc.fetch ? "ARREADY" : "AWREADY", wc.hold_ns, wc.frames,
                                wc.source);
      nk_frame frames[$];
      nk_frame rest[$];
      nk_frame extra[$];
      realtime posted;
      bit      waiting;
      int      ring;
      int      slot;

      note({"case: ", what});
      empty_ring(wc.ring, what);
      mark();

      // Post behind the held channel, and the frames at once
      if (wc.fetch) nk_tb_top.u_host_mem.ar_ready_pct = 0;
      else nk_tb_top.u_host_mem.aw_ready_pct = 0;
      nk_tb_top.u_axil.idle_cycles(4);
      rx_post(wc.ring, WAIT_POSTED, WAIT_POST_BYTES);
      posted = $realtime;
      for (int i = 0; i < wc.frames; i++) begin
        frames.push_back(ring_frame(wc.ring, wc.source));
        net_send(frames[i]);
      end

      // The held request is this ring's, and the first frame has waited
      #(posted + wc.hold_ns * 1ns - $realtime);
      if (wc.fetch) begin
        logic [47:0] addr = nk_tb_top.u_host_mem.read_offers[$].addr;
        waiting = nk_tb_top.u_host_mem.ar_waiting && addr >= ring_base[wc.ring] &&
                  addr < ring_base[wc.ring] + 48'(32 * WAIT_RING_SIZE);
      end else begin
        rx_slot_of(nk_tb_top.u_host_mem.write_offers[$].addr, ring, slot);
        waiting = nk_tb_top.u_host_mem.aw_waiting && ring == wc.ring;
      end
      check(waiting, $sformatf("%s: a request of the ring waits on the held channel at its release",
                               what));
      check(frames[0].predicted && $realtime - frames[0].t_end >= 800ns,
            $sformatf("%s: first frame received at least 800 ns before the release", what));
      nk_tb_top.u_host_mem.ar_ready_pct = 75;
      nk_tb_top.u_host_mem.aw_ready_pct = 75;
      settle(what);
      expect_fates(frames, wc.frames, what);
      expect_host_status(0, {what, ": no ring stopped"});

      // The rest of the descriptors with the bus open
      mark();
      for (int i = wc.frames; i < WAIT_POSTED; i++) begin
        rest.push_back(ring_frame(wc.ring, wc.source));
        net_send(rest[$]);
      end
      settle({what, ", rest"});
      expect_fates(rest, WAIT_POSTED - wc.frames, {what, ", rest"});
      expect_ring_empty(wc.ring, {what, ", after the rest"});
      empty_ring(wc.ring, what);

      // With no free descriptor and none posted, frames are released
      mark();
      for (int i = 0; i < WAIT_EXTRA; i++) begin
        extra.push_back(ring_frame(wc.ring, wc.source));
        net_send(extra[i]);
      end
      settle({what, ", no free descriptor"});
      expect_fates(extra, 0, {what, ", no free descriptor"});
      expect_reg(ring_reg(wc.ring, RING_CONS), ring_prod[wc.ring], '1,
                 {what, ", no free descriptor: CONS on PROD"});
    endtask

    // ========================================================================
    // Stopped ring
    // ========================================================================

    static task stopped_ring(int ring, int source, int frames);
      string       what = $sformatf("RX ring %0d stopped, %0d frames from port %0d", ring, frames,
                                    source);
      int          slot;
      nk_frame     first;
      nk_frame     later[$];
      nk_frame     again[$];
      logic [31:0] status;
      realtime     limit;

      note({"case: ", what});
      empty_ring(ring, what);
      slot = ring_prod[ring];
      rx_post(ring, 4, WAIT_POST_BYTES);

      // The first frame's write is answered SLVERR and stops the ring
      nk_tb_top.u_host_mem.add_error(slot_addr[ring][slot], slot_addr[ring][slot] + 15, AXI_SLVERR,
                                     1'b0, 1'b1);
      mark();
      first = ring_frame(ring, source);
      net_send(first);
      failed_rx(first);
      limit = $realtime + WAIT_BOUND_US * 1us;
      do begin
        #(1us);
        rd(REG_HOST_STATUS, status);
      end while ((status & stopped_bit(ring)) == 0 && $realtime < limit);
      expect_host_status(stopped_bit(ring), {what, ": only its ring stopped"});
      expect_axi_faults(what);
      wr(REG_HOST_IRQ_CAUSE, 32'h100);
      wr(REG_IRQ_CAUSE, 32'(1 << IRQ_HOST) | 32'(1 << IRQ_FAULT));
      rd(counter_reg(HOST_PORT, CNT_DROP_HOST_RING), status);
      check(status - chip_drops == (EN_STATISTICS ? 32'(hmodel.cnt[HOST_PORT][CNT_DROP_HOST_RING] -
                                                         model_drops) : 0),
            $sformatf("%s: CNT_DROP_HOST_RING of port 8 rose by %0d for the failed frame", what,
                      status - chip_drops));

      // Its frames are released and counted while three descriptors are free
      hmodel.rx_stopped[ring - RING_RX_TT] = 1;
      mark();
      for (int i = 0; i < frames; i++) begin
        later.push_back(ring_frame(ring, source));
        net_send(later[i]);
      end
      settle(what);
      expect_fates(later, 0, what);
      expect_reg(ring_reg(ring, RING_CONS), slot, '1, {what, ": CONS on the failed descriptor"});

      // Restarted at the failed descriptor
      hmodel.rx_stopped[ring - RING_RX_TT] = 0;
      hmodel.rx_free[ring - RING_RX_TT].push_front(WAIT_POST_BYTES);
      nk_tb_top.u_host_mem.clear_errors();
      wr(ring_reg(ring, RING_CTRL), 32'h3);
      expect_host_status(0, {what, ": running after the restart"});
      mark();
      for (int i = 0; i < 2; i++) begin
        again.push_back(ring_frame(ring, source));
        net_send(again[i]);
      end
      settle({what, ", restarted"});
      expect_fates(again, 2, {what, ", restarted"});
      expect_reg(ring_reg(ring, RING_CONS), (slot + 2) % WAIT_RING_SIZE, '1,
                 {what, ": CONS after the restart"});
    endtask

    static task run();
      bit         up;
      wait_case_t cases[$];

      host_start();
      host_configure();
      if (!EN_HOSTPORT) begin
        host_absent();
        return;
      end
      irq_hold = 1;
      poll_us  = 1.0;
      for (int r = RING_RX_TT; r <= RING_RX_BE; r++) begin
        ring_setup(r, WAIT_RING_SIZE);
        hmodel.rx_counted[r - RING_RX_TT] = 1;
      end
      // RC frames back to back on a VL with no gap lie within the model's
      // policing margin of each other, so the jitter allowance settles them
      for (int p = 0; p < 6; p++) set_vl(host_rc_in(p), rc_entry(p, NUM_PORTS'(1) << HOST_PORT, p % 8, 0, 1000));
      host_enable(up);
      if (!up) return;

      // Each receive ring with each channel held, in a drawn order
      for (int r = RING_RX_TT; r <= RING_RX_BE; r++) begin
        for (int fetch = 0; fetch < 2; fetch++) begin
          cases.push_back('{r, fetch[0], $urandom_range(1500, 3000), $urandom_range(1, 5),
                            $urandom_range(0, 5)});
        end
      end
      for (int i = cases.size() - 1; i > 0; i--) begin
        int         j = $urandom_range(0, i);
        wait_case_t swap = cases[i];
        cases[i] = cases[j];
        cases[j] = swap;
      end
      foreach (cases[i]) episode(cases[i]);

      stopped_ring($urandom_range(RING_RX_TT, RING_RX_BE), $urandom_range(0, 5), $urandom_range(1, 4));
      settle_optional();
      host_checks();
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_host_wait_test(string name, output bit found);
    found = 1;
    case (name)
      "host_ring_wait": host_ring_wait_test::run();
      default:          found = 0;
    endcase
  endtask
