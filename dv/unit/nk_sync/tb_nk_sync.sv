// ============================================================================
// tb_nk_sync.sv : nk_sync unit testbench
// ============================================================================

module tb_nk_sync;

  import nk_pkg::*;
  import nk_sync_model_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // ==========================================================================
  // Bench constants
  // ==========================================================================

  // A core cycle is 5/3 ns of true time
  localparam real CYCLE_NS = 5.0 / 3.0;
  localparam logic [95:0] NOMINAL_INC = 96'h1_AAAA_AAAB;
  localparam int SLEW_LIMIT = 'h1AAAAA;

  // Register values used by every protocol test
  localparam int PERIOD = 10000;
  localparam int MAX_TX = 1000;
  localparam int ACC = 200;
  localparam int COMP = 3000;
  localparam int CP_VL = 100;
  localparam int MASTER_VL0 = 16;
  localparam logic [47:0] SRC_MAC = 48'h02_4E_4B_00_00_01;

  // A collection is compared at this point of its cycle, after its close,
  // its CP launch and its corrections
  localparam int EVAL_PHASE = PERIOD * 9 / 10;

  // Frames are held back for a while after each close and step, because the
  // unit ignores frames received while it derives its cycle again
  localparam int CLOSE_HOLD = 250;
  localparam int STEP_HOLD = 110;

  localparam int MAX_MASTERS = 8;

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================

  logic                             clk = 1'b0;
  logic                             rst_n;
  nk_cfg_t                          cfg;
  nk_time_t                         now;
  nk_time_t                         now_mono;
  logic                             step_valid;
  logic signed  [    TIME_NS_W-1:0] step_delta;
  logic                             req_valid;
  nk_csr_req_t                      req;
  logic                             req_ready;
  logic                             rsp_valid;
  nk_csr_rsp_t                      rsp;
  logic                             rec_valid;
  nk_sync_rec_t                     rec;
  logic         [NUM_NET_PORTS-1:0] gen_valid;
  nk_sync_gen_t                     gen;
  logic         [NUM_NET_PORTS-1:0] gen_ready;
  nk_time_cmd_t                     time_cmd;
  logic         [              1:0] dut_state;
  logic                             dut_synced;
  logic                             fault_valid;
  nk_fault_t                        fault;

  always #1 clk = !clk;

  nk_sync dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_now        (now),
      .i_now_mono   (now_mono),
      .i_step_valid (step_valid),
      .i_step_delta (step_delta),
      .i_req_valid  (req_valid),
      .i_req        (req),
      .o_req_ready  (req_ready),
      .o_rsp_valid  (rsp_valid),
      .o_rsp        (rsp),
      .i_rec_valid  (rec_valid),
      .i_rec        (rec),
      .o_gen_valid  (gen_valid),
      .o_gen        (gen),
      .i_gen_ready  (gen_ready),
      .o_time_cmd   (time_cmd),
      .o_state      (dut_state),
      .o_synced     (dut_synced),
      .o_fault_valid(fault_valid),
      .o_fault      (fault)
  );

  // ==========================================================================
  // Check counting
  // ==========================================================================

  int     passed = 0;
  int     failed = 0;
  longint cyc = 0;
  string  test_name;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 60) $display("FAIL %s @%0d ns %0d: %s", test_name, cyc, now_ns(), what);
    end
  endfunction

  function automatic longint now_ns();
    return longint'(now_r[95:32]);
  endfunction

  // ==========================================================================
  // Time base model
  // ==========================================================================

  logic        [95:0] now_r;
  logic        [95:0] mono_r;
  int                 rate_r;
  // Remaining slew in 2^-32 ns
  logic signed [95:0] slew_rem;
  bit                 step_pending;
  longint             step_value;
  // Core cycle in which the last step was applied
  longint             step_cyc;
  int                 step_wait;
  int                 step_wait_max = 12;

  // Commands of the current integration cycle, collected for the compare
  longint             seen_offsets       [$];
  // Every offset command of a run with the collection open when it came
  longint             offset_log         [$];
  longint             seen_steps         [$];
  int                 seen_rates         [$];

  function automatic int saturate_rate(int value);
    if (value > RATE_LIMIT) return RATE_LIMIT;
    if (value < -RATE_LIMIT) return -RATE_LIMIT;
    return value;
  endfunction

  // Advances local time and the monotonic count by one core cycle and takes
  // the commands of the unit
  function automatic void time_tick();
    logic signed [95:0] inc;
    logic signed [95:0] slew;
    inc  = $signed(NOMINAL_INC) + 96'($signed(rate_r));
    slew = 0;
    if (slew_rem > 0) begin
      slew = SLEW_LIMIT;
      slew_rem -= SLEW_LIMIT;
      if (slew_rem < 0) slew_rem = 0;
    end else if (slew_rem < 0) begin
      slew = -SLEW_LIMIT;
      slew_rem += SLEW_LIMIT;
      if (slew_rem > 0) slew_rem = 0;
    end
    now_r  = now_r + 96'(inc + slew);
    mono_r = mono_r + 96'(inc);
  endfunction

  function automatic void take_commands();
    if (time_cmd.rate_valid) begin
      rate_r = saturate_rate(time_cmd.rate);
      seen_rates.push_back(time_cmd.rate);
    end
    if (time_cmd.offset_valid) begin
      slew_rem = 96'($signed(time_cmd.offset)) <<< 32;
      seen_offsets.push_back(longint'($signed(time_cmd.offset)));
      offset_log.push_back(longint'($signed(time_cmd.offset)));
    end
    if ($test$plusargs("dbg") && (time_cmd.step_valid || time_cmd.offset_valid))
      $display(
          "TB %0d command step %0d %0d offset %0d %0d",
          now_ns(),
          time_cmd.step_valid,
          $signed(
              time_cmd.step_ns
          ),
          time_cmd.offset_valid,
          time_cmd.offset
      );
    if (time_cmd.step_valid) begin
      step_pending = 1'b1;
      step_value   = longint'(time_cmd.step_ns);
      step_wait    = $urandom_range(0, step_wait_max);
      seen_steps.push_back(step_value);
    end
  endfunction

  // ==========================================================================
  // Virtual masters and compression master
  // ==========================================================================

  localparam int MODE_PROTOCOL = 0;
  localparam int MODE_SCRIPT = 1;
  localparam int MODE_VCM = 2;

  class master_c;
    int     idx;
    int     vl;
    int     port;
    int     mode;
    bit     active;
    // Local time of the master is true time x (1 + ppm) + offset
    real    ppm;
    real    offset;
    real    tc_ns;
    // Delay on the path that the transparent clock does not carry
    real    late_ns;
    // A master that slews its CP corrections in SYNC at the unit's own
    // SLEW_LIMIT instead of stepping
    bit     slews;
    real    slew_left;
    real    jitter_ns;
    // Send instant in the master's own cycle
    real    phase_ns;
    real    next_send;
    longint next_k;
    int     send_type;
    int     repeat_count;
    int     membership;
    bit     random_type;
    // Protocol state of a master that follows 9.4
    int     state;
    int     timer;
    int     fails;
    bit     took;

    function new(int index);
      idx          = index;
      vl           = MASTER_VL0 + index;
      port         = index % NUM_NET_PORTS;
      mode         = MODE_SCRIPT;
      active       = 0;
      ppm          = 0.0;
      offset       = 0.0;
      tc_ns        = 0.0;
      late_ns      = 0.0;
      slews        = 0;
      slew_left    = 0.0;
      jitter_ns    = 0.0;
      phase_ns     = 0.0;
      next_k       = 0;
      send_type    = SYNC_TYPE_IN;
      repeat_count = 1;
      membership   = 0;
      random_type  = 0;
      state        = ST_INTEGRATE;
      timer        = 2;
      fails        = 0;
      took         = 0;
    endfunction

    function real local_time(real true_ns);
      return true_ns * (1.0 + ppm * 1.0e-6) + offset;
    endfunction

    // Starts sending from the next cycle of the master's own time
    function void start(real true_ns);
      real local_now;
      local_now = local_time(true_ns);
      next_k    = longint'($floor((local_now - phase_ns) / PERIOD)) + 1;
      next_send = real'(next_k) * PERIOD + phase_ns + jitter();
      active    = 1;
    endfunction

    function real jitter();
      if (jitter_ns == 0.0) return 0.0;
      return (real'($urandom_range(0, 2000)) / 1000.0 - 1.0) * jitter_ns;
    endfunction

    function void step(real delta, real true_ns);
      real local_now;
      offset += delta;
      local_now = local_time(true_ns);
      // A send instant that the step moved into the past is skipped
      if (local_now > next_send) begin
        next_k    = longint'($floor((local_now - phase_ns) / PERIOD)) + 1;
        next_send = real'(next_k) * PERIOD + phase_ns + jitter();
      end
    endfunction
  endclass

  master_c masters[MAX_MASTERS];
  master_c vcm;

  // Records on their way to the unit
  typedef struct {
    longint       due;
    nk_sync_rec_t rec;
  } arrival_t;

  arrival_t arrivals              [$];

  // Sync register values as the bench wrote them, for the frame arithmetic
  int       bench_thresh_int = 2;
  int       bench_thresh_sync = 2;
  int       bench_listen = 2;
  int       bench_tentative = 2;
  int       bench_clique = 2;

  function automatic real true_ns();
    return real'(cyc) * CYCLE_NS;
  endfunction

  function automatic real local_real();
    return real'(now_r[95:32]) + real'(now_r[31:0]) / 4294967296.0;
  endfunction

  function automatic real mono_real();
    return real'(mono_r[95:32]) + real'(mono_r[31:0]) / 4294967296.0;
  endfunction

  // A frame sent overshoot ns of master time ago reaches the unit after its
  // cable and the residence of the switches before it
  function automatic void send_frame(master_c m, int ftype, int cycle_number, real overshoot);
    arrival_t arrival;
    real      path_ns;
    real      sent_local;
    real      sent_mono;
    real      ts_local;
    real      ts_mono;
    path_ns = real'(cfg.port[m.port].cable_delay) + m.tc_ns + m.late_ns;
    sent_local = local_real() - overshoot;
    sent_mono = mono_real() - overshoot;
    ts_local = sent_local + path_ns;
    ts_mono = sent_mono + path_ns;
    arrival.due = cyc + longint'($ceil((path_ns - overshoot) / CYCLE_NS));
    arrival.rec = '0;
    arrival.rec.port = PORT_W'(m.port);
    arrival.rec.vl = VL_W'(m.vl);
    arrival.rec.ftype = nk_sync_type_e'(ftype);
    arrival.rec.master = (m.mode == MODE_VCM) ? 3'd0 : 3'(m.idx);
    arrival.rec.cycle = 16'(cycle_number);
    arrival.rec.membership   = (ftype == SYNC_TYPE_CP || ftype == SYNC_TYPE_CA) ? 8'(m.membership) :
        8'd0;
    arrival.rec.tc = 64'(longint'(m.tc_ns * 65536.0));
    // The transparent clock leaves out late_ns, so the permanence point is late by it
    arrival.rec.ts = TS_W'(longint'(ts_local * 65536.0));
    arrival.rec.ts_mono = TS_W'(longint'(ts_mono * 65536.0));
    arrivals.push_back(arrival);
  endfunction

  // Per-cycle timers of a master that follows the protocol
  function automatic int master_cycle_start(master_c m);
    int ftype;
    ftype = 0;
    if (!m.took) begin
      case (m.state)
        ST_INTEGRATE: begin
          if (m.timer > 0) m.timer--;
          else begin
            ftype   = SYNC_TYPE_CS;
            m.timer = bench_listen;
          end
        end
        ST_TENTATIVE: begin
          if (m.timer > 0) m.timer--;
          else begin
            m.state = ST_INTEGRATE;
            m.timer = bench_listen;
          end
        end
        ST_SYNC: begin
          m.fails++;
          if (m.fails >= bench_clique) begin
            m.state = ST_INTEGRATE;
            m.timer = bench_listen;
          end
        end
        default: ;
      endcase
    end
    m.took = 0;
    if (m.state == ST_TENTATIVE || m.state == ST_SYNC) ftype = SYNC_TYPE_IN;
    return ftype;
  endfunction

  function automatic void master_tick(master_c m);
    real local_now;
    int  ftype;
    int  cycle_number;
    if (m == null || !m.active) return;
    if (m.slew_left != 0.0) begin
      real moved;
      moved = real'(SLEW_LIMIT) / 4294967296.0;
      if (moved > m.slew_left && moved > -m.slew_left)
        moved = (m.slew_left > 0.0) ? m.slew_left : -m.slew_left;
      if (m.slew_left < 0.0) moved = -moved;
      m.offset += moved;
      m.slew_left -= moved;
    end
    local_now = m.local_time(true_ns());
    if (local_now < m.next_send) return;
    cycle_number = int'(m.next_k % 65536);
    case (m.mode)
      MODE_PROTOCOL: ftype = master_cycle_start(m);
      MODE_VCM: ftype = SYNC_TYPE_CP;
      default: begin
        ftype = m.send_type;
        if (m.random_type) begin
          ftype = ($urandom_range(0, 1) == 0) ? SYNC_TYPE_IN : SYNC_TYPE_CS;
          cycle_number = $urandom_range(0, 65535);
        end
      end
    endcase
    if (ftype != 0) begin
      for (int i = 0; i < m.repeat_count; i++) begin
        send_frame(m, ftype, cycle_number, (local_now - m.next_send) / (1.0 + m.ppm * 1.0e-6));
      end
    end
    m.next_k++;
    m.next_send = real'(m.next_k) * PERIOD + m.phase_ns + m.jitter();
  endfunction

  // A CA or CP of the unit reaches a protocol master with its permanence
  // point in master time, through perfect transparent clocks
  function automatic void master_receive(master_c m, nk_sync_gen_t frame);
    real    local_now;
    real    pp;
    real    expected;
    real    deviation;
    longint current;
    longint k;
    int     difference;
    int     count;
    bit     in_base;
    if (m == null || !m.active || m.mode != MODE_PROTOCOL) return;
    local_now  = m.local_time(true_ns());
    pp         = local_now - (local_real() - real'(frame.launch)) + MAX_TX;
    current    = longint'($floor(local_now / PERIOD));
    difference = (int'(frame.cycle) - int'(current % 65536)) & 16'hFFFF;
    if (difference >= 32768) difference -= 65536;
    k         = current + difference;
    expected  = real'(k) * PERIOD + 2 * MAX_TX + COMP;
    deviation = pp - expected;
    count     = popcount8(int'(frame.membership));
    in_base   = difference == 0 && deviation <= ACC && deviation >= -ACC;
    if (frame.ftype == SYNC_TYPE_CA) begin
      if (m.state != ST_SYNC) begin
        m.step(-deviation, true_ns());
        m.state = ST_TENTATIVE;
        m.timer = bench_tentative;
        m.took  = 1;
      end
      return;
    end
    case (m.state)
      ST_INTEGRATE: begin
        if (count >= bench_thresh_int) begin
          m.step(-deviation, true_ns());
          m.state = ST_SYNC;
          m.fails = 0;
          m.took  = 1;
        end
      end
      ST_TENTATIVE, ST_SYNC: begin
        if (in_base && (m.state == ST_SYNC || count >= bench_thresh_sync)) begin
          if (m.slews && m.state == ST_SYNC) m.slew_left = -deviation;
          else m.step(-deviation, true_ns());
          m.state = ST_SYNC;
          if (count >= bench_thresh_sync) m.fails = 0;
          else m.fails++;
          m.took = 1;
        end
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Generated frame collector
  // ==========================================================================

  typedef struct {
    nk_sync_gen_t frame;
    longint       offered;
  } offer_t;

  offer_t                           seen_frames        [$];
  nk_sync_gen_t                     deliveries         [$];
  bit                               offer_open;
  nk_sync_gen_t                     offer_frame;
  logic         [NUM_NET_PORTS-1:0] offer_taken;
  logic         [NUM_NET_PORTS-1:0] offer_ports;
  longint                           offer_start;
  logic         [NUM_NET_PORTS-1:0] last_valid;
  logic         [NUM_NET_PORTS-1:0] last_ready;
  int                               ready_percent = 50;
  int                               bench_ports = 'h0F;
  int                               frames_taken = 0;

  function automatic void collect();
    logic [NUM_NET_PORTS-1:0] handshake;
    handshake = last_valid & last_ready;

    if (offer_open) begin
      offer_taken |= handshake;
      check((gen_valid & offer_taken) == 0, $sformatf(
            "port took the frame and its valid stays high (valid %02h taken %02h)",
            gen_valid,
            offer_taken
            ));
      check((gen_valid | offer_taken) == offer_ports || offer_taken == offer_ports, $sformatf(
            "valid dropped before the port took the frame (valid %02h taken %02h ports %02h)",
            gen_valid,
            offer_taken,
            offer_ports
            ));
      if (gen_valid != 0) check(gen == offer_frame, "frame changed while offered");
      if (offer_taken == offer_ports) begin
        offer_open = 0;
        frames_taken++;
      end else begin
        check(cyc - offer_start < 2000, "frame not completed by every port");
        if (cyc - offer_start >= 2000) offer_open = 0;
      end
    end

    if (!offer_open && gen_valid != 0) begin
      offer_t offer;
      offer_open  = 1;
      offer_frame = gen;
      offer_taken = 0;
      offer_start = cyc;
      offer_ports = gen_valid;
      check(gen_valid == NUM_NET_PORTS'(bench_ports), $sformatf(
            "frame offered on ports %02h, SYNC_PORTS %02h", gen_valid, bench_ports));
      check(gen.launch > now_r[95:32], $sformatf(
            "frame offered at %0d with launch %0d in the past", now_ns(), gen.launch));
      if ($test$plusargs("dbg"))
        $display(
            "TB %0d offer type %0d cycle %0d membership %02h launch %0d",
            now_ns(),
            gen.ftype,
            gen.cycle,
            gen.membership,
            gen.launch
        );
      offer.frame   = gen;
      offer.offered = now_ns();
      seen_frames.push_back(offer);
      deliveries.push_back(gen);
    end

    last_valid = gen_valid;
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      gen_ready[p] = ($urandom_range(1, 100) <= ready_percent);
    end
    last_ready = gen_ready;
  endfunction

  // ==========================================================================
  // Faults
  // ==========================================================================

  nk_fault_t           seen_faults       [$];

  // ==========================================================================
  // Model and the compare of each collection
  // ==========================================================================

  nk_sync_model        model;
  sm_rec_t             batch             [$];
  sm_rec_t             next_batch        [$];
  longint              next_eval;
  bit                  eval_on = 0;
  int                  evals = 0;
  int                  total_frames = 0;
  int                  total_offsets = 0;
  int                  total_steps = 0;
  int                  total_rates = 0;
  int                  total_outside = 0;
  longint              hold_until = 0;
  longint              close_seen = -1;
  longint              close_cyc = 0;
  nk_fault_t           next_faults       [$];

  // Snapshot of the model after each compare, for the register reads
  bit           [31:0] snap_status;
  longint              snap_collection;
  int unsigned         snap_outside;
  int unsigned         snap_reint;
  int                  snap_correction;
  bit           [31:0] snap_bias;
  bit                  bias_clear_due = 1'b0;

  function automatic void model_reset();
    model = new();
  endfunction

  function automatic void model_write(int offset, bit [31:0] data, output bit err);
    err = model.write(offset, data);
  endfunction

  function automatic longint close_offset();
    return model.cm ? longint'(MAX_TX + ACC + 1000) : longint'(2 * MAX_TX + COMP + ACC + 1000);
  endfunction

  // Rate values follow the correction at 2^15 / 2^L per 2^-16 ns
  localparam int RATE_SLACK = 8;

  // Compares the model's expectation with what the unit did; returns the
  // differences
  function automatic void compare(sm_expect_t expected, output string diffs[$]);
    diffs.delete();

    if (int'(dut_state) != model.state)
      diffs.push_back($sformatf("state %0d, expected %0d", dut_state, model.state));
    if (dut_synced != model.synced())
      diffs.push_back($sformatf("SYNCED %0d, expected %0d", dut_synced, model.synced()));

    // Generated frames
    if (seen_frames.size() != expected.frames.size()) begin
      diffs.push_back(
          $sformatf("%0d frames generated, expected %0d", seen_frames.size(), expected.frames.size()
          ));
    end
    for (int i = 0; i < seen_frames.size() && i < expected.frames.size(); i++) begin
      nk_sync_gen_t frame;
      sm_gen_t      want;
      frame = seen_frames[i].frame;
      want  = expected.frames[i];
      if (int'(frame.ftype) != want.ftype)
        diffs.push_back($sformatf("frame type %0d, expected %0d", frame.ftype, want.ftype));
      if (int'(frame.vl) != model.cp_vl)
        diffs.push_back($sformatf("frame VL %0d, expected %0d", frame.vl, model.cp_vl));
      if (frame.sa != model.src_mac())
        diffs.push_back($sformatf("frame SA %012h, expected %012h", frame.sa, model.src_mac()));
      if (int'(frame.cycle) != want.cycle)
        diffs.push_back($sformatf("frame cycle %0d, expected %0d", frame.cycle, want.cycle));
      if (int'(frame.membership) != want.membership)
        diffs.push_back($sformatf(
                        "membership %02h, expected %02h", frame.membership, want.membership));
      if (longint'(frame.launch) != want.launch)
        diffs.push_back($sformatf("launch %0d, expected %0d", frame.launch, want.launch));
    end

    // Offset corrections
    if (expected.offset_expected) begin
      if (seen_offsets.size() != 1)
        diffs.push_back(
            $sformatf(
            "%0d offset commands, expected one of %0d ns", seen_offsets.size(), expected.offset));
      else if (abs64(seen_offsets[0] - expected.offset) > expected.offset_slack)
        diffs.push_back($sformatf("offset %0d, expected %0d", seen_offsets[0], expected.offset));
    end else if (seen_offsets.size() != 0) begin
      diffs.push_back($sformatf("offset command %0d, none expected", seen_offsets[0]));
    end

    // Steps
    if (expected.step_expected) begin
      if (seen_steps.size() != 1)
        diffs.push_back($sformatf(
                        "%0d steps, expected one of %0d ns", seen_steps.size(), expected.step));
      else if (abs64(seen_steps[0] - expected.step) > expected.step_slack)
        diffs.push_back($sformatf("step %0d, expected %0d", seen_steps[0], expected.step));
    end else if (seen_steps.size() != 0) begin
      diffs.push_back($sformatf("step %0d, none expected", seen_steps[0]));
    end

    // Rate
    if (expected.rate_expected) begin
      if (seen_rates.size() != 1)
        diffs.push_back(
            $sformatf("%0d rate commands, expected one of %0d", seen_rates.size(), expected.rate));
      else if (abs64(longint'(seen_rates[0]) - longint'(expected.rate)) > RATE_SLACK)
        diffs.push_back($sformatf("rate %0d, expected %0d", seen_rates[0], expected.rate));
    end else if (seen_rates.size() != 0) begin
      diffs.push_back($sformatf("rate command %0d, none expected", seen_rates[0]));
    end

    // Frames outside the window, one fault record each
    if (seen_faults.size() != expected.outside) begin
      diffs.push_back(
          $sformatf(
          "%0d fault records, expected %0d outside the window", seen_faults.size(), expected.outside
          ));
    end else begin
      foreach (seen_faults[i]) begin
        if (seen_faults[i].code != FAULT_SYNC_WINDOW || int'(seen_faults[i].port)
            != expected.outside_recs[i].port || int'(seen_faults[i].vl)
            != expected.outside_recs[i].vl)
          diffs.push_back($sformatf(
                          "fault %p, expected window fault port %0d VL %0d",
                          seen_faults[i],
                          expected.outside_recs[i].port,
                          expected.outside_recs[i].vl
                          ));
      end
    end
  endfunction

  function automatic void evaluate();
    longint     collection;
    sm_expect_t expected;
    string      diffs      [$];

    collection = (next_eval - EVAL_PHASE) / PERIOD;
    evals++;
    if ($test$plusargs("dbg"))
      foreach (batch[i])
      $display(
          "TB coll %0d rec master %0d type %0d cyc %0d pp %0d port %0d",
          collection,
          batch[i].master,
          batch[i].ftype,
          batch[i].cycle,
          batch[i].pp / Q16,
          batch[i].port
      );
    model.cycle_end(batch, collection, expected);
    if (bias_clear_due) begin
      model.clear_bias();
      bias_clear_due = 1'b0;
    end
    compare(expected, diffs);
    foreach (diffs[i]) check(0, $sformatf("collection %0d: %s", collection, diffs[i]));
    if (diffs.size() == 0) passed++;
    total_frames += seen_frames.size();
    total_offsets += seen_offsets.size();
    total_steps += seen_steps.size();
    total_rates += seen_rates.size();
    total_outside += seen_faults.size();
    snap_status     = model.status();
    snap_collection = collection;
    snap_outside    = model.outside_count;
    snap_reint      = model.reintegrations;
    snap_correction = model.last_correction;
    snap_bias       = model.bias_register();

    batch           = next_batch;
    next_batch.delete();
    seen_frames.delete();
    seen_offsets.delete();
    seen_steps.delete();
    seen_rates.delete();
    seen_faults = next_faults;
    next_faults.delete();
    next_eval += PERIOD;
  endfunction

  // ==========================================================================
  // Main loop, once per core cycle between the edges
  // ==========================================================================

  bit run_on = 0;
  int reset_edges = 0;

  always @(negedge clk) begin
    cyc++;
    step_valid = 1'b0;
    step_delta = '0;
    rec_valid  = 1'b0;
    if (!rst_n) begin
      // The first edge in reset is still ahead at the first negedge
      reset_edges++;
      if (reset_edges > 1) begin
        check(!rsp_valid, "register response in reset");
        check(gen_valid == 0, "frame offered in reset");
        check(!time_cmd.rate_valid && !time_cmd.offset_valid && !time_cmd.step_valid,
              "time command in reset");
      end
      gen_ready  = '1;
      offer_open = 0;
      last_valid = 0;
      last_ready = 0;
    end else if (run_on) begin
      longint close_time;
      bit     stepped;
      reset_edges = 0;
      stepped     = 1'b0;
      collect();
      // A fault may be reported when its frame arrives or at the close
      if (fault_valid) begin
        if (close_seen >= 0 && close_seen == (next_eval - EVAL_PHASE) + close_offset()
            && cyc >= close_cyc + CLOSE_HOLD)
          next_faults.push_back(fault);
        else seen_faults.push_back(fault);
      end
      take_commands();

      // Local time for the next edge, with a step applied when its wait ends
      time_tick();
      if (step_pending) begin
        hold_until = cyc + STEP_HOLD;
        if (step_wait == 0) begin
          now_r[95:32] = now_r[95:32] + 64'(step_value);
          step_valid   = 1'b1;
          // The step clears the bias estimate, after the collection whose
          // close it follows
          if (close_seen == (next_eval - EVAL_PHASE) + close_offset()) bias_clear_due = 1'b1;
          else model.clear_bias();
          step_delta   = step_value;
          step_pending = 1'b0;
          stepped      = 1'b1;
          step_cyc     = cyc;
          // Frames held over the step were received in the old time base
          for (int i = arrivals.size() - 1; i >= 0; i--) begin
            if (arrivals[i].due <= cyc) arrivals.delete(i);
          end
          if (now_ns() > next_eval + PERIOD) next_eval = (now_ns() / PERIOD) * PERIOD + EVAL_PHASE;
        end else begin
          step_wait--;
        end
      end
      now      = '{ns: now_r[95:32], frac: now_r[31:0]};
      now_mono = '{ns: mono_r[95:32], frac: mono_r[31:0]};

      // Collection the model has open at the local time of the next edge
      if (model.renumber_due) model.renumber(now_ns());
      if (stepped) model.time_stepped(now_ns());
      else model.time_passed(now_ns());

      // Frames of the virtual nodes
      foreach (masters[i]) master_tick(masters[i]);
      master_tick(vcm);
      while (deliveries.size() > 0 && longint'(deliveries[0].launch) <= now_ns()) begin
        nk_sync_gen_t frame;
        frame = deliveries.pop_front();
        foreach (masters[i]) master_receive(masters[i], frame);
      end

      // One record per cycle, the earliest due first, none around a close
      close_time = (next_eval - EVAL_PHASE) + close_offset();
      if (eval_on && now_ns() >= close_time && close_seen != close_time) begin
        close_seen = close_time;
        close_cyc  = cyc;
        if (hold_until < cyc + CLOSE_HOLD) hold_until = cyc + CLOSE_HOLD;
      end
      if (arrivals.size() > 0 && cyc >= hold_until) begin
        int pick;
        pick = -1;
        foreach (arrivals[i]) begin
          if (arrivals[i].due <= cyc && (pick < 0 || arrivals[i].due < arrivals[pick].due))
            pick = i;
        end
        if (pick >= 0) begin
          sm_rec_t item;
          rec       = arrivals[pick].rec;
          rec_valid = 1'b1;
          arrivals.delete(pick);
          item.port = int'(rec.port);
          item.vl = int'(rec.vl);
          item.ftype = int'(rec.ftype);
          item.master = int'(rec.master);
          item.cycle = int'(rec.cycle);
          item.membership = int'(rec.membership);
          item.pp = longint'(rec.ts[62:0]) - longint'(rec.tc[62:0])
              - longint'(cfg.port[rec.port].cable_delay) * Q16 + longint'(MAX_TX) * Q16;
          // A backward step can bring local time before a close already made
          if (now_ns() >= close_time || close_seen == close_time) next_batch.push_back(item);
          else batch.push_back(item);
        end
      end

      if (eval_on && now_ns() >= next_eval) evaluate();
    end
  end

  // ==========================================================================
  // Register driver
  // ==========================================================================

  task automatic reg_access(input bit write, input int offset, input bit [31:0] wdata,
                            output bit [31:0] rdata, output bit err);
    int waited;
    @(negedge clk);
    req_valid = 1'b1;
    req       = '{write: write, addr: BLK_SYNC + CSR_ADDR_W'(offset), wdata: wdata};
    waited    = 0;
    while (!req_ready && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    req_valid = 1'b0;
    waited    = 0;
    while (!rsp_valid && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(rsp_valid, $sformatf("response to %s of %03h", write ? "write" : "read", offset));
    rdata = rsp.rdata;
    err   = rsp.err || !rsp_valid;
  endtask

  // Writes and checks the answer against the register rules
  task automatic reg_write(input int offset, input bit [31:0] data);
    bit [31:0] rdata;
    bit        err;
    bit        expected_err;
    reg_access(1'b1, offset, data, rdata, err);
    model_write(offset, data, expected_err);
    check(err == expected_err, $sformatf(
          "write %08h to %03h answered %s, expected %s",
          data,
          offset,
          err ? "SLVERR" : "OKAY",
          expected_err ? "SLVERR" : "OKAY"
          ));
  endtask

  task automatic reg_read(input int offset, output bit [31:0] data);
    bit err;
    reg_access(1'b0, offset, 0, data, err);
    check(!err, $sformatf("read of %03h answered SLVERR", offset));
  endtask

  // Configuration registers read back as the rules say
  task automatic reg_expect(input int offset);
    bit [31:0] data;
    bit [31:0] expected;
    bit        expected_err;
    bit        err;
    reg_access(1'b0, offset, 0, data, err);
    expected_err = model.read(offset, expected);
    check(err == expected_err, $sformatf("read of %03h answered %s", offset, err ? "SLVERR" : "OKAY"
          ));
    if (!expected_err && offset != R_INTEG_CYCLE)
      check(data == expected, $sformatf("read of %03h: %08h, expected %08h", offset, data, expected
            ));
  endtask

  // Status registers against the model after the last compare; INTEG_CYCLE
  // shows the collection now open
  task automatic status_expect();
    bit [31:0] data;
    reg_read(R_STATUS, data);
    check(data == snap_status, $sformatf("SYNC_STATUS %08h, expected %08h", data, snap_status));
    reg_read(R_INTEG_CYCLE, data);
    check(data == 32'((snap_collection + 1) % 65536), $sformatf(
          "INTEG_CYCLE %0d, expected %0d", data, (snap_collection + 1) % 65536));
    // Frames of the open collection may already be counted
    reg_read(R_OUTSIDE, data);
    check(data >= snap_outside && data <= snap_outside + batch.size() + next_batch.size(),
          $sformatf(
          "SYNC_OUTSIDE %0d, expected %0d to %0d",
          data,
          snap_outside,
          snap_outside + batch.size() + next_batch.size()
          ));
    reg_read(R_REINT, data);
    check(data == snap_reint, $sformatf("REINTEGRATIONS %0d, expected %0d", data, snap_reint));
    reg_read(R_LAST_CORR, data);
    check($signed(data) == snap_correction, $sformatf(
          "LAST_CORRECTION %0d, expected %0d", $signed(data), snap_correction));
    reg_read(R_BIAS, data);
    check(data == snap_bias, $sformatf(
          "SYNC_BIAS %0d, expected %0d", $signed(data), $signed(snap_bias)));
  endtask

  // ==========================================================================
  // Test helpers
  // ==========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Waits until local time is phase ns into a cycle of the unit
  task automatic wait_phase(int phase);
    longint target;
    target = (now_ns() / PERIOD) * PERIOD + phase;
    if (target <= now_ns()) target += PERIOD;
    while (now_ns() < target) @(negedge clk);
  endtask

  // Runs count integration cycles, reading the status after each compare
  task automatic run_cycles(int count, bit read_status = 1);
    repeat (count) begin
      int start_count;
      start_count = evals;
      while (evals == start_count) @(negedge clk);
      if (read_status) status_expect();
    end
  endtask

  task automatic bench_reset(int cycles_low);
    rst_n = 1'b0;
    run_on = 1'b0;
    eval_on = 1'b0;
    req_valid = 1'b0;
    rec_valid = 1'b0;
    repeat (cycles_low) @(negedge clk);
    now_r        = '0;
    mono_r       = '0;
    rate_r       = 0;
    slew_rem     = '0;
    step_pending = 1'b0;
    now          = '0;
    now_mono     = '0;
    arrivals.delete();
    batch.delete();
    next_batch.delete();
    hold_until = 0;
    close_seen = -1;
    seen_frames.delete();
    seen_offsets.delete();
    seen_steps.delete();
    seen_rates.delete();
    seen_faults.delete();
    next_faults.delete();
    deliveries.delete();
    offset_log.delete();
    bias_clear_due = 1'b0;
    model_reset();
    bench_ports = 0;
  endtask

  // A step written by the host reaches the unit only through i_step_valid
  task automatic host_step(longint delta);
    @(negedge clk);
    step_pending = 1'b1;
    step_value   = delta;
    step_wait    = 0;
  endtask

  task automatic release_reset();
    rst_n  = 1'b1;
    run_on = 1'b1;
  endtask

  function automatic void clear_nodes();
    foreach (masters[i]) masters[i] = null;
    vcm = null;
  endfunction

  function automatic void set_cable(int port, int delay);
    cfg.port[port].cable_delay = 16'(delay);
  endfunction

  // A master whose local time runs offset ns ahead of the unit's
  function automatic master_c add_master(int index, int mode, real offset, real ppm = 0.0,
                                         real tc = 0.0);
    master_c m;
    m              = new(index);
    m.mode         = mode;
    m.ppm          = ppm;
    m.tc_ns        = tc;
    m.offset       = offset + local_real() - true_ns() * (1.0 + ppm * 1.0e-6);
    masters[index] = m;
    return m;
  endfunction

  // Common configuration, then the enable at the start of a cycle
  task automatic configure(bit cm, int k, int ports, bit rate_en = 0);
    reg_write(R_PERIOD, PERIOD);
    reg_write(R_MAX_TX_DELAY, MAX_TX);
    reg_write(R_ACC_WINDOW, ACC);
    reg_write(R_COMP_DELAY, COMP);
    // SYNC_THRESH is raised to 2k + 1 first, or the SYNC_K write is refused
    if (model.sync_thresh < 2 * k + 1)
      reg_write(R_THRESH, {20'd0, 4'(2 * k + 1), 4'(model.cs_thresh), 4'(model.int_thresh)});
    reg_write(R_K, k);
    reg_write(R_PORTS, ports);
    reg_write(R_CP_VL, CP_VL);
    reg_write(R_SRC_MAC_LO, SRC_MAC[31:0]);
    reg_write(R_SRC_MAC_HI, {16'd0, SRC_MAC[47:32]});
    bench_ports = ports;
    wait_phase(20);
    reg_write(R_CTRL, {29'd0, rate_en, cm, 1'b1});
    next_eval = (now_ns() / PERIOD) * PERIOD + EVAL_PHASE;
    if (next_eval <= now_ns()) next_eval += PERIOD;
    eval_on = 1'b1;
  endtask

  function automatic void start_nodes();
    foreach (masters[i]) if (masters[i] != null) masters[i].start(true_ns());
    if (vcm != null) vcm.start(true_ns());
  endfunction


  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_nk_sync_tests.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    void'($urandom(seed));
    cfg        = '0;
    gen_ready  = '1;
    step_valid = 1'b0;
    step_delta = '0;
    req        = '0;
    rec        = '0;
    for (int p = 0; p < NUM_NET_PORTS; p++) set_cable(p, 5 + 70 * p);
    clear_nodes();
    bench_reset(8);
    release_reset();
    run_test(test_name);
    $display("%s: %0d collections, %0d frames, %0d offsets, %0d steps, %0d rates, %0d outside",
             test_name, evals, total_frames, total_offsets, total_steps, total_rates,
             total_outside);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    longint limit;
    if (!$value$plusargs("limit=%d", limit)) limit = 40_000_000;
    wait (cyc >= limit);
    check(0, "run did not finish");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // ==========================================================================
  // Handshake assertions
  // ==========================================================================

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_offer
    assert property (@(posedge clk) disable iff (!rst_n) gen_valid[p] && !gen_ready[p] |=>
                     gen_valid[p])
    else $error("port %0d offer dropped before it was taken", p);
  end

  assert property (@(posedge clk) disable iff (!rst_n) |(gen_valid & ~gen_ready) |=> $stable(gen))
  else $error("offered frame changed before every port took it");

endmodule
