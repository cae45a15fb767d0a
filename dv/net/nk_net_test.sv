// ============================================================================
// nk_net_test.sv : synchronization tests of the test network
// ============================================================================

`timescale 1ns / 1fs

module nk_net_test
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_net_pkg::*;
;

  // ==========================================================================
  // Register addresses
  // ==========================================================================

  localparam logic [CSR_ADDR_W-1:0] REG_RATE         = BLK_TIME + 24'h14;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_LO      = BLK_TIME + 24'h24;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_HI      = BLK_TIME + 24'h28;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_COUNT   = BLK_TIME + 24'h30;

  localparam logic [CSR_ADDR_W-1:0] REG_SYNC_CTRL    = BLK_SYNC + 24'h00;
  localparam logic [CSR_ADDR_W-1:0] REG_SYNC_STATUS  = BLK_SYNC + 24'h04;
  localparam logic [CSR_ADDR_W-1:0] REG_SYNC_PERIOD  = BLK_SYNC + 24'h08;
  localparam logic [CSR_ADDR_W-1:0] REG_SYNC_K       = BLK_SYNC + 24'h0C;
  localparam logic [CSR_ADDR_W-1:0] REG_SYNC_THRESH  = BLK_SYNC + 24'h10;
  localparam logic [CSR_ADDR_W-1:0] REG_MAX_TX_DELAY = BLK_SYNC + 24'h14;
  localparam logic [CSR_ADDR_W-1:0] REG_ACC_WINDOW   = BLK_SYNC + 24'h18;
  localparam logic [CSR_ADDR_W-1:0] REG_COMP_DELAY   = BLK_SYNC + 24'h1C;
  localparam logic [CSR_ADDR_W-1:0] REG_SYNC_TIMERS  = BLK_SYNC + 24'h20;
  localparam logic [CSR_ADDR_W-1:0] REG_SYNC_PORTS   = BLK_SYNC + 24'h24;
  localparam logic [CSR_ADDR_W-1:0] REG_CP_VL        = BLK_SYNC + 24'h28;
  localparam logic [CSR_ADDR_W-1:0] REG_SRC_MAC_LO   = BLK_SYNC + 24'h2C;
  localparam logic [CSR_ADDR_W-1:0] REG_SRC_MAC_HI   = BLK_SYNC + 24'h30;
  localparam logic [CSR_ADDR_W-1:0] REG_REINTEGRATE  = BLK_SYNC + 24'h40;
  localparam logic [CSR_ADDR_W-1:0] REG_SYNC_BIAS    = BLK_SYNC + 24'h44;

  localparam logic [CSR_ADDR_W-1:0] SCHED_CTRL    = 24'h00;
  localparam logic [CSR_ADDR_W-1:0] SCHED_SWAP    = 24'h04;
  localparam logic [CSR_ADDR_W-1:0] SCHED_START_L = 24'h0C;
  localparam logic [CSR_ADDR_W-1:0] SCHED_START_H = 24'h10;
  localparam logic [CSR_ADDR_W-1:0] SCHED_CYCLE1  = 24'h18;
  localparam logic [CSR_ADDR_W-1:0] SCHED_ENTRY1  = 24'h20;

  localparam logic [31:0] THRESH_DEFAULT = 32'h0000_0222;
  localparam logic [31:0] TIMERS_DEFAULT = 32'h0202_0302;

  localparam int STATE_INTEGRATE = 0;
  localparam int STATE_COLDSTART = 1;
  localparam int STATE_TENTATIVE = 2;
  localparam int STATE_SYNC      = 3;

  localparam int NUM_NODES = NUM_SWITCHES + NUM_ES;

  // Nominal increment of local time per core cycle, 2^-32 ns
  localparam longint NOMINAL_INCREMENT = 64'h1_AAAA_AAAB;

  // The largest rate correction of the chips (section 8.1) and of the end
  // systems, and the oscillators' own range for the mean rate
  localparam int  RATE_LIMIT        = 'h369D03;
  localparam real ES_RATE_LIMIT     = 500.0e-6;
  localparam real MEAN_RATE_PPM_MAX = 100.0;
  localparam int  DRIFT_ROUNDS      = 10;

  string test_name;
  string out_folder;
  int    results_fd;

  // Every cable-delay register is written this many ns below the real delay
  int    cable_short_ns = 0;

  // The C library exit gives the run its status without a trailing report
  import "DPI-C" function void exit(input int code);

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic reg_write(int sw, logic [CSR_ADDR_W-1:0] addr, logic [31:0] data,
                           output logic [1:0] resp);
    case (sw)
      0:       nk_net_top.u_sw0.u_axil.write(addr, data, resp);
      1:       nk_net_top.u_sw1.u_axil.write(addr, data, resp);
      default: nk_net_top.u_sw2.u_axil.write(addr, data, resp);
    endcase
  endtask

  task automatic reg_read(int sw, logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    case (sw)
      0:       nk_net_top.u_sw0.u_axil.read(addr, data, resp);
      1:       nk_net_top.u_sw1.u_axil.read(addr, data, resp);
      default: nk_net_top.u_sw2.u_axil.read(addr, data, resp);
    endcase
  endtask

  task automatic wr(int sw, logic [CSR_ADDR_W-1:0] addr, logic [31:0] data);
    logic [1:0] resp;
    reg_write(sw, addr, data, resp);
    check(resp == 2'b00, $sformatf("switch %0d: write of %08h to %06h answered %0d", sw, data,
                                   addr, resp));
  endtask

  task automatic rd(int sw, logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    reg_read(sw, addr, data, resp);
    check(resp == 2'b00, $sformatf("switch %0d: read of %06h answered %0d", sw, addr, resp));
  endtask

  function automatic logic [CSR_ADDR_W-1:0] port_reg(int port, logic [7:0] offset);
    return BLK_PORT + CSR_ADDR_W'(port * PORT_STRIDE) + CSR_ADDR_W'(offset);
  endfunction

  function automatic logic [CSR_ADDR_W-1:0] counter_reg(int port, nk_cnt_e counter);
    return BLK_PORT + CSR_ADDR_W'(port * PORT_STRIDE + PORT_STATS_OFFSET + 4 * int'(counter));
  endfunction

  // Flops start from random values and the resets are synchronous, so the
  // chips' assertions are held off until the first reset has been applied
  task automatic reset_all();
    fork
      nk_net_top.u_sw0.reset_chip(16);
      nk_net_top.u_sw1.reset_chip(16);
      nk_net_top.u_sw2.reset_chip(16);
    join
    $asserton;
  endtask

  // ==========================================================================
  // Configuration
  // ==========================================================================

  task automatic wait_init(int sw);
    logic [31:0] status = '0;
    for (int i = 0; i < 200 && !status[0]; i++) begin
      #200ns;
      rd(sw, REG_STATUS, status);
    end
    check(status[0], $sformatf("switch %0d: INIT_DONE not set", sw));
  endtask

  task automatic vl_write(int sw, int vl, int in_port, logic [NUM_PORTS-1:0] mask, int master,
                          logic [3:0] types);
    logic [31:0] word0 = 32'h1 | (32'(CLASS_SYNC) << 1) | (32'(in_port) << 3) |
                         (32'(mask) << 7) | (32'(master) << 24) | (32'(types) << 27);
    for (int w = 0; w < 8; w++) begin
      wr(sw, TBL_VL + CSR_ADDR_W'(vl * TBL_VL_STRIDE + 4 * w), (w == 0) ? word0 : 32'h0);
    end
  endtask

  // Two sync windows per port, one for the IN frames and one for CA and CP
  task automatic schedule_write(int sw, int port);
    logic [CSR_ADDR_W-1:0] block = BLK_SCHED + CSR_ADDR_W'(port * 'h80);
    int                    offsets[2] = '{IN_WINDOW_OFFSET, CP_WINDOW_OFFSET};
    int                    lengths[2] = '{IN_WINDOW_LENGTH, CP_WINDOW_LENGTH};
    for (int e = 0; e < 2; e++) begin
      logic [CSR_ADDR_W-1:0] entry = TBL_SCHED + CSR_ADDR_W'(((port * 2 + 1) * 4096 + e) * 16);
      wr(sw, entry + 0, 32'(offsets[e]));
      wr(sw, entry + 4, 32'(lengths[e]));
      wr(sw, entry + 8, 32'h0001_0000);
      wr(sw, entry + 12, 32'h0);
    end
    wr(sw, block + SCHED_CYCLE1, SYNC_PERIOD_NS);
    wr(sw, block + SCHED_ENTRY1, 2);
    wr(sw, block + SCHED_START_L, 0);
    wr(sw, block + SCHED_START_H, 0);
    wr(sw, block + SCHED_SWAP, 1);
    wr(sw, block + SCHED_CTRL, 1);
  endtask

  task automatic configure(int sw, int k, logic [31:0] thresh, logic [31:0] timers);
    int toward_cm = (sw == 0) ? 2 : 0;

    wait_init(sw);
    wr(sw, REG_CT_MARKER, CT_MARKER);
    for (int p = USED_PORTS; p < NUM_PORTS; p++) wr(sw, port_reg(p, PREG_CTRL), 0);
    for (int p = 0; p < USED_PORTS; p++) begin
      wr(sw, port_reg(p, PREG_CABLE_DELAY), cable_register_ns(sw, p, cable_short_ns));
    end

    // Each master's VL runs from its end system to the compression master,
    // and the CP VL from there out to every end system
    for (int e = 0; e < NUM_ES; e++) begin
      int es_sw = es_switch(e);
      if (es_sw == sw) begin
        vl_write(sw, MASTER_VL_BASE + e, es_port(e), (sw == CM_SWITCH) ? '0 : 9'(1 << toward_cm),
                 e, 4'b0011);
      end else if (sw == CM_SWITCH) begin
        vl_write(sw, MASTER_VL_BASE + e, (es_sw == 0) ? 0 : 2, '0, e, 4'b0011);
      end
    end
    if (sw != CM_SWITCH) vl_write(sw, CP_VL, toward_cm, 9'b111 & ~9'(1 << toward_cm), 0, 4'b1100);

    for (int p = 0; p < USED_PORTS; p++) schedule_write(sw, p);

    // SYNC_THRESH goes ahead of SYNC_K, because a SYNC_THRESH below 2k + 1
    // is refused; the chips come from reset with k = 0
    wr(sw, REG_SYNC_PERIOD, SYNC_PERIOD_NS);
    wr(sw, REG_SYNC_THRESH, thresh);
    wr(sw, REG_SYNC_K, k);
    wr(sw, REG_MAX_TX_DELAY, MAX_TX_DELAY);
    wr(sw, REG_ACC_WINDOW, ACC_WINDOW);
    wr(sw, REG_COMP_DELAY, COMP_DELAY);
    wr(sw, REG_SYNC_TIMERS, timers);
    wr(sw, REG_SYNC_PORTS, (sw == CM_SWITCH) ? 32'h7 : 32'h0);
    wr(sw, REG_CP_VL, CP_VL);
    wr(sw, REG_SRC_MAC_LO, 32'h5300_0000 | sw);
    wr(sw, REG_SRC_MAC_HI, 32'h0002);
    wr(sw, REG_SYNC_CTRL, 32'h5 | ((sw == CM_SWITCH) ? 32'h2 : 32'h0));
  endtask

  // SYNC_THRESH of the reset value raised to 2k + 1
  function automatic logic [31:0] thresh_for(int k);
    int sync_thresh = (2 * k + 1 > 2) ? 2 * k + 1 : 2;
    return {THRESH_DEFAULT[31:12], 4'(sync_thresh), THRESH_DEFAULT[7:0]};
  endfunction

  task automatic start_network(int k);
    reset_all();
    fork
      configure(0, k, thresh_for(k), TIMERS_DEFAULT);
      configure(1, k, thresh_for(k), TIMERS_DEFAULT);
      configure(2, k, thresh_for(k), TIMERS_DEFAULT);
    join
  endtask

  // ==========================================================================
  // End systems
  // ==========================================================================

  task automatic es_power_up(int es);
    case (es)
      0:       nk_net_top.u_es0.power_up();
      1:       nk_net_top.u_es1.power_up();
      2:       nk_net_top.u_es2.power_up();
      3:       nk_net_top.u_es3.power_up();
      default: nk_net_top.u_es4.power_up();
    endcase
  endtask

  function automatic void es_fault(int es, nk_es_fault_e fault);
    case (es)
      0:       nk_net_top.u_es0.fault = fault;
      1:       nk_net_top.u_es1.fault = fault;
      2:       nk_net_top.u_es2.fault = fault;
      3:       nk_net_top.u_es3.fault = fault;
      default: nk_net_top.u_es4.fault = fault;
    endcase
  endfunction

  function automatic bit es_synced(int es);
    case (es)
      0:       return nk_net_top.u_es0.synced();
      1:       return nk_net_top.u_es1.synced();
      2:       return nk_net_top.u_es2.synced();
      3:       return nk_net_top.u_es3.synced();
      default: return nk_net_top.u_es4.synced();
    endcase
  endfunction

  function automatic int es_reintegrations(int es);
    case (es)
      0:       return nk_net_top.u_es0.reintegrations;
      1:       return nk_net_top.u_es1.reintegrations;
      2:       return nk_net_top.u_es2.reintegrations;
      3:       return nk_net_top.u_es3.reintegrations;
      default: return nk_net_top.u_es4.reintegrations;
    endcase
  endfunction

  // A frame put on the wire now, outside the end system's own cycle
  function automatic void es_inject(int es, nk_bytes_t bytes, bit bad_fcs = 0);
    realtime target = $realtime + 20ns + cable_of_es(es) * 1ns;
    case (es)
      0:       nk_net_top.u_es0.send_at(bytes, target, bad_fcs);
      1:       nk_net_top.u_es1.send_at(bytes, target, bad_fcs);
      2:       nk_net_top.u_es2.send_at(bytes, target, bad_fcs);
      3:       nk_net_top.u_es3.send_at(bytes, target, bad_fcs);
      default: nk_net_top.u_es4.send_at(bytes, target, bad_fcs);
    endcase
  endfunction

  // ==========================================================================
  // Node times
  // ==========================================================================

  function automatic real node_time(int node);
    case (node)
      0:       return nk_net_top.u_sw0.local_now();
      1:       return nk_net_top.u_sw1.local_now();
      2:       return nk_net_top.u_sw2.local_now();
      3:       return nk_net_top.u_es0.local_now();
      4:       return nk_net_top.u_es1.local_now();
      5:       return nk_net_top.u_es2.local_now();
      6:       return nk_net_top.u_es3.local_now();
      default: return nk_net_top.u_es4.local_now();
    endcase
  endfunction

  function automatic string node_name(int node);
    return (node < NUM_SWITCHES) ? $sformatf("SW%0d", node) :
                                   $sformatf("ES%0d", node - NUM_SWITCHES);
  endfunction

  // Worst pairwise difference of local time among the given nodes
  function automatic real spread(logic [NUM_NODES-1:0] nodes, output int low, output int high);
    real lowest  = 0.0;
    real highest = 0.0;
    bit  first   = 1;
    low  = 0;
    high = 0;
    for (int n = 0; n < NUM_NODES; n++) begin
      real t;
      if (!nodes[n]) continue;
      t = node_time(n);
      if (first || t < lowest) begin
        lowest = t;
        low    = n;
      end
      if (first || t > highest) begin
        highest = t;
        high    = n;
      end
      first = 0;
    end
    return highest - lowest;
  endfunction

  bit sync_answered;

  // A status read that is refused leaves the last answer flag clear
  task automatic sync_state(int sw, output int state, output bit synced, output int members);
    logic [31:0] status;
    logic [1:0]  resp;
    reg_read(sw, REG_SYNC_STATUS, status, resp);
    sync_answered = resp == 2'b00;
    check(sync_answered, $sformatf("SW%0d: SYNC_STATUS read answered %0d", sw, resp));
    state   = sync_answered ? int'(status[1:0]) : -1;
    synced  = sync_answered && status[2];
    members = int'(status[11:8]);
  endtask

  // Polls once per integration cycle until every listed node is synchronized
  task automatic wait_synced(logic [NUM_SWITCHES-1:0] switches, logic [NUM_ES-1:0] masters,
                             int max_cycles, output bit ok, output int cycles);
    ok = 0;
    for (cycles = 0; cycles < max_cycles && !ok; cycles++) begin
      #(SYNC_PERIOD_NS * 1ns);
      ok = 1;
      for (int sw = 0; sw < NUM_SWITCHES; sw++) begin
        int state;
        bit synced;
        int members;
        if (!switches[sw]) continue;
        sync_state(sw, state, synced, members);
        if (!synced) ok = 0;
        if (!sync_answered) return;
      end
      for (int e = 0; e < NUM_ES; e++) if (masters[e] && !es_synced(e)) ok = 0;
    end
  endtask

  task automatic read_reintegrations(output int counts[NUM_SWITCHES]);
    for (int sw = 0; sw < NUM_SWITCHES; sw++) begin
      logic [31:0] value;
      rd(sw, REG_REINTEGRATE, value);
      counts[sw] = int'(value);
    end
  endtask

  function automatic string node_list();
    string names = "";
    for (int n = 0; n < NUM_NODES; n++) names = {names, (n > 0) ? " " : "", node_name(n)};
    return names;
  endfunction

  function automatic real es_rate(int es);
    case (es)
      0:       return nk_net_top.u_es0.rate_now();
      1:       return nk_net_top.u_es1.rate_now();
      2:       return nk_net_top.u_es2.rate_now();
      3:       return nk_net_top.u_es3.rate_now();
      default: return nk_net_top.u_es4.rate_now();
    endcase
  endfunction

  function automatic real es_rate_value(int es);
    case (es)
      0:       return nk_net_top.u_es0.rate_corr;
      1:       return nk_net_top.u_es1.rate_corr;
      2:       return nk_net_top.u_es2.rate_corr;
      3:       return nk_net_top.u_es3.rate_corr;
      default: return nk_net_top.u_es4.rate_corr;
    endcase
  endfunction

  // Rate of every node against true time in ppm. A chip's rate is its
  // oscillator with RATE applied, and the slew is left out.
  task automatic node_rates(output real rates[NUM_NODES], output int chip_rates[NUM_SWITCHES]);
    for (int sw = 0; sw < NUM_SWITCHES; sw++) begin
      logic [31:0] rate;
      rd(sw, REG_RATE, rate);
      chip_rates[sw] = $signed(rate);
      rates[sw] = ((1.0 + switch_ppm[sw] * 1.0e-6) *
                   (1.0 + real'($signed(rate)) / real'(NOMINAL_INCREMENT)) - 1.0) * 1.0e6;
    end
    for (int e = 0; e < NUM_ES; e++) rates[NUM_SWITCHES+e] = (es_rate(e) - 1.0) * 1.0e6;
  endtask

  // Common rate of one round: the mean of the node rates stays within the
  // oscillators' range, and no rate correction sits at its limit
  function automatic void check_rates(int round, real rates[NUM_NODES],
                                      int chip_rates[NUM_SWITCHES], output real mean_rate);
    mean_rate = 0.0;
    foreach (rates[n]) mean_rate += rates[n] / NUM_NODES;
    check(mean_rate <= MEAN_RATE_PPM_MAX && mean_rate >= -MEAN_RATE_PPM_MAX,
          $sformatf("round %0d: mean rate of the nodes %.3f ppm against true time", round,
                    mean_rate));
    for (int sw = 0; sw < NUM_SWITCHES; sw++) begin
      check(chip_rates[sw] < RATE_LIMIT && chip_rates[sw] > -RATE_LIMIT,
            $sformatf("round %0d: SW%0d RATE %0d at its limit", round, sw, chip_rates[sw]));
    end
    for (int e = 0; e < NUM_ES; e++) begin
      real value = es_rate_value(e);
      check(value < ES_RATE_LIMIT && value > -ES_RATE_LIMIT,
            $sformatf("round %0d: ES%0d rate correction %.3f ppm at its limit", round, e,
                      value * 1.0e6));
    end
  endfunction

  // ==========================================================================
  // Precision target
  // ==========================================================================

  task automatic test_precision();
    int  rounds = 200;
    real worst  = 0.0;
    int  worst_round;
    bit  ok;
    int  cycles;
    int  reint_before[NUM_SWITCHES];
    int  reint_after[NUM_SWITCHES];
    int  es_reint_before[NUM_ES];
    realtime sample_at;
    real mean_rate_low  = 1.0e9;
    real mean_rate_high = -1.0e9;
    real bias_low       = 1.0e9;
    real bias_high      = -1.0e9;
    real drift_low      = 1.0e9;
    real drift_high     = -1.0e9;
    real mean_times[$];
    realtime sampled_at[$];

    void'($value$plusargs("ROUNDS=%d", rounds));
    if (cable_short_ns != 0) begin
      $fwrite(results_fd, "every CABLE_DELAY written %0d ns below the real cable delay\n",
              cable_short_ns);
    end
    start_network(1);

    // Listen timers out of phase: the masters power up across five cycles
    fork
      begin
        for (int e = 0; e < NUM_ES; e++) begin
          #(e == 0 ? 2000ns : 23300ns);
          es_power_up(e);
        end
      end
    join_none

    wait_synced('1, '1, 150, ok, cycles);
    check(ok, $sformatf("network not synchronized after %0d cycles", cycles));
    note($sformatf("network synchronized after %0d cycles", cycles));
    $fwrite(results_fd, "synchronized after %0d integration cycles (%.1f us)\n", cycles,
            $realtime / 1us);
    if (!ok) return;

    read_reintegrations(reint_before);
    for (int e = 0; e < NUM_ES; e++) es_reint_before[e] = es_reintegrations(e);

    // Each row also gives every node's offset from the mean of the eight
    // local times and its rate against true time, RATE and oscillator
    // together, so that a common-rate walk shows in the mean rate, the CM's
    // bias estimate B from SYNC_BIAS and the drift of the mean local time
    $fwrite(results_fd,
            "round  spread_ns  earliest  latest  offset_ns[%s]  rate_ppm[%s]  mean_rate_ppm  cm_bias_ns  drift_ppm\n",
            node_list(), node_list());
    sample_at = $realtime + SYNC_PERIOD_NS * 1ns / 2 + 0.37ns;
    for (int r = 0; r < rounds; r++) begin
      int  low;
      int  high;
      real value;
      real times[NUM_NODES];
      real mean_time = 0.0;
      real rates[NUM_NODES];
      int  chip_rates[NUM_SWITCHES];
      real mean_rate;
      real drift;
      logic [31:0] bias;
      real bias_ns;

      #(sample_at - $realtime);
      value = spread('1, low, high);
      for (int n = 0; n < NUM_NODES; n++) begin
        times[n] = node_time(n);
        mean_time += times[n] / NUM_NODES;
      end
      if (value > worst) begin
        worst       = value;
        worst_round = r;
      end

      // Drift of the mean local time against true time over the last
      // DRIFT_ROUNDS rounds, which takes in slews and steps as well as rates
      mean_times.push_back(mean_time);
      sampled_at.push_back($realtime);
      drift = 0.0;
      if (mean_times.size() > DRIFT_ROUNDS) begin
        real elapsed = (sampled_at[DRIFT_ROUNDS] - sampled_at[0]) / 1ns;
        drift = ((mean_times[DRIFT_ROUNDS] - mean_times[0]) - elapsed) / elapsed * 1.0e6;
        void'(mean_times.pop_front());
        void'(sampled_at.pop_front());
        if (drift > drift_high) drift_high = drift;
        if (drift < drift_low) drift_low = drift;
        check(drift <= MEAN_RATE_PPM_MAX && drift >= -MEAN_RATE_PPM_MAX,
              $sformatf("round %0d: mean local time drifted %.3f ppm against true time over %0d rounds",
                        r, drift, DRIFT_ROUNDS));
      end

      node_rates(rates, chip_rates);
      check_rates(r, rates, chip_rates, mean_rate);
      if (mean_rate > mean_rate_high) mean_rate_high = mean_rate;
      if (mean_rate < mean_rate_low) mean_rate_low = mean_rate;
      rd(CM_SWITCH, REG_SYNC_BIAS, bias);
      bias_ns = real'($signed(bias)) / 65536.0;
      if (bias_ns > bias_high) bias_high = bias_ns;
      if (bias_ns < bias_low) bias_low = bias_ns;
      $fwrite(results_fd, "%5d  %9.3f  %-8s  %-6s", r, value, node_name(low), node_name(high));
      foreach (times[n]) $fwrite(results_fd, " %8.3f", times[n] - mean_time);
      foreach (rates[n]) $fwrite(results_fd, " %8.3f", rates[n]);
      $fwrite(results_fd, " %8.3f %10.4f %8.3f\n", mean_rate, bias_ns, drift);
      $fflush(results_fd);
      sample_at += SYNC_PERIOD_NS * 1ns;
    end

    read_reintegrations(reint_after);
    for (int sw = 0; sw < NUM_SWITCHES; sw++) begin
      int  state;
      bit  synced;
      int  members;
      sync_state(sw, state, synced, members);
      check(synced && state == STATE_SYNC, $sformatf("SW%0d not synchronized after the rounds (state %0d)",
                                                     sw, state));
      check(reint_after[sw] == reint_before[sw],
            $sformatf("SW%0d reintegrated %0d times during the rounds", sw,
                      reint_after[sw] - reint_before[sw]));
    end
    for (int e = 0; e < NUM_ES; e++) begin
      check(es_synced(e) && es_reintegrations(e) == es_reint_before[e],
            $sformatf("ES%0d lost synchronization during the rounds", e));
    end

    check(residence_checked > 0, "no forwarded sync frame was checked");
    check(worst <= 100.0, $sformatf("worst pairwise difference %.3f ns in round %0d", worst,
                                    worst_round));
    $fwrite(results_fd, "worst %.3f ns in round %0d of %0d\n", worst, worst_round, rounds);
    $fwrite(results_fd, "mean rate of the nodes from %.3f to %.3f ppm (limit +/-%.0f ppm)\n",
            mean_rate_low, mean_rate_high, MEAN_RATE_PPM_MAX);
    $fwrite(results_fd, "bias estimate of the CM (SYNC_BIAS) from %.4f to %.4f ns\n", bias_low,
            bias_high);
    if (rounds > DRIFT_ROUNDS) begin
      $fwrite(results_fd, "drift of the mean local time over %0d rounds from %.3f to %.3f ppm\n",
              DRIFT_ROUNDS, drift_low, drift_high);
    end
    $fwrite(results_fd, "forwarded sync frames checked %0d, worst residence error %.3f ns\n",
            residence_checked, residence_worst_ns);
    note($sformatf("worst pairwise difference %.3f ns over %0d rounds", worst, rounds));
  endtask

  // ==========================================================================
  // Register rules
  // ==========================================================================

  task automatic expect_refused(int sw, logic [CSR_ADDR_W-1:0] addr, logic [31:0] data,
                                logic [31:0] kept, string what);
    logic [1:0]  resp;
    logic [31:0] value;
    reg_write(sw, addr, data, resp);
    check(resp == 2'b10, $sformatf("SW%0d %s: write of %08h answered %0d, expected SLVERR", sw,
                                   what, data, resp));
    rd(sw, addr, value);
    check(value == kept, $sformatf("SW%0d %s: register reads %08h after the refused write, expected %08h",
                                   sw, what, value, kept));
  endtask

  task automatic expect_taken(int sw, logic [CSR_ADDR_W-1:0] addr, logic [31:0] data,
                              string what);
    logic [31:0] value;
    wr(sw, addr, data);
    rd(sw, addr, value);
    check(value == data, $sformatf("SW%0d %s: reads %08h after writing %08h", sw, what, value,
                                   data));
  endtask

  task automatic test_sync_regs();
    reset_all();
    for (int sw = 0; sw < NUM_SWITCHES; sw++) begin
      wait_init(sw);
      expect_refused(sw, REG_SYNC_THRESH, 32'h0000_0212, THRESH_DEFAULT, "COLDSTART_THRESH 1");
      expect_refused(sw, REG_SYNC_THRESH, 32'h0000_0221, THRESH_DEFAULT, "INTEGRATE_THRESH 1");
      expect_refused(sw, REG_SYNC_THRESH, 32'h0000_0202, THRESH_DEFAULT, "COLDSTART_THRESH 0");
      expect_refused(sw, REG_SYNC_THRESH, 32'h0000_0220, THRESH_DEFAULT, "INTEGRATE_THRESH 0");
      expect_refused(sw, REG_SYNC_TIMERS, 32'h0202_0202, TIMERS_DEFAULT,
                     "CS_WINDOW equal to LISTEN_TIMEOUT");
      expect_refused(sw, REG_SYNC_TIMERS, 32'h0202_0105, TIMERS_DEFAULT,
                     "CS_WINDOW below LISTEN_TIMEOUT");
      expect_refused(sw, REG_SYNC_K, 32'h3, 32'h0, "k of 3");
      expect_taken(sw, REG_SYNC_THRESH, 32'h0000_0322, "SYNC_THRESH 3");
      expect_taken(sw, REG_SYNC_THRESH, 32'h0000_0232, "COLDSTART_THRESH 3");
      expect_refused(sw, REG_SYNC_THRESH, 32'h0000_0212, 32'h0000_0232,
                     "COLDSTART_THRESH 1 after a legal write");
      expect_taken(sw, REG_SYNC_TIMERS, 32'h0302_0605, "CS_WINDOW of LISTEN_TIMEOUT + 1");
      expect_refused(sw, REG_SYNC_TIMERS, 32'h0302_0505, 32'h0302_0605,
                     "CS_WINDOW equal to LISTEN_TIMEOUT after a legal write");
      expect_refused(sw, REG_SYNC_K, 32'h2, 32'h0, "k of 2 with SYNC_THRESH 2");
      expect_refused(sw, REG_SYNC_THRESH, 32'h0000_0032, 32'h0000_0232, "SYNC_THRESH 0 with k of 0");
      expect_taken(sw, REG_SYNC_THRESH, 32'h0000_0532, "SYNC_THRESH 5");
      expect_taken(sw, REG_SYNC_K, 32'h2, "k of 2 with SYNC_THRESH 5");
      expect_refused(sw, REG_SYNC_THRESH, 32'h0000_0432, 32'h0000_0532, "SYNC_THRESH 4 with k of 2");
      expect_taken(sw, REG_SYNC_K, 32'h1, "k of 1 with SYNC_THRESH 5");
      expect_taken(sw, REG_SYNC_THRESH, 32'h0000_0332, "SYNC_THRESH 3 with k of 1");
    end
  endtask

  // ==========================================================================
  // A faulty master alone
  // ==========================================================================

  // Cold-start and integration thresholds of 2 keep one master from starting
  // or joining a cluster, whatever it sends on its own VL
  task automatic faulty_phase(nk_es_fault_e fault, int cycles, string what);
    int ca_before = sync_sent_by_switch[CM_SWITCH][TYPE_CA];
    int cp_before = sync_sent_by_switch[CM_SWITCH][TYPE_CP];
    es_fault(0, fault);
    for (int c = 0; c < cycles; c++) begin
      #(SYNC_PERIOD_NS * 1ns);
      for (int sw = 0; sw < NUM_SWITCHES; sw++) begin
        int state;
        bit synced;
        int members;
        sync_state(sw, state, synced, members);
        check(!synced && state != STATE_SYNC && state != STATE_TENTATIVE,
              $sformatf("%s: SW%0d in state %0d (synced %0d) in cycle %0d", what, sw, state, synced,
                        c));
      end
    end
    check(sync_sent_by_switch[CM_SWITCH][TYPE_CA] == ca_before &&
          sync_sent_by_switch[CM_SWITCH][TYPE_CP] == cp_before,
          $sformatf("%s: the compression master sent %0d CA and %0d CP frames", what,
                    sync_sent_by_switch[CM_SWITCH][TYPE_CA] - ca_before,
                    sync_sent_by_switch[CM_SWITCH][TYPE_CP] - cp_before));
  endtask

  task automatic test_faulty_alone();
    logic [31:0] state;
    start_network(0);
    es_power_up(0);
    faulty_phase(ES_CS_ALWAYS, 15, "CS frames of one master");
    rd(CM_SWITCH, REG_SYNC_STATUS, state);
    check(state[1:0] == STATE_COLDSTART, $sformatf("compression master in state %0d after %0d cycles of silence but one master, expected COLDSTART",
                                               state[1:0], 15));
    faulty_phase(ES_IN_ALWAYS, 15, "IN frames of one master");
    faulty_phase(ES_CORRECT, 15, "one correct master");
  endtask

  // ==========================================================================
  // Listen timers out of phase
  // ==========================================================================

  // Two masters whose CS frames fall in different cycles still meet in one
  // cold-start window, because CS_WINDOW exceeds LISTEN_TIMEOUT
  task automatic test_listen_phase();
    bit ok;
    int cycles;
    int low;
    int high;
    start_network(0);
    es_power_up(0);
    #(SYNC_PERIOD_NS * 1ns + 7100ns);
    es_power_up(3);
    wait_synced('1, 5'b01001, 40, ok, cycles);
    check(ok, $sformatf("two masters out of phase not synchronized after %0d cycles", cycles));
    if (ok) begin
      real value = spread(8'b0100_1111, low, high);
      check(value <= 100.0, $sformatf("two masters: spread %.3f ns (%s to %s)", value,
                                       node_name(low), node_name(high)));
    end
  endtask

  // ==========================================================================
  // Too few masters for k
  // ==========================================================================

  // Without 2k + 1 masters no collection of the CM is full, so it never
  // reports itself synchronized. SYNC_THRESH is 2k + 1, the least that the
  // register rules allow, and the CM never writes RATE.
  task automatic short_of_masters(int k, logic [NUM_ES-1:0] masters, int cycles);
    logic [31:0] rate;
    start_network(k);
    for (int e = 0; e < NUM_ES; e++) if (masters[e]) es_power_up(e);
    for (int c = 0; c < cycles; c++) begin
      int state;
      bit synced;
      int members;
      #(SYNC_PERIOD_NS * 1ns);
      sync_state(CM_SWITCH, state, synced, members);
      check(!synced, $sformatf("k %0d with %0d masters: compression master synchronized in cycle %0d",
                               k, popcount8(int'(masters)), c));
      if (!sync_answered) break;
    end
    rd(CM_SWITCH, REG_RATE, rate);
    check(rate == 0, $sformatf("k %0d with %0d masters: compression master RATE %08h without a midpoint",
                               k, popcount8(int'(masters)), rate));
  endtask

  task automatic test_k_short();
    short_of_masters(1, 5'b01001, 30);
    short_of_masters(2, 5'b01111, 30);
  endtask

  // ==========================================================================
  // Faulty sync frames in a running network
  // ==========================================================================

  task automatic start_and_sync(int k, output bit ok);
    int cycles;
    start_network(k);
    for (int e = 0; e < NUM_ES; e++) es_power_up(e);
    wait_synced('1, '1, 150, ok, cycles);
    check(ok, $sformatf("network not synchronized after %0d cycles", cycles));
  endtask

  task automatic drain_faults(int sw);
    logic [31:0] status;
    rd(sw, REG_FAULT_STATUS, status);
    for (int i = 0; i < int'(status[4:0]); i++) wr(sw, REG_FAULT_POP, 1);
    wr(sw, REG_FAULT_STATUS, 32'h0001_0000);
  endtask

  // Records of the payload and port checks of ES0's VL, and all others
  task automatic count_faults(int sw, output int payload, output int wrong_port,
                              output int others);
    logic [31:0] status;
    payload    = 0;
    wrong_port = 0;
    others     = 0;
    rd(sw, REG_FAULT_STATUS, status);
    for (int i = 0; i < int'(status[4:0]); i++) begin
      logic [31:0] info;
      rd(sw, REG_FAULT_INFO, info);
      if (info[7:0] == FAULT_SYNC_PAYLOAD && info[11:8] == 0 && info[27:16] == MASTER_VL_BASE)
        payload++;
      else if (info[7:0] == FAULT_VL_PORT && info[11:8] == 1 && info[27:16] == MASTER_VL_BASE)
        wrong_port++;
      else others++;
      wr(sw, REG_FAULT_POP, 1);
    end
  endtask

  task automatic test_sync_frames();
    bit              ok;
    nk_sync_fields_t f;
    logic [31:0]     drop_vl_before;
    logic [31:0]     drop_vl_after;
    logic [31:0]     fcs_before;
    logic [31:0]     fcs_after;
    logic [31:0]     drop_port1_before;
    logic [31:0]     drop_port1_after;
    int              reint_before[NUM_SWITCHES];
    int              reint_after[NUM_SWITCHES];
    int              matched;
    int              port_matched;
    int              others;
    int              low;
    int              high;
    real             value;

    start_and_sync(1, ok);
    if (!ok) return;
    #(5 * SYNC_PERIOD_NS * 1ns);
    drain_faults(0);
    read_reintegrations(reint_before);
    rd(0, counter_reg(0, CNT_DROP_VL), drop_vl_before);
    rd(0, counter_reg(0, CNT_RX_FCS_ERR), fcs_before);
    rd(0, counter_reg(1, CNT_DROP_VL), drop_port1_before);

    // Frames on ES0's own VL that its VL entry forbids
    f = '{vl: MASTER_VL_BASE, ftype: TYPE_CA, master: 0, cycle: 7, membership: 8'h01, tc: 0,
          sa: es_mac(0)};
    es_inject(0, sync_bytes(f, 0));
    #3us;
    f.ftype      = TYPE_CP;
    f.membership = 8'hFF;
    es_inject(0, sync_bytes(f, 0));
    #3us;
    f.ftype      = TYPE_IN;
    f.master     = 1;
    f.membership = 8'h02;
    es_inject(0, sync_bytes(f, 0));
    #3us;
    f.ftype  = TYPE_CS;
    es_inject(0, sync_bytes(f, 0));
    #3us;
    f.ftype  = 5;
    f.master = 0;
    es_inject(0, sync_bytes(f, 0));
    #3us;

    // A good IN frame with a bad FCS, and ES0's VL on ES1's port
    f.ftype      = TYPE_IN;
    f.membership = 8'h01;
    es_inject(0, sync_bytes(f, 1), 1);
    #3us;
    f.sa = es_mac(1);
    es_inject(1, sync_bytes(f, 0));
    #(3 * SYNC_PERIOD_NS * 1ns);

    rd(0, counter_reg(0, CNT_DROP_VL), drop_vl_after);
    rd(0, counter_reg(0, CNT_RX_FCS_ERR), fcs_after);
    rd(0, counter_reg(1, CNT_DROP_VL), drop_port1_after);
    check(drop_vl_after - drop_vl_before == 5,
          $sformatf("SW0 port 0 counted %0d CNT_DROP_VL for five sync frames its VL forbids",
                    drop_vl_after - drop_vl_before));
    check(fcs_after - fcs_before == 1, $sformatf("SW0 port 0 counted %0d FCS errors, expected 1",
                                                 fcs_after - fcs_before));
    check(drop_port1_after - drop_port1_before == 1,
          $sformatf("SW0 port 1 counted %0d CNT_DROP_VL for a VL of port 0, expected 1",
                    drop_port1_after - drop_port1_before));

    count_faults(0, matched, port_matched, others);
    check(matched == 5, $sformatf("SW0 logged %0d FAULT_SYNC_PAYLOAD records for port 0 VL %0d, expected 5",
                                  matched, MASTER_VL_BASE));
    check(port_matched == 1, $sformatf("SW0 logged %0d FAULT_VL_PORT records for port 1 VL %0d, expected 1",
                                       port_matched, MASTER_VL_BASE));
    if (others > 0) note($sformatf("SW0 logged %0d further fault records", others));

    read_reintegrations(reint_after);
    for (int sw = 0; sw < NUM_SWITCHES; sw++) begin
      check(reint_after[sw] == reint_before[sw],
            $sformatf("SW%0d reintegrated after forbidden sync frames", sw));
    end
    value = spread('1, low, high);
    check(value <= 100.0, $sformatf("spread %.3f ns after forbidden sync frames (%s to %s)", value,
                                     node_name(low), node_name(high)));
  endtask

  // ==========================================================================
  // Two cliques
  // ==========================================================================

  task automatic host_step(int sw, longint delta);
    wr(sw, REG_STEP_LO, 32'(delta));
    wr(sw, REG_STEP_HI, 32'(delta >> 32));
  endtask

  // One node is stepped away from the cluster and must come back to it
  // without leaving SYNC, because the cluster's frames outside its window
  // carry more members than its own count
  task automatic clique_phase(int sw, longint delta);
    int  reint_before[NUM_SWITCHES];
    int  reint_after[NUM_SWITCHES];
    int  low;
    int  high;
    real value;
    real worst = 0.0;

    read_reintegrations(reint_before);
    host_step(sw, delta);
    #2us;
    value = spread('1, low, high);
    check(value > 1000.0, $sformatf("step of %0d ns on SW%0d left a spread of %.3f ns", delta, sw,
                                    value));
    #(6 * SYNC_PERIOD_NS * 1ns);
    for (int r = 0; r < 10; r++) begin
      value = spread('1, low, high);
      if (value > worst) worst = value;
      #(SYNC_PERIOD_NS * 1ns);
    end
    check(worst <= 100.0, $sformatf("SW%0d stepped by %0d ns: spread %.3f ns after merging", sw,
                                    delta, worst));
    read_reintegrations(reint_after);
    check(reint_after[sw] == reint_before[sw],
          $sformatf("SW%0d went back to INTEGRATE to merge cliques", sw));
  endtask

  task automatic test_cliques();
    bit ok;
    start_and_sync(1, ok);
    if (!ok) return;
    #(5 * SYNC_PERIOD_NS * 1ns);
    clique_phase(2, 5000);
    clique_phase(CM_SWITCH, -4000);
  endtask

  // ==========================================================================
  // Loss of every master
  // ==========================================================================

  task automatic test_master_loss();
    bit ok;
    int cycles;
    int reint_before[NUM_SWITCHES];
    int reint_after[NUM_SWITCHES];
    int low;
    int high;
    real value;

    start_and_sync(1, ok);
    if (!ok) return;
    #(3 * SYNC_PERIOD_NS * 1ns);
    read_reintegrations(reint_before);
    for (int e = 0; e < NUM_ES; e++) es_fault(e, ES_SILENT);
    #(10 * SYNC_PERIOD_NS * 1ns);
    read_reintegrations(reint_after);
    for (int sw = 0; sw < NUM_SWITCHES; sw++) begin
      int state;
      bit synced;
      int members;
      sync_state(sw, state, synced, members);
      check(!synced, $sformatf("SW%0d still synchronized ten cycles after every master stopped",
                               sw));
      check(reint_after[sw] > reint_before[sw],
            $sformatf("SW%0d REINTEGRATIONS did not count the loss of every master", sw));
    end

    for (int e = 0; e < NUM_ES; e++) es_fault(e, ES_CORRECT);
    wait_synced('1, '1, 150, ok, cycles);
    check(ok, $sformatf("network not synchronized again %0d cycles after the masters returned",
                        cycles));
    if (ok) begin
      #(3 * SYNC_PERIOD_NS * 1ns);
      value = spread('1, low, high);
      check(value <= 100.0, $sformatf("spread %.3f ns after reintegration (%s to %s)", value,
                                       node_name(low), node_name(high)));
    end
  endtask

  // ==========================================================================
  // Step while a forwarded sync frame waits behind a long BE frame
  // ==========================================================================

  function automatic nk_bytes_t long_be_frame();
    nk_bytes_t   bytes;
    logic [47:0] sa = es_mac(1);
    logic [31:0] fcs;
    repeat (6) bytes.push_back(8'hFF);
    for (int i = 5; i >= 0; i--) bytes.push_back(sa[8*i+:8]);
    bytes.push_back(8'h08);
    bytes.push_back(8'h00);
    while (bytes.size() < MAX_FRAME_BYTES - FCS_BYTES) bytes.push_back(8'(bytes.size()));
    fcs = crc32(bytes);
    for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
    return bytes;
  endfunction

  // ES0 sends a CS frame at each of its cycle starts and never starts a
  // cluster alone. A 9,216-byte broadcast from ES1 keeps SW0's port 2 busy
  // when the CS frame is due there, and SW0 is stepped during the wait. The
  // residence check of every forwarded frame does the rest.
  task automatic test_residence_step();
    logic [31:0] steps_before;
    logic [31:0] steps_after;
    int          checked_before;
    longint      deltas[3] = '{2500, -3700, 1200};

    start_network(0);
    es_power_up(0);
    es_power_up(1);
    es_fault(1, ES_SILENT);
    es_fault(0, ES_CS_ALWAYS);
    #(2 * SYNC_PERIOD_NS * 1ns);
    rd(0, REG_STEP_COUNT, steps_before);
    checked_before = residence_checked;
    residence_longest_ns = 0.0;

    for (int i = 0; i < 3; i++) begin
      real     l0 = nk_net_top.u_es0.local_now();
      real     to_start = (real'(nk_net_top.u_es0.cur_cycle + 1) * SYNC_PERIOD_NS - l0) /
                          nk_net_top.u_es0.rate_now();
      realtime cycle_start = $realtime + to_start * 1ns;
      if (to_start < 9000.0) begin
        cycle_start += SYNC_PERIOD_NS * 1ns;
      end
      #(cycle_start - $realtime - 7400ns);
      es_inject(1, long_be_frame());
      #(7400ns + 3000ns);
      host_step(0, deltas[i]);
      #(2 * SYNC_PERIOD_NS * 1ns);
    end

    rd(0, REG_STEP_COUNT, steps_after);
    check(steps_after - steps_before == 3, $sformatf("SW0 applied %0d of 3 steps",
                                                     steps_after - steps_before));
    check(residence_checked > checked_before, "no forwarded CS frame was checked");
    check(residence_longest_ns > 5000.0,
          $sformatf("longest residence %.3f ns, so no CS frame waited behind the long frame",
                    residence_longest_ns));
  endtask

  // ==========================================================================
  // Instant of a generated frame
  // ==========================================================================

  function automatic real es_last_offset(int es);
    case (es)
      0:       return nk_net_top.u_es0.last_offset;
      1:       return nk_net_top.u_es1.last_offset;
      2:       return nk_net_top.u_es2.last_offset;
      3:       return nk_net_top.u_es3.last_offset;
      default: return nk_net_top.u_es4.last_offset;
    endcase
  endfunction

  // The CA of a cold start leaves the compression master with its SFD at
  // E + COMP_DELAY, the instant at which the masters expect it. The offsets
  // that the masters then take from the CPs are written to results.txt.
  task automatic test_ca_instant();
    bit ok;
    int cycles;

    check_ca_instant = 1;
    start_network(1);
    fork
      begin
        for (int e = 0; e < NUM_ES; e++) begin
          #(e == 0 ? 2000ns : 23300ns);
          es_power_up(e);
        end
      end
    join_none

    wait_synced('1, '1, 150, ok, cycles);
    check(ok, $sformatf("network not synchronized after %0d cycles", cycles));
    check(ca_instant_checked > 0, "the compression master sent no CA");
    $fwrite(results_fd, "CA frames checked %0d, last SFD error %.3f ns, worst %.3f ns\n",
            ca_instant_checked, ca_instant_last_ns, ca_instant_worst_ns);

    $fwrite(results_fd, "cycle  master offsets from the CP, ns [ES0 ES1 ES2 ES3 ES4]\n");
    for (int c = 0; c < 5; c++) begin
      #(SYNC_PERIOD_NS * 1ns);
      $fwrite(results_fd, "%5d", c);
      for (int e = 0; e < NUM_ES; e++) $fwrite(results_fd, " %8.3f", es_last_offset(e));
      $fwrite(results_fd, "\n");
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    $assertoff;
    $timeformat(-9, 3, " ns", 14);
    net_init();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "precision";
    if (!$value$plusargs("OUT=%s", out_folder)) out_folder = ".";
    void'($value$plusargs("CABLE_SHORT=%d", cable_short_ns));
    cable_register_short_ns = cable_short_ns;
    results_fd = $fopen({out_folder, "/results.txt"}, "w");
    if (results_fd == 0) check(0, $sformatf("cannot write results.txt in %s", out_folder));
    $fwrite(results_fd, "test %s\n", test_name);
    #100ns;

    case (test_name)
      "precision":     test_precision();
      "sync_regs":     test_sync_regs();
      "faulty_alone":  test_faulty_alone();
      "listen_phase":  test_listen_phase();
      "k_short":       test_k_short();
      "sync_frames":   test_sync_frames();
      "cliques":       test_cliques();
      "master_loss":   test_master_loss();
      "residence_step": test_residence_step();
      "ca_instant":     test_ca_instant();
      default:         check(0, $sformatf("unknown test %s", test_name));
    endcase

    $fwrite(results_fd, "%0d passed, %0d failed\n", checks_passed, checks_failed);
    $fclose(results_fd);
    $display("simulated %.1f us", $realtime / 1us);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $fflush();
    exit((checks_failed == 0 && checks_passed > 0) ? 0 : 1);
  end

endmodule
