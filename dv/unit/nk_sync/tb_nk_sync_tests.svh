// ============================================================================
// tb_nk_sync_tests.svh : directed and random tests of the sync testbench
// ============================================================================

// ==========================================================================
// Registers
// ==========================================================================

task automatic test_regs();
  int offsets  [$];
  int read_only[6] = '{R_STATUS, R_INTEG_CYCLE, R_LAST_CORR, R_OUTSIDE, R_REINT, R_BIAS};
  for (int offset = 0; offset <= 'hFC; offset += 4) offsets.push_back(offset);

  // Reset values and unmapped offsets
  foreach (offsets[i]) reg_expect(offsets[i]);

  // Limits of SYNC_K, SYNC_THRESH and SYNC_TIMERS
  reg_write(R_K, 3);
  reg_expect(R_K);
  reg_write(R_K, 32'hFFFF_FFFE);
  reg_expect(R_K);
  reg_write(R_K, 32'h0000_0007);
  reg_expect(R_K);
  reg_write(R_THRESH, 32'h0000_0221);
  reg_expect(R_THRESH);
  reg_write(R_THRESH, 32'h0000_0212);
  reg_expect(R_THRESH);
  reg_write(R_THRESH, 32'h0000_0202);
  reg_expect(R_THRESH);
  reg_write(R_THRESH, 32'h0000_0220);
  reg_expect(R_THRESH);
  reg_write(R_THRESH, 32'hFFFF_F022);
  reg_expect(R_THRESH);
  reg_write(R_THRESH, 32'h0000_0333);
  reg_expect(R_THRESH);
  reg_write(R_TIMERS, 32'h0202_0202);
  reg_expect(R_TIMERS);
  reg_write(R_TIMERS, 32'h0202_01FF);
  reg_expect(R_TIMERS);
  reg_write(R_TIMERS, 32'h0202_FFFF);
  reg_expect(R_TIMERS);
  reg_write(R_TIMERS, 32'h0202_0302);
  reg_expect(R_TIMERS);
  reg_write(R_TIMERS, 32'h0504_0A09);
  reg_expect(R_TIMERS);
  reg_write(R_TIMERS, 32'h0101_0100);
  reg_expect(R_TIMERS);

  // Read-only registers ignore writes
  foreach (read_only[i]) begin
    reg_write(read_only[i], 32'hFFFF_FFFF);
    reg_expect(read_only[i]);
  end

  // Random writes, each read back; the unit stays disabled
  repeat (300) begin
    int        offset;
    bit [31:0] data;
    offset = offsets[$urandom_range(0, offsets.size()-1)];
    data   = $urandom;
    if ($urandom_range(0, 3) == 0) data[15:0] = 16'($urandom_range(0, 3));
    if (offset == R_CTRL) data[0] = 1'b0;
    reg_write(offset, data);
    reg_expect(offset);
  end
endtask

// ==========================================================================
// Startup counterexamples
// ==========================================================================

// Masters that should be stepped to are placed ahead of the unit, so that
// each step moves local time forward past the close of the collection

// CS frames of one master alone never start a cluster
task automatic test_cs_threshold();
  master_c faulty;
  reg_write(R_THRESH, 32'h0000_0212);
  reg_write(R_THRESH, 32'h0000_0202);
  reg_expect(R_THRESH);
  configure(1, 0, 'h0F);
  faulty              = add_master(3, MODE_SCRIPT, -0.45 * PERIOD, 40.0, 120.0);
  faulty.send_type    = SYNC_TYPE_CS;
  faulty.repeat_count = 2;
  start_nodes();
  repeat (24) begin
    run_cycles(1);
    check(dut_state == ST_INTEGRATE || dut_state == ST_COLDSTART, $sformatf(
          "state %0d on the CS frames of one master", dut_state));
  end
  check(frames_taken == 0, $sformatf("%0d frames sent on one master's CS frames", frames_taken));
endtask

// IN frames of one master alone never make the CM integrate; a second
// master of the same time base does
task automatic test_int_threshold();
  master_c lone;
  master_c second;
  reg_write(R_THRESH, 32'h0000_0221);
  reg_write(R_THRESH, 32'h0000_0220);
  reg_expect(R_THRESH);
  configure(1, 0, 'h0F);
  lone              = add_master(3, MODE_SCRIPT, 1000.0, -30.0, 60.0);
  lone.repeat_count = 2;
  start_nodes();
  repeat (12) begin
    run_cycles(1);
    check(dut_state != ST_SYNC && !dut_synced, "CM integrated on one master's IN frames");
  end
  check(frames_taken == 0, $sformatf("%0d frames sent on one master's IN frames", frames_taken));

  second = add_master(5, MODE_SCRIPT, 1010.0, -30.0, 20.0);
  second.start(true_ns());
  run_cycles(6);
  check(dut_state == ST_SYNC, "CM did not integrate on two masters of one time base");
endtask

// Masters whose listen timers are out of phase meet in one cold-start window
task automatic test_cs_window();
  real phases[3] = '{-0.25, -0.45, -0.6};
  reg_write(R_TIMERS, 32'h0202_0202);
  reg_expect(R_TIMERS);
  configure(1, 0, 'h0F);
  for (int m = 0; m < 3; m++) begin
    master_c node;
    node       = add_master(m, MODE_PROTOCOL, phases[m] * PERIOD, 30.0 * (m - 1), 40.0 * m);
    node.timer = m;
  end
  start_nodes();
  run_cycles(24);
  check(dut_state == ST_SYNC && dut_synced, $sformatf(
        "CM not synchronized after cold start (state %0d)", dut_state));
  for (int m = 0; m < 3; m++)
    check(masters[m].state == ST_SYNC, $sformatf("master %0d not synchronized", m));
endtask

// Two masters that only send CS frames open a CA, and a single master follows
// it, so the CM counts one IN frame per collection in TENTATIVE
task automatic test_tentative_count();
  master_c node;
  configure(1, 0, 'h0F);
  for (int m = 1; m < 3; m++) begin
    node           = add_master(m, MODE_SCRIPT, -0.3 * PERIOD - 900.0 * m, 20.0, 50.0);
    node.send_type = SYNC_TYPE_CS;
  end
  node       = add_master(0, MODE_PROTOCOL, -0.45 * PERIOD, -20.0, 80.0);
  node.timer = 9;
  start_nodes();
  run_cycles(16);
  check(frames_taken > 0, "no CA sent on the CS frames of two masters");
endtask

// ==========================================================================
// Faults, cliques and loss
// ==========================================================================

// Masters of one time base, offset ns ahead of the unit
task automatic cluster(int count, real offset, int first = 0, real jitter = 20.0);
  for (int m = first; m < first + count; m++) begin
    master_c node;
    node = add_master(m, MODE_SCRIPT, offset + 7.0 * m, 60.0 - 30.0 * (m % 5),
                      real'(($urandom_range(0, 30)) * 10));
    node.jitter_ns = jitter;
  end
endtask

task automatic test_faulty_base();
  master_c faulty;
  configure(1, 0, 'h0F);
  cluster(3, 1000.0);
  faulty = add_master(3, MODE_SCRIPT, -0.45 * PERIOD, 90.0, 100.0);
  start_nodes();
  run_cycles(20);
  check(dut_state == ST_SYNC && dut_synced, "CM lost synchronization to a faulty master");
  check(model.outside_count >= 15, $sformatf("only %0d frames counted outside", model.outside_count
        ));
endtask

task automatic test_two_cliques();
  configure(1, 0, 'h0F);
  cluster(2, 1000.0);
  start_nodes();
  run_cycles(6);
  check(dut_state == ST_SYNC && model.membership == 'h03, "CM not in the first clique");
  cluster(3, 1000.0, 2);
  for (int m = 2; m < 5; m++) masters[m].start(true_ns());
  run_cycles(8);
  check(dut_state == ST_SYNC && model.membership == 'h1C, $sformatf(
        "CM did not join the larger clique (membership %02h)", model.membership));
  check(model.outside_count >= 10, "first clique's frames not counted outside");
endtask

// A compression master of the bench, offset ns ahead of the unit
task automatic vcm_start(master_c node, real offset, int membership);
  node.mode       = MODE_VCM;
  node.vl         = CP_VL;
  node.phase_ns   = MAX_TX + COMP;
  node.offset     = offset + local_real() - true_ns();
  node.membership = membership;
  node.jitter_ns  = 15.0;
endtask

task automatic test_two_cliques_client();
  master_c larger;
  configure(0, 0, 'h0F);
  vcm      = new(0);
  vcm.port = 1;
  vcm_start(vcm, 1500.0, 'h03);
  start_nodes();
  run_cycles(6);
  check(dut_state == ST_SYNC && dut_synced, "client not synchronized to the first clique");
  larger      = add_master(6, MODE_VCM, 0.0);
  larger.port = 2;
  vcm_start(larger, 3000.0, 'h1C);
  larger.start(true_ns());

  // The first clique's CM then joins too, or its CP would come first in
  // every collection and hide the larger clique's
  repeat (8) begin
    run_cycles(1);
    if (model.membership == 'h1C) vcm.active = 0;
  end
  check(dut_state == ST_SYNC && model.membership == 'h1C, $sformatf(
        "client did not join the larger clique (membership %02h)", model.membership));
  check(frames_taken == 0, "client generated frames");
endtask

task automatic test_loss();
  configure(1, 0, 'h0F);
  cluster(3, 1000.0);
  start_nodes();
  run_cycles(5);
  for (int m = 0; m < 3; m++) masters[m].active = 0;
  run_cycles(8);
  check(dut_state != ST_SYNC && !dut_synced, "CM still synchronized with every master lost");
  for (int m = 0; m < 3; m++) begin
    masters[m].offset += 800.0;
    masters[m].start(true_ns());
  end
  run_cycles(6);
  check(dut_state == ST_SYNC && dut_synced, "CM did not reintegrate");
  check(model.reintegrations == 1, $sformatf("REINTEGRATIONS %0d, expected 1", model.reintegrations
        ));
endtask

task automatic test_loss_client();
  configure(0, 0, 'h0F);
  vcm = new(0);
  vcm_start(vcm, 1500.0, 'h07);
  start_nodes();
  run_cycles(5);
  vcm.active = 0;
  run_cycles(5);
  check(dut_state == ST_INTEGRATE && !dut_synced, "client still synchronized without CP");
  vcm.offset += 800.0;
  vcm.start(true_ns());
  run_cycles(5);
  check(dut_state == ST_SYNC && dut_synced, "client did not reintegrate");
  check(model.reintegrations == 1, $sformatf("REINTEGRATIONS %0d, expected 1", model.reintegrations
        ));
endtask

// Disabling the unit or changing its role returns it to INTEGRATE without
// counting a reintegration
task automatic test_ctrl();
  int frames_before;
  configure(1, 0, 'h0F);
  cluster(3, 1000.0);
  start_nodes();
  run_cycles(5);
  check(dut_synced, "CM not synchronized before ENABLE is cleared");

  // Each write follows a compare, after the close and before the next frames

  reg_write(R_CTRL, 0);
  frames_before = frames_taken;
  run_cycles(3);
  check(dut_state == ST_INTEGRATE && !dut_synced, "disabled unit not in INTEGRATE");
  check(frames_taken == frames_before, "disabled unit sent frames");

  foreach (masters[i]) if (masters[i] != null) masters[i].offset += 800.0;
  reg_write(R_CTRL, 3);
  run_cycles(4);
  check(dut_synced, "CM not synchronized again after ENABLE is set");

  reg_write(R_CTRL, 1);
  frames_before = frames_taken;
  run_cycles(4);
  check(dut_state == ST_INTEGRATE && !dut_synced, "client on IN frames alone left INTEGRATE");
  check(frames_taken == frames_before, "client sent frames");
  check(model.reintegrations == 0, "SYNC_CTRL write counted as a reintegration");
endtask

// A host step moves the unit off its masters, and it steps back to them
task automatic test_host_step();
  configure(1, 0, 'h0F);
  cluster(3, 1000.0);
  start_nodes();
  run_cycles(5);
  host_step(-500);
  run_cycles(5);
  check(dut_state == ST_SYNC && dut_synced, "CM did not return to its masters after a host step");
  check(model.outside_count >= 3, "frames after the host step not counted outside");

  segment_restart();
  configure(0, 0, 'h0F);
  vcm = new(0);
  vcm_start(vcm, 1500.0, 'h07);
  start_nodes();
  run_cycles(5);
  host_step(-500);
  run_cycles(6);
  check(dut_state == ST_SYNC && dut_synced, "client did not return to its CM after a host step");
endtask

// ==========================================================================
// Fault-tolerant midpoint
// ==========================================================================

task automatic segment_restart();
  if ($test$plusargs("dbg")) $display("TB segment at cycle %0d", cyc);
  clear_nodes();
  bench_reset($urandom_range(4, 40));
  release_reset();
endtask

// k from 0 to 2 with exactly 2k + 1 masters and with one fewer, which never
// makes a full collection
task automatic test_k();
  int cases[5][2] = '{'{0, 2}, '{1, 2}, '{1, 3}, '{2, 4}, '{2, 5}};
  foreach (cases[i]) begin
    bit enough;
    enough = cases[i][1] >= 2 * cases[i][0] + 1;
    segment_restart();
    configure(1, cases[i][0], 'h0F);
    cluster(cases[i][1], 1000.0, 0, 40.0);
    start_nodes();
    repeat (10) begin
      run_cycles(1);
      if (!enough)
        check(!dut_synced, $sformatf(
              "k %0d with %0d masters synchronized", cases[i][0], cases[i][1]));
    end
    if (enough)
      check(dut_synced, $sformatf(
            "k %0d with %0d masters not synchronized", cases[i][0], cases[i][1]));
  end
endtask

// ==========================================================================
// Full collections and the SYNC_THRESH rule
// ==========================================================================

// A write answered as the rules say, then read back
task automatic rule_write(int offset, bit [31:0] data, bit refused, bit [31:0] reads, string what);
  bit [31:0] rdata;
  bit        err;
  bit        model_err;
  reg_access(1'b1, offset, data, rdata, err);
  model_write(offset, data, model_err);
  check(err == refused && model_err == refused, $sformatf(
        "%s: write of %08h to %03h answered %s", what, data, offset, err ? "SLVERR" : "OKAY"));
  reg_read(offset, rdata);
  check(rdata == reads, $sformatf("%s: %03h reads %08h, expected %08h", what, offset, rdata, reads
        ));
endtask

// SYNC_THRESH is at least 2 x SYNC_K + 1, checked on writes of either
// register; a refused write leaves every field of the register as it was
task automatic test_thresh_k();
  rule_write(R_K, 1, 1, 0, "k of 1 with SYNC_THRESH 2");
  rule_write(R_K, 2, 1, 0, "k of 2 with SYNC_THRESH 2");
  rule_write(R_THRESH, 'h0022, 1, 'h0222, "SYNC_THRESH 0 with k of 0");
  rule_write(R_THRESH, 'h0133, 0, 'h0133, "SYNC_THRESH 1 with k of 0");
  rule_write(R_K, 1, 1, 0, "k of 1 with SYNC_THRESH 1");
  rule_write(R_THRESH, 'h0322, 0, 'h0322, "SYNC_THRESH 3 with k of 0");
  rule_write(R_K, 1, 0, 1, "k of 1 with SYNC_THRESH 3");
  rule_write(R_THRESH, 'h0222, 1, 'h0322, "SYNC_THRESH 2 with k of 1");
  rule_write(R_THRESH, 'h02FF, 1, 'h0322, "SYNC_THRESH 2 with k of 1 and other fields");
  rule_write(R_THRESH, 'h0345, 0, 'h0345, "SYNC_THRESH 3 with k of 1 and other fields");
  rule_write(R_K, 2, 1, 1, "k of 2 with SYNC_THRESH 3");
  rule_write(R_THRESH, 'h0522, 0, 'h0522, "SYNC_THRESH 5 with k of 1");
  rule_write(R_K, 2, 0, 2, "k of 2 with SYNC_THRESH 5");
  rule_write(R_THRESH, 'h0422, 1, 'h0522, "SYNC_THRESH 4 with k of 2");
  rule_write(R_THRESH, 'h0F22, 0, 'h0F22, "SYNC_THRESH 15 with k of 2");
  rule_write(R_K, 3, 1, 2, "k of 3");
  rule_write(R_K, 0, 0, 0, "k of 0 with SYNC_THRESH 15");
  rule_write(R_THRESH, 'h0222, 0, 'h0222, "SYNC_THRESH 2 with k of 0");

  // Every pair of values, each write checked against the model
  for (int k = 0; k < 4; k++) begin
    for (int sync_thresh = 0; sync_thresh < 16; sync_thresh++) begin
      reg_write(R_THRESH, {20'd0, 4'(sync_thresh), 8'h22});
      reg_expect(R_THRESH);
      reg_write(R_K, k);
      reg_expect(R_K);
    end
  end

  // The rule holds while the unit runs, with no change to its state
  reg_write(R_K, 0);
  reg_write(R_THRESH, 'h0222);
  configure(1, 1, 'h0F);
  cluster(3, 1000.0);
  start_nodes();
  run_cycles(5);
  check(dut_synced, "CM with k of 1 not synchronized on three masters");
  rule_write(R_THRESH, 'h0222, 1, 'h0322, "SYNC_THRESH 2 while synchronized with k of 1");
  rule_write(R_K, 2, 1, 1, "k of 2 while synchronized with SYNC_THRESH 3");
  run_cycles(3);
  check(dut_synced, "CM lost synchronization over refused writes");
endtask

// Collections short of 2k + 1 masters neither report SYNCED nor clear the
// failure count. CLIQUE_CYCLES is 3 here, so two short collections between
// full ones never reintegrate the CM, and three do.
task automatic short_pattern(int k, int count);
  int reint_before;
  configure(1, k, 'h0F, 1'b1);
  cluster(count, 1000.0, 0, 40.0);
  start_nodes();
  run_cycles(6);
  check(dut_synced, $sformatf("k %0d: CM not synchronized on %0d masters", k, count));
  reint_before = model.reintegrations;

  repeat (2) begin
    masters[count-1].active = 0;
    repeat (2) begin
      run_cycles(1);
      check(dut_state == ST_SYNC && !dut_synced, $sformatf(
            "k %0d with %0d masters: state %0d SYNCED %0d", k, count - 1, dut_state, dut_synced));
    end
    masters[count-1].start(true_ns());
    run_cycles(1);
    check(dut_state == ST_SYNC && dut_synced, $sformatf(
          "k %0d: CM not synchronized again on %0d masters", k, count));
  end
  check(model.reintegrations == reint_before, "CM reintegrated with two short collections");

  masters[count-1].active = 0;
  run_cycles(3);
  check(dut_state == ST_INTEGRATE && !dut_synced, $sformatf(
        "k %0d: CM in state %0d after three short collections", k, dut_state));
  check(model.reintegrations == reint_before + 1, "three short collections did not reintegrate");

  // The group rule still takes the masters left, never to SYNCED
  repeat (8) begin
    run_cycles(1);
    check(!dut_synced, $sformatf("k %0d: CM synchronized on %0d masters", k, count - 1));
  end
  check(total_rates == 0, $sformatf("CM sent %0d rate commands", total_rates));
endtask

task automatic test_short_collection();
  reg_write(R_TIMERS, 32'h0302_0302);
  short_pattern(1, 3);
  segment_restart();
  reg_write(R_TIMERS, 32'h0302_0302);
  short_pattern(2, 5);

  // Cold start on two masters with k of 1: the CA is sent, and TENTATIVE
  // never finds a full collection
  segment_restart();
  configure(1, 1, 'h0F);
  for (int m = 0; m < 2; m++) begin
    master_c node;
    node       = add_master(m, MODE_PROTOCOL, (-0.3 - 0.15 * m) * PERIOD, 25.0 * m, 40.0 * m);
    node.timer = m;
  end
  start_nodes();
  repeat (30) begin
    run_cycles(1);
    check(!dut_synced, "CM synchronized on two masters with k of 1");
  end
  check(frames_taken > 0, "no CA sent on the CS frames of two masters");

  // A client keeps its rate correction
  segment_restart();
  configure(0, 0, 'h0F, 1'b1);
  vcm = new(0);
  vcm.ppm = 60.0;
  vcm_start(vcm, 1500.0, 'h07);
  start_nodes();
  run_cycles(8);
  check(dut_synced, "client not synchronized");
  check(total_rates > 0, "client with RATE_EN made no rate correction");
endtask

task automatic test_midpoint();
  repeat (4) begin
    int k;
    int count;
    segment_restart();
    k     = $urandom_range(0, 2);
    count = $urandom_range(2 * k + 1, 8);
    configure(1, k, $urandom_range(1, 255), $urandom_range(0, 1));
    cluster(count, 1000.0, 0, 120.0);
    foreach (masters[i]) if (masters[i] != null) masters[i].offset += $urandom_range(0, 80);
    if (count > 3) masters[count-1].jitter_ns = 260.0;
    start_nodes();
    run_cycles(15);
  end
endtask

// ==========================================================================
// Bias estimate of the compression master
// ==========================================================================

// Three masters start a cluster by cold start and then follow the CM's CP.
// Their IN frames reach the CM late by a delay that no transparent clock
// carries, so each midpoint repeats it once they follow the CM. They slew
// their corrections, as the end systems of the test network do.
task automatic bias_cluster(real late);
  real phases[3] = '{-0.25, -0.45, -0.6};
  for (int m = 0; m < 3; m++) begin
    master_c node;
    node         = add_master(m, MODE_PROTOCOL, phases[m] * PERIOD, 0.0, 40.0 * m);
    node.timer   = m;
    node.late_ns = late;
    node.slews   = 1;
  end
endtask

task automatic bias_expect(real value_ns, real tolerance_ns, string what);
  bit [31:0] data;
  real       error;
  reg_read(R_BIAS, data);
  error = real'($signed(data)) / 65536.0 - value_ns;
  check(error <= tolerance_ns && error >= -tolerance_ns, $sformatf(
        "SYNC_BIAS %0.4f ns %s, expected %0.4f ns", real'($signed(data)) / 65536.0, what, value_ns));
endtask

task automatic test_bias();
  localparam real FIRST_LATE = 40.0;
  localparam real SECOND_LATE = 100.0;
  localparam int FOLLOW_CYCLES = 40;
  int  waited;
  int  load_mark;
  real bias_ns;

  reg_write(R_TIMERS, 32'h0202_0202);
  configure(1, 0, 'h0F);
  bias_cluster(FIRST_LATE);
  start_nodes();

  // Cold start, SYNC, then the collection that loads B
  waited = 0;
  while (!(model.state == ST_SYNC && model.bias_count == 2) && waited < 40) begin
    run_cycles(1);
    waited++;
  end
  check(model.state == ST_SYNC && model.bias_count == 2, "CM did not load its bias estimate");
  check(total_offsets == 0, $sformatf(
        "%0d offset commands before the bias estimate was loaded", total_offsets));
  bias_expect(FIRST_LATE, 0.01, "after the load");

  // The CM never slews, whatever its midpoint
  load_mark = offset_log.size();
  run_cycles(10);
  check(offset_log.size() == load_mark, $sformatf(
        "%0d offset commands in 10 collections after the load", offset_log.size() - load_mark));
  bias_expect(FIRST_LATE, 0.01, "10 collections after the load");
  for (int m = 0; m < 3; m++)
    check(masters[m].state == ST_SYNC, $sformatf("master %0d not synchronized", m));

  // A step of the delay: B follows it at a gain of 1/64 per collection, and
  // the CM still does not slew
  for (int m = 0; m < 3; m++) masters[m].late_ns = SECOND_LATE;
  load_mark = offset_log.size();
  run_cycles(FOLLOW_CYCLES);
  check(offset_log.size() == load_mark, $sformatf(
        "%0d offset commands in %0d collections after the step of the delay",
        offset_log.size() - load_mark, FOLLOW_CYCLES));
  bias_ns = SECOND_LATE - (SECOND_LATE - FIRST_LATE) * ((63.0 / 64.0) ** FOLLOW_CYCLES);
  bias_expect(bias_ns, 0.05, $sformatf("%0d collections after the step of the delay",
              FOLLOW_CYCLES));
  check(dut_synced, "CM not synchronized while B follows the step");
  for (int m = 0; m < 3; m++)
    check(masters[m].state == ST_SYNC, $sformatf("master %0d not synchronized", m));

  // A host step clears B, and the CM joins its masters again and reloads it.
  // The masters lose the CM's CP meanwhile and integrate again, so the value
  // loaded depends on where they are then, and each collection's B is
  // checked against the model only.
  host_step(-400);
  wait_cycles(20);
  bias_expect(0.0, 0.0, "after a host step");
  waited = 0;
  while (!(model.state == ST_SYNC && model.bias_count == 2) && waited < 12) begin
    run_cycles(1);
    waited++;
  end
  check(model.state == ST_SYNC && model.bias_count == 2,
        "CM did not load its bias estimate again after a host step");
  check(dut_synced, "CM not synchronized after the reload");
endtask

// ==========================================================================
// Reset
// ==========================================================================

task automatic release_with_access(int offset, bit [31:0] expected);
  bit accepted;
  int waited;
  @(negedge clk);
  rst_n     = 1'b1;
  run_on    = 1'b1;
  req_valid = 1'b1;
  req       = '{write: 1'b0, addr: BLK_SYNC + CSR_ADDR_W'(offset), wdata: 32'd0};
  waited    = 0;
  do begin
    @(posedge clk);
    accepted = req_ready;
    waited++;
  end while (!accepted && waited < 50);
  @(negedge clk);
  req_valid = 1'b0;
  waited    = 0;
  while (!rsp_valid && waited < 200) begin
    @(negedge clk);
    waited++;
  end
  check(rsp_valid && !rsp.err && rsp.rdata == expected, $sformatf(
        "read of %03h in the first cycle after reset: valid %0d err %0d data %08h",
        offset,
        rsp_valid,
        rsp.err,
        rsp.rdata
        ));
endtask

task automatic test_reset();
  configure(1, 0, 'h0F);
  cluster(3, 1000.0);
  start_nodes();
  run_cycles(5);
  check(dut_synced, "CM not synchronized before the reset");

  // Reset while a CP is held by backpressure
  ready_percent = 2;
  wait_phase(100);
  while (gen_valid == 0 && now_ns() % PERIOD < EVAL_PHASE - 1000) @(negedge clk);
  wait_cycles(3);
  check(gen_valid != 0, "no CP offered before the reset");
  clear_nodes();
  bench_reset(25);
  ready_percent = 50;
  release_with_access(R_THRESH, 32'h0000_0222);
  reg_expect(R_PERIOD);
  reg_expect(R_STATUS);
  reg_expect(R_CTRL);

  // Synchronizes again from reset
  configure(1, 0, 'h0F);
  cluster(3, 600.0);
  start_nodes();
  run_cycles(6);
  check(dut_synced, "CM not synchronized after the reset");

  // Reset while the CM collects IN frames, then a write in the first cycle
  wait_phase(MAX_TX - 100);
  clear_nodes();
  bench_reset(3);
  release_with_access(R_TIMERS, 32'h0202_0302);
  reg_write(R_K, 1);
  reg_expect(R_K);
endtask

// ==========================================================================
// Collections that close in the next cycle
// ==========================================================================

// A client with a long COMP_DELAY closes the collection of cycle n after
// cycle n + 1 has begun. A cycle derived again in that gap, after a
// SYNC_PERIOD write or a step that passes no close, must still be collecting
// cycle n, and after a step back across that close it must collect cycle
// n + 1.
task automatic integ_cycle_expect(longint collection, string what);
  bit [31:0] data;
  reg_read(R_INTEG_CYCLE, data);
  check(data == 32'(collection % 65536), $sformatf(
        "INTEG_CYCLE %0d %s, expected %0d", data, what, collection % 65536));
endtask

task automatic test_late_close();
  localparam int LATE_COMP = 9000;
  localparam int RESTART_CYCLES = 160;
  longint late;
  longint cycle;

  reg_write(R_PERIOD, PERIOD);
  reg_write(R_MAX_TX_DELAY, MAX_TX);
  reg_write(R_ACC_WINDOW, ACC);
  reg_write(R_COMP_DELAY, LATE_COMP);
  reg_write(R_PORTS, 'h0F);
  reg_write(R_CP_VL, CP_VL);
  bench_ports = 'h0F;
  reg_write(R_CTRL, 32'h1);

  // Close of the previous collection, measured from the cycle start
  late = longint'(2 * MAX_TX + LATE_COMP + ACC + 1000 - PERIOD);
  check(late > 1000, "the close falls in the next cycle");
  while (now_ns() < 4 * PERIOD) wait_cycles(100);

  repeat (3) begin
    // Tracking from reset
    wait_phase(300);
    cycle = now_ns() / PERIOD;
    integ_cycle_expect(cycle - 1, "before its close");

    // SYNC_PERIOD written again before the close
    reg_write(R_PERIOD, PERIOD);
    wait_cycles(RESTART_CYCLES);
    check(now_ns() - cycle * PERIOD < late - 200, "read before the close");
    integ_cycle_expect(cycle - 1, "after a SYNC_PERIOD write");
    while (now_ns() < cycle * PERIOD + late + 200) wait_cycles(10);
    integ_cycle_expect(cycle, "after the close");

    // Forward step into the next cycle, ahead of the close
    wait_phase(PERIOD - 600);
    cycle = now_ns() / PERIOD;
    host_step(1200);
    wait_cycles(RESTART_CYCLES);
    check(now_ns() - (cycle + 1) * PERIOD < late - 200, "read before the close");
    integ_cycle_expect(cycle, "after a step that passes no close");
    while (now_ns() < (cycle + 1) * PERIOD + late + 200) wait_cycles(10);
    integ_cycle_expect(cycle + 1, "after the close");

    // Forward step past the close, which is skipped
    wait_phase(late - 1500);
    cycle = now_ns() / PERIOD;
    host_step(2000);
    wait_cycles(RESTART_CYCLES);
    integ_cycle_expect(cycle, "after a step past the close");

    // Backward step across a close that was made, which resumes with the
    // collection after it. The step above skipped the close of this cycle,
    // so the test waits for the next one.
    wait_phase(PERIOD - 300);
    wait_phase(late + 800);
    cycle = now_ns() / PERIOD;
    integ_cycle_expect(cycle, "before a backward step");
    host_step(-1600);
    wait_cycles(RESTART_CYCLES);
    integ_cycle_expect(cycle, "after a backward step across the close");
    while (now_ns() < cycle * PERIOD + late + 200) wait_cycles(10);
    integ_cycle_expect(cycle, "after the close is passed again");
  end
endtask

// ==========================================================================
// SYNC_PERIOD writes
// ==========================================================================

// A client that runs in INTEGRATE takes SYNC_PERIOD writes in mid-cycle, to
// a longer and to a shorter period. Cycle numbers and close instants come
// from local time and the period in force, with the close of collection n at
// n x SYNC_PERIOD + 2 x MAX_TX_DELAY + COMP_DELAY + ACC_WINDOW + 1,000.
localparam longint CLIENT_CLOSE = 2 * MAX_TX + COMP + ACC + 1000;

function automatic longint open_collection(longint local_ns, longint period);
  if (local_ns < CLIENT_CLOSE) return 0;
  return (local_ns - CLIENT_CLOSE) / period + 1;
endfunction

function automatic longint close_distance(longint local_ns, longint period);
  longint phase;
  phase = (local_ns - CLIENT_CLOSE) % period;
  if (phase < 0) phase += period;
  return (phase < period - phase) ? phase : period - phase;
endfunction

// Follows INTEG_CYCLE through count closes from collection first, each seen
// no earlier than its close instant and within CLOSE_SLACK ns of it
task automatic closes_expect(longint first, longint period, int count);
  localparam longint CLOSE_SLACK = 40;
  bit     [31:0] data;
  longint        collection;
  longint        close_at;
  for (int i = 0; i < count; i++) begin
    collection = first + i;
    close_at   = collection * period + CLIENT_CLOSE;
    do begin
      reg_read(R_INTEG_CYCLE, data);
    end while (data == 32'(collection % 65536) && now_ns() < close_at + CLOSE_SLACK);
    check(data == 32'((collection + 1) % 65536) && now_ns() >= close_at
          && now_ns() < close_at + CLOSE_SLACK, $sformatf(
          "INTEG_CYCLE %0d at %0d ns, expected %0d from the close of %0d at %0d ns", data,
          now_ns(), (collection + 1) % 65536, collection, close_at));
    if (data != 32'((collection + 1) % 65536)) return;
  end
endtask

// Writes SYNC_PERIOD at the first instant from earliest that lies at least
// QUIET ns from every close at both periods, then checks the collection open
// and the closes that follow
task automatic period_change(longint old_period, longint new_period, longint earliest);
  localparam longint QUIET = 1500;
  // The read samples INTEG_CYCLE about 95 core cycles after the write
  localparam int RESTART_READ = 90;
  longint target;
  longint issued;
  longint taken;
  longint expected;
  target = earliest;
  while (close_distance(target, old_period) < QUIET || close_distance(target, new_period) < QUIET)
    target += 100;
  while (now_ns() < target) @(negedge clk);
  integ_cycle_expect(open_collection(now_ns(), old_period), "before the SYNC_PERIOD write");
  issued = now_ns();
  reg_write(R_PERIOD, 32'(new_period));
  taken = now_ns();
  check(close_distance(issued, old_period) >= QUIET - 100 && close_distance(taken, new_period)
        >= QUIET - 100, "SYNC_PERIOD write away from every close");
  expected = open_collection(taken, new_period);
  wait_cycles(RESTART_READ);
  integ_cycle_expect(expected, $sformatf(
                     "100 core cycles after a write of %0d at %0d ns", new_period, taken));
  closes_expect(expected, new_period, 3);
endtask

task automatic test_period_write();
  localparam longint LONGER = 20000;
  localparam longint SHORTER = 7000;
  localparam int RESTART_CYCLES = 120;
  longint cycle;
  longint close_at;

  reg_write(R_PERIOD, PERIOD);
  reg_write(R_MAX_TX_DELAY, MAX_TX);
  reg_write(R_ACC_WINDOW, ACC);
  reg_write(R_COMP_DELAY, COMP);
  reg_write(R_PORTS, 'h0F);
  reg_write(R_CP_VL, CP_VL);
  bench_ports = 'h0F;
  reg_write(R_CTRL, 32'h1);

  // INTEGRATE at the first period, with its closes followed
  while (now_ns() < 30000) wait_cycles(100);
  closes_expect(open_collection(now_ns(), PERIOD), PERIOD, 2);
  check(dut_state == ST_INTEGRATE, "client without CP left INTEGRATE");

  // To a longer period, then to a shorter one
  period_change(PERIOD, LONGER, now_ns() + 2000 + $urandom_range(0, PERIOD));
  period_change(LONGER, SHORTER, now_ns() + 2000 + $urandom_range(0, LONGER));

  // The backward-step guard at the new period: a step back across a close
  // resumes with the next collection, and a SYNC_PERIOD write of the value
  // in force leaves that so
  close_at = open_collection(now_ns(), SHORTER) * SHORTER + CLIENT_CLOSE;
  while (now_ns() < close_at + 800) wait_cycles(1);
  cycle = open_collection(now_ns(), SHORTER);
  integ_cycle_expect(cycle, "before a backward step");
  host_step(-2000);
  wait_cycles(RESTART_CYCLES);
  integ_cycle_expect(cycle, "after a backward step across a close");
  reg_write(R_PERIOD, 32'(SHORTER));
  wait_cycles(RESTART_CYCLES);
  check(now_ns() < close_at, "SYNC_PERIOD write before the close is passed again");
  integ_cycle_expect(cycle, "after a SYNC_PERIOD write of the same value");
  while (now_ns() < close_at + 200) wait_cycles(10);
  integ_cycle_expect(cycle, "after the close is passed again");
  closes_expect(cycle, SHORTER, 2);
  check(dut_state == ST_INTEGRATE, "client without CP left INTEGRATE");
endtask

// Writes a period too long to close in the test, and checks the collection
// open at it
task automatic away_write(longint period);
  reg_write(R_PERIOD, 32'(period));
  wait_cycles(120);
  integ_cycle_expect(open_collection(now_ns(), period), $sformatf("after a write of %0d", period));
endtask

// SYNC_PERIOD is written away from PERIOD and back with no close in between,
// once after a step back of one to six cycles of PERIOD and once after a step
// forward of nearly 65,536 of them, which brings the cycle number back to
// just behind the last close. The return numbers the cycles afresh, so the
// collection open after it is the first whose close lies ahead.
task automatic test_period_return();
  // No close at this period falls in the test
  localparam longint AWAY = 1_000_000_000;
  localparam int RESTART_CYCLES = 120;
  longint back;

  reg_write(R_PERIOD, PERIOD);
  reg_write(R_MAX_TX_DELAY, MAX_TX);
  reg_write(R_ACC_WINDOW, ACC);
  reg_write(R_COMP_DELAY, COMP);
  reg_write(R_PORTS, 'h0F);
  reg_write(R_CP_VL, CP_VL);
  bench_ports = 'h0F;
  reg_write(R_CTRL, 32'h1);

  while (now_ns() < 80000) wait_cycles(100);
  closes_expect(open_collection(now_ns(), PERIOD), PERIOD, 2);

  // Step back while away
  away_write(AWAY);
  back = longint'($urandom_range(1, 6)) * PERIOD + PERIOD / 2;
  host_step(-back);
  wait_cycles(RESTART_CYCLES);
  integ_cycle_expect(open_collection(now_ns(), AWAY), $sformatf("after a step of -%0d ns", back));
  period_change(AWAY, PERIOD, now_ns() + 2000);

  // Step forward while away, to just short of 65,536 cycles of PERIOD on
  away_write(AWAY);
  host_step(65533 * longint'(PERIOD) + longint'($urandom_range(0, PERIOD / 2)));
  wait_cycles(RESTART_CYCLES);
  integ_cycle_expect(open_collection(now_ns(), AWAY), "after a step of 65,533 cycles");
  period_change(AWAY, PERIOD, now_ns() + 2000);
  check(dut_state == ST_INTEGRATE, "client without CP left INTEGRATE");
endtask

// ==========================================================================
// Long steps
// ==========================================================================

// A client in INTEGRATE with no CP generates nothing, so its closes are
// followed in INTEG_CYCLE. The collection open and every close come from the
// model, which numbers the collections from local time.
task automatic client_start();
  reg_write(R_PERIOD, PERIOD);
  reg_write(R_MAX_TX_DELAY, MAX_TX);
  reg_write(R_ACC_WINDOW, ACC);
  reg_write(R_COMP_DELAY, COMP);
  reg_write(R_PORTS, 'h0F);
  reg_write(R_CP_VL, CP_VL);
  bench_ports = 'h0F;
  reg_write(R_CTRL, 32'h1);
endtask

// Reads INTEG_CYCLE until local time reaches until_ns. A read must show the
// collection that the model has open when it starts or ends, or the one
// before if the model closed it less than CLOSE_SLACK ns ago. Each change of
// the value is a close, which must be one the model makes, seen no earlier
// than its instant and within CLOSE_SLACK ns of it.
task automatic follow_closes(longint until_ns, string what);
  localparam longint CLOSE_SLACK = 40;
  bit     [31:0] data;
  bit     [31:0] shown;
  longint        open_before;
  int            logged;
  int            found;
  int            reads;
  int            wrong;
  int            last;
  bit            recent;
  string         first_wrong;
  string         again;
  logged = model.close_log_number.size();
  reads  = 0;
  wrong  = 0;
  reg_read(R_INTEG_CYCLE, shown);
  while (now_ns() < until_ns) begin
    open_before = model.open_collection;
    reg_read(R_INTEG_CYCLE, data);
    reads++;

    // Collection shown
    last = model.close_log_number.size() - 1;
    recent = last >= 0 && model.close_log_at[last] + CLOSE_SLACK > now_ns()
        && data == 32'(model.close_log_number[last] % 65536);
    if (data != 32'(open_before % 65536) && data != 32'(model.open_collection % 65536) && !recent)
    begin
      if (wrong == 0)
        first_wrong = $sformatf("%0d at %0d ns, expected %0d", data, now_ns(),
                                model.open_collection % 65536);
      wrong++;
    end
    if (data == shown) continue;

    // A close, matched with the model's
    found = -1;
    for (int i = logged; i < model.close_log_number.size() && found < 0; i++) begin
      if (32'(model.close_log_number[i] % 65536) == shown
          && 32'((model.close_log_number[i] + 1) % 65536) == data
          && now_ns() >= model.close_log_at[i] && now_ns() < model.close_log_at[i] + CLOSE_SLACK)
        found = i;
    end
    again = "out of turn";
    for (int i = model.close_log_start; i < model.close_log_number.size(); i++) begin
      if (32'(model.close_log_number[i] % 65536) == shown)
        again = $sformatf("a second time (collection %0d closed at %0d ns)",
                          model.close_log_number[i], model.close_log_at[i]);
    end
    check(found >= 0, $sformatf(
          "%s: INTEG_CYCLE went from %0d to %0d at %0d ns, closing number %0d %s, with collection %0d open until %0d ns",
          what, shown, data, now_ns(), shown, again, model.open_collection,
          model.close_instant(model.open_collection)));
    if (found >= 0) begin
      for (int i = logged; i < found; i++) missed_close(i, what);
      logged = found + 1;
    end
    shown = data;
  end

  for (int i = logged; i < model.close_log_number.size(); i++) begin
    if (model.close_log_at[i] + CLOSE_SLACK <= now_ns()) missed_close(i, what);
  end
  check(wrong == 0, $sformatf("%s: %0d of %0d reads of INTEG_CYCLE differ from the model, first %s",
                              what, wrong, reads, first_wrong));
endtask

function automatic void missed_close(int index, string what);
  check(0, $sformatf("%s: close of collection %0d (number %0d) at %0d ns not seen", what,
                     model.close_log_number[index], model.close_log_number[index] % 65536,
                     model.close_log_at[index]));
endfunction

// Follows the closes up to a random point of the open collection's cycle,
// at least 1,500 ns from either close, once collection first is open
task automatic follow_to_step(longint first, string what);
  longint follow_end;
  follow_end = model.close_instant(model.open_collection + 1);
  if (follow_end < model.close_instant(first - 1)) follow_end = model.close_instant(first - 1);
  follow_closes(follow_end + $urandom_range(1500, model.period - 1500), what);
endtask

// Steps local time to landing and checks the collection open 100 core cycles
// after the step
task automatic step_to(longint landing, string what);
  bit [31:0] data;
  longint    issued;
  issued = now_ns();
  if ($test$plusargs("dbg")) $display("TB %0d %s, landing at %0d", issued, what, landing);
  host_step(landing - issued);
  while (step_pending) @(negedge clk);
  while (cyc < step_cyc + 99) @(negedge clk);
  reg_read(R_INTEG_CYCLE, data);
  check(data == 32'(model.open_collection % 65536), $sformatf(
        "INTEG_CYCLE %0d 100 core cycles after %s (step of %0d ns at %0d ns), expected %0d",
        data, what, landing - issued, issued, model.open_collection % 65536));
endtask

// Steps back across count closes from the middle of a cycle, once collection
// first is open, landing 3 to 6 us before a close. The collection open before
// the step stays open until local time passes its close again.
task automatic step_back_across(int count, longint first = 0);
  longint open;
  string  what;
  follow_to_step((first > count + 2) ? first : count + 2, "before the step");
  open = model.open_collection;
  what = $sformatf("a step back across %0d closes from collection %0d", count, open);
  step_to(model.close_instant(open - count) - $urandom_range(3000, 6000), what);
  follow_closes(model.close_instant(open + 1) + 1000, $sformatf("after %s", what));
endtask

// Steps forward across count closes, landing 3 to 6 us after a close, and
// follows the next four closes
task automatic step_forward_across(longint count);
  longint open;
  string  what;
  follow_to_step(2, "before the step");
  open = model.open_collection;
  what = $sformatf("a step forward across %0d closes from collection %0d", count, open);
  step_to(model.close_instant(open + count - 1) + $urandom_range(3000, 6000), what);
  follow_closes(model.close_instant(open + count + 3) + 1000, $sformatf("after %s", what));
endtask

// A step back across many closes keeps the collection open after the last
// close. The first step is back across the closes of collections 9 to 19
// with collection 20 open. The last two follow earlier steps, the others
// start from reset.
task automatic test_step_back();
  client_start();
  step_back_across(11, 20);
  repeat (3) begin
    segment_restart();
    client_start();
    step_back_across($urandom_range(2, 40));
  end
  repeat (2) step_back_across($urandom_range(10, 40));
  check(dut_state == ST_INTEGRATE, "client without CP left INTEGRATE");
endtask

// A count of closes that brings the cycle number to 1 to 9 below the number
// of the last close
function automatic longint wrap_count(int most);
  return 65536 * longint'($urandom_range(0, most)) + longint'($urandom_range(65527, 65535));
endfunction

// Forward steps, mostly of counts that bring the cycle number just below
// the last close's. The first goes from collection 7 across 65,534 closes
// into collection 65,541 (number 5). The last lands just after the close of
// a collection that it passed and steps back before that close, which opens
// the collection again.
task automatic test_step_wrap();
  longint open;
  longint count;
  longint back;
  client_start();
  follow_to_step(7, "before the first step");
  open = model.open_collection;
  step_to(model.close_instant(open + 65534 - 1) + $urandom_range(3000, 6000),
          "a step forward across 65534 closes from collection 7");
  follow_closes(model.close_instant(open + 65534 + 3) + 1000,
                "after a step forward across 65534 closes from collection 7");

  // From reset
  for (int i = 0; i < 4; i++) begin
    segment_restart();
    client_start();
    case (i)
      0, 1: step_forward_across(wrap_count(3));
      2: step_forward_across(65536 * longint'($urandom_range(1, 3)) + $urandom_range(0, 8));
      default: step_forward_across($urandom_range(9, 400000));
    endcase
  end

  // After earlier steps
  step_forward_across(wrap_count(3));
  follow_to_step(2, "before the step");
  open  = model.open_collection;
  count = wrap_count(2);
  step_to(model.close_instant(open + count - 1) + $urandom_range(3000, 6000), $sformatf(
          "a step forward across %0d closes from collection %0d", count, open));
  back = $urandom_range(1, 8);
  step_to(model.close_instant(open + count - back) - $urandom_range(3000, 6000), $sformatf(
          "a step back before the close of collection %0d, which was skipped", open + count - back));
  follow_closes(model.close_instant(open + count - back + 3) + 1000, $sformatf(
                "after a step back to collection %0d, which was skipped", open + count - back));
  check(dut_state == ST_INTEGRATE, "client without CP left INTEGRATE");
endtask

// Whether local_ns lies less than 1,500 ns from a close at period
function automatic bit near_close(longint local_ns, longint period);
  longint phase;
  phase = (local_ns - model.close_instant(0)) % period;
  if (phase < 0) phase += period;
  return phase < 1500 || period - phase < 1500;
endfunction

// Writes SYNC_PERIOD away from every close at both periods and checks the
// collection open 100 core cycles later
task automatic period_to(longint new_period);
  bit [31:0] data;
  longint    target;
  longint    written;
  target = now_ns() + 2000 + $urandom_range(0, model.period);
  while (near_close(target, model.period) || near_close(target, new_period)) target += 100;
  while (now_ns() < target) @(negedge clk);
  reg_write(R_PERIOD, 32'(new_period));
  written = cyc;
  while (cyc < written + 99) @(negedge clk);
  reg_read(R_INTEG_CYCLE, data);
  check(data == 32'(model.open_collection % 65536), $sformatf(
        "INTEG_CYCLE %0d 100 core cycles after a write of SYNC_PERIOD %0d, expected %0d", data,
        new_period, model.open_collection % 65536));
endtask

// Long steps at a period other than the first, after a SYNC_PERIOD write,
// and again at the first period after a second write
task automatic test_period_step();
  client_start();
  follow_to_step(4, "before the SYNC_PERIOD write");
  period_to($urandom_range(7000, 25000));
  step_back_across($urandom_range(10, 30));
  step_forward_across(wrap_count(2));
  step_back_across($urandom_range(10, 30));
  period_to(PERIOD);
  step_forward_across(wrap_count(2));
  step_back_across($urandom_range(10, 40));
  check(dut_state == ST_INTEGRATE, "client without CP left INTEGRATE");
endtask

// ==========================================================================
// Random mix
// ==========================================================================

// Masters only fall silent here, so that every step is a forward one
task automatic test_random();
  repeat (3) begin
    segment_restart();
    ready_percent = $urandom_range(5, 100);
    if ($urandom_range(0, 1) == 0) begin
      int k;
      int count;
      k     = $urandom_range(0, 2);
      count = $urandom_range(2, 7);
      configure(1, k, $urandom_range(1, 255), $urandom_range(0, 1));
      cluster(count, real'($urandom_range(400, 1400)), 0, 80.0);
      if ($urandom_range(0, 1) == 0) begin
        master_c faulty;
        faulty             = add_master(7, MODE_SCRIPT, -0.5 * PERIOD, 100.0, 50.0);
        faulty.random_type = 1;
        faulty.jitter_ns   = 900.0;
      end
      start_nodes();
      repeat (5) begin
        run_cycles($urandom_range(2, 6));
        if ($urandom_range(0, 2) == 0) masters[$urandom_range(0, count-1)].active = 0;
      end
    end else begin
      configure(0, $urandom_range(0, 2), 'h0F, $urandom_range(0, 1));
      vcm = new(0);
      vcm_start(vcm, real'($urandom_range(400, 2000)), $urandom_range(1, 255));
      start_nodes();
      repeat (5) begin
        run_cycles($urandom_range(2, 6));
        if ($urandom_range(0, 2) == 0) begin
          vcm.active = !vcm.active;
          if (vcm.active) begin
            vcm.offset += 800.0;
            vcm.start(true_ns());
          end
        end
        if ($urandom_range(0, 3) == 0) vcm.membership = $urandom_range(1, 255);
      end
    end
  end
endtask

task automatic run_test(string name);
  case (name)
    "regs": test_regs();
    "cs_threshold": test_cs_threshold();
    "int_threshold": test_int_threshold();
    "cs_window": test_cs_window();
    "faulty_base": test_faulty_base();
    "two_cliques": test_two_cliques();
    "two_cliques_client": test_two_cliques_client();
    "loss": test_loss();
    "loss_client": test_loss_client();
    "k": test_k();
    "thresh_k": test_thresh_k();
    "short_collection": test_short_collection();
    "midpoint": test_midpoint();
    "bias": test_bias();
    "ctrl": test_ctrl();
    "host_step": test_host_step();
    "tentative_count": test_tentative_count();
    "reset": test_reset();
    "late_close": test_late_close();
    "period_write": test_period_write();
    "period_return": test_period_return();
    "step_back": test_step_back();
    "step_wrap": test_step_wrap();
    "period_step": test_period_step();
    "random": test_random();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
