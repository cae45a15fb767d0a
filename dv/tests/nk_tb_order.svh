// ============================================================================
// nk_tb_order.svh : service order, sustained load and learning tests
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  localparam int ORDER_FIRST_ID = 200000;

  class order_bench extends host_bench;

    static int unsigned order_serial;

    // Frame of len bytes with the FCS, tagged unless vid is negative, and
    // numbered in its payload so that every frame is unique
    static function nk_frame order_frame(int in_port, logic [47:0] da, int len, int vid = VID_ALL,
                                         int pcp = 0, logic [47:0] sa = '0);
      nk_frame     frame = new();
      logic [47:0] source = (sa == 0) ? station(in_port, 3) : sa;
      logic [31:0] number = ORDER_FIRST_ID + order_serial;
      frame.id      = int'(number);
      frame.in_port = in_port;
      frame.inject  = INJECT_NONE;
      for (int i = 0; i < 6; i++) frame.data.push_back(da[47-8*i-:8]);
      for (int i = 0; i < 6; i++) frame.data.push_back(source[47-8*i-:8]);
      if (vid >= 0) begin
        frame.data.push_back(8'h81);
        frame.data.push_back(8'h00);
        frame.data.push_back({3'(pcp), 1'b0, 4'(vid >> 8)});
        frame.data.push_back(8'(vid));
      end
      frame.data.push_back(8'h88);
      frame.data.push_back(8'hB6);
      for (int i = 0; i < 4; i++) frame.data.push_back(number[31-8*i-:8]);
      while (frame.data.size() < len - FCS_BYTES) frame.data.push_back(8'(frame.data.size() ^ number));
      order_serial++;
      return frame;
    endfunction

    // Shifted rather than indexed, as in the schedule tests
    static function bit is_gmii(int port);
      return port < NUM_NET_PORTS && ((int'(PORT_GMII) >> port) & 1) != 0;
    endfunction

    static function logic [47:0] critical(int vl);
      return {CT_MARKER, 4'h0, 12'(vl)};
    endfunction

    static task put(nk_frame frame);
      frame.t_start = $realtime;
      send_mbx[frame.in_port].put(frame);
    endtask

    static task put_all(nk_frame frames[$]);
      foreach (frames[i]) put(frames[i]);
    endtask

    // ========================================================================
    // Holding the egress with empty TT windows
    // ========================================================================

    // Two TT windows of HOLD_NS in a 1 ms cycle of one port, the second at
    // an offset that the test gives, with FREE_RUN set and no frame on their
    // VL. No untimed frame is chosen inside an
    // opened window, so frames that reach the port in one all wait for the
    // choice at its end.
    localparam longint HOLD_CYCLE_NS  = 1000000;
    localparam longint HOLD_NS        = 40000;
    localparam int     HOLD_VL        = 'hFF0;

    static function real local_now();
      return ($realtime - time_origin) / 1ns;
    endfunction

    static task wait_local_ns(real instant);
      if (instant > local_now()) #((instant - local_now()) * 1ns);
    endtask

    static task hold_windows(int port, longint second_ns, output real first);
      logic [31:0] low;
      logic [31:0] high;
      longint      start_ns;
      wr(REG_CTRL, 32'h1);
      for (int k = 0; k < 2; k++) begin
        wr(sched_bench::entry_addr(port, 1, k, 0), 32'(k ? second_ns : 0));
        wr(sched_bench::entry_addr(port, 1, k, 1), 32'(HOLD_NS));
        wr(sched_bench::entry_addr(port, 1, k, 2), 32'(HOLD_VL));
        wr(sched_bench::entry_addr(port, 1, k, 3), 32'd0);
      end
      wr(sched_bench::sched_reg(port, SREG_CYCLE0 + 24'h4), 32'(HOLD_CYCLE_NS));
      wr(sched_bench::sched_reg(port, SREG_ENTRIES0 + 24'h4), 32'd2);
      wr(sched_bench::sched_reg(port, SREG_SWAP), 32'd1);
      rd(REG_TIME_NS_LO, low);
      rd(REG_TIME_NS_HI, high);
      start_ns = ({high, low} / 1000 + 20) * 1000;
      wr(sched_bench::sched_reg(port, SREG_START_LO), start_ns[31:0]);
      wr(sched_bench::sched_reg(port, SREG_START_HI), start_ns[63:32]);
      wr(sched_bench::sched_reg(port, SREG_CTRL), 32'd1);
      first = real'(start_ns);
    endtask

    static task release_windows(int port);
      wr(sched_bench::sched_reg(port, SREG_CTRL), 32'd0);
      wr(REG_CTRL, 32'h0);
    endtask

    // The first frame of a burst leaves after the window that held it
    static function void check_held(int port, int index, real window_end);
      real started;
      check(scoreboard.sent_start[port].size() > index,
            $sformatf("port %0d sent a frame after the window ending at %.0f ns", port, window_end));
      if (scoreboard.sent_start[port].size() <= index) return;
      started = (scoreboard.sent_start[port][index] - time_origin) / 1ns;
      check(started >= window_end, $sformatf("port %0d frame %0d started at %.0f ns, inside the window ending at %.0f ns",
                                             port, index, started, window_end));
    endfunction

    static function string label(nk_frame frame);
      if (frame == null) return "nothing";
      return $sformatf("%s%0d frame %0d (%0d bytes)", frame.cls == CLASS_RC ? "RC" : "BE",
                       frame.queue, frame.id, frame.data.size());
    endfunction

    // Queue and frame number of each frame, in order
    static function string trace_of(nk_frame frames[$]);
      string text = "";
      foreach (frames[i]) begin
        text = {text, $sformatf(" %s%0d.%0d/%0d", frames[i].cls == CLASS_RC ? "R" : "B", frames[i].queue,
                                frames[i].id - ORDER_FIRST_ID, frames[i].data.size())};
      end
      return text;
    endfunction

    // ========================================================================
    // Service order against the model
    // ========================================================================

    // The frames of each stage all wait when the first of them is chosen,
    // and a stage reaches the port only after the one before it has left.
    static task check_order(int port, nk_order_model order, nk_frame frames[$], int stage_of[$],
                            output nk_frame expected[$]);
      nk_frame seen[$] = scoreboard.sent_log[port];
      int      stages = 0;
      int      wrong = 0;

      expected.delete();
      foreach (frames[i]) begin
        check(frames[i].predicted && frames[i].mask == NUM_PORTS'(1) << port,
              $sformatf("%s predicted for port %0d alone", label(frames[i]), port));
        if (stage_of[i] >= stages) stages = stage_of[i] + 1;
      end
      for (int stage = 0; stage < stages; stage++) begin
        foreach (frames[i]) if (stage_of[i] == stage) order.push(frames[i]);
        forever begin
          nk_frame frame = order.choose();
          if (frame == null) break;
          expected.push_back(frame);
        end
      end
      check(seen.size() == expected.size(),
            $sformatf("port %0d sent %0d frames, the model orders %0d", port, seen.size(),
                      expected.size()));
      for (int i = 0; i < expected.size() && i < seen.size(); i++) begin
        if (seen[i] != expected[i]) begin
          wrong++;
          if (wrong <= 8) begin
            check(0, $sformatf("port %0d position %0d: sent %s, expected %s", port, i,
                               label(seen[i]), label(expected[i])));
          end
        end else begin
          check(1, "frame in service order");
        end
      end
      note($sformatf("port %0d: %0d of %0d frames in the service order of the model", port,
                     expected.size() - wrong, expected.size()));
      if (wrong != 0 || seen.size() != expected.size()) begin
        note($sformatf("port %0d sent:     %s", port, trace_of(seen)));
        note($sformatf("port %0d expected: %s", port, trace_of(expected)));
      end
    endtask

    // ========================================================================
    // Configuration of the egress scheduler
    // ========================================================================

    static task set_quantum(int port, int queue, int value, nk_order_model order);
      wr(port_reg(port, 8'(PREG_BE_QUANTUM0 + 4 * queue)), 32'(value));
      order.quantum[queue] = value;
    endtask

    static function nk_vl_entry_t rc_to(int in_port, int port, int queue);
      return rc_entry(in_port, NUM_PORTS'(1) << port, queue, 0, 0);
    endfunction

  endclass

  // ==========================================================================
  // Deficit round robin
  // ==========================================================================

  // Five weighted BE queues of port 6, each filled by one network port
  // while an empty TT window holds the port, so that every choice finds them
  // all waiting. The order must match the model frame by frame, and the
  // bytes of every queue must stay within the deficit round robin bound
  // below.
  class order_dwrr_test extends order_bench;

    localparam int PORT   = 6;
    localparam int ROUNDS = 20;

    // Queue, its quantum and the port that fills it
    static int queues[5]   = '{0, 1, 2, 3, 5};
    static int quanta[5]   = '{100, 200, 400, 800, 60};
    static int sources[5]  = '{0, 1, 2, 3, 4};

    static task run();
      nk_order_model order;
      nk_frame       frames[$];
      int            stage_of[$];
      nk_frame       expected[$];
      real           window;

      start();
      configure_standard();
      set_port(PORT, PREG_BE_STRICT, 32'h80);
      order = new(PORT, 8'h80);
      foreach (queues[k]) set_quantum(PORT, queues[k], quanta[k], order);
      hold_windows(PORT, 600000, window);
      wait_local_ns(window + 5000.0);

      // Bytes of each queue in proportion to its quantum, frames of 60 to
      // 300 stored bytes, so the queues with a quantum of 60 or 100 need
      // several rounds for most of their frames
      foreach (queues[k]) begin
        int bytes = 0;
        while (bytes < quanta[k] * ROUNDS) begin
          nk_frame frame = order_frame(sources[k], station(PORT, 1), $urandom_range(64, 304),
                                       VID_ALL, queues[k]);
          bytes += frame.data.size();
          frames.push_back(frame);
          stage_of.push_back(0);
          put(frame);
        end
      end
      wait_done(1200);
      release_windows(PORT);

      check_held(PORT, 0, window + HOLD_NS);
      check_order(PORT, order, frames, stage_of, expected);
      check_shares(frames);
    endtask

    // For two queues i and j that hold frames at every choice, with sent
    // bytes S, quantum Q and largest stored frame M, deficit round robin
    // keeps S_i / Q_i - S_j / Q_j below 1 + M_j / Q_j after every choice.
    // Each queue has had at most one visit more than any other, sends no
    // more than its quanta, and ends every visit with a deficit below its
    // head. The bound is checked on the order the port sent, up to the first
    // frame that empties a queue.
    static task check_shares(nk_frame frames[$]);
      int    total[NUM_CLASS_QUEUES];
      int    largest[NUM_CLASS_QUEUES];
      int    count[NUM_CLASS_QUEUES];
      real   sent[NUM_CLASS_QUEUES];
      int    quantum[NUM_CLASS_QUEUES];
      real   window = 0;
      int    steps = 0;
      int    fd;
      nk_frame seen[$] = scoreboard.sent_log[PORT];
      bit    done = 0;

      for (int q = 0; q < NUM_CLASS_QUEUES; q++) begin
        total[q]   = 0;
        largest[q] = 0;
        count[q]   = 0;
        sent[q]    = 0;
        quantum[q] = 0;
      end
      foreach (queues[k]) quantum[queues[k]] = quanta[k];
      foreach (frames[i]) begin
        int q = int'(frames[i].queue);
        if (frames[i].data.size() > 1000) continue;
        total[q]++;
        if (frames[i].data.size() > largest[q]) largest[q] = frames[i].data.size();
      end

      foreach (seen[i]) begin
        int  q = int'(seen[i].queue);
        real worst = -1.0e9;
        string pair;
        if (done || seen[i].cls != CLASS_BE || quantum[q] == 0) continue;
        sent[q] += seen[i].data.size();
        count[q]++;
        window += seen[i].data.size();
        foreach (queues[a]) begin
          foreach (queues[b]) begin
            int  qi = queues[a];
            int  qj = queues[b];
            real excess = sent[qi] / quantum[qi] - sent[qj] / quantum[qj] -
                          (1.0 + real'(largest[qj]) / quantum[qj]);
            if (a != b && excess > worst) begin
              worst = excess;
              pair  = $sformatf("queues %0d and %0d", qi, qj);
            end
          end
        end
        check(worst <= 0.0, $sformatf("after %0d weighted frames the bytes of %s exceed the bound by %.2f quanta",
                                      steps + 1, pair, worst));
        steps++;
        if (count[q] == total[q]) done = 1;
      end
      check(steps >= 100, $sformatf("share bound checked over %0d frames, at least 100", steps));

      fd = $fopen({out_folder, "/results.txt"}, "w");
      $fwrite(fd, "queue  quantum  frames  bytes  share  ideal\n");
      foreach (queues[k]) begin
        real ideal = 0;
        foreach (quanta[m]) ideal += quanta[m];
        ideal = real'(quanta[k]) / ideal;
        $fwrite(fd, "%5d  %7d  %6d  %5.0f  %5.3f  %5.3f\n", queues[k], quanta[k], count[queues[k]],
                sent[queues[k]], sent[queues[k]] / window, ideal);
      end
      $fwrite(fd, "Shares are taken over the %0d weighted frames sent while every queue held frames.\n",
              steps);
      $fclose(fd);
    endtask

  endclass

  // ==========================================================================
  // Strict priority
  // ==========================================================================

  // Port 7 holds RC frames, strict BE queues 4 to 7 and weighted queues 0 to
  // 3, all reaching it while an empty TT window holds it, so that each choice
  // must take RC before strict BE before weighted BE. A 9,216-byte frame in
  // the weighted queue with the smallest quantum waits 72 visits. A second
  // window holds a second burst of RC and strict BE frames.
  class order_strict_test extends order_bench;

    localparam int     PORT      = 7;
    localparam longint SECOND_NS = 400000;

    static task run();
      nk_order_model order;
      nk_frame       frames[$];
      int            stage_of[$];
      nk_frame       expected[$];
      real           window;
      int            first_burst;
      int            rc_queue[3] = '{1, 3, 6};
      int            rc_port[3] = '{2, 4, 2};

      start();
      configure_standard();
      set_port(PORT, PREG_BE_STRICT, 32'hF0);
      order = new(PORT, 8'hF0);
      set_quantum(PORT, 0, 256, order);
      set_quantum(PORT, 1, 512, order);
      set_quantum(PORT, 2, 128, order);
      set_quantum(PORT, 3, 1024, order);
      foreach (rc_queue[k]) set_vl('h310 + rc_queue[k], rc_to(rc_port[k], PORT, rc_queue[k]));
      set_vl('h310, rc_to(1, PORT, 0));
      hold_windows(PORT, SECOND_NS, window);
      wait_local_ns(window + 5000.0);

      // RC frames, two or one per queue
      foreach (rc_queue[k]) begin
        for (int i = 0; i < 2 - k % 2; i++) begin
          add(frames, stage_of, order_frame(rc_port[k], critical('h310 + rc_queue[k]),
                                            $urandom_range(64, 600), -1), 0);
        end
      end

      // Strict BE queues in a mixed order from port 5
      for (int i = 0; i < 9; i++) begin
        add(frames, stage_of, order_frame(5, station(PORT, 1), $urandom_range(64, 600), VID_ALL,
                                          4 + (i * 3) % 4), 0);
      end

      // Weighted queues from port 1, with the long frame in queue 2
      for (int i = 0; i < 19; i++) begin
        int queue = (i * 7 + i / 4) % 4;
        add(frames, stage_of, order_frame(1, station(PORT, 1), i == 13 ? 9216 :
                                          $urandom_range(64, 900), VID_ALL, queue), 0);
      end
      foreach (frames[i]) put(frames[i]);
      wait_done(600);
      first_burst = frames.size();

      // Second burst: RC on both sides of the round robin pointer, and strict
      // frames from the highest queue down
      wait_local_ns(window + SECOND_NS + 5000.0);
      check(scoreboard.sent_log[PORT].size() == first_burst, "first burst sent before the second window");
      add(frames, stage_of, order_frame(1, critical('h310), $urandom_range(64, 300), -1), 1);
      add(frames, stage_of, order_frame(2, critical('h316), $urandom_range(64, 300), -1), 1);
      add(frames, stage_of, order_frame(4, critical('h313), $urandom_range(64, 300), -1), 1);
      add(frames, stage_of, order_frame(2, critical('h311), $urandom_range(64, 300), -1), 1);
      add(frames, stage_of, order_frame(5, station(PORT, 1), 200, VID_ALL, 4), 1);
      add(frames, stage_of, order_frame(5, station(PORT, 1), 300, VID_ALL, 7), 1);
      add(frames, stage_of, order_frame(5, station(PORT, 1), 400, VID_ALL, 4), 1);
      add(frames, stage_of, order_frame(5, station(PORT, 1), 100, VID_ALL, 6), 1);
      foreach (frames[i]) if (stage_of[i] == 1) put(frames[i]);
      wait_done(600);
      release_windows(PORT);

      check_held(PORT, 0, window + HOLD_NS);
      check_held(PORT, first_burst, window + SECOND_NS + HOLD_NS);
      check_order(PORT, order, frames, stage_of, expected);
    endtask

    static function void add(ref nk_frame frames[$], ref int stage_of[$], input nk_frame frame,
                             input int stage);
      frames.push_back(frame);
      stage_of.push_back(stage);
    endfunction

  endclass

  // ==========================================================================
  // RC round robin
  // ==========================================================================

  // Every RC queue of port 6 but one holds frames while an empty TT window
  // holds the port, with different counts, and BE frames wait with them. A
  // second burst in the next window finds the round robin where the first
  // left it.
  class order_rc_test extends order_bench;

    localparam int     PORT      = 6;
    localparam longint SECOND_NS = 250000;

    static task run();
      nk_order_model order;
      nk_frame       frames[$];
      int            stage_of[$];
      nk_frame       expected[$];
      real           window;
      int            first_burst;
      int            counts[8] = '{3, 1, 4, 2, 0, 3, 1, 2};
      int            late_queues[6] = '{0, 2, 4, 4, 7, 1};

      start();
      configure_standard();
      order = new(PORT, 8'hFF);
      for (int q = 0; q < 8; q++) set_vl('h300 + q, rc_to(q % 6, PORT, q));
      hold_windows(PORT, SECOND_NS, window);
      wait_local_ns(window + 5000.0);

      // Frames in every queue, with BE frames of two strict queues among them
      for (int round = 0; round < 4; round++) begin
        for (int q = 0; q < 8; q++) begin
          if (round >= counts[q]) continue;
          order_strict_test::add(frames, stage_of,
                                 order_frame(q % 6, critical('h300 + q),
                                             (q == 5 && round == 1) ? 9216 : $urandom_range(64, 500),
                                             -1), 0);
        end
        order_strict_test::add(frames, stage_of, order_frame(round % 2, station(PORT, 1),
                                                             $urandom_range(64, 300), VID_ALL,
                                                             round % 2 ? 6 : 2), 0);
      end
      foreach (frames[i]) put(frames[i]);
      wait_done(600);
      first_burst = frames.size();

      wait_local_ns(window + SECOND_NS + 5000.0);
      check(scoreboard.sent_log[PORT].size() == first_burst, "first burst sent before the second window");
      foreach (late_queues[k]) begin
        int q = late_queues[k];
        order_strict_test::add(frames, stage_of,
                               order_frame(q % 6, critical('h300 + q), $urandom_range(64, 400), -1),
                               1);
      end
      order_strict_test::add(frames, stage_of, order_frame(7, station(PORT, 1), 128, VID_ALL, 7), 1);
      foreach (frames[i]) if (stage_of[i] == 1) put(frames[i]);
      wait_done(600);
      release_windows(PORT);

      check_held(PORT, 0, window + HOLD_NS);
      check_held(PORT, first_burst, window + SECOND_NS + HOLD_NS);
      check_order(PORT, order, frames, stage_of, expected);
    endtask

  endclass

`include "dv/tests/nk_tb_load.svh"
`include "dv/tests/nk_tb_learn.svh"
`include "dv/tests/nk_tb_fault_load.svh"

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_order_test(string name, output bit found);
    found = 1;
    case (name)
      "order_dwrr":   order_dwrr_test::run();
      "order_strict": order_strict_test::run();
      "order_rc":     order_rc_test::run();
      "sustained":    sustained_test::run();
      "random_mix":   random_mix_test::run();
      "learn":        learn_test::run();
      "learn_age":    learn_age_test::run();
      "learn_host":   learn_host_test::run();
      "link_fault_load": link_fault_load_test::run();
      "csr_sweep":    csr_sweep_test::run();
      default:        found = 0;
    endcase
  endtask
