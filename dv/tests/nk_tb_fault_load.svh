// ============================================================================
// nk_tb_fault_load.svh : link fault under load and register waits after reset
// ============================================================================

  // ==========================================================================
  // Local fault in the middle of traffic
  // ==========================================================================

  // Port 2 sends and receives at line rate, and multicast RC from port 0
  // reaches it and port 4, when its PHY starts sending local fault sets in
  // the middle of a frame the chip is sending there. The chip cuts that
  // frame, sends remote fault while the fault lasts, and loses nothing on
  // the other ports. Frames waiting in the PHY of port 2 reach the chip once
  // the fault ends.
  class link_fault_load_test extends order_bench;

    localparam int          PORT          = 2;
    localparam logic [63:0] ERROR_COLUMN  = {8{8'hFE}};
    localparam logic [63:0] REMOTE_COLUMN = {2{8'h02, 8'h00, 8'h00, 8'h9C}};

    static bit watching;
    static int cut_frames;
    static int cut_good;

    // Transmit columns of the port while the fault lasts. A frame that ends
    // without /T/ was cut, and its last column must be /E/ in every lane,
    // followed at once by the remote fault column.
    static task watch_cut();
      bit in_frame = nk_tb_top.g_phy[PORT].g_xgmii.u_phy.tx_active;
      bit cut_seen = 0;
      cut_frames = 0;
      cut_good   = 0;
      while (watching) begin
        logic [63:0] txd;
        logic [7:0]  txc;
        @(negedge nk_tb_top.tx_clk[PORT]);
        txd = nk_tb_top.xgmii_txd[PORT];
        txc = nk_tb_top.xgmii_txc[PORT];
        if (cut_seen) begin
          cut_seen = 0;
          if (txd == REMOTE_COLUMN && txc == 8'h11) begin
            cut_good++;
          end else begin
            check(0, $sformatf("column after the cut %016h (control %02h), expected remote fault",
                               txd, txc));
          end
        end
        for (int lane = 0; lane < 8; lane++) begin
          logic [7:0] value = txd[8*lane+:8];
          if (!in_frame) begin
            in_frame = txc[lane] && value == 8'hFB;
          end else if (txc[lane]) begin
            in_frame = 0;
            if (value != 8'hFD) begin
              cut_frames++;
              cut_seen = 1;
              check(txd == ERROR_COLUMN && txc == 8'hFF,
                    $sformatf("port %0d frame cut by the fault at column %016h (control %02h), expected /E/ in every lane",
                              PORT, txd, txc));
              break;
            end
          end
        end
      end
    endtask

    static task run();
      realtime     limit;
      int unsigned remote_before;
      int unsigned local_before;
      logic [31:0] status;

      start();
      configure_standard();
      set_vl(rc_vl(0), rc_entry(0, (NUM_PORTS'(1) << PORT) | (NUM_PORTS'(1) << 4), 0, 0, 0));
      for (int i = 0; i < 300; i++) begin
        put(order_frame(0, critical(rc_vl(0)), $urandom_range(64, 1518), -1));
        put(order_frame(3, station(PORT, 1), $urandom_range(64, 1518), VID_ALL,
                        $urandom_range(0, 7)));
        put(order_frame(PORT, station(3, 1), $urandom_range(64, 1518), VID_ALL,
                        $urandom_range(0, 7)));
        put(order_frame(5, station(4, 1), $urandom_range(64, 700), VID_ALL, 0));
      end

      // The fault starts while the chip has a frame well under way on port 2
      #(30us);
      limit = $realtime + 100us;
      while (!(nk_tb_top.g_phy[PORT].g_xgmii.u_phy.tx_active &&
               nk_tb_top.g_phy[PORT].g_xgmii.u_phy.tx_bytes.size() > 60 &&
               nk_tb_top.g_phy[PORT].g_xgmii.u_phy.tx_bytes.size() < 200) &&
             $realtime < limit) begin
        #(1ns);
      end
      check($realtime < limit, "port 2 had a frame on the wire when the fault began");
      abort_allowed[PORT] = 1'b1;
      tx_lossy[PORT]      = 1'b1;
      watching            = 1'b1;
      fork
        watch_cut();
      join_none
      remote_before       = remote_seen[PORT];
      local_before        = local_seen[PORT];
      fault_code[PORT]    = SEQ_LOCAL_FAULT;
      fault_sets[PORT]    = -1;
      ref_model.set_link(PORT, 1'b0, $realtime);
      scoreboard.link_down(PORT);
      wait_link(9'h0FF & ~(9'h001 << PORT));
      #(20us);
      check(remote_seen[PORT] - remote_before > 1000 && local_seen[PORT] == local_before,
            $sformatf("port %0d sent %0d remote and %0d local fault sets during a local fault",
                      PORT, remote_seen[PORT] - remote_before, local_seen[PORT] - local_before));
      rd(REG_LINK_STATUS, status);
      check(!status[PORT], "port 2 still down while local fault sets arrive");

      // The fault ends and the traffic left in the PHYs goes through
      fault_sets[PORT] = 0;
      wait_link(9'h0FF);
      ref_model.set_link(PORT, 1'b1, $realtime);
      #(3us);
      watching       = 1'b0;
      tx_lossy[PORT] = 1'b0;
      wait_done(1500);
      // Frames that end while tx_lossy is set also count as aborted, so the
      // cut itself is taken from the columns
      check(cut_frames == 1 && cut_good == 1 && error_marked[PORT] == 1,
            $sformatf("port 2 cut %0d frames, %0d ended with /E/ and %0d followed by remote fault (%0d booked as aborted)",
                      cut_frames, error_marked[PORT], cut_good, scoreboard.aborted[PORT]));
      ref_model.count(PORT, CNT_LOCAL_FAULT);
    endtask

  endclass

  // ==========================================================================
  // Register accesses during the sweeps after a core reset
  // ==========================================================================

  // Right after a core reset every unit holds accesses to its tables until
  // its sweep ends. Each access must still be answered OKAY with its reset
  // value well inside the register time-out, and no FAULT_CSR_TIMEOUT may be
  // logged.
  class csr_sweep_test extends order_bench;

    localparam int TIMEOUT_CYCLES = 65536;

    static task run();
      logic [CSR_ADDR_W-1:0] addr[$];
      logic [31:0]           value[$];
      logic [31:0]           data;
      logic [1:0]            resp;
      realtime               asked;
      real                   cycles;

      start();
      configure_standard();

      addr  = '{TBL_VL + 24'(5 * TBL_VL_STRIDE), TBL_VLAN + 24'(4 * 7),
                TBL_BE + 24'(16 * 9 + 8), TBL_POLICE + 24'(8 * 3), TBL_VL_STATS + 24'(16 * 3),
                BLK_LOOKUP + 24'h18, BLK_SYNC + 24'h08, BLK_TIME + 24'h2C, BLK_HOST,
                sched_bench::sched_reg(0, SREG_CYCLE0), TBL_VL + 24'(4000 * TBL_VL_STRIDE)};
      value = '{32'h0, 32'h1FF, 32'h0, 32'h0, 32'h0, EN_LEARNING ? 32'h1 : 32'h0, 32'd20000,
                32'h0, 32'h0, 32'd10000, 32'h0};

      // Core reset with no traffic, then the reads from the first cycle
      scoreboard.core_reset();
      core_in_reset = 1'b1;
      @(negedge nk_tb_top.core_clk);
      nk_tb_top.core_rst_n = 1'b0;
      #(2us);
      @(negedge nk_tb_top.core_clk);
      nk_tb_top.core_rst_n = 1'b1;
      time_origin = $realtime + nk_tb_top.CORE_PERIOD_NS * (0.5 + CORE_RESET_CYCLES) * 1ns;
      ref_model.reset();
      core_in_reset = 1'b0;

      foreach (addr[i]) begin
        asked = $realtime;
        if (i == 0) nk_tb_top.u_axil.read_first(addr[i], data, resp);
        else rd_resp(addr[i], data, resp);
        cycles = ($realtime - asked) / 1ns * 0.6;
        check(resp == 2'b00 && data == value[i],
              $sformatf("read of %06h after reset answered %0d with %08h, expected OKAY with %08h",
                        addr[i], resp, data, value[i]));
        check(cycles < real'(TIMEOUT_CYCLES) / 2.0,
              $sformatf("read of %06h after reset took %.0f core cycles", addr[i], cycles));
      end
      wait_init_done();
      expect_reg(REG_FAULT_STATUS, 32'h0, '1, "no fault record after the sweeps");
    endtask

  endclass
