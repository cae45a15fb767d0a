// ============================================================================
// nk_tb_test.sv : top-level test programs
// ============================================================================

`timescale 1ns / 1fs

module nk_tb_test
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_tb_pkg::*;
#(
  parameter logic [NUM_NET_PORTS-1:0] PORT_GMII      = DEFAULT_PORT_GMII,
  parameter int                       NUM_CELLS      = DEFAULT_NUM_CELLS,
  parameter int                       NUM_VLS        = DEFAULT_NUM_VLS,
  parameter int                       BE_TABLE_SETS  = DEFAULT_BE_TABLE_SETS,
  parameter int                       SCHED_DEPTH    = DEFAULT_SCHED_DEPTH,
  parameter bit                       EN_LEARNING    = 1'b1,
  parameter bit                       EN_HOSTPORT    = 1'b1,
  parameter bit                       EN_RC_POLICING = 1'b1,
  parameter bit                       EN_RESIDENCE   = 1'b1,
  parameter bit                       EN_STATISTICS  = 1'b1
) ();

  // ==========================================================================
  // Addressing plan, shared with the frame generator
  // ==========================================================================

  localparam logic [31:0] CT_MARKER  = 32'h0A4E_4B00;
  localparam int          VID_ALL    = 1;
  localparam int          VID_FAST   = 20;
  localparam int          VID_SLOW   = 21;
  localparam int          VID_CLOSED = 30;

  localparam logic [CSR_ADDR_W-1:0] REG_BE_CMD     = BLK_LOOKUP + 24'h00;
  localparam logic [CSR_ADDR_W-1:0] REG_BE_MAC_LO  = BLK_LOOKUP + 24'h04;
  localparam logic [CSR_ADDR_W-1:0] REG_BE_MAC_HI  = BLK_LOOKUP + 24'h08;
  localparam logic [CSR_ADDR_W-1:0] REG_BE_PORT    = BLK_LOOKUP + 24'h0C;
  localparam logic [CSR_ADDR_W-1:0] REG_BE_STATUS  = BLK_LOOKUP + 24'h10;
  localparam logic [CSR_ADDR_W-1:0] REG_LEARN_CTRL = BLK_LOOKUP + 24'h18;

  localparam logic [CSR_ADDR_W-1:0] REG_TIME_NS_LO  = BLK_TIME + 24'h00;
  localparam logic [CSR_ADDR_W-1:0] REG_TIME_NS_HI  = BLK_TIME + 24'h04;
  localparam logic [CSR_ADDR_W-1:0] REG_MONO_NS_LO  = BLK_TIME + 24'h0C;
  localparam logic [CSR_ADDR_W-1:0] REG_MONO_NS_HI  = BLK_TIME + 24'h10;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_LO     = BLK_TIME + 24'h24;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_HI     = BLK_TIME + 24'h28;
  localparam logic [CSR_ADDR_W-1:0] REG_TIME_STATUS = BLK_TIME + 24'h2C;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_COUNT  = BLK_TIME + 24'h30;

  localparam int CASE_WORDS = 1 << 19;
  localparam int MAX_WAIT_US = 120;

  nk_model     ref_model;
  string       test_name;
  string       out_folder;
  int          case_phases;
  nk_frame     case_frames[$];
  logic [31:0] case_mem[CASE_WORDS];

  // Frames aborted on the wire are expected only on ports that a test takes
  // down or resets
  bit abort_allowed[NUM_NET_PORTS];

  // Set by tests that use the host port
  bit host_active;

  function automatic logic [47:0] station(int port, int host);
    return {8'h02, 8'h00, 8'h00, 8'h00, 8'(port), 8'(host)};
  endfunction

  function automatic int rc_vl(int port);
    return 'h100 + port;
  endfunction

  function automatic int partner(int port);
    return port ^ 1;
  endfunction

  // ==========================================================================
  // Bench helpers
  // ==========================================================================

  class bench;

    // ========================================================================
    // Register access
    // ========================================================================

    static task wr(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data);
      nk_tb_top.u_axil.write_ok(addr, data);
    endtask

    static task wr_resp(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data, output logic [1:0] resp);
      nk_tb_top.u_axil.write(addr, data, resp);
    endtask

    static task rd(logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data);
      nk_tb_top.u_axil.read_ok(addr, data);
    endtask

    static task rd_resp(logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data,
                        output logic [1:0] resp);
      nk_tb_top.u_axil.read(addr, data, resp);
    endtask

    static task expect_reg(logic [CSR_ADDR_W-1:0] addr, logic [31:0] value, logic [31:0] care,
                           string name);
      nk_tb_top.u_axil.read_expect(addr, value, care, name);
    endtask

    static function logic [CSR_ADDR_W-1:0] port_reg(int port, logic [7:0] offset);
      return BLK_PORT + CSR_ADDR_W'(port * PORT_STRIDE) + CSR_ADDR_W'(offset);
    endfunction

    static function logic [CSR_ADDR_W-1:0] counter_reg(int port, int counter);
      return port_reg(port, 8'(PORT_STATS_OFFSET + 4 * counter));
    endfunction

    // ========================================================================
    // Configuration, written to the chip and to the model
    // ========================================================================

    static task set_marker(logic [31:0] marker);
      wr(REG_CT_MARKER, marker);
      ref_model.ct_marker = marker;
    endtask

    static task set_vl(int vl, nk_vl_entry_t entry);
      logic [255:0] bits = entry;
      for (int w = 0; w < 8; w++) begin
        wr(TBL_VL + CSR_ADDR_W'(vl * TBL_VL_STRIDE + 4 * w), bits[32*w+:32]);
      end
      ref_model.vl_table[vl] = entry;
    endtask

    static function nk_vl_entry_t rc_entry(int in_port, logic [NUM_PORTS-1:0] mask, int queue,
                                           int gap_ns, int jitter_ns);
      nk_vl_entry_t entry = '0;
      entry.valid     = 1'b1;
      entry.cls       = CLASS_RC;
      entry.in_port   = 4'(in_port);
      entry.mask      = mask;
      entry.rc_queue  = QUEUE_W'(queue);
      entry.rc_gap    = 32'(gap_ns);
      entry.rc_jitter = 32'(jitter_ns);
      return entry;
    endfunction

    static task set_vlan(int vid, logic [NUM_PORTS-1:0] members);
      wr(TBL_VLAN + CSR_ADDR_W'(vid * 4), 32'(members));
      ref_model.vlan[vid] = members;
    endtask

    static task be_command(int op, int vid, logic [47:0] mac, int port, bit expect_ok);
      logic [31:0] status;
      int          polls = 0;
      wr(REG_BE_MAC_LO, mac[31:0]);
      wr(REG_BE_MAC_HI, {4'd0, 12'(vid), mac[47:32]});
      wr(REG_BE_PORT, 32'(port));
      wr(REG_BE_CMD, 32'(op));
      do begin
        rd(REG_BE_STATUS, status);
        polls++;
      end while (status[0] && polls < 1000);
      check(!status[0], "BE command finished");
      check(status[1] == !expect_ok, $sformatf("BE command %0d for %012h VID %0d failed flag %0d",
                                               op, mac, vid, status[1]));
    endtask

    static task add_static(int vid, logic [47:0] mac, int port);
      bit ok = ref_model.be_insert(12'(vid), mac, port);
      be_command(1, vid, mac, port, ok);
    endtask

    static task set_port(int port, logic [7:0] offset, logic [31:0] value);
      wr(port_reg(port, offset), value);
      case (offset)
        PREG_CTRL: begin
          ref_model.port_enabled[port] = value[0];
          ref_model.set_link(port, value[0], $realtime);
          if (!value[0]) scoreboard.link_down(port);
        end
        PREG_PCP_MAP: for (int i = 0; i < 8; i++) ref_model.pcp_map[port][i] = value[3*i+:3];
        PREG_VLAN: begin
          ref_model.pvid[port]        = value[11:0];
          ref_model.default_pcp[port] = value[14:12];
        end
        PREG_BACKLOG_TT: ref_model.backlog_limit[port][QCLASS_TT] = int'(value[CELL_CNT_W-1:0]);
        PREG_BACKLOG_RC: ref_model.backlog_limit[port][QCLASS_RC] = int'(value[CELL_CNT_W-1:0]);
        PREG_BACKLOG_BE: ref_model.backlog_limit[port][QCLASS_BE] = int'(value[CELL_CNT_W-1:0]);
        PREG_BE_STRICT:  ref_model.be_strict[port] = value[7:0];
        default: ;
      endcase
    endtask

    static task set_quota(nk_qclass_e qclass, int value);
      logic [1:0] resp;
      bit         ok = ref_model.quota_write(qclass, value);
      wr_resp(REG_QUOTA_TT + CSR_ADDR_W'(4 * int'(qclass)), 32'(value), resp);
      check(resp == (ok ? 2'b00 : 2'b10), $sformatf("quota %0d write of %0d answered %0d", qclass,
                                                     value, resp));
    endtask

    // Addressing plan of every test: static stations, VLANs and one RC link per port
    static task configure_standard();
      set_marker(CT_MARKER);
      wr(REG_LEARN_CTRL, 32'd0);
      set_vlan(VID_ALL, 9'h0FF);
      set_vlan(VID_FAST, 9'h03F);
      set_vlan(VID_SLOW, 9'h0C0);
      set_vlan(VID_CLOSED, 9'h00F);
      for (int p = 0; p < NUM_NET_PORTS; p++) add_static(VID_ALL, station(p, 1), p);
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        set_vl(rc_vl(p), rc_entry(p, NUM_PORTS'(1) << partner(p), p % 8, 0, 0));
      end
    endtask

    // ========================================================================
    // Start-up
    // ========================================================================

    static task wait_init_done();
      logic [31:0] status;
      int          polls = 0;
      do begin
        nk_tb_top.u_axil.idle_cycles(200);
        rd(REG_STATUS, status);
        polls++;
      end while (!status[0] && polls < 500);
      check(status[0] == 1'b1, "STATUS.INIT_DONE set after reset");
      ref_model.init_done = status[0];
    endtask

    static task wait_link(logic [NUM_PORTS-1:0] expected);
      logic [31:0] status;
      int          polls = 0;
      do begin
        nk_tb_top.u_axil.idle_cycles(100);
        rd(REG_LINK_STATUS, status);
        polls++;
      end while (status[NUM_NET_PORTS-1:0] != expected[NUM_NET_PORTS-1:0] && polls < 200);
      check(status[NUM_NET_PORTS-1:0] == expected[NUM_NET_PORTS-1:0],
            $sformatf("LINK_STATUS %03h, expected %03h", status[8:0], expected));
    endtask

    static task start(nk_model custom = null);
      if (custom != null) ref_model = custom;
      else ref_model = new(EN_LEARNING, EN_HOSTPORT, EN_RC_POLICING, EN_RESIDENCE, EN_STATISTICS,
                           PORT_GMII, NUM_CELLS, BE_TABLE_SETS);
      env_init(ref_model);
      for (int p = 0; p < NUM_NET_PORTS; p++) ref_model.link_up[p] = 1'b1;
      ref_model.link_up[HOST_PORT] = 1'b0;

      // Oscillators up to 100 ppm apart
      nk_tb_top.u_core_clock.ppm = 0.0;
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        set_port_ppm(p, real'($urandom_range(0, 200)) - 100.0, real'($urandom_range(0, 200)) - 100.0);
      end

      // Port domains leave reset first, then the core
      #(100ns);
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        fork
          automatic int port = p;
          begin
            nk_tb_top.reset_rx(port, 8);
            nk_tb_top.reset_tx(port, 8);
          end
        join_none
      end
      nk_tb_top.reset_core(32);
      wait fork;
      wait_init_done();
      pcap_open(out_folder);
    endtask

    static task set_port_ppm(int port, real rx_ppm, real tx_ppm);
      case (port)
        0: begin nk_tb_top.g_clock[0].u_rx_clock.ppm = rx_ppm; nk_tb_top.g_clock[0].u_tx_clock.ppm = tx_ppm; end
        1: begin nk_tb_top.g_clock[1].u_rx_clock.ppm = rx_ppm; nk_tb_top.g_clock[1].u_tx_clock.ppm = tx_ppm; end
        2: begin nk_tb_top.g_clock[2].u_rx_clock.ppm = rx_ppm; nk_tb_top.g_clock[2].u_tx_clock.ppm = tx_ppm; end
        3: begin nk_tb_top.g_clock[3].u_rx_clock.ppm = rx_ppm; nk_tb_top.g_clock[3].u_tx_clock.ppm = tx_ppm; end
        4: begin nk_tb_top.g_clock[4].u_rx_clock.ppm = rx_ppm; nk_tb_top.g_clock[4].u_tx_clock.ppm = tx_ppm; end
        5: begin nk_tb_top.g_clock[5].u_rx_clock.ppm = rx_ppm; nk_tb_top.g_clock[5].u_tx_clock.ppm = tx_ppm; end
        6: begin nk_tb_top.g_clock[6].u_rx_clock.ppm = rx_ppm; nk_tb_top.g_clock[6].u_tx_clock.ppm = tx_ppm; end
        default: begin nk_tb_top.g_clock[7].u_rx_clock.ppm = rx_ppm; nk_tb_top.g_clock[7].u_tx_clock.ppm = tx_ppm; end
      endcase
    endtask

    // A stopped port clock stays low until it is let run again
    static task set_port_clock(int port, bit transmit, bit run);
      case (port)
        0: if (transmit) nk_tb_top.g_clock[0].u_tx_clock.run = run; else nk_tb_top.g_clock[0].u_rx_clock.run = run;
        1: if (transmit) nk_tb_top.g_clock[1].u_tx_clock.run = run; else nk_tb_top.g_clock[1].u_rx_clock.run = run;
        2: if (transmit) nk_tb_top.g_clock[2].u_tx_clock.run = run; else nk_tb_top.g_clock[2].u_rx_clock.run = run;
        3: if (transmit) nk_tb_top.g_clock[3].u_tx_clock.run = run; else nk_tb_top.g_clock[3].u_rx_clock.run = run;
        4: if (transmit) nk_tb_top.g_clock[4].u_tx_clock.run = run; else nk_tb_top.g_clock[4].u_rx_clock.run = run;
        5: if (transmit) nk_tb_top.g_clock[5].u_tx_clock.run = run; else nk_tb_top.g_clock[5].u_rx_clock.run = run;
        6: if (transmit) nk_tb_top.g_clock[6].u_tx_clock.run = run; else nk_tb_top.g_clock[6].u_rx_clock.run = run;
        default: if (transmit) nk_tb_top.g_clock[7].u_tx_clock.run = run; else nk_tb_top.g_clock[7].u_rx_clock.run = run;
      endcase
    endtask

    // ========================================================================
    // Frames from the generator
    // ========================================================================

    static task load_case(string name);
      string path = $sformatf("dv/tests/cases/%s.hex", name);
      int    index = 0;
      void'($value$plusargs("CASES=%s", path));
      if (path.substr(path.len() - 4, path.len() - 1) != ".hex") path = {path, "/", name, ".hex"};
      for (int i = 0; i < CASE_WORDS; i++) case_mem[i] = 'x;
      $readmemh(path, case_mem);
      case_frames.delete();
      case_phases = 0;
      while (index < CASE_WORDS && case_mem[index][31:16] == 16'h4E4B) begin
        nk_frame frame = new();
        int      length = int'(case_mem[index+1]);
        frame.id          = case_frames.size();
        frame.in_port     = int'(case_mem[index][3:0]);
        frame.inject      = nk_inject_e'(case_mem[index+2]);
        frame.inject_pos  = int'(case_mem[index+3]);
        frame.idle_before = int'(case_mem[index+4]);
        frame.phase       = int'(case_mem[index+5]);
        index += 6;
        for (int i = 0; i < length; i++) begin
          frame.data.push_back(case_mem[index + i / 4][8*(i%4)+:8]);
        end
        index += (length + 3) / 4;
        if (frame.phase >= case_phases) case_phases = frame.phase + 1;
        case_frames.push_back(frame);
      end
      check(case_frames.size() > 0 && case_mem[index] == 32'hFFFF_FFFF,
            $sformatf("read %0d frames from %s", case_frames.size(), path));
    endtask

    // Frames of one phase go to their PHY models at once, which send them back
    // to back at line rate.
    static task send_phase(int phase);
      foreach (case_frames[i]) begin
        nk_frame frame = case_frames[i];
        if (frame.phase != phase) continue;
        frame.t_start = $realtime;
        send_mbx[frame.in_port].put(frame);
      end
    endtask

    static function int frames_waiting();
      int total = 0;
      for (int p = 0; p < NUM_NET_PORTS; p++) total += send_mbx[p].num();
      return total;
    endfunction

    static function bit phys_idle();
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        if (send_mbx[p].num() != 0 || frames_taken[p] != frames_sent[p]) return 0;
      end
      return 1;
    endfunction

    // Waits until the PHYs sent everything and every copy that must arrive did
    static task wait_done(int max_us = MAX_WAIT_US);
      realtime limit = $realtime + max_us * 1us;
      while (!phys_idle() && $realtime < limit) #(1us);
      while (scoreboard.waiting(1'b1) != 0 && $realtime < limit) #(1us);
      #(20us);
      check(phys_idle() && scoreboard.waiting(1'b1) == 0,
            $sformatf("traffic finished within %0d us (%0d copies still expected, %0d frames not sent)",
                      max_us, scoreboard.waiting(1'b1), frames_waiting()));
    endtask

    // ========================================================================
    // End-of-test checks
    // ========================================================================

    static task check_counters();
      logic [31:0] value;
      logic [31:0] high;
      logic [31:0] hardware[NUM_CNT];

      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CNT; c++) begin
          longint unsigned expected = EN_STATISTICS ? ref_model.cnt[p][c] : 0;
          rd(counter_reg(p, c), hardware[c]);
          if (EN_STATISTICS && ref_model.uncertain(p, nk_cnt_e'(c))) begin
            check(hardware[c] >= 32'(expected), $sformatf("port %0d counter %s is %0d, at least %0d",
                                                          p, nk_cnt_e'(c), hardware[c], expected));
          end else begin
            check(hardware[c] == 32'(expected), $sformatf("port %0d counter %s is %0d, expected %0d",
                                                          p, nk_cnt_e'(c), hardware[c], expected));
          end
        end

        // Counters that share outcomes left to timing are checked by their sum
        for (int g = 0; g < 2; g++) begin
          longint unsigned sum_hw = 0;
          longint unsigned sum_model = 0;
          if (!EN_STATISTICS || ref_model.group_cnt[p][g] == 0) continue;
          for (int c = 0; c < NUM_CNT; c++) begin
            if (!ref_model.group_cnt[p][g][c]) continue;
            sum_hw    += hardware[c];
            sum_model += ref_model.cnt[p][c];
          end
          check(sum_hw >= sum_model + ref_model.group_min[p][g] &&
                sum_hw <= sum_model + ref_model.group_max[p][g],
                $sformatf("port %0d counters %06h sum to %0d, expected %0d to %0d", p,
                          ref_model.group_cnt[p][g], sum_hw, sum_model + ref_model.group_min[p][g],
                          sum_model + ref_model.group_max[p][g]));
        end

        // Byte counters, LO read first so HI is latched
        rd(port_reg(p, 8'hE0), value);
        rd(port_reg(p, 8'hE4), high);
        if (!ref_model.uncertain(p, CNT_RX_FRAMES)) begin
          check({high, value} == (EN_STATISTICS ? ref_model.rx_bytes[p] : 0),
                $sformatf("port %0d RX_BYTES %0d, expected %0d", p, {high, value},
                          EN_STATISTICS ? ref_model.rx_bytes[p] : 0));
        end
        rd(port_reg(p, 8'hE8), value);
        rd(port_reg(p, 8'hEC), high);
        if (!ref_model.uncertain(p, CNT_TX_FRAMES)) begin
          check({high, value} == (EN_STATISTICS ? ref_model.tx_bytes[p] : 0),
                $sformatf("port %0d TX_BYTES %0d, expected %0d", p, {high, value},
                          EN_STATISTICS ? ref_model.tx_bytes[p] : 0));
        end
      end
    endtask

    // Per-VL counters of one VL whose frames were all decided by the model
    static task check_vl_stats(int vl);
      int unsigned accepted = ref_model.vl_accepted.exists(vl) ? ref_model.vl_accepted[vl] : 0;
      int unsigned window = ref_model.vl_window_drops.exists(vl) ? ref_model.vl_window_drops[vl] : 0;
      int unsigned police = ref_model.vl_police_drops.exists(vl) ? ref_model.vl_police_drops[vl] : 0;
      if (!EN_STATISTICS) begin
        accepted = 0;
        window   = 0;
        police   = 0;
      end
      expect_reg(TBL_VL_STATS + 24'(vl * 16), accepted, '1, $sformatf("VL %03h accepted", vl));
      expect_reg(TBL_VL_STATS + 24'(vl * 16 + 4), window, '1, $sformatf("VL %03h window drops", vl));
      expect_reg(TBL_VL_STATS + 24'(vl * 16 + 8), police, '1,
                 $sformatf("VL %03h policing drops", vl));
    endtask

    // Records are compared as a multiset, because sources may log in any
    // order. Each record's time must lie between the local time at which its
    // cause began, where the model knows it, and the latest local time
    // reached, which a backward step can leave above local time now.
    static task check_faults();
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] time_low;
      logic [31:0] time_high;
      nk_fault_t   expected[$] = ref_model.faults;
      real         after[$] = ref_model.fault_after;
      int          records;
      int          total = expected.size();

      rd(REG_FAULT_STATUS, status);
      records = int'(status[4:0]);
      if (ref_model.faults_may == 0) begin
        check(records == ((total > 16) ? 16 : total),
              $sformatf("fault log holds %0d records, expected %0d", records, total));
        check(status[16] == (total > 16), $sformatf("fault log overflow flag %0d", status[16]));
      end else begin
        check(records >= ((total > 16) ? 16 : total) &&
              records <= ((total + ref_model.faults_may > 16) ? 16 : total + ref_model.faults_may),
              $sformatf("fault log holds %0d records, expected %0d to %0d", records, total,
                        total + ref_model.faults_may));
      end

      for (int i = 0; i < records; i++) begin
        nk_fault_t       fault;
        int              found = -1;
        longint unsigned stamp;
        real             earliest = 0.0;
        real             latest;
        rd(REG_FAULT_INFO, info);
        rd(REG_FAULT_TIME_LO, time_low);
        rd(REG_FAULT_TIME_HI, time_high);
        fault.code = nk_fault_e'(info[7:0]);
        fault.port = info[11:8];
        fault.vl   = info[27:16];
        stamp      = {time_high, time_low};
        latest     = ref_model.fault_ceiling($realtime);

        // Of equal records, the latest cause at or before this one's time
        foreach (expected[j]) begin
          if (expected[j] != fault) continue;
          if (found < 0 || (after[j] <= real'(stamp) &&
                            (after[found] > real'(stamp) || after[j] > after[found]))) begin
            found = j;
          end
        end
        if (found >= 0) begin
          earliest = after[found];
          expected.delete(found);
          after.delete(found);
          check(1, "fault record expected");
        end else begin
          check(ref_model.faults_may > 0 &&
                fault.code inside {FAULT_QUOTA_RC, FAULT_QUOTA_TT, FAULT_TT_STALE},
                $sformatf("unexpected fault record: code %02h port %0d VL %03h", fault.code,
                          fault.port, fault.vl));
        end
        // Stamped with local time when its unit reported it
        check(stamp != 0 && real'(stamp) >= earliest && stamp <= local_ns_max &&
              (latest < 0.0 || real'(stamp) <= latest),
              $sformatf("fault time %0d ns of code %02h port %0d is zero, before its cause at %.0f ns or later than the latest local time %0d ns (model %.0f ns)",
                        stamp, fault.code, fault.port, earliest, local_ns_max, latest));
        if (ref_model.local_known) begin
          note($sformatf("fault record code %02h port %0d VL %03h at %0d ns, cause from %.0f ns, latest %.0f ns, simulation %.0f ns",
                         fault.code, fault.port, fault.vl, stamp, earliest, latest,
                         ($realtime - time_origin) / 1ns));
        end
        wr(REG_FAULT_POP, 32'd1);
      end
      if (total <= 16) begin
        foreach (expected[j]) begin
          check(0, $sformatf("missing fault record: code %02h port %0d VL %03h", expected[j].code,
                             expected[j].port, expected[j].vl));
        end
      end
      rd(REG_FAULT_STATUS, status);
      check(status[4:0] == 0, "fault log empty after popping every record");
      ref_model.faults.delete();
      ref_model.fault_after.delete();
      ref_model.faults_may = 0;
    endtask

    static task check_host_idle();
      if (!EN_HOSTPORT || !host_active) begin
        check(nk_tb_top.u_host_mem.active_cycles == 0,
              $sformatf("AXI4 master active in %0d cycles with no host port",
                        nk_tb_top.u_host_mem.active_cycles));
      end
    endtask


    static task check_wire();
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        check(wire_errors[p] == 0, $sformatf("port %0d had %0d wire errors", p, wire_errors[p]));
        check(abort_allowed[p] || scoreboard.aborted[p] == 0,
              $sformatf("port %0d aborted %0d frames on the wire", p, scoreboard.aborted[p]));
      end
    endtask

    static task finish_test();
      scoreboard.finish();
      check_counters();
      check_faults();
      check_wire();
      check_host_idle();
      pcap_close(out_folder);
      $display("%s: %0d frames sent, %0d received, %0d aborted on the wire", test_name,
               scoreboard.frames.size(), scoreboard.total_received(), total_aborted());
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        $display("port %0d: %0d sent to the chip, %0d received, %0d aborted, %0d wire errors", p,
                 frames_sent[p], scoreboard.received[p], scoreboard.aborted[p], wire_errors[p]);
      end
      end_run();
    endtask

    static function int unsigned total_aborted();
      int unsigned total = 0;
      for (int p = 0; p < NUM_PORTS; p++) total += scoreboard.aborted[p];
      return total;
    endfunction

    static function nk_frame copy_frame(nk_frame original, byte unsigned mark);
      nk_frame frame = new();
      frame.in_port  = original.in_port;
      frame.data     = original.data;
      frame.data[frame.data.size() - 1] = mark;
      frame.id       = case_frames.size() + int'(mark);
      return frame;
    endfunction

    static function int flush_port(int port);
      nk_frame frame;
      int      count = 0;
      while (send_mbx[port].try_get(frame)) count++;
      return count;
    endfunction

    // Asserts the receive reset while the PHY is in the middle of a frame, holds
    // it until the PHY has finished that frame and its gap, then hands the PHY a
    // frame between the last two reset edges, so its /S/ is driven at the release
    // and sampled in the first cycle after it. That frame and the ones waiting
    // behind it must be received, so the port stops being lossy at the release.
    // The reset falls offset_ns before a core edge (seen_ns as placed).
    static task reset_rx_then_frame(int port, int cycles, real offset_ns, output real seen_ns,
                                    output nk_frame frame);
      nk_frame waiting[$];
      nk_frame held;
      realtime limit = $realtime + 50us;

      frame = copy_frame(case_frames[0], 8'hA5);
      frame.in_port = port;
      while (frame.data.size() < 1514) frame.data.push_back(8'h5A);
      frame.t_start = 0;
      while (send_mbx[port].try_get(held)) waiting.push_back(held);
      while (frames_taken[port] == frames_sent[port] && $realtime < limit) #(10ns);
      check(frames_taken[port] != frames_sent[port], "receive reset starts inside a frame");

      nk_tb_top.wait_port_phase(port, 1'b0, offset_ns, seen_ns);
      nk_tb_top.rx_rst_n[port] = 1'b0;
      while (frames_taken[port] != frames_sent[port]) nk_tb_top.wait_rx_edge(port, 1'b0);
      repeat (cycles) nk_tb_top.wait_rx_edge(port, 1'b0);
      #(1ns);
      send_mbx[port].put(frame);
      nk_tb_top.wait_rx_edge(port, 1'b0);
      nk_tb_top.rx_rst_n[port] = 1'b1;
      rx_lossy[port] = 1'b0;
      foreach (waiting[i]) send_mbx[port].put(waiting[i]);
    endtask

  endclass

  // ==========================================================================
  // Tests
  // ==========================================================================

  class smoke_test extends bench;

    // Smoke: one BE and one RC frame
    static task run();
      load_case("smoke");
      start();
      configure_standard();
      send_phase(0);
      wait_done();
      check(scoreboard.received[1] == 1 && scoreboard.received[3] == 1,
            "one BE frame on port 1 and one RC frame on port 3");
    endtask

  endclass

  class full_load_test extends bench;

    // Full load on every port with the throughput written to a results file.
    // Each port sends most of its frames to its partner port, so the multicast
    // RC and flooded BE copies oversubscribe some egress ports by a few percent.
    // The buffer absorbs that, so no frame of any class may be lost.
    static task run();
      int          fd;
      real         total_in = 0;
      real         total_out = 0;
      realtime     in_first[NUM_NET_PORTS];
      realtime     in_last[NUM_NET_PORTS];
      longint unsigned in_bytes[NUM_NET_PORTS];

      load_case("full_load");
      start();
      configure_standard();
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        int neighbour = (p < 6) ? (p + 2) % 6 : (p == 6 ? 0 : 1);
        set_vl(rc_vl(p), rc_entry(p, (NUM_PORTS'(1) << partner(p)) | (NUM_PORTS'(1) << neighbour),
                                  p % 8, 0, 0));
      end
      send_phase(0);
      wait_done(400);

      // Throughput, counting preamble, SFD and the 12-byte gap of every frame
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        in_first[p] = -1;
        in_last[p]  = 0;
        in_bytes[p] = 0;
      end
      foreach (scoreboard.frames[i]) begin
        nk_frame frame = scoreboard.frames[i];
        if (in_first[frame.in_port] < 0 || frame.t_start < in_first[frame.in_port])
          in_first[frame.in_port] = frame.t_start;
        if (frame.t_end > in_last[frame.in_port]) in_last[frame.in_port] = frame.t_end;
        in_bytes[frame.in_port] += frame.len() + 20;
      end
      fd = $fopen({out_folder, "/results.txt"}, "w");
      $fwrite(fd, "port  line_gbps  in_gbps  out_gbps  busy_gbps  frames_out  stalls  stall_ns  largest_ns  model\n");
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        real line = PORT_GMII[p] ? 1.0 : 10.0;
        real in_rate = real'(in_bytes[p]) * 8.0 / ((in_last[p] - in_first[p]) / 1ns);
        real out_bytes = real'(scoreboard.wire_bytes[p] + 20 * scoreboard.received[p]);
        real span = (scoreboard.last_end[p] - scoreboard.first_start[p]) / 1ns;
        real out_rate = out_bytes * 8.0 / span;
        real busy_rate = out_bytes * 8.0 / (span - scoreboard.free_idle_ns[p]);
        total_in  += in_rate;
        total_out += out_rate;
        $fwrite(fd, "%4d  %9.1f  %7.3f  %8.3f  %9.3f  %10d  %6d  %8.0f  %10.0f  %s\n", p, line,
                in_rate, out_rate, busy_rate, scoreboard.received[p], scoreboard.stalls[p],
                scoreboard.stall_ns[p],
                scoreboard.largest_stall_ns[p], scoreboard.waiting(1'b0) == 0 ? "match" : "pending");
        check(in_rate > 0.98 * line, $sformatf("port %0d offered %.3f Gb/s", p, in_rate));
        check(busy_rate > 0.97 * line, $sformatf("port %0d sent %.3f Gb/s while it had frames to send",
                                                 p, busy_rate));
      end
      $fwrite(fd, "total %9.1f  %7.3f  %8.3f\n", 62.0, total_in, total_out);
      $fwrite(fd, "busy_gbps leaves out wire idle time during which no frame had been fully received for 2 us.\n");
      $fclose(fd);
    endtask

  endclass

  class drops_test extends bench;

    // Drop reasons of the error table, each with its counter and fault record
    static task run();
      load_case("drops");
      start();
      configure_standard();
      set_vl(rc_vl(5), rc_entry(5, NUM_PORTS'(1) << 4, 5, 10000, 0));
      set_vl(rc_vl(2), rc_entry(2, NUM_PORTS'(1) << 3, 2, 0, 0));

      // Receive, VL, VLAN and destination errors
      send_phase(0);
      wait_done();

      // RC policing: 10 us gap, frames back to back and then 24 us later
      send_phase(1);
      wait_done();
      check_vl_stats(rc_vl(5));

      // RC quota of zero cells
      set_quota(QCLASS_RC, 0);
      send_phase(2);
      wait_done();
      set_quota(QCLASS_RC, NUM_CELLS / 4);

      // BE backlog limit of zero cells on port 1
      set_port(1, PREG_BACKLOG_BE, 32'd0);
      send_phase(3);
      wait_done();
      set_port(1, PREG_BACKLOG_BE, 32'(NUM_CELLS));

      // Link of port 3 down at commit
      abort_allowed[3] = 1'b1;
      link_cmd[3] = 1'b0;
      ref_model.set_link(3, 1'b0, $realtime);
      scoreboard.link_down(3);
      wait_link(9'h0F7);
      #(5us);
      send_phase(4);
      wait_done();
      link_cmd[3] = 1'b1;
      ref_model.set_link(3, 1'b1, $realtime);
      wait_link(9'h0FF);
    endtask

  endclass

  class link_mc_test extends bench;

    // Link down on one destination in the middle of multicast frames
    static task run();
      realtime limit;

      load_case("link_mc");
      start();
      configure_standard();
      set_vl(rc_vl(0), rc_entry(0, 9'h00E, 0, 0, 0));
      send_phase(0);

      // Drop the link early in a frame that port 2 is sending, at least 1,000
      // bytes before its end, so the chip must abort it on the wire.
      #(20us);
      limit = $realtime + 200us;
      while (!(nk_tb_top.g_phy[2].g_xgmii.u_phy.tx_active &&
               nk_tb_top.g_phy[2].g_xgmii.u_phy.tx_bytes.size() > 100 &&
               nk_tb_top.g_phy[2].g_xgmii.u_phy.tx_bytes.size() < 400) && $realtime < limit) begin
        #(1ns);
      end
      check($realtime < limit, "port 2 started a multicast frame before its link went down");
      abort_allowed[2] = 1'b1;
      link_cmd[2] = 1'b0;
      ref_model.set_link(2, 1'b0, $realtime);
      scoreboard.link_down(2);
      wait_link(9'h0FB);
      wait_done();
      check(scoreboard.aborted[2] == 1 && error_marked[2] == 1,
            $sformatf("frame in flight on port 2 ended with /E/ (%0d aborted, %0d with /E/)",
                      scoreboard.aborted[2], error_marked[2]));

      // Port 2 sends what is committed after the link is back
      link_cmd[2] = 1'b1;
      ref_model.set_link(2, 1'b1, $realtime);
      wait_link(9'h0FF);
      #(5us);
      send_phase(1);
      wait_done();
    endtask

  endclass

  class reset_test extends bench;

    // A point of the core cycle, 0.1 to 1.567 ns before its edge
    static function real phase_draw();
      return 0.1 + real'($urandom_range(1000)) * 1.467e-3;
    endfunction

    // Reset of one clock domain at a time in the middle of traffic
    static task run();
      logic [31:0] data;
      logic [1:0]  resp;
      nk_frame     early;
      nk_frame     first;
      real         offset_ns;
      real         seen_ns;
      int          placed = 0;

      load_case("reset");
      start();
      configure_standard();

      // Core reset: the chip loses every frame, its configuration and counters
      send_phase(0);
      #(10us);
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        void'(flush_port(p));
        tx_lossy[p]       = 1'b1;
        abort_allowed[p]  = 1'b1;
      end
      scoreboard.core_reset();
      core_in_reset = 1'b1;
      @(negedge nk_tb_top.core_clk);
      nk_tb_top.core_rst_n = 1'b0;
      #(20us);
      @(negedge nk_tb_top.core_clk);
      nk_tb_top.core_rst_n = 1'b1;
      time_origin = $realtime + nk_tb_top.CORE_PERIOD_NS * (0.5 + CORE_RESET_CYCLES) * 1ns;
      ref_model.reset();
      core_in_reset = 1'b0;

      // Register read from the first cycle, then a frame before INIT_DONE
      nk_tb_top.u_axil.read_first(REG_ID, data, resp);
      check(resp == 2'b00 && data == 32'h4E4B_5454 &&
            nk_tb_top.u_axil.address_wait == CORE_RESET_CYCLES,
            $sformatf("read in the first cycle after core reset: ID %08h resp %0d, waited %0d",
                      data, resp, nk_tb_top.u_axil.address_wait));
      early = copy_frame(case_frames[0], 8'hE1);
      early.t_start = 0;
      send_mbx[early.in_port].put(early);
      while (early.t_end == 0) #(100ns);
      #(200ns);
      rd(REG_STATUS, data);

      // INIT_DONE may legally come this early, and then the frame may have been
      // flooded under the reset configuration, so its counters are cleared.
      if (data[0]) begin
        note("INIT_DONE set before the early frame ended, its outcome is left open");
        scoreboard.tolerate(early, 9'h0FE);
        #(20us);
        wr(REG_STATS_CLEAR, 32'h1);
        ref_model.clear_counters();
      end else begin
        check(early.dropped && early.drop_cnt == CNT_DROP_NOT_READY,
              "frame before INIT_DONE predicted as not ready");
      end
      wait_init_done();
      for (int p = 0; p < NUM_NET_PORTS; p++) tx_lossy[p] = 1'b0;
      configure_standard();
      send_phase(1);
      wait_done();

      // Receive domain of port 0, then a frame in its first cycle after reset
      send_phase(2);
      #(3us);
      rx_lossy[0] = 1'b1;
      #(1us);
      ref_model.set_link(0, 1'b0, $realtime);
      scoreboard.link_down(0);
      offset_ns = phase_draw();
      reset_rx_then_frame(0, 40, offset_ns, seen_ns, first);
      note($sformatf("receive reset of port 0 placed %0.3f ns before a core edge", seen_ns));
      placed += (seen_ns > 0.05 && seen_ns < 1.6167) ? 1 : 0;
      ref_model.set_link(0, 1'b1, $realtime);
      wait_done();
      check(first.predicted && !first.dropped && !first.may_drop && first.mask != 0 &&
            first.arrived_copies == $countones(first.mask),
            $sformatf("frame started in the first cycle after the receive reset %s (%0d of %0d)",
                      "forwarded", first.arrived_copies, $countones(first.mask)));

      // Transmit domain of port 2 while port 3 sends to it, then more frames.
      // Each reset falls at a drawn point of the core cycle.
      send_phase(3);
      for (int round = 0; round < 3; round++) begin
        if (round == 0) #(3us);
        else #(1us);
        tx_lossy[2] = 1'b1;
        ref_model.set_link(2, 1'b0, $realtime);
        scoreboard.link_down(2);
        offset_ns = phase_draw();
        nk_tb_top.reset_tx_phase(2, 40, offset_ns, seen_ns);
        note($sformatf("transmit reset of port 2 placed %0.3f ns before a core edge", seen_ns));
        placed += (seen_ns > 0.05 && seen_ns < 1.6167) ? 1 : 0;
        ref_model.set_link(2, 1'b1, $realtime);
        #(2us);
        tx_lossy[2] = 1'b0;
      end
      wait_done();
      check(placed == 4, $sformatf("%0d of 4 port resets placed between core edges", placed));
    endtask

  endclass

  class regmap_test extends bench;

    // Register map: reset values, access types, SLVERR and the quota refusal
    static task run();
      logic [31:0]           data;
      logic [1:0]            resp;
      logic [31:0]           build;
      logic [CSR_ADDR_W-1:0] unmapped[] = '{24'h000040, 24'h0000FC, 24'h000120, 24'h0001FC,
                                             24'h0004FC, 24'h000600, 24'h0007FC,
                                             24'h001040, 24'h0010F0, 24'h001900, 24'h003000,
                                             24'h0FFFFC, 24'h124000, 24'h158000, 24'h170000,
                                             24'h300000, 24'hFFFFFC};
      int                    quota_be = NUM_CELLS - NUM_CELLS / 8 - NUM_CELLS / 4;

      start();
      build = {8'd0, 8'($clog2(NUM_CELLS)), 8'(PORT_GMII), 3'd0, EN_STATISTICS, EN_RESIDENCE,
               EN_RC_POLICING, EN_HOSTPORT, EN_LEARNING};

      // Reset values of the global block; links coming up set the LINK cause
      expect_reg(REG_ID, 32'h4E4B_5454, '1, "ID");
      expect_reg(REG_BUILD, build, '1, "BUILD");
      expect_reg(REG_CTRL, 0, '1, "CTRL");
      expect_reg(REG_STATUS, 1, '1, "STATUS");
      expect_reg(REG_CT_MARKER, 0, '1, "CT_MARKER");
      expect_reg(REG_IRQ_CAUSE, 32'(1 << IRQ_LINK), '1, "IRQ_CAUSE");
      expect_reg(REG_IRQ_MASK, 0, '1, "IRQ_MASK");
      expect_reg(REG_LINK_STATUS, 32'h0FF, '1, "LINK_STATUS");
      expect_reg(REG_FAULT_STATUS, 0, '1, "FAULT_STATUS");
      expect_reg(REG_FAULT_POP, 0, '1, "FAULT_POP");
      expect_reg(REG_FAULT_TIME_LO, 0, '1, "FAULT_TIME_LO");
      expect_reg(REG_FAULT_TIME_HI, 0, '1, "FAULT_TIME_HI");
      expect_reg(REG_FAULT_INFO, 0, '1, "FAULT_INFO");
      expect_reg(REG_ECC_CORRECTED, 0, '1, "ECC_CORRECTED");
      expect_reg(REG_ECC_DOUBLE, 0, '1, "ECC_DOUBLE");
      expect_reg(REG_STATS_CLEAR, 0, '1, "STATS_CLEAR");
      expect_reg(REG_QUOTA_TT, NUM_CELLS / 8, '1, "QUOTA_TT");
      expect_reg(REG_QUOTA_RC, NUM_CELLS / 4, '1, "QUOTA_RC");
      expect_reg(REG_QUOTA_BE, quota_be, '1, "QUOTA_BE");
      expect_reg(REG_QUOTA_STATUS, 0, '1, "QUOTA_STATUS");
      expect_reg(REG_FREE_CELLS, NUM_CELLS, '1, "FREE_CELLS");
      expect_reg(REG_USED_TT, 0, '1, "USED_TT");
      expect_reg(REG_USED_RC, 0, '1, "USED_RC");
      expect_reg(REG_USED_BE, 0, '1, "USED_BE");

      // Lookup block and tables after the initial sweep
      expect_reg(REG_BE_STATUS, 0, '1, "BE_STATUS");
      expect_reg(REG_LEARN_CTRL, EN_LEARNING ? 1 : 0, '1, "LEARN_CTRL");
      expect_reg(BLK_LOOKUP + 24'h14, 0, '1, "LEARN_FAIL");
      expect_reg(TBL_VL + 24'(37 * TBL_VL_STRIDE), 0, '1, "VL entry word 0");
      expect_reg(TBL_VLAN + 24'(4 * 4095), 32'h1FF, '1, "VLAN entry 4095");
      expect_reg(TBL_BE + 24'(16 * 77) + 24'h8, 0, '1, "BE way word 2");
      if (!EN_HOSTPORT) expect_reg(BLK_HOST, 0, '1, "HOST_CTRL without a host port");

      // Reset values of every port block
      for (int p = 0; p < NUM_PORTS; p++) begin
        expect_reg(port_reg(p, PREG_CTRL), 32'h1, '1, $sformatf("port %0d CTRL", p));
        expect_reg(port_reg(p, PREG_PCP_MAP), 32'h00FA_C688, '1, $sformatf("port %0d PCP_MAP", p));
        expect_reg(port_reg(p, PREG_VLAN), 32'h1, '1, $sformatf("port %0d VLAN", p));
        expect_reg(port_reg(p, PREG_BACKLOG_TT), NUM_CELLS, '1, $sformatf("port %0d BACKLOG_TT", p));
        expect_reg(port_reg(p, PREG_BACKLOG_RC), NUM_CELLS, '1, $sformatf("port %0d BACKLOG_RC", p));
        expect_reg(port_reg(p, PREG_BACKLOG_BE), NUM_CELLS, '1, $sformatf("port %0d BACKLOG_BE", p));
        expect_reg(port_reg(p, PREG_BE_STRICT), 32'hFF, '1, $sformatf("port %0d BE_STRICT", p));
        expect_reg(port_reg(p, PREG_CABLE_DELAY), 0, '1, $sformatf("port %0d CABLE_DELAY", p));
        for (int q = 0; q < 8; q++) begin
          expect_reg(port_reg(p, 8'(PREG_BE_QUANTUM0 + 4 * q)), 2048, '1,
                     $sformatf("port %0d BE_QUANTUM%0d", p, q));
        end
        for (int c = 0; c < NUM_CNT; c++) begin
          expect_reg(counter_reg(p, c), 0, '1, $sformatf("port %0d counter %s", p, nk_cnt_e'(c)));
        end
      end

      // Read and write registers keep what was written, reserved bits read zero
      for (int round = 0; round < 4; round++) begin
        logic [31:0] value = $urandom;
        int          p = $urandom_range(0, NUM_PORTS - 1);
        int          q = $urandom_range(0, 7);
        wr(REG_CT_MARKER, value);
        expect_reg(REG_CT_MARKER, value, '1, "CT_MARKER written");
        wr(REG_IRQ_MASK, value);
        expect_reg(REG_IRQ_MASK, value & 32'h7F, '1, "IRQ_MASK written");
        wr(port_reg(p, PREG_PCP_MAP), value);
        expect_reg(port_reg(p, PREG_PCP_MAP), value & 32'h00FF_FFFF, '1, "PCP_MAP written");
        wr(port_reg(p, PREG_VLAN), value);
        expect_reg(port_reg(p, PREG_VLAN), value & 32'h7FFF, '1, "VLAN written");
        wr(port_reg(p, PREG_BACKLOG_RC), value);
        expect_reg(port_reg(p, PREG_BACKLOG_RC), value & 32'h7FFF, '1, "BACKLOG_RC written");
        wr(port_reg(p, PREG_BE_STRICT), value);
        expect_reg(port_reg(p, PREG_BE_STRICT), value & 32'hFF, '1, "BE_STRICT written");
        wr(port_reg(p, PREG_CABLE_DELAY), value);
        expect_reg(port_reg(p, PREG_CABLE_DELAY), value & 32'hFFFF, '1, "CABLE_DELAY written");
        wr(port_reg(p, 8'(PREG_BE_QUANTUM0 + 4 * q)), value);
        expect_reg(port_reg(p, 8'(PREG_BE_QUANTUM0 + 4 * q)), value & 32'hFFFF, '1,
                   "BE_QUANTUM written");
        wr(REG_BE_MAC_LO, value);
        expect_reg(REG_BE_MAC_LO, value, '1, "BE_MAC_LO written");
        wr(REG_BE_MAC_HI, value);
        expect_reg(REG_BE_MAC_HI, value & 32'h0FFF_FFFF, '1, "BE_MAC_HI written");
        wr(REG_BE_PORT, value);
        expect_reg(REG_BE_PORT, value & 32'hF, '1, "BE_PORT written");
      end
      wr(REG_IRQ_MASK, 0);
      wr(REG_CT_MARKER, 0);

      // Port CTRL keeps ENABLE only, and every port is enabled again after it
      for (int p = 0; p < NUM_PORTS; p++) begin
        wr(port_reg(p, PREG_CTRL), 32'hFFFF_FFFE);
        expect_reg(port_reg(p, PREG_CTRL), 0, '1, $sformatf("port %0d CTRL cleared", p));
        wr(port_reg(p, PREG_CTRL), 32'hFFFF_FFFF);
        expect_reg(port_reg(p, PREG_CTRL), 1, '1, $sformatf("port %0d CTRL set", p));
      end

      // Links settle before the interrupt causes are checked
      nk_tb_top.u_axil.idle_cycles(2000);

      // Read-only registers ignore writes and answer OKAY
      wr(REG_ID, 32'h1234_5678);
      expect_reg(REG_ID, 32'h4E4B_5454, '1, "ID after a write");
      wr(REG_FREE_CELLS, 32'h0);
      expect_reg(REG_FREE_CELLS, NUM_CELLS, '1, "FREE_CELLS after a write");
      wr(counter_reg(3, CNT_RX_FRAMES), 32'h55);
      expect_reg(counter_reg(3, CNT_RX_FRAMES), 0, '1, "counter after a write");

      // Unmapped addresses answer SLVERR on reads and writes
      foreach (unmapped[i]) begin
        rd_resp(unmapped[i], data, resp);
        check(resp == 2'b10, $sformatf("read of unmapped %06h answered %0d", unmapped[i], resp));
        wr_resp(unmapped[i], $urandom, resp);
        check(resp == 2'b10, $sformatf("write of unmapped %06h answered %0d", unmapped[i], resp));
      end

      // Quota refusal, its status bit, fault record and the W1C clear
      set_quota(QCLASS_BE, NUM_CELLS);
      expect_reg(REG_QUOTA_BE, quota_be, '1, "QUOTA_BE kept after a refused write");
      expect_reg(REG_QUOTA_STATUS, 1, '1, "QUOTA_STATUS after refusal");
      wr(REG_QUOTA_STATUS, 32'h1);
      expect_reg(REG_QUOTA_STATUS, 0, '1, "QUOTA_STATUS after W1C");
      set_quota(QCLASS_TT, NUM_CELLS / 8 - 16);
      set_quota(QCLASS_BE, quota_be + 16);
      expect_reg(REG_QUOTA_BE, quota_be + 16, '1, "QUOTA_BE moved");
      set_quota(QCLASS_BE, quota_be);
      set_quota(QCLASS_TT, NUM_CELLS / 8);

      // Fault interrupt and the IRQ_CAUSE W1C
      wr(REG_IRQ_CAUSE, 32'h7F);
      expect_reg(REG_IRQ_CAUSE, 0, '1, "IRQ_CAUSE after W1C of every bit");
      wr(REG_IRQ_MASK, 32'(1 << IRQ_FAULT));
      nk_tb_top.u_axil.idle_cycles(4);
      check(nk_tb_top.irq == 1'b0, "o_irq low with no cause");
      set_quota(QCLASS_RC, NUM_CELLS);
      expect_reg(REG_IRQ_CAUSE, 32'(1 << IRQ_FAULT), '1, "IRQ_CAUSE after a fault");
      nk_tb_top.u_axil.idle_cycles(4);
      check(nk_tb_top.irq == 1'b1, "o_irq high with a masked-in fault cause");
      wr(REG_IRQ_CAUSE, 32'(1 << IRQ_FAULT));
      nk_tb_top.u_axil.idle_cycles(4);
      check(nk_tb_top.irq == 1'b0, "o_irq low after the cause is cleared");
      wr(REG_IRQ_MASK, 0);

      // A full fault log sets OVERFLOW, which is cleared by W1C
      for (int i = 0; i < 16; i++) set_quota(QCLASS_RC, NUM_CELLS);
      expect_reg(REG_FAULT_STATUS, 32'h1_0010, '1, "FAULT_STATUS full with overflow");
      expect_reg(REG_IRQ_CAUSE, 32'(1 << IRQ_FAULT) | 32'(1 << IRQ_FAULT_OVF), '1,
                 "IRQ_CAUSE after overflow");
      expect_reg(REG_FAULT_INFO, 32'(FAULT_QUOTA_CONFIG), '1, "FAULT_INFO of a quota refusal");
      check_faults();
      wr(REG_FAULT_STATUS, 32'h1_0000);
      expect_reg(REG_FAULT_STATUS, 0, '1, "FAULT_STATUS after W1C of the overflow");
      wr(REG_FAULT_POP, 32'h1);
      expect_reg(REG_FAULT_STATUS, 0, '1, "FAULT_POP on an empty log");
      wr(REG_QUOTA_STATUS, 32'h1);
      wr(REG_IRQ_CAUSE, 32'h7F);
      check_tables();
    endtask


    // Table windows: staged VL entry, VLAN word, BE commands and their read
    // window, policing state and per-VL counters
    static task check_tables();
      nk_vl_entry_t entry = '0;
      logic [255:0] bits;
      logic [47:0]  base = 48'h0200_0012_3400;
      int           set;

      entry = rc_entry(3, 9'h0F0, 5, 1234, 567);
      entry.win_offset0 = 32'hA5A5_0001;
      entry.win_width1  = 32'h0000_5A5A;
      bits = entry;
      for (int w = 0; w < 7; w++) wr(TBL_VL + 24'(37 * TBL_VL_STRIDE + 4 * w), bits[32*w+:32]);
      expect_reg(TBL_VL + 24'(37 * TBL_VL_STRIDE), 0, '1, "VL word 0 before the commit");
      wr(TBL_VL + 24'(37 * TBL_VL_STRIDE + 28), bits[255:224]);
      for (int w = 0; w < 8; w++) begin
        expect_reg(TBL_VL + 24'(37 * TBL_VL_STRIDE + 4 * w), bits[32*w+:32], '1,
                   $sformatf("VL word %0d after the commit", w));
      end
      wr(TBL_VLAN + 24'(4 * 99), 32'h0000_0123);
      expect_reg(TBL_VLAN + 24'(4 * 99), 32'h123, '1, "VLAN entry written");

      // BE table: the worked example of the set index, then a full set
      check(ref_model.be_set(12'd1, 48'h0011_2233_4455) == 'h6AD, "model set index of the example");
      check(ref_model.be_set(12'hFFF, '1) == 'h7E0, "model set index of all ones");
      add_static(1, 48'h0011_2233_4455, 6);
      expect_reg(TBL_BE + 24'(('h6AD * 4) * 16), 32'h2233_4455, '1, "BE window MAC low");
      expect_reg(TBL_BE + 24'(('h6AD * 4) * 16 + 4), 32'h0001_0011, '1, "BE window VID and MAC high");
      expect_reg(TBL_BE + 24'(('h6AD * 4) * 16 + 8), 32'h0000_0306, 32'h0000_03FF,
                 "BE window port, valid and static");
      set = ref_model.be_set(12'd7, base);
      for (int i = 0; i < 5; i++) begin
        logic [47:0] mac = base ^ 48'(i) ^ (48'(i) << 11);
        check(ref_model.be_set(12'd7, mac) == set, "colliding keys share a set");
        add_static(7, mac, i);
      end
      be_command(2, 7, base ^ 48'h99, 0, ref_model.be_delete(12'd7, base ^ 48'h99));
      be_command(2, 7, base, 0, ref_model.be_delete(12'd7, base));
      add_static(7, base ^ 48'(4) ^ (48'(4) << 11), 4);

      // Policing state and per-VL counters are read only. A write answers
      // SLVERR, or OKAY when the feature is left out, and changes nothing.
      check_read_only(TBL_POLICE + 24'(9 * 8), 32'h1234_5678, EN_RC_POLICING, "policing N low");
      check_read_only(TBL_POLICE + 24'(9 * 8 + 4), 32'h0000_0009, EN_RC_POLICING,
                      "policing N high");
      for (int w = 0; w < 4; w++) begin
        check_read_only(TBL_VL_STATS + 24'(9 * 16 + 4 * w), 32'd77, EN_STATISTICS,
                        $sformatf("per-VL word %0d", w));
      end
    endtask

    static task check_read_only(logic [CSR_ADDR_W-1:0] addr, logic [31:0] value, bit present,
                                string name);
      logic [1:0] resp;
      expect_reg(addr, 0, '1, $sformatf("%s after the sweep", name));
      wr_resp(addr, value, resp);
      check(resp == (present ? 2'b10 : 2'b00), $sformatf("%s write answered %0d", name, resp));
      expect_reg(addr, 0, '1, $sformatf("%s unchanged by the write", name));
    endtask

  endclass

  // RC policing across local time steps and around a frame with a bad FCS
  class policing_test extends bench;

    localparam int GAP_NS = 20000;

    // Steps local time by a signed number of ns and checks that local time
    // now leads the monotonic count by the sum of every step so far
    static task step_time(longint delta_ns, longint total_ns, int steps);
      logic [31:0] low;
      logic [31:0] high;
      longint      mono;
      longint      local_ns;
      int          polls = 0;

      wr(REG_STEP_LO, delta_ns[31:0]);
      wr(REG_STEP_HI, delta_ns[63:32]);
      do begin
        rd(REG_TIME_STATUS, low);
        polls++;
      end while (low[0] && polls < 100);
      check(!low[0], "step applied");
      expect_reg(REG_STEP_COUNT, 32'(steps), '1, "STEP_COUNT");

      rd(REG_MONO_NS_LO, low);
      rd(REG_MONO_NS_HI, high);
      mono = {high, low};
      rd(REG_TIME_NS_LO, low);
      rd(REG_TIME_NS_HI, high);
      local_ns = {high, low};
      check(local_ns - mono >= total_ns && local_ns - mono < total_ns + 2000,
            $sformatf("local time leads the monotonic count by %0d ns, expected %0d",
                      local_ns - mono, total_ns));
    endtask

    // N of a VL against the model, which keeps it in ns since the core reset
    static task check_police_state(int vl);
      logic [31:0] low;
      logic [31:0] high;
      real         expected = ref_model.police_next.exists(vl) ? ref_model.police_next[vl] : 0.0;

      rd(TBL_POLICE + 24'(vl * 8), low);
      rd(TBL_POLICE + 24'(vl * 8 + 4), high);
      if (EN_RC_POLICING) begin
        check(real'({high, low}) > expected - 100.0 && real'({high, low}) < expected + 100.0,
              $sformatf("VL %03h policing N %0d ns, expected %.0f", vl, {high, low}, expected));
      end else begin
        check({high, low} == 0, $sformatf("VL %03h policing N %0d without policing", vl,
                                          {high, low}));
      end
    endtask

    static task wait_until(realtime instant);
      if (instant > $realtime) #(instant - $realtime);
    endtask

    static task run();
      realtime first_start;

      load_case("policing");
      start();
      configure_standard();
      set_vl(rc_vl(4), rc_entry(4, NUM_PORTS'(1) << partner(4), 4, GAP_NS, 0));
      set_vl(rc_vl(2), rc_entry(2, NUM_PORTS'(1) << partner(2), 2, GAP_NS, 0));

      // Local time 10 s ahead, then one frame
      step_time(64'sd10_000_000_000, 64'sd10_000_000_000, 1);
      send_phase(0);
      wait_done();
      check_police_state(rc_vl(4));

      // Local time 5 s back, then a frame at legal spacing on the monotonic
      // count and one right behind it, which policing drops
      step_time(-64'sd5_000_000_000, 64'sd5_000_000_000, 2);
      #(GAP_NS * 1ns);
      send_phase(1);
      wait_done();
      check(case_frames[1].arrived_copies == 1, "frame after the backward step forwarded");
      check(case_frames[2].arrived_copies == (EN_RC_POLICING ? 0 : 1),
            "early frame after the backward step policed");
      check_police_state(rc_vl(4));
      check_vl_stats(rc_vl(4));

      // A frame with a bad FCS at a legal instant must leave N as it was, so
      // the good frame that follows it before N + G is still accepted.
      first_start = $realtime;
      send_phase(2);
      wait_until(first_start + (GAP_NS + 1000) * 1ns);
      send_phase(3);
      wait_until(first_start + (GAP_NS + 3000) * 1ns);
      send_phase(4);
      wait_done();
      check(case_frames[3].arrived_copies == 1 && case_frames[5].arrived_copies == 1,
            "good frames around the bad FCS frame forwarded");
      check(case_frames[4].arrived_copies == 0 && case_frames[4].drop_cnt == CNT_RX_FCS_ERR,
            "bad FCS frame dropped as an FCS error");
      check_police_state(rc_vl(2));

      // The bad frame passed the verdict, and word 0 counts it there
      expect_reg(TBL_VL_STATS + 24'(rc_vl(2) * 16), EN_STATISTICS ? 3 : 0, '1,
                 "VL 102 frames counted at the verdict");
      expect_reg(TBL_VL_STATS + 24'(rc_vl(2) * 16 + 8), 0, '1, "VL 102 policing drops");
    endtask

  endclass

  // A disabled port is link down to the core in both directions
  class port_enable_test extends bench;

    static task run();
      load_case("port_enable");
      start();
      configure_standard();

      // Port 1 disabled: its egress is pruned and its ingress drops every frame
      set_port(1, PREG_CTRL, 32'h0);
      expect_reg(port_reg(1, PREG_CTRL), 0, '1, "port 1 CTRL cleared");
      #(5us);
      send_phase(0);
      wait_done();
      check(scoreboard.received[0] == 0 && scoreboard.received[1] == 0,
            $sformatf("disabled port 1 sent %0d frames and forwarded %0d",
                      scoreboard.received[1], scoreboard.received[0]));

      // Enabled again, the same traffic passes
      set_port(1, PREG_CTRL, 32'h1);
      #(5us);
      send_phase(1);
      wait_done();
      check(scoreboard.received[0] == 2 && scoreboard.received[1] == 1,
            $sformatf("enabled port 1 sent %0d frames and forwarded %0d",
                      scoreboard.received[1], scoreboard.received[0]));
    endtask

  endclass

  `include "dv/tests/nk_tb_host_tests.svh"
`include "dv/tests/nk_tb_dispatch.svh"
`include "dv/tests/nk_tb_guard_tests.svh"
`include "dv/tests/nk_tb_order.svh"
`include "dv/tests/nk_tb_link_tests.svh"
`include "dv/tests/nk_tb_plan_tests.svh"
`include "dv/tests/nk_tb_mac_tests.svh"
`include "dv/tests/nk_tb_mutant_tests.svh"
`include "dv/tests/nk_tb_step_tests.svh"
`include "dv/tests/nk_tb_step_walk.svh"
`include "dv/tests/nk_tb_stamp_tests.svh"
`include "dv/tests/nk_tb_egress_tests.svh"
`include "dv/tests/nk_tb_host_wb_tests.svh"
`include "dv/tests/nk_tb_host_wait_tests.svh"
`include "dv/tests/nk_tb_sync_tests.svh"
`include "dv/tests/nk_tb_reset_tests.svh"
`include "dv/tests/nk_tb_drain_tests.svh"
`include "dv/tests/nk_tb_fault_time.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  // +verilator+seed sets every draw of the testbench. The seed is read back
  // for the log and reseeds the stream here, because the seeded targets of
  // the Makefile depend on the draws that follow this reseed.
  initial begin
    int unsigned seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("OUT=%s", out_folder)) out_folder = ".";
    void'($value$plusargs("verilator+seed+%d", seed));
    void'($urandom(seed));
    $display("test %s, seed %0d, PORT_GMII %02h, learning %0d, host port %0d, policing %0d, residence %0d, statistics %0d",
             test_name, seed, PORT_GMII, EN_LEARNING, EN_HOSTPORT, EN_RC_POLICING, EN_RESIDENCE,
             EN_STATISTICS);
    case (test_name)
      "smoke":     smoke_test::run();
      "full_load": full_load_test::run();
      "drops":     drops_test::run();
      "link_mc":   link_mc_test::run();
      "reset":     reset_test::run();
      "regmap":    regmap_test::run();
      "policing":  policing_test::run();
      "port_enable": port_enable_test::run();
      "host_rings":      host_rings_test::run();
      "host_rx_drop":    host_rx_drop_test::run();
      "host_ring_stop":  host_ring_stop_test::run();
      "host_axi_error":  host_axi_error_test::run();
      "host_reset":      host_reset_test::run();
      "host_throughput": host_throughput_test::run();
      "host_tt":         host_tt_test::run();
      "link_fault":      link_fault_test::run();
      "rc_long_gap":     rc_long_gap_test::run();
      "window_swap":     window_swap_test::run();
      "rx_overflow":     rx_overflow_test::run();
      "rx_ts_rate":      rx_ts_rate_test::run();
      default: begin
        bit found;
        run_sched_test(test_name, found);
        if (!found) run_order_test(test_name, found);
        if (!found) run_mac_test(test_name, found);
        if (!found) run_mutant_test(test_name, found);
        if (!found) run_guard_test(test_name, found);
        if (!found) run_step_test(test_name, found);
        if (!found) run_step_walk_test(test_name, found);
        if (!found) run_stamp_test(test_name, found);
        if (!found) run_egress_test(test_name, found);
        if (!found) run_host_wb_test(test_name, found);
        if (!found) run_host_wait_test(test_name, found);
        if (!found) run_sync_test(test_name, found);
        if (!found) run_reset_test(test_name, found);
        if (!found) run_drain_test(test_name, found);
        if (!found) run_fault_time_test(test_name, found);
        if (!found) check(0, $sformatf("unknown test %s", test_name));
      end
    endcase
    bench::finish_test();
  end

  // Hard limit on simulated time so a hang fails rather than runs on
  initial begin
    #(3ms);
    check(0, "simulation time limit reached");
    end_run();
  end

endmodule
