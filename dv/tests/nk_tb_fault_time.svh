// ============================================================================
// nk_tb_fault_time.svh : fault record times across host steps
// ============================================================================

  // ==========================================================================
  // Fault records with local time ahead of simulation time
  // ==========================================================================

  // Ingress and nk_csr faults are caused before any step, after a forward
  // step that leaves local time over 6 s ahead of simulation time, and after
  // a backward step that leaves local time below the records of the forward
  // step but still seconds ahead of simulation time. No schedule runs, so
  // each step is applied at once. The model follows local time from the
  // steps, and the end-of-test check bounds every record by the local time
  // at which its frame started or its register write was issued, and by the
  // latest local time reached.
  class fault_time_test extends sched_bench;

    localparam longint FORWARD_NS  = 64'sd6_000_000_007;
    localparam longint BACKWARD_NS = -64'sd4_000_000_003;
    localparam int     FRAME_BYTES = 64;
    localparam int     STEP_WAIT_US = 20;

    // No entry is written for this VL, and it is below NUM_VLS of every build
    localparam int     UNKNOWN_VL  = 'h7F0;
    localparam int     TT_VL       = 'h300;

    static int         sent;

    static task send(int in_port, logic [47:0] da);
      nk_frame frame = make_frame(in_port, da, FRAME_BYTES);
      frame.t_start = $realtime;
      send_mbx[in_port].put(frame);
      sent++;
      #(500ns);
    endtask

    // Chip's local time against the model's, read through the TIME_NS latch
    static task check_local(string what);
      logic [31:0] low;
      logic [31:0] high;
      real         first = ref_model.local_at($realtime);
      real         last;
      rd(REG_TIME_NS_LO, low);
      rd(REG_TIME_NS_HI, high);
      last = ref_model.local_at($realtime);
      check(real'({high, low}) >= first - ref_model.local_slack_ns &&
            real'({high, low}) <= last + ref_model.local_slack_ns,
            $sformatf("%s: TIME_NS %0d, model %.1f to %.1f", what, {high, low}, first, last));
      note($sformatf("%s: TIME_NS %0d, model %.1f to %.1f, simulation %.1f", what, {high, low},
                     first, last, ($realtime - time_origin) / 1ns));
    endtask

    static task step(longint delta);
      logic [31:0] status;
      logic [31:0] count;
      logic [31:0] count_before;
      realtime     limit = $realtime + STEP_WAIT_US * 1us;
      rd(REG_STEP_COUNT, count_before);
      wr(REG_STEP_LO, delta[31:0]);
      wr(REG_STEP_HI, delta[63:32]);
      do begin
        rd(REG_TIME_STATUS, status);
        rd(REG_STEP_COUNT, count);
      end while ((status[0] || count == count_before) && $realtime < limit);
      check(!status[0] && count == count_before + 1,
            $sformatf("step of %0d ns applied within %0d us (STEP_PENDING %0d, STEP_COUNT %0d, before %0d)",
                      delta, STEP_WAIT_US, status[0], count, count_before));
      ref_model.local_step(delta, $realtime);
      check_local($sformatf("after a step of %0d ns", delta));
    endtask

    static task run();
      logic [NUM_PORTS-1:0] to_five = NUM_PORTS'(1) << 5;

      start();
      configure_standard();
      ref_model.follow_local(time_origin);
      set_vl(TT_VL, tt_entry(4, to_five, 0, 1000));
      sent = 0;
      check_local("before any step");

      // Before any step
      send(0, critical_da(UNKNOWN_VL));
      wait_done();

      // Local time over 6 s ahead, past 2^32 ns
      step(FORWARD_NS);
      send(1, critical_da(UNKNOWN_VL));
      send(2, critical_da(rc_vl(3)));
      send(3, {CT_MARKER, 4'h5, 12'(rc_vl(3))});
      send(4, critical_da(TT_VL));
      send(6, critical_da(UNKNOWN_VL));
      set_quota(QCLASS_RC, NUM_CELLS);
      wait_done();

      // Below the records just logged, still seconds ahead
      step(BACKWARD_NS);
      send(5, critical_da(UNKNOWN_VL));
      send(7, critical_da(rc_vl(6)));
      set_quota(QCLASS_TT, NUM_CELLS);
      wait_done();
      check_local("at the end");

      check(ref_model.faults.size() == sent + 2,
            $sformatf("model expects %0d fault records for %0d frames and 2 quota writes",
                      ref_model.faults.size(), sent));
    endtask

  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_fault_time_test(string name, output bit found);
    found = 1;
    case (name)
      "fault_time": fault_time_test::run();
      default:      found = 0;
    endcase
  endtask
