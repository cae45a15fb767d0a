// ============================================================================
// nk_tb_host_tests.svh : host port tests and host driver
// ============================================================================

  // ==========================================================================
  // Host port registers and memory plan
  // ==========================================================================

  localparam logic [CSR_ADDR_W-1:0] REG_HOST_CTRL      = BLK_HOST + 24'h00;
  localparam logic [CSR_ADDR_W-1:0] REG_HOST_IRQ_CAUSE = BLK_HOST + 24'h04;
  localparam logic [CSR_ADDR_W-1:0] REG_HOST_IRQ_MASK  = BLK_HOST + 24'h08;
  localparam logic [CSR_ADDR_W-1:0] REG_HOST_STATUS    = BLK_HOST + 24'h0C;
  localparam logic [CSR_ADDR_W-1:0] HOST_RING_BLOCK    = BLK_HOST + 24'h40;
  localparam int                    HOST_RING_STRIDE   = 'h20;

  localparam logic [7:0] RING_BASE_LO = 8'h00;
  localparam logic [7:0] RING_BASE_HI = 8'h04;
  localparam logic [7:0] RING_SIZE    = 8'h08;
  localparam logic [7:0] RING_PROD    = 8'h0C;
  localparam logic [7:0] RING_CONS    = 8'h10;
  localparam logic [7:0] RING_CTRL    = 8'h14;

  localparam int NUM_HOST_RINGS = 6;
  localparam int RING_TX_TT     = 0;
  localparam int RING_TX_RC     = 1;
  localparam int RING_TX_BE     = 2;
  localparam int RING_RX_TT     = 3;
  localparam int RING_RX_RC     = 4;
  localparam int RING_RX_BE     = 5;
  localparam int MAX_RING_SIZE  = 4096;

  localparam logic [47:0] HOST_DESC_BASE  = 48'h8123_4560_0000;
  localparam logic [47:0] HOST_TX_BUFFERS = 48'h4200_0000_0000;
  localparam logic [47:0] HOST_RX_BUFFERS = 48'hC300_0000_0000;
  localparam int          HOST_SLOT_BYTES = 'h8000;
  localparam int          CANARY_BYTES    = 16;
  localparam int          HOST_VID        = 40;
  localparam int          CORE_CYCLES_PER_US = 600;

  // Worst answer to a register of nk_csr or of BLK_HOST, in core cycles
  localparam int REG_ANSWER_CYCLES = 8;

  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  // VLs of the host port plan
  function automatic int host_rc_out(int port);
    return 'h180 + port;
  endfunction

  function automatic int host_rc_in(int port);
    return 'h1C0 + port;
  endfunction

  function automatic int host_tt_in(int port);
    return 'h200 + port;
  endfunction

  function automatic int host_tt_out(int port);
    return 'h240 + port;
  endfunction

  function automatic byte unsigned canary(logic [47:0] addr);
    return 8'hC5 ^ addr[7:0] ^ addr[15:8];
  endfunction

  // ==========================================================================
  // Host driver and checks
  // ==========================================================================

  class host_bench extends bench;

    static nk_host_model hmodel;

    // Ring state as the host sees it
    static logic [47:0] ring_base[NUM_HOST_RINGS];
    static int          ring_size[NUM_HOST_RINGS];
    static int          ring_prod[NUM_HOST_RINGS];
    static int          ring_cons[NUM_HOST_RINGS];
    static logic [47:0] slot_addr[NUM_HOST_RINGS][MAX_RING_SIZE];
    static int          slot_size[NUM_HOST_RINGS][MAX_RING_SIZE];
    static bit          slot_optional[NUM_HOST_RINGS][MAX_RING_SIZE];
    static nk_frame     slot_frame[NUM_HOST_RINGS][MAX_RING_SIZE];
    static int          next_offset[NUM_HOST_RINGS];

    // Receive handling
    static bit          service_on;
    static bit          service_busy;
    static bit          irq_hold;
    static bit          rx_repost[NUM_HOST_RINGS];
    static int          rx_post_size[NUM_HOST_RINGS];
    static int unsigned rx_frames[NUM_HOST_RINGS];
    static int unsigned irq_services;
    static logic [31:0] causes_seen;
    static int unsigned polls;
    static real         poll_us = 4.0;
    static realtime     rx_first_seen;
    static realtime     rx_last_seen;
    static longint unsigned rx_line_bytes;

    // Frames whose fate an injected error leaves open
    static nk_frame     optional_frames[$];
    static int unsigned frames_built;

    // Register answer times
    static bit          answer_watch_on;
    static int unsigned answers_timed;
    static int unsigned answers_loaded;
    static int unsigned answer_worst;

    // ========================================================================
    // Start-up and plan
    // ========================================================================

    static function logic [CSR_ADDR_W-1:0] ring_reg(int ring, logic [7:0] offset);
      return HOST_RING_BLOCK + CSR_ADDR_W'(ring * HOST_RING_STRIDE) + CSR_ADDR_W'(offset);
    endfunction

    static task host_start();
      hmodel = new(EN_LEARNING, EN_HOSTPORT, EN_RC_POLICING, EN_RESIDENCE, EN_STATISTICS,
                   PORT_GMII, NUM_CELLS, DEFAULT_BE_TABLE_SETS);
      host_active = EN_HOSTPORT;
      for (int r = 0; r < NUM_HOST_RINGS; r++) begin
        ring_size[r]   = 0;
        ring_prod[r]   = 0;
        ring_cons[r]   = 0;
        rx_repost[r]   = 0;
        rx_post_size[r] = 9216;
        rx_frames[r]   = 0;
        next_offset[r] = r;
      end
      service_on   = 0;
      service_busy = 0;
      causes_seen  = 0;
      irq_hold     = 0;
      start(hmodel);
      fork
        service_loop();
      join_none
      if (!answer_watch_on) begin
        answer_watch_on = 1;
        answers_timed   = 0;
        answers_loaded  = 0;
        answer_worst    = 0;
        fork
          answer_watch();
        join_none
      end
    endtask

    static function nk_vl_entry_t tt_entry(int in_port, logic [NUM_PORTS-1:0] mask);
      nk_vl_entry_t entry = '0;
      entry.valid    = 1'b1;
      entry.cls      = CLASS_TT;
      entry.in_port  = 4'(in_port);
      entry.mask     = mask;
      entry.tt_limit = 4'd4;
      return entry;
    endfunction

    // Stations of VID 40 reach every port, the host included, and each
    // network port has an RC and a TT link in each direction with the host
    static task host_configure();
      configure_standard();
      set_vlan(HOST_VID, 9'h1FF);
      set_port(HOST_PORT, PREG_VLAN, 32'(HOST_VID));
      for (int p = 0; p < NUM_PORTS; p++) add_static(HOST_VID, station(p, 1), p);
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        set_vl(host_rc_out(p), rc_entry(HOST_PORT, NUM_PORTS'(1) << p, p % 8, 0, 0));
        set_vl(host_rc_in(p), rc_entry(p, NUM_PORTS'(1) << HOST_PORT, p % 8, 0, 0));
        set_vl(host_tt_in(p), tt_entry(p, NUM_PORTS'(1) << HOST_PORT));
        set_vl(host_tt_out(p), tt_entry(HOST_PORT, NUM_PORTS'(1) << p));
      end
    endtask

    // Returns 0 when port 8 does not come up, and the test then ends early
    static task host_enable(output bit up);
      logic [31:0] status;
      int          tries = 0;
      wr(REG_HOST_IRQ_MASK, 32'h0000_0377);
      wr(REG_IRQ_MASK, 32'(1 << IRQ_HOST));
      wr(REG_HOST_CTRL, 32'h1);
      hmodel.host_enable(1'b1, $realtime);
      do begin
        nk_tb_top.u_axil.idle_cycles(20);
        rd(REG_LINK_STATUS, status);
        tries++;
      end while (!status[HOST_PORT] && tries < 50);
      check(status[HOST_PORT], "LINK_STATUS shows the host port up once HOST_CTRL.ENABLE is set");
      up = status[HOST_PORT];
      service_on = up;

      // Frames that end within the model's link settling time after the port
      // comes up may or may not reach it, so traffic starts after it
      #(4us);
    endtask

    // ========================================================================
    // Frames
    // ========================================================================

    static function nk_frame make_frame(int in_port, logic [47:0] da, int stored, int vid = -1,
                                        int pcp = 0);
      nk_frame     frame = new();
      logic [47:0] sa = station(in_port, 2);
      frame.id      = 100000 + frames_built++;
      frame.in_port = in_port;
      frame.inject  = INJECT_NONE;
      for (int i = 0; i < 6; i++) frame.data.push_back(da[47-8*i-:8]);
      for (int i = 0; i < 6; i++) frame.data.push_back(sa[47-8*i-:8]);
      if (vid >= 0) begin
        frame.data.push_back(8'h81);
        frame.data.push_back(8'h00);
        frame.data.push_back({3'(pcp), 1'b0, 4'(vid >> 8)});
        frame.data.push_back(8'(vid));
      end
      frame.data.push_back(8'h88);
      frame.data.push_back(8'hB6);
      frame.data.push_back(8'(frame.id >> 16));
      frame.data.push_back(8'(frame.id >> 8));
      frame.data.push_back(8'(frame.id));
      while (frame.data.size() < stored) frame.data.push_back(8'($urandom));
      return frame;
    endfunction

    static function logic [47:0] vl_da(int vl);
      return {CT_MARKER, 4'h0, 12'(vl)};
    endfunction

    // A frame from a network port, sent by its PHY model
    static task net_send(nk_frame frame);
      frame.t_start = $realtime;
      send_mbx[frame.in_port].put(frame);
    endtask

    // ========================================================================
    // Transmit rings
    // ========================================================================

    static task ring_setup(int ring, int size);
      ring_base[ring] = HOST_DESC_BASE + 48'(ring) * 48'h0010_0000;
      ring_size[ring] = size;
      ring_prod[ring] = 0;
      ring_cons[ring] = 0;
      for (int i = 0; i < size; i++) begin
        slot_optional[ring][i] = 0;
        for (int w = 0; w < 8; w++) begin
          nk_tb_top.u_host_mem.poke32(ring_base[ring] + 48'(32 * i + 4 * w), 32'h0);
        end
      end
      wr(ring_reg(ring, RING_BASE_LO), ring_base[ring][31:0]);
      wr(ring_reg(ring, RING_BASE_HI), 32'(ring_base[ring][47:32]));
      wr(ring_reg(ring, RING_SIZE), 32'(size));
      wr(ring_reg(ring, RING_CTRL), 32'h1);
    endtask

    // Every buffer start from 0 to 15 within a beat comes round, and some
    // buffers start just short of a 4 KiB boundary
    static function int buffer_offset(int ring);
      int index = next_offset[ring]++;
      return (index % 16) + ((index / 16) % 3) * 4000;
    endfunction

    static task tx_room(int ring);
      logic [31:0] cons;
      int          tries = 0;
      while ((ring_prod[ring] + 1) % ring_size[ring] == ring_cons[ring] && tries < 2000) begin
        rd(ring_reg(ring, RING_CONS), cons);
        ring_cons[ring] = int'(cons);
        if ((ring_prod[ring] + 1) % ring_size[ring] == ring_cons[ring]) begin
          nk_tb_top.u_axil.idle_cycles(60);
        end
        tries++;
      end
      check(tries < 2000, $sformatf("TX ring %0d made room", ring));
    endtask

    // Writes one descriptor and its buffer, and predicts the frame
    static task tx_fill(int ring, nk_frame frame, int offset = -1);
      int          slot;
      logic [47:0] addr;
      logic [47:0] desc;
      tx_room(ring);
      slot = ring_prod[ring];
      addr = HOST_TX_BUFFERS + 48'(ring) * 48'h0100_0000 +
             48'(slot * HOST_SLOT_BYTES + (offset < 0 ? buffer_offset(ring) : offset));
      desc = ring_base[ring] + 48'(32 * slot);
      foreach (frame.data[i]) nk_tb_top.u_host_mem.poke(addr + 48'(i), frame.data[i]);
      nk_tb_top.u_host_mem.poke32(desc, addr[31:0]);
      nk_tb_top.u_host_mem.poke32(desc + 4, {16'h0, addr[47:32]});
      nk_tb_top.u_host_mem.poke32(desc + 8, 32'(frame.data.size()));
      for (int w = 3; w < 8; w++) nk_tb_top.u_host_mem.poke32(desc + 48'(4 * w), 32'h0);
      slot_addr[ring][slot] = addr;
      slot_size[ring][slot] = frame.data.size();
      frame.t_start = $realtime;
      frame.t_end   = $realtime;
      hmodel.host_sent(frame, ($realtime - time_origin) / 1ns);
      scoreboard.add(frame);
      ring_prod[ring] = (slot + 1) % ring_size[ring];
    endtask

    static task tx_kick(int ring);
      wr(ring_reg(ring, RING_PROD), 32'(ring_prod[ring]));
    endtask

    static task tx_send(int ring, nk_frame frame, int offset = -1);
      tx_fill(ring, frame, offset);
      tx_kick(ring);
    endtask

    static task wait_tx_empty(int ring, int max_us = 200);
      logic [31:0] cons;
      realtime     limit = $realtime + max_us * 1us;
      do begin
        rd(ring_reg(ring, RING_CONS), cons);
        ring_cons[ring] = int'(cons);
        if (ring_cons[ring] != ring_prod[ring]) #(1us);
      end while (ring_cons[ring] != ring_prod[ring] && $realtime < limit);
      check(ring_cons[ring] == ring_prod[ring],
            $sformatf("TX ring %0d consumed up to %0d, producer %0d", ring, ring_cons[ring],
                      ring_prod[ring]));
    endtask

    // ========================================================================
    // Receive rings
    // ========================================================================

    static task rx_post_one(int ring, int size);
      int          slot = ring_prod[ring];
      logic [47:0] addr = HOST_RX_BUFFERS + 48'(ring) * 48'h0100_0000 +
                          48'(slot * HOST_SLOT_BYTES + buffer_offset(ring));
      logic [47:0] desc = ring_base[ring] + 48'(32 * slot);
      for (logic [47:0] a = addr - CANARY_BYTES; a < addr + 48'(size + CANARY_BYTES); a++) begin
        nk_tb_top.u_host_mem.poke(a, canary(a));
      end
      nk_tb_top.u_host_mem.poke32(desc, addr[31:0]);
      nk_tb_top.u_host_mem.poke32(desc + 4, {16'h0, addr[47:32]});
      nk_tb_top.u_host_mem.poke32(desc + 8, 32'(size));
      for (int w = 3; w < 8; w++) nk_tb_top.u_host_mem.poke32(desc + 48'(4 * w), 32'h0);
      slot_addr[ring][slot] = addr;
      slot_size[ring][slot] = size;
      slot_optional[ring][slot] = 0;
      slot_frame[ring][slot]    = null;
      if (hmodel.rx_counted[ring - RING_RX_TT]) hmodel.rx_free[ring - RING_RX_TT].push_back(size);
      ring_prod[ring] = (slot + 1) % ring_size[ring];
    endtask

    static task rx_post(int ring, int count, int size);
      for (int i = 0; i < count; i++) rx_post_one(ring, size);
      wr(ring_reg(ring, RING_PROD), 32'(ring_prod[ring]));
    endtask

    // Checks one written-back descriptor against the frame it carries
    static task rx_take(int ring, int slot);
      logic [47:0]   desc = ring_base[ring] + 48'(32 * slot);
      logic [47:0]   addr = slot_addr[ring][slot];
      logic [31:0]   word2 = nk_tb_top.u_host_mem.peek32(desc + 8);
      logic [31:0]   word3 = nk_tb_top.u_host_mem.peek32(desc + 12);
      logic [31:0]   word6 = nk_tb_top.u_host_mem.peek32(desc + 24);
      logic [79:0]   stamp = {word6[15:0],
                              nk_tb_top.u_host_mem.peek32(desc + 20),
                              nk_tb_top.u_host_mem.peek32(desc + 16)};
      int            length = int'(word2[13:0]);
      nk_bytes_t     bytes;
      logic [31:0]   fcs;
      longint unsigned key;
      nk_frame       frame;
      bit            optional = slot_optional[ring][slot];
      int            spoiled = 0;

      if (!optional) begin
        check(word3[0], $sformatf("RX ring %0d descriptor %0d below CONS has DONE set", ring,
                                  slot));
      end
      if (length > slot_size[ring][slot]) begin
        check(optional, $sformatf("RX ring %0d descriptor %0d length %0d above its buffer of %0d",
                                  ring, slot, length, slot_size[ring][slot]));
        return;
      end
      for (int i = 0; i < length; i++) bytes.push_back(nk_tb_top.u_host_mem.peek(addr + 48'(i)));
      fcs = crc32(bytes);
      for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
      key = {8'(HOST_PORT), 24'(length), fcs};
      if (scoreboard.by_key.exists(key) && scoreboard.by_key[key].size() != 0) begin
        frame = scoreboard.by_key[key][0].frame;
      end
      if (optional && frame == null) return;

      // Nothing written outside the frame's own bytes
      for (logic [47:0] a = addr - CANARY_BYTES; a < addr; a++) begin
        if (nk_tb_top.u_host_mem.peek(a) != canary(a)) spoiled++;
      end
      // A frame too long for the buffer may fill it before it is dropped, so
      // on rings that see such frames only the bytes past the buffer count
      for (logic [47:0] a = addr + 48'(hmodel.rx_counted[ring - RING_RX_TT] ?
                                       slot_size[ring][slot] : length);
           a < addr + 48'(slot_size[ring][slot] + CANARY_BYTES); a++) begin
        if (nk_tb_top.u_host_mem.peek(a) != canary(a)) spoiled++;
      end
      check(spoiled == 0, $sformatf("RX ring %0d descriptor %0d: %0d bytes written outside the frame",
                                    ring, slot, spoiled));

      if (frame != null) begin
        real expected = frame.ts_local;
        real seen = real'(stamp) / 65536.0;
        check(int'(word3[11:8]) == frame.in_port,
              $sformatf("%s written back with ingress port %0d", frame.describe(), word3[11:8]));
        check(word3[27:16] == hmodel.host_vl(frame),
              $sformatf("%s written back with VL %03h, expected %03h", frame.describe(),
                        word3[27:16], hmodel.host_vl(frame)));
        check(hmodel.rx_ring(frame.cls) == ring - RING_RX_TT,
              $sformatf("%s of class %0d written to RX ring %0d", frame.describe(), frame.cls,
                        ring));
        check(hmodel.ts_record(seen, expected),
              $sformatf("%s SFD timestamp %.3f ns, model %.3f ns", frame.describe(), seen,
                        expected));
        check(word3[7:1] == 0 && word3[15:12] == 0 && word3[31:28] == 0 &&
              word2[31:14] == 0 && word6[31:16] == 0,
              $sformatf("%s descriptor reserved bits %08h %08h", frame.describe(), word2, word3));
      end
      // The rate counts the frames after the first, over the time since it
      if (rx_first_seen == 0) rx_first_seen = $realtime;
      else rx_line_bytes += length + 4 + 20;
      rx_last_seen = $realtime;
      rx_frames[ring]++;
      slot_frame[ring][slot] = frame;
      scoreboard.observe(HOST_PORT, bytes, 1'b0, $realtime, $realtime);
    endtask

    // Receive ring and descriptor whose buffer or descriptor holds an
    // address, or ring -1. A burst address is aligned to its beat, so a
    // buffer counts from the beat that holds its first byte.
    static function void rx_slot_of(logic [47:0] addr, output int ring, output int slot);
      ring = -1;
      slot = -1;
      for (int r = RING_RX_TT; r <= RING_RX_BE; r++) begin
        for (int s = 0; s < ring_size[r]; s++) begin
          logic [47:0] desc = ring_base[r] + 48'(32 * s);
          logic [47:0] first = slot_addr[r][s] & ~48'hF;
          if ((addr >= first && addr < slot_addr[r][s] + 48'(slot_size[r][s])) ||
              (addr >= desc && addr < desc + 48'd32)) begin
            ring = r;
            slot = s;
            return;
          end
        end
      end
    endfunction

    // Receive descriptors with a write offered on the AXI4 bus from the
    // start of the offer log up to an instant, each listed once as
    // ring * MAX_RING_SIZE + slot
    static function void rx_writes_offered(int from, realtime upto, ref int found[$]);
      found.delete();
      for (int i = from; i < nk_tb_top.u_host_mem.write_offers.size(); i++) begin
        int ring;
        int slot;
        bit known = 0;
        if (nk_tb_top.u_host_mem.write_offers[i].at > upto) break;
        rx_slot_of(nk_tb_top.u_host_mem.write_offers[i].addr, ring, slot);
        if (ring < 0) continue;
        foreach (found[j]) if (found[j] == ring * MAX_RING_SIZE + slot) known = 1;
        if (!known) found.push_back(ring * MAX_RING_SIZE + slot);
      end
    endfunction

    // Takes every descriptor below CONS and posts the same number again
    static task rx_service();
      for (int ring = RING_RX_TT; ring <= RING_RX_BE; ring++) begin
        logic [31:0] cons;
        int          taken = 0;
        if (ring_size[ring] == 0) continue;
        rd(ring_reg(ring, RING_CONS), cons);
        check(int'(cons) < ring_size[ring], $sformatf("RX ring %0d CONS %0d within the ring", ring,
                                                      cons));
        while (ring_cons[ring] != int'(cons) && int'(cons) < ring_size[ring]) begin
          rx_take(ring, ring_cons[ring]);
          ring_cons[ring] = (ring_cons[ring] + 1) % ring_size[ring];
          taken++;
        end
        if (rx_repost[ring] && taken != 0) rx_post(ring, taken, rx_post_size[ring]);
      end
    endtask

    // The host answers the interrupt, and polls now and then. Tests that
    // check the AXI error interrupt hold it, and the loop then only polls.
    static task service_loop();
      realtime last = 0;
      forever begin
        #(200ns);
        if (!service_on) continue;
        if ((nk_tb_top.irq && !irq_hold) || $realtime - last > poll_us * 1us) begin
          service_busy = 1;
          if (nk_tb_top.irq && !irq_hold) begin
            logic [31:0] cause;
            irq_services++;
            rd(REG_HOST_IRQ_CAUSE, cause);
            causes_seen |= cause;
            wr(REG_HOST_IRQ_CAUSE, cause & 32'h0000_0277);
            wr(REG_IRQ_CAUSE, 32'(1 << IRQ_HOST));
          end
          polls++;
          last = $realtime;
          rx_service();
          service_busy = 0;
        end
      end
    endtask

    // ========================================================================
    // Register answer times
    // ========================================================================

    static function bit answer_bounded(logic [CSR_ADDR_W-1:0] addr);
      return addr < BLK_TIME || (addr >= BLK_HOST && addr < BLK_HOST + BLK_REGS_SIZE)
          || (addr >= BLK_PORT && addr < BLK_PORT + NUM_PORTS * PORT_STRIDE);
    endfunction

    // The pins are sampled 20 ps after the falling edge, once the driver has
    // set them up for the next rising edge, so each sample is one core cycle.
    static task answer_watch();
      longint unsigned       cycle = 0;
      longint unsigned       aw_cycle;
      longint unsigned       w_cycle;
      longint unsigned       ar_cycle;
      longint unsigned       free_cycle = 0;
      bit                    aw_held = 0;
      bit                    w_held = 0;
      bit                    ar_held = 0;
      bit                    aw_loaded;
      bit                    ar_loaded;
      logic [CSR_ADDR_W-1:0] aw_addr;
      logic [CSR_ADDR_W-1:0] ar_addr;
      int                    reads_open = 0;

      forever begin
        @(negedge nk_tb_top.core_clk);
        #20ps;
        cycle++;
        if (!nk_tb_top.core_rst_n) begin
          aw_held    = 0;
          w_held     = 0;
          ar_held    = 0;
          reads_open = 0;
          free_cycle = cycle;
          continue;
        end

        // Write
        if (aw_held && w_held && nk_tb_top.axil_bvalid) begin
          longint unsigned from = aw_cycle > w_cycle ? aw_cycle : w_cycle;
          if (free_cycle > from) from = free_cycle;
          answer_timed(aw_addr, 1'b1, aw_loaded, cycle - from);
          aw_held = 0;
          w_held  = 0;
        end
        if (nk_tb_top.axil_awvalid && nk_tb_top.axil_awready) begin
          aw_held   = 1;
          aw_cycle  = cycle;
          aw_addr   = nk_tb_top.axil_awaddr;
          aw_loaded = reads_open != 0;
        end
        if (nk_tb_top.axil_wvalid && nk_tb_top.axil_wready) begin
          w_held  = 1;
          w_cycle = cycle;
        end
        if (nk_tb_top.axil_bvalid && nk_tb_top.axil_bready) free_cycle = cycle + 1;

        // Read
        if (ar_held && nk_tb_top.axil_rvalid) begin
          longint unsigned from = free_cycle > ar_cycle ? free_cycle : ar_cycle;
          answer_timed(ar_addr, 1'b0, ar_loaded, cycle - from);
          ar_held = 0;
        end
        if (nk_tb_top.axil_arvalid && nk_tb_top.axil_arready) begin
          ar_held   = 1;
          ar_cycle  = cycle;
          ar_addr   = nk_tb_top.axil_araddr;
          ar_loaded = reads_open != 0;
        end
        if (nk_tb_top.axil_rvalid && nk_tb_top.axil_rready) free_cycle = cycle + 1;

        // DMA reads in flight
        if (nk_tb_top.axi_arvalid && nk_tb_top.axi_arready) reads_open++;
        if (nk_tb_top.axi_rvalid && nk_tb_top.axi_rready && nk_tb_top.axi_rlast) reads_open--;
      end
    endtask

    static function void answer_timed(logic [CSR_ADDR_W-1:0] addr, bit write, bit loaded,
                                      longint unsigned cycles);
      if (!answer_bounded(addr)) return;
      answers_timed++;
      if (loaded) answers_loaded++;
      if (cycles > answer_worst) begin
        answer_worst = int'(cycles);
        note($sformatf("worst register answer now %0d core cycles (%s of %06h)", cycles,
                       write ? "write" : "read", addr));
      end
      if (cycles > REG_ANSWER_CYCLES) begin
        check(0, $sformatf("%s of %06h answered after %0d core cycles, bound %0d",
                           write ? "write" : "read", addr, cycles, REG_ANSWER_CYCLES));
      end
    endfunction

    // ========================================================================
    // Frames left open by injected errors
    // ========================================================================

    // A host frame whose read failed may have entered the ingress in part
    // before it is read again and sent whole
    static function void failed_tx(nk_frame frame);
      hmodel.add_uncertain(HOST_PORT, 0, NUM_CNT'(1) << CNT_RX_CODE_ERR, 0, 1);
    endfunction

    // A copy for port 8 whose write failed is lost and counted, once the
    // frame has been predicted at the end of its reception
    static task failed_rx(nk_frame frame);
      realtime limit = $realtime + 100us;
      while (!frame.predicted && $realtime < limit) #(100ns);
      check(frame.predicted && frame.mask[HOST_PORT], $sformatf("%s predicted for port 8",
                                                                frame.describe()));
      hmodel.count(HOST_PORT, CNT_DROP_HOST_RING);
      foreach (scoreboard.pending[HOST_PORT][c]) begin
        if (scoreboard.pending[HOST_PORT][c].frame == frame) begin
          scoreboard.pending[HOST_PORT][c].may   = 1;
          scoreboard.pending[HOST_PORT][c].stale = 1;
        end
      end
      optional_frames.push_back(frame);
    endtask

    // Lost copies for port 8 leave the scoreboard, and one that arrives
    // anyway is reported when it is seen
    static function void settle_optional();
      foreach (optional_frames[i]) begin
        nk_frame frame = optional_frames[i];
        check(frame.arrived_copies == 0, $sformatf("%s written to the host after its write failed",
                                                   frame.describe()));
        for (int c = scoreboard.pending[HOST_PORT].size() - 1; c >= 0; c--) begin
          if (scoreboard.pending[HOST_PORT][c].frame == frame) scoreboard.pending[HOST_PORT].delete(c);
        end
      end
      optional_frames.delete();
    endfunction

    // ========================================================================
    // Checks
    // ========================================================================

    static task expect_host_status(logic [31:0] expected, string what);
      expect_reg(REG_HOST_STATUS, expected, 32'h0000_0077, what);
    endtask

    // Every record is an AXI error of port 8, and at least one was logged
    static task expect_axi_faults(string what);
      logic [31:0] status;
      logic [31:0] info;
      int          found = 0;
      rd(REG_FAULT_STATUS, status);
      for (int i = 0; i < int'(status[4:0]); i++) begin
        rd(REG_FAULT_INFO, info);
        check(info[7:0] == FAULT_AXI_ERROR && info[11:8] == HOST_PORT && info[27:16] == 0,
              $sformatf("%s: fault record %08h is an AXI error of port 8 with VL 0", what, info));
        if (info[7:0] == FAULT_AXI_ERROR) found++;
        wr(REG_FAULT_POP, 32'h1);
      end
      check(found >= 1, $sformatf("%s: FAULT_AXI_ERROR logged (%0d records)", what, found));
    endtask

    // Receive timestamps against the model, all within one error window
    static task check_timestamps();
      if (hmodel.ts_count < 2) return;
      check(hmodel.ts_error_max - hmodel.ts_error_min <= hmodel.ts_spread_ns,
            $sformatf("receive timestamps minus model span %.3f to %.3f ns over %0d frames, %s %.2f ns",
                      hmodel.ts_error_min, hmodel.ts_error_max, hmodel.ts_count, "at most",
                      hmodel.ts_spread_ns));
      note($sformatf("receive timestamps minus model: %.3f to %.3f ns over %0d frames",
                     hmodel.ts_error_min, hmodel.ts_error_max, hmodel.ts_count));
    endtask

    static task host_checks();
      check_timestamps();
      check(nk_tb_top.u_host_mem.protocol_errors == 0,
            $sformatf("AXI4 master broke the protocol %0d times",
                      nk_tb_top.u_host_mem.protocol_errors));
      for (int r = RING_TX_TT; r <= RING_TX_BE; r++) begin
        if (ring_size[r] != 0) wait_tx_empty(r, 50);
      end
    endtask

    // With no host port built, its registers read zero, port 8 stays down
    // and the master stays idle with its response readies high
    static task host_absent();
      logic [31:0] data;
      logic [1:0]  resp;
      nk_frame     frame;

      for (int offset = 'h00; offset < 'h100; offset += 4) begin
        logic [CSR_ADDR_W-1:0] addr = BLK_HOST + CSR_ADDR_W'(offset);
        if (offset >= 'h10 && offset < 'h40) continue;
        if (offset >= 'h40 + NUM_HOST_RINGS * HOST_RING_STRIDE) continue;
        wr_resp(addr, 32'hFFFF_FFFF, resp);
        check(resp == 2'b00, $sformatf("write of BLK_HOST %06h answered %0d", addr, resp));
        rd_resp(addr, data, resp);
        check(resp == 2'b00 && data == 0,
              $sformatf("BLK_HOST %06h reads %08h (resp %0d) without a host port", addr, data,
                        resp));
      end
      nk_tb_top.u_axil.idle_cycles(100);
      expect_reg(REG_LINK_STATUS, 32'h0FF, 32'h1FF, "LINK_STATUS without a host port");
      check(nk_tb_top.axi_bready === 1'b1 && nk_tb_top.axi_rready === 1'b1,
            "BREADY and RREADY held high without a host port");
      check(nk_tb_top.axi_awvalid === 1'b0 && nk_tb_top.axi_wvalid === 1'b0 &&
            nk_tb_top.axi_arvalid === 1'b0, "AXI4 master valids low without a host port");

      // A frame for the host is pruned at port 8 as link down
      frame = make_frame(0, station(HOST_PORT, 1), 200, HOST_VID);
      net_send(frame);
      frame = make_frame(2, vl_da(host_rc_in(2)), 300);
      net_send(frame);
      wait_done();
      check(nk_tb_top.u_host_mem.requests == 0, "no AXI4 request without a host port");
    endtask

  endclass

  // ==========================================================================
  // Host tests
  // ==========================================================================

  // Transmit and receive on every ring, ring wrap, full and empty rings, and
  // every length at every buffer alignment
  class host_rings_test extends host_bench;

    static task run();
      bit          up;
      logic [31:0] data;
      int          lengths[] = '{60, 61, 62, 63, 64, 65, 79, 80, 81, 127, 128, 129, 255, 256, 1000,
                                 1514, 2047, 2048, 4095, 4096, 4097, 8000, 9211, 9212};
      host_start();
      host_configure();
      if (!EN_HOSTPORT) begin
        host_absent();
        return;
      end

      // Reset values of the block
      expect_reg(REG_HOST_CTRL, 0, '1, "HOST_CTRL after reset");
      expect_reg(REG_HOST_STATUS, 0, '1, "HOST_STATUS after reset");
      expect_reg(REG_HOST_IRQ_CAUSE, 0, '1, "HOST_IRQ_CAUSE after reset");
      for (int r = 0; r < NUM_HOST_RINGS; r++) begin
        for (int offset = 0; offset < 'h18; offset += 4) begin
          expect_reg(ring_reg(r, 8'(offset)), 0, '1, $sformatf("ring %0d register %02h after reset",
                                                               r, offset));
        end
      end
      nk_tb_top.u_axil.idle_cycles(600);
      check(nk_tb_top.u_host_mem.requests == 0, "no AXI4 request before the host port is enabled");
      nk_tb_top.u_host_mem.interleave = 1;

      for (int r = 0; r < NUM_HOST_RINGS; r++) ring_setup(r, 8);
      expect_reg(ring_reg(RING_RX_BE, RING_SIZE), 8, '1, "ring SIZE written");
      expect_reg(ring_reg(RING_RX_BE, RING_BASE_HI), ring_base[RING_RX_BE][47:32], '1,
                 "ring BASE_HI written");
      for (int r = RING_RX_TT; r <= RING_RX_BE; r++) begin
        rx_repost[r] = 1;
        rx_post(r, 7, 9216);
      end
      host_enable(up);
      if (!up) return;

      // A full TX ring is seven descriptors given in one producer write
      for (int i = 0; i < 7; i++) begin
        tx_fill(RING_TX_BE, make_frame(HOST_PORT, station(i % 6, 1), 100 + 37 * i));
      end
      tx_kick(RING_TX_BE);
      wait_tx_empty(RING_TX_BE);
      wait_done();

      // Short lengths at each of the 16 buffer alignments
      for (int a = 0; a < 16; a++) begin
        for (int length = 60; length < 60 + 12 * 7; length += 7) begin
          tx_send(RING_TX_BE, make_frame(HOST_PORT, station(a % 6, 1), length), a + 16 * length);
        end
        wait_done();
      end

      // Every length from the BE ring at rotating alignments, and RC frames
      // and TT frames (pruned, no schedule runs) from the other two
      foreach (lengths[i]) begin
        for (int a = 0; a < 4; a++) begin
          int port = (i + a) % 6;
          tx_send(RING_TX_BE, make_frame(HOST_PORT, station(port, 1), lengths[i]));
        end
        tx_send(RING_TX_RC, make_frame(HOST_PORT, vl_da(host_rc_out(i % 6)), lengths[i]));
        tx_send(RING_TX_TT, make_frame(HOST_PORT, vl_da(host_tt_out(i % 6)), lengths[i]));
        if (i % 6 == 5) wait_done();
      end
      wait_done();

      // With the port off, six frames wait on each TX ring, BE given first.
      // Once enabled, the TT ring is served first, then RC, then BE.
      wr(REG_HOST_CTRL, 32'h0);
      hmodel.host_enable(1'b0, $realtime);
      nk_tb_top.u_axil.idle_cycles(200);
      for (int r = RING_TX_BE; r >= RING_TX_TT; r--) begin
        for (int k = 0; k < 6; k++) begin
          tx_fill(r, make_frame(HOST_PORT, r == RING_TX_BE ? station(k, 1) :
                                r == RING_TX_RC ? vl_da(host_rc_out(k)) : vl_da(host_tt_out(k)),
                                1200 + k));
        end
        tx_kick(r);
      end
      nk_tb_top.u_host_mem.read_log.delete();
      host_enable(up);
      if (!up) return;
      wait_done();
      check_ring_order();

      // Receive on the three rings in rounds of six, so each ring wraps
      for (int round = 0; round < 5; round++) begin
        for (int k = 0; k < 6; k++) begin
          int port = (round + k) % NUM_NET_PORTS;
          int stored = lengths[(round * 6 + k) % lengths.size()];
          if (PORT_GMII[port] && stored > 2000) stored = 200 + k;
          net_send(make_frame(port, station(HOST_PORT, 1), stored, HOST_VID, k));
          net_send(make_frame(port, vl_da(host_rc_in(port)), stored < 9212 ? stored + 1 : 60));
          net_send(make_frame(port, vl_da(host_tt_in(port)), stored));
        end
        wait_done();
      end

      // Empty rings stay empty: nothing more is read or sent
      nk_tb_top.u_axil.idle_cycles(3000);
      for (int r = 0; r < 3; r++) begin
        expect_reg(ring_reg(r, RING_CONS), ring_prod[r], '1, $sformatf("TX ring %0d CONS", r));
      end
      // Descriptor lengths outside 60 to 9,212 are skipped and logged
      tx_send(RING_TX_BE, make_frame(HOST_PORT, station(1, 1), 59));
      tx_send(RING_TX_BE, make_frame(HOST_PORT, station(2, 1), 9213));
      tx_send(RING_TX_BE, make_frame(HOST_PORT, station(3, 1), 60));
      hmodel.add_fault(FAULT_HOST_LEN, HOST_PORT, 0);
      hmodel.add_fault(FAULT_HOST_LEN, HOST_PORT, 0);
      wait_done();

      // Host RC frames are policed on their time of entry
      set_vl(host_rc_out(0), rc_entry(HOST_PORT, NUM_PORTS'(1), 0, 20000, 0));
      tx_send(RING_TX_RC, make_frame(HOST_PORT, vl_da(host_rc_out(0)), 500));
      #(5us);
      tx_send(RING_TX_RC, make_frame(HOST_PORT, vl_da(host_rc_out(0)), 501));
      #(25us);
      tx_send(RING_TX_RC, make_frame(HOST_PORT, vl_da(host_rc_out(0)), 502));
      wait_done();

      expect_host_status(0, "no ring stopped");
      check(irq_services > 0, $sformatf("receive interrupts served: %0d", irq_services));
      check(causes_seen[9:0] == 10'h277, $sformatf("HOST_IRQ_CAUSE bits seen %03h, expected 277",
                                                    causes_seen));
      check(rx_frames[RING_RX_TT] == 30 && rx_frames[RING_RX_RC] == 30 && rx_frames[RING_RX_BE] == 30,
            $sformatf("frames on RX rings %0d %0d %0d, expected 30 each", rx_frames[RING_RX_TT],
                      rx_frames[RING_RX_RC], rx_frames[RING_RX_BE]));
      host_checks();
    endtask

    // Mean position of each TX ring among the frame reads since the log was
    // cleared, so a read that overtakes by prefetch does not decide alone
    static task check_ring_order();
      real sum[3] = '{0.0, 0.0, 0.0};
      int  count[3] = '{0, 0, 0};
      int  first = -1;
      int  position = 0;
      foreach (nk_tb_top.u_host_mem.read_log[i]) begin
        logic [47:0] addr = nk_tb_top.u_host_mem.read_log[i];
        for (int r = 0; r < 3; r++) begin
          logic [47:0] base = HOST_TX_BUFFERS + 48'(r) * 48'h0100_0000;
          if (addr >= base && addr < base + 48'h0100_0000 &&
              (addr - base) % HOST_SLOT_BYTES < 16 + 3 * 4000) begin
            if (first < 0) first = r;
            sum[r] += position;
            count[r]++;
            position++;
            break;
          end
        end
      end
      check(first == RING_TX_TT, $sformatf("first frame read from TX ring %0d, expected TT", first));
      check(count[0] != 0 && count[1] != 0 && count[2] != 0 &&
            sum[0] / count[0] < sum[1] / count[1] && sum[1] / count[1] < sum[2] / count[2],
            $sformatf("TX rings served in the order TT, RC, BE (mean positions %.1f %.1f %.1f)",
                      count[0] ? sum[0] / count[0] : -1.0, count[1] ? sum[1] / count[1] : -1.0,
                      count[2] ? sum[2] / count[2] : -1.0));
    endtask

  endclass

  // Receive rings with no descriptor, with too few, and with buffers too small
  class host_rx_drop_test extends host_bench;

    static task run();
      bit          up;
      host_start();
      host_configure();
      if (!EN_HOSTPORT) begin
        host_absent();
        return;
      end
      for (int r = 0; r < NUM_HOST_RINGS; r++) ring_setup(r, 16);
      for (int c = 0; c < 3; c++) hmodel.rx_counted[c] = 1;
      host_enable(up);
      if (!up) return;

      // Starved BE ring: every frame for the host is dropped
      for (int i = 0; i < 6; i++) net_send(make_frame(1, station(HOST_PORT, 1), 300 + i, HOST_VID));
      wait_done();

      // Three RC descriptors for six frames of one stream
      rx_post(RING_RX_RC, 3, 2000);
      for (int i = 0; i < 6; i++) net_send(make_frame(3, vl_da(host_rc_in(3)), 500 + i));
      wait_done();

      // Buffers too small keep their descriptor for the next frame, and a
      // frame exactly the buffer size fits
      rx_post(RING_RX_TT, 2, 200);
      net_send(make_frame(4, vl_da(host_tt_in(4)), 201));
      net_send(make_frame(4, vl_da(host_tt_in(4)), 200));
      net_send(make_frame(4, vl_da(host_tt_in(4)), 1200));
      net_send(make_frame(4, vl_da(host_tt_in(4)), 64));
      net_send(make_frame(4, vl_da(host_tt_in(4)), 64));
      wait_done();

      check(hmodel.rx_ring_drops[0] == 3 && hmodel.rx_ring_drops[1] == 3 &&
            hmodel.rx_ring_drops[2] == 6, "model drops 3 TT, 3 RC and 6 BE copies at port 8");
      expect_reg(BLK_PORT + 24'(HOST_PORT * PORT_STRIDE + PORT_STATS_OFFSET + 4 * CNT_DROP_HOST_RING),
                 EN_STATISTICS ? 12 : 0, '1, "CNT_DROP_HOST_RING of port 8");
      expect_host_status(0, "starved rings are not stopped");
      host_checks();
    endtask

  endclass

  // A receive ring stopped by an AXI error and a starved one while the
  // network runs RC and BE at full load: no loss elsewhere, no class held
  class host_ring_stop_test extends host_bench;

    static task run();
      bit          up;
      nk_frame     first;
      logic [31:0] data;
      int          quota_rc = 600;

      host_start();
      host_configure();
      if (!EN_HOSTPORT) begin
        host_absent();
        return;
      end
      irq_hold = 1;
      poll_us  = 1.0;
      for (int r = 0; r < NUM_HOST_RINGS; r++) ring_setup(r, 64);
      rx_repost[RING_RX_RC] = 1;
      rx_post(RING_RX_RC, 32, 9216);
      rx_post(RING_RX_TT, 8, 9216);
      rx_repost[RING_RX_TT] = 1;

      // The first RC buffer answers every write with SLVERR
      nk_tb_top.u_host_mem.add_error(slot_addr[RING_RX_RC][0], slot_addr[RING_RX_RC][0] + 15,
                                     AXI_SLVERR, 1'b0, 1'b1);
      slot_optional[RING_RX_RC][0] = 1;
      host_enable(up);
      if (!up) return;
      first = make_frame(2, vl_da(host_rc_in(2)), 400);
      net_send(first);
      failed_rx(first);
      #(10us);
      expect_host_status(32'h0000_0020, "RX RC ring stopped by the write error");
      expect_reg(ring_reg(RING_RX_RC, RING_CTRL), 32'h3, '1, "RX RC ring STOPPED");
      expect_reg(REG_HOST_IRQ_CAUSE, 32'h100, 32'h100, "HOST_IRQ_CAUSE AXI error");
      expect_reg(REG_IRQ_CAUSE, 32'(1 << IRQ_HOST), 32'(1 << IRQ_HOST), "IRQ_CAUSE.HOST");
      check(nk_tb_top.irq == 1'b1, "o_irq high for the AXI error");
      expect_axi_faults("stopped RC ring");
      wr(REG_HOST_IRQ_CAUSE, 32'h100);
      wr(REG_IRQ_CAUSE, 32'(1 << IRQ_HOST) | 32'(1 << IRQ_FAULT));
      nk_tb_top.u_axil.idle_cycles(8);
      check(nk_tb_top.irq == 1'b0, "o_irq low after the causes are cleared");

      // Many more RC copies for the host than the RC quota holds, with RC
      // and BE between network ports at the same time
      hmodel.rx_stopped[1] = 1;
      hmodel.rx_counted[2] = 1;
      set_quota(QCLASS_RC, quota_rc);
      for (int i = 0; i < 80; i++) begin
        for (int p = 0; p < 6; p++) begin
          nk_frame frame;
          if (p == 0 || p == 2) net_send(make_frame(p, vl_da(host_rc_in(p)), 1514));
          frame = make_frame(p, vl_da(rc_vl(p)), 1000 + i);
          net_send(frame);
          frame = make_frame(p, station(partner(p), 1), 600, HOST_VID, 1);
          net_send(frame);
          if (i % 10 == 0) net_send(make_frame(p, station(HOST_PORT, 1), 800, HOST_VID, 2));
          if (i % 20 == 0) net_send(make_frame(p, vl_da(host_tt_in(p)), 256));
        end
      end
      wait_done(600);
      check(rx_frames[RING_RX_TT] == 24, $sformatf("TT ring took %0d frames, expected 24",
                                                   rx_frames[RING_RX_TT]));
      expect_reg(REG_USED_RC, 0, '1, "USED_RC back to zero");
      expect_reg(REG_USED_BE, 0, '1, "USED_BE back to zero");
      expect_reg(REG_FREE_CELLS, NUM_CELLS, '1, "FREE_CELLS back to the whole buffer");

      // Restarted, the ring takes RC frames again
      nk_tb_top.u_host_mem.clear_errors();
      set_quota(QCLASS_RC, NUM_CELLS / 4);
      hmodel.rx_stopped[1] = 0;
      wr(ring_reg(RING_RX_RC, RING_CTRL), 32'h3);
      expect_host_status(0, "RX RC ring running after the restart");
      for (int i = 0; i < 8; i++) net_send(make_frame(5, vl_da(host_rc_in(5)), 300 + i));
      wait_done();
      check(rx_frames[RING_RX_RC] >= 8, $sformatf("RC ring took %0d frames after the restart",
                                                  rx_frames[RING_RX_RC]));
      settle_optional();
      host_checks();
    endtask

  endclass

  // Each AXI error: read and write, SLVERR and DECERR, each stopping its own
  // ring only, logged, raising the interrupt, and restarted by the host
  class host_axi_error_test extends host_bench;

    static task wait_arrived(nk_frame frame, int max_us);
      realtime limit = $realtime + max_us * 1us;
      while (!(frame.predicted && frame.arrived_copies == $countones(frame.mask)) &&
             $realtime < limit) begin
        #(1us);
      end
      check(frame.predicted && frame.arrived_copies == $countones(frame.mask),
            $sformatf("%s arrived while another ring was stopped", frame.describe()));
    endtask

    static task error_case(string name, int ring, logic [47:0] base, logic [1:0] resp,
                           bit on_read, nk_frame frame, bit tx);
      logic [31:0] status;
      nk_frame     other_tx;
      nk_frame     other_rx;
      nk_tb_top.u_host_mem.add_error(base, base + 15, resp, on_read, !on_read);
      if (tx) begin
        tx_send(ring, frame);
        failed_tx(frame);
      end else begin
        net_send(frame);
        failed_rx(frame);
      end
      #(8us);
      expect_host_status(32'(1) << ((ring < 3) ? ring : ring + 1), {name, ": only its ring stopped"});
      expect_reg(ring_reg(ring, RING_CTRL), 32'h3, '1, {name, ": RING_CTRL.STOPPED"});
      expect_reg(REG_HOST_IRQ_CAUSE, 32'h100, 32'h100, {name, ": HOST_IRQ_CAUSE AXI error"});
      check(nk_tb_top.irq == 1'b1, {name, ": o_irq high"});
      expect_axi_faults(name);

      // Other rings keep working while this one is stopped
      other_tx = make_frame(HOST_PORT, ring == RING_TX_BE ? vl_da(host_rc_out(1)) : station(1, 1),
                            333);
      other_rx = make_frame(6, ring == RING_RX_BE ? vl_da(host_rc_in(6)) : station(HOST_PORT, 1),
                            444, ring == RING_RX_BE ? -1 : HOST_VID);
      tx_send(ring == RING_TX_BE ? RING_TX_RC : RING_TX_BE, other_tx);
      net_send(other_rx);
      wait_arrived(other_tx, 60);
      wait_arrived(other_rx, 60);

      nk_tb_top.u_host_mem.clear_errors();
      wr(REG_HOST_IRQ_CAUSE, 32'h100);
      wr(REG_IRQ_CAUSE, 32'(1 << IRQ_HOST) | 32'(1 << IRQ_FAULT));
      wr(ring_reg(ring, RING_CTRL), 32'h3);
      expect_host_status(0, {name, ": restarted"});
    endtask

    static task run();
      bit          up;
      nk_frame frame;
      host_start();
      host_configure();
      if (!EN_HOSTPORT) begin
        host_absent();
        return;
      end
      irq_hold = 1;
      poll_us  = 1.0;
      for (int r = 0; r < NUM_HOST_RINGS; r++) ring_setup(r, 16);
      for (int r = RING_RX_TT; r <= RING_RX_BE; r++) begin
        rx_repost[r] = 1;
        rx_post(r, 8, 9216);
      end
      host_enable(up);
      if (!up) return;

      // Frame data read answered SLVERR on the BE TX ring
      frame = make_frame(HOST_PORT, station(0, 1), 1400);
      next_offset[RING_TX_BE] = 0;
      error_case("TX data read SLVERR", RING_TX_BE,
                 HOST_TX_BUFFERS + 48'(RING_TX_BE) * 48'h0100_0000 +
                 48'(ring_prod[RING_TX_BE] * HOST_SLOT_BYTES + 512), AXI_SLVERR, 1'b1, frame, 1);
      tx_send(RING_TX_BE, make_frame(HOST_PORT, station(2, 1), 700));

      // Descriptor read answered DECERR on the RC TX ring
      frame = make_frame(HOST_PORT, vl_da(host_rc_out(3)), 900);
      error_case("TX descriptor read DECERR", RING_TX_RC,
                 ring_base[RING_TX_RC] + 48'(32 * ring_prod[RING_TX_RC]), AXI_DECERR, 1'b1, frame, 1);
      tx_send(RING_TX_RC, make_frame(HOST_PORT, vl_da(host_rc_out(4)), 901));

      // Frame data write answered DECERR on the BE RX ring
      slot_optional[RING_RX_BE][ring_cons[RING_RX_BE]] = 1;
      frame = make_frame(3, station(HOST_PORT, 1), 1500, HOST_VID);
      error_case("RX data write DECERR", RING_RX_BE,
                 slot_addr[RING_RX_BE][ring_cons[RING_RX_BE]] + 1024, AXI_DECERR, 1'b0, frame, 0);
      net_send(make_frame(3, station(HOST_PORT, 1), 1501, HOST_VID));

      // Descriptor write-back answered SLVERR on the TT RX ring
      slot_optional[RING_RX_TT][ring_cons[RING_RX_TT]] = 1;
      frame = make_frame(5, vl_da(host_tt_in(5)), 600);
      error_case("RX descriptor write SLVERR", RING_RX_TT,
                 ring_base[RING_RX_TT] + 48'(32 * ring_cons[RING_RX_TT]), AXI_SLVERR, 1'b0, frame, 0);
      net_send(make_frame(5, vl_da(host_tt_in(5)), 601));

      wait_done();
      settle_optional();
      host_checks();
      check(nk_tb_top.u_host_mem.error_responses >= 4,
            $sformatf("%0d error responses given", nk_tb_top.u_host_mem.error_responses));
    endtask

  endclass

  // Core reset in the middle of DMA both ways, the first access after it,
  // and no AXI request until the host port is enabled again
  class host_reset_test extends host_bench;

    static task run();
      bit          up;
      logic [31:0] data;
      logic [1:0]  resp;
      realtime     limit;

      host_start();
      host_configure();
      if (!EN_HOSTPORT) begin
        host_absent();
        return;
      end
      for (int r = 0; r < NUM_HOST_RINGS; r++) ring_setup(r, 64);
      for (int r = RING_RX_TT; r <= RING_RX_BE; r++) begin
        rx_repost[r] = 1;
        rx_post(r, 32, 9216);
      end
      nk_tb_top.u_host_mem.read_latency = 150;
      host_enable(up);
      if (!up) return;

      // Long frames both ways, then the reset while reads and writes are open
      for (int i = 0; i < 20; i++) begin
        tx_send(RING_TX_BE, make_frame(HOST_PORT, station(i % 6, 1), 9000));
        net_send(make_frame(i % 6, station(HOST_PORT, 1), 9000, HOST_VID));
      end
      limit = $realtime + 100us;
      while (!(nk_tb_top.u_host_mem.outstanding_reads != 0 &&
               nk_tb_top.u_host_mem.outstanding_writes != 0) && $realtime < limit) begin
        @(posedge nk_tb_top.core_clk);
      end
      check(nk_tb_top.u_host_mem.outstanding_reads != 0 &&
            nk_tb_top.u_host_mem.outstanding_writes != 0, "reset falls with reads and writes open");

      service_on = 0;
      while (service_busy) #(100ns);
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        void'(flush_port(p));
        tx_lossy[p]      = 1'b1;
        abort_allowed[p] = 1'b1;
      end
      scoreboard.core_reset();
      core_in_reset = 1'b1;
      // The reset outlasts a 9,000-byte frame, so no frame that started
      // before it ends after it
      @(negedge nk_tb_top.core_clk);
      nk_tb_top.core_rst_n = 1'b0;
      #(12us);
      @(negedge nk_tb_top.core_clk);
      nk_tb_top.core_rst_n = 1'b1;
      time_origin = $realtime + nk_tb_top.CORE_PERIOD_NS * (0.5 + CORE_RESET_CYCLES) * 1ns;
      hmodel.reset();
      hmodel.host_enable(1'b0, $realtime);
      core_in_reset = 1'b0;

      // Host block read from the first cycle after the reset
      nk_tb_top.u_axil.read_first(REG_HOST_CTRL, data, resp);
      check(resp == 2'b00 && data == 0 && nk_tb_top.u_axil.address_wait == CORE_RESET_CYCLES,
            $sformatf("HOST_CTRL read in the first cycle after reset: %08h resp %0d, waited %0d",
                      data, resp, nk_tb_top.u_axil.address_wait));
      wait_init_done();
      for (int p = 0; p < NUM_NET_PORTS; p++) tx_lossy[p] = 1'b0;
      expect_reg(ring_reg(RING_TX_BE, RING_PROD), 0, '1, "TX BE PROD after reset");
      expect_reg(ring_reg(RING_TX_BE, RING_CONS), 0, '1, "TX BE CONS after reset");
      expect_reg(REG_HOST_STATUS, 0, '1, "HOST_STATUS after reset");

      // Rings set up and given work, but nothing is read before HOST_CTRL
      host_configure();
      for (int r = 0; r < NUM_HOST_RINGS; r++) ring_setup(r, 64);
      for (int r = RING_RX_TT; r <= RING_RX_BE; r++) rx_post(r, 32, 9216);
      for (int i = 0; i < 4; i++) tx_fill(RING_TX_RC, make_frame(HOST_PORT, vl_da(host_rc_out(i)), 1000 + i));
      tx_kick(RING_TX_RC);
      #(10us);
      check(nk_tb_top.u_host_mem.requests_since_reset == 0,
            $sformatf("%0d AXI4 requests after reset before HOST_CTRL.ENABLE",
                      nk_tb_top.u_host_mem.requests_since_reset));
      host_enable(up);
      if (!up) return;
      for (int i = 0; i < 10; i++) begin
        tx_send(RING_TX_BE, make_frame(HOST_PORT, station(i % 6, 1), 1500 + i));
        net_send(make_frame(i % 6, station(HOST_PORT, 1), 1500 + i, HOST_VID));
        net_send(make_frame(i % 6, vl_da(host_rc_in(i % 6)), 700 + i));
      end
      wait_done();
      check(nk_tb_top.u_host_mem.requests_since_reset > 0, "host port works after the reset");
      host_checks();
    endtask

  endclass

  // 1,518-byte frames both ways at once with 500 ns read latency
  class host_throughput_test extends host_bench;

    static task run();
      bit          up;
      int          fd;
      int          frames = 160;
      real         tx_gbps;
      real         rx_gbps;
      realtime     tx_first = -1;
      realtime     tx_last = 0;
      longint unsigned tx_bytes = 0;

      host_start();
      host_configure();
      if (!EN_HOSTPORT) begin
        host_absent();
        return;
      end
      nk_tb_top.u_host_mem.read_latency  = 300;
      nk_tb_top.u_host_mem.write_latency = 120;
      poll_us = 1.0;
      for (int r = 0; r < NUM_HOST_RINGS; r++) ring_setup(r, 512);
      rx_repost[RING_RX_BE] = 1;
      rx_post_size[RING_RX_BE] = 1536;
      rx_post(RING_RX_BE, 511, 1536);
      host_enable(up);
      if (!up) return;

      // Host to ports 0 and 2, ports 1 and 3 to the host, each offered at
      // their line rate, so the host port is the narrow point both ways
      fork
        for (int i = 0; i < 2 * frames; i++) begin
          tx_send(RING_TX_BE, make_frame(HOST_PORT, station((i % 2) * 2, 1), 1514));
        end
        for (int i = 0; i < frames; i++) begin
          net_send(make_frame(1, station(HOST_PORT, 1), 1514, HOST_VID));
          net_send(make_frame(3, station(HOST_PORT, 1), 1514, HOST_VID));
        end
      join
      wait_done(800);

      for (int p = 0; p < 4; p += 2) begin
        if (scoreboard.received[p] == 0) continue;
        if (tx_first < 0 || scoreboard.first_start[p] < tx_first) tx_first = scoreboard.first_start[p];
        if (scoreboard.last_end[p] > tx_last) tx_last = scoreboard.last_end[p];
        tx_bytes += scoreboard.wire_bytes[p] + 20 * scoreboard.received[p];
      end
      tx_gbps = real'(tx_bytes) * 8.0 / ((tx_last - tx_first) / 1ns);
      rx_gbps = real'(rx_line_bytes) * 8.0 / ((rx_last_seen - rx_first_seen) / 1ns);
      fd = $fopen({out_folder, "/results.txt"}, "w");
      $fwrite(fd, "direction  frames  bytes  gbps  read_latency_ns  max_reads  max_writes\n");
      $fwrite(fd, "host_to_net  %0d  1518  %.3f  %.0f  %0d  %0d\n",
              scoreboard.received[0] + scoreboard.received[2], tx_gbps, 300.0 * 1000.0 / 600.0,
              nk_tb_top.u_host_mem.max_outstanding_reads, nk_tb_top.u_host_mem.max_outstanding_writes);
      $fwrite(fd, "net_to_host  %0d  1518  %.3f  %.0f  %0d  %0d\n", rx_frames[RING_RX_BE], rx_gbps,
              300.0 * 1000.0 / 600.0, nk_tb_top.u_host_mem.max_outstanding_reads,
              nk_tb_top.u_host_mem.max_outstanding_writes);
      $fwrite(fd, "gbps counts each frame with its preamble, SFD and a 12-byte gap, as on a wire.\n");
      $fwrite(fd, "register answers  %0d timed, %0d with DMA reads open, worst %0d core cycles, bound %0d\n",
              answers_timed, answers_loaded, answer_worst, REG_ANSWER_CYCLES);
      $fclose(fd);
      check(tx_gbps >= 10.0, $sformatf("host to network %.3f Gb/s with 500 ns reads", tx_gbps));
      check(rx_gbps >= 10.0, $sformatf("network to host %.3f Gb/s with 500 ns reads", rx_gbps));

      // PROD writes and CONS reads meet the transmit DMA at full rate
      check(answers_loaded >= 200, $sformatf("%0d register accesses timed with DMA reads open",
                                             answers_loaded));
      check(answer_worst <= REG_ANSWER_CYCLES,
            $sformatf("worst register answer %0d core cycles under host load, bound %0d",
                      answer_worst, REG_ANSWER_CYCLES));
      host_checks();
    endtask

  endclass

  // Host TT frames leave port 0 at their window start plus the fixed latency
  class host_tt_test extends host_bench;

    localparam int CYCLE_NS  = 20000;
    localparam int OFFSET_NS = 5000;
    localparam int LENGTH_NS = 3000;
    localparam int FRAMES    = 12;

    static task run();
      bit          up;
      logic [31:0]     low;
      logic [31:0]     high;
      longint unsigned start_ns;
      real             lateness[$];
      real             earliest;
      real             latest;
      nk_frame         sent[$];
      logic [CSR_ADDR_W-1:0] sched = BLK_SCHED;

      host_start();
      host_configure();
      if (!EN_HOSTPORT) begin
        host_absent();
        return;
      end
      for (int r = 0; r < NUM_HOST_RINGS; r++) ring_setup(r, 16);
      host_enable(up);
      if (!up) return;

      // One window per cycle on port 0, dispatch without synchronization
      // Bank 1 is written while bank 0 is active, then swapped in at once
      // because the schedule is stopped
      wr(TBL_SCHED + 24'h1_0000, OFFSET_NS);
      wr(TBL_SCHED + 24'h1_0004, LENGTH_NS);
      wr(TBL_SCHED + 24'h1_0008, 32'(host_tt_out(0)));
      wr(TBL_SCHED + 24'h1_000C, 32'h0);
      wr(sched + 24'h18, CYCLE_NS);
      wr(sched + 24'h20, 32'd1);
      wr(sched + 24'h04, 32'h1);
      expect_reg(sched + 24'h08, 32'h1, 32'h3, "bank 1 active, no swap pending");
      wr(REG_CTRL, 32'h1);
      rd(REG_TIME_NS_LO, low);
      rd(REG_TIME_NS_HI, high);
      start_ns = {high, low} + 20000;
      wr(sched + 24'h0C, start_ns[31:0]);
      wr(sched + 24'h10, start_ns[63:32]);
      wr(sched + 24'h00, 32'h1);

      // One frame per cycle, posted well ahead of its window
      fork
        watch_port0();
      join_none
      for (int k = 1; k <= FRAMES; k++) begin
        real     window = real'(start_ns) + real'(k * CYCLE_NS + OFFSET_NS);
        realtime post_at = time_origin + (window - 12000.0) * 1ns;
        nk_frame frame = make_frame(HOST_PORT, vl_da(host_tt_out(0)), 200 + k);
        if (post_at > $realtime) #(post_at - $realtime);
        tx_send(RING_TX_TT, frame);
        if (frame.mask[0] == 0 && hmodel.cnt[0][CNT_DROP_TT_STOP] != 0) begin
          hmodel.cnt[0][CNT_DROP_TT_STOP]--;
          hmodel.cnt[HOST_PORT][CNT_DROP_NO_DEST]--;
          frame.dropped = 0;
          frame.mask    = NUM_PORTS'(1);
          scoreboard.add(frame);
        end
        sent.push_back(frame);
      end
      wait_done();

      // First word on the pins against the window start
      earliest = 1.0e9;
      latest   = -1.0e9;
      check(starts.size() == sent.size(), $sformatf("port 0 started %0d frames, %0d posted",
                                                    starts.size(), sent.size()));
      foreach (starts[k]) begin
        real window = real'(start_ns) + real'((k + 1) * CYCLE_NS + OFFSET_NS);
        real late = starts[k] - window;
        check(late > 25.6 && late < 150.0,
              $sformatf("TT frame %0d first word %.1f ns after its window start", k + 1, late));
        if (late < earliest) earliest = late;
        if (late > latest) latest = late;
      end
      check(latest - earliest <= 8.07,
            $sformatf("TT launch spread %.2f ns over %0d frames, at most 8.07 ns", latest - earliest,
                      starts.size()));
      wr(sched + 24'h00, 32'h0);
      wr(REG_CTRL, 32'h0);
      host_checks();
    endtask

    // Local time of each first word that port 0 puts on its pins
    static real starts[$];

    static task watch_port0();
      forever begin
        wait (nk_tb_top.g_phy[0].g_xgmii.u_phy.tx_active == 1'b1);
        starts.push_back((nk_tb_top.g_phy[0].g_xgmii.u_phy.tx_start - time_origin) / 1ns);
        wait (nk_tb_top.g_phy[0].g_xgmii.u_phy.tx_active == 1'b0);
      end
    endtask

  endclass
