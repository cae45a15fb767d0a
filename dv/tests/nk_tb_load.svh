// ============================================================================
// nk_tb_load.svh : sustained line rate and random mix tests
// ============================================================================

  // ==========================================================================
  // Rates
  // ==========================================================================

  class load_bench extends order_bench;

    static realtime in_first[NUM_PORTS];
    static realtime in_last[NUM_PORTS];
    static real     in_bytes[NUM_PORTS];

    static function real line_gbps(int port);
      if (port == HOST_PORT) return 10.0;
      return is_gmii(port) ? 1.0 : 10.0;
    endfunction

    // Offered rate per network port, with preamble, SFD and a 12-byte gap
    static function void measure_input();
      for (int p = 0; p < NUM_PORTS; p++) begin
        in_first[p] = -1;
        in_last[p]  = 0;
        in_bytes[p] = 0;
      end
      foreach (scoreboard.frames[i]) begin
        nk_frame frame = scoreboard.frames[i];
        int      p = frame.in_port;
        if (in_first[p] < 0 || frame.t_start < in_first[p]) in_first[p] = frame.t_start;
        if (frame.t_end > in_last[p]) in_last[p] = frame.t_end;
        in_bytes[p] += frame.len() + 20;
      end
    endfunction

    static function real input_gbps(int port);
      if (in_first[port] < 0 || in_last[port] <= in_first[port]) return 0.0;
      return in_bytes[port] * 8.0 / ((in_last[port] - in_first[port]) / 1ns);
    endfunction

    static function real output_gbps(int port);
      real bytes = real'(scoreboard.wire_bytes[port] + 20 * scoreboard.received[port]);
      real span = (scoreboard.last_end[port] - scoreboard.first_start[port]) / 1ns;
      return (span > 0.0) ? bytes * 8.0 / span : 0.0;
    endfunction

    static function real busy_gbps(int port);
      real bytes = real'(scoreboard.wire_bytes[port] + 20 * scoreboard.received[port]);
      real span = (scoreboard.last_end[port] - scoreboard.first_start[port]) / 1ns -
                  scoreboard.free_idle_ns[port];
      return (span > 0.0) ? bytes * 8.0 / span : 0.0;
    endfunction

    // Learning from every frame, whose stations are never destinations, so
    // forwarding is as without it. No request may be lost or fail.
    static task learn_all();
      wr(REG_LEARN_CTRL, 32'h1);
    endtask

    static task expect_no_learning_loss();
      expect_reg(BLK_LOOKUP + 24'h14, 0, '1, "LEARN_FAIL after the load");
      expect_reg(BLK_LOOKUP + 24'h1C, 0, '1, "LEARN_LOST after the load");
    endtask

    static function int unsigned frames_from(int port);
      int unsigned total = 0;
      foreach (scoreboard.frames[i]) if (scoreboard.frames[i].in_port == port) total++;
      return total;
    endfunction

  endclass

  // ==========================================================================
  // Sustained line rate of 65- and 69-byte frames
  // ==========================================================================

  // Every port offers line rate at once, alternating 65-byte frames (one
  // cell) and 69-byte frames (two cells), each port to one destination so
  // that no egress port is oversubscribed. Ports 0 to 3, 6 and 7 send to
  // their partners with every fourth frame RC, port 5 sends to port 4, port
  // 4 sends to the host and the host to port 5. Without a host port, ports
  // 4 and 5 are partners.
  class sustained_test extends load_bench;

    localparam int FAST_FRAMES = 3300;
    localparam int SLOW_FRAMES = 300;
    localparam int HOST_FRAMES = 3000;
    localparam int MIN_FRAMES  = 20000;

    static function int destination(int port);
      if (EN_HOSTPORT && port == 4) return HOST_PORT;
      if (port == 4 || port == 5) return port ^ 1;
      return partner(port);
    endfunction

    static task run();
      bit          up = 0;
      int          fd;
      int unsigned total;
      nk_frame     frames[NUM_NET_PORTS][$];

      host_start();
      host_configure();
      learn_all();
      if (EN_HOSTPORT) begin
        nk_tb_top.u_host_mem.read_latency  = 60;
        nk_tb_top.u_host_mem.write_latency = 60;
        poll_us = 2.0;
        ring_setup(RING_TX_BE, 4096);
        ring_setup(RING_RX_BE, 4096);
        rx_repost[RING_RX_BE]    = 1;
        rx_post_size[RING_RX_BE] = 128;
        rx_post(RING_RX_BE, 4095, 128);
        host_enable(up);
      end

      // Frames of every network port, built before any is sent
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        int count = is_gmii(p) ? SLOW_FRAMES : FAST_FRAMES;
        int dest = destination(p);
        for (int i = 0; i < count; i++) begin
          int len = (i % 2) ? 69 : 65;
          if (dest == HOST_PORT) begin
            frames[p].push_back(order_frame(p, station(HOST_PORT, 1), len, HOST_VID));
          end else if (i % 4 == 3 && p != 5 && p != 4) begin
            frames[p].push_back(order_frame(p, critical(rc_vl(p)), len, -1));
          end else begin
            frames[p].push_back(order_frame(p, station(dest, 1), len, VID_ALL, $urandom_range(0, 7)));
          end
        end
      end

      // Host frames are written to the ring first and given in one producer
      // write at the moment the network ports start
      if (up) begin
        for (int i = 0; i < HOST_FRAMES; i++) begin
          tx_fill(RING_TX_BE, make_frame(HOST_PORT, station(5, 1), (i % 2) ? 65 : 61));
        end
      end
      for (int p = 0; p < NUM_NET_PORTS; p++) put_all(frames[p]);
      if (up) tx_kick(RING_TX_BE);
      wait_done(1500);

      measure_input();
      total = scoreboard.frames.size();
      check(total >= MIN_FRAMES, $sformatf("%0d frames offered, at least %0d", total, MIN_FRAMES));
      fd = $fopen({out_folder, "/results.txt"}, "w");
      $fwrite(fd, "port  line_gbps  frames_in  in_gbps  frames_out  out_gbps  busy_gbps\n");
      for (int p = 0; p < NUM_PORTS; p++) begin
        real in_rate = (p == HOST_PORT) ? 0.0 : input_gbps(p);
        real out_rate = output_gbps(p);
        $fwrite(fd, "%4d  %9.1f  %9d  %7.3f  %10d  %8.3f  %9.3f\n", p, line_gbps(p), frames_from(p),
                in_rate, scoreboard.received[p], out_rate, busy_gbps(p));
        if (p == HOST_PORT) continue;
        check(in_rate > 0.99 * line_gbps(p), $sformatf("port %0d offered %.3f Gb/s", p, in_rate));

        // Ports fed by a network port at line rate send at line rate
        if (!(EN_HOSTPORT && p == 5)) begin
          check(out_rate > 0.99 * line_gbps(p), $sformatf("port %0d sent %.3f Gb/s", p, out_rate));
        end
      end
      $fwrite(fd, "total frames %0d; host port to port 5 and port 4 to the host are reported, not checked\n",
              total);
      $fclose(fd);
      expect_no_learning_loss();
      if (up) host_checks();
    endtask

  endclass

  // ==========================================================================
  // Random mix
  // ==========================================================================

  // Random sizes and classes from every port at line rate for at least
  // 2,000 frames on each 10G port, drawn from the run's seed. Most frames go
  // to the partner port, the rest are multicast RC, BE to another port and
  // flooded BE, so some egress ports are oversubscribed by a few percent and
  // the buffer absorbs it. No frame may be lost.
  class random_mix_test extends load_bench;

    localparam int FAST_FRAMES = 2000;

    static function int draw_length(bit gmii);
      int pick = $urandom_range(0, 99);
      int short_lengths[5] = '{64, 65, 69, 96, 128};
      if (pick < 40) return short_lengths[$urandom_range(0, 4)];
      if (pick < 90) return $urandom_range(129, 600);
      if (pick < 99 || gmii) return $urandom_range(601, 1518);
      return $urandom_range(1519, 9216);
    endfunction

    static task run();
      real     span_ns = 0;
      int      fd;
      nk_frame frames[NUM_NET_PORTS][$];

      start();
      configure_standard();
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        int neighbour = (p < 6) ? (p + 2) % 6 : (p == 6 ? 0 : 1);
        set_vl(rc_vl(p), rc_entry(p, (NUM_PORTS'(1) << partner(p)) | (NUM_PORTS'(1) << neighbour),
                                  p % 8, 0, 0));
      end
      learn_all();

      // The 10G ports first, then the 1G ports for the same span of time
      for (int pass = 0; pass < 2; pass++) begin
        for (int p = 0; p < NUM_NET_PORTS; p++) begin
          bit  gmii = is_gmii(p);
          real wire_ns = 0;
          int  index = 0;
          if (gmii != (pass == 1)) continue;
          while (gmii ? wire_ns < span_ns : index < FAST_FRAMES) begin
            int      len = draw_length(gmii);
            int      pick = $urandom_range(0, 99);
            nk_frame frame;
            if (pick < 8) begin
              frame = order_frame(p, critical(rc_vl(p)), len > 1518 ? 1518 : len, -1);
            end else if (pick < 10 && !gmii) begin
              frame = order_frame(p, station((p + 1 + $urandom_range(0, 4)) % 6, 1), len, VID_ALL,
                                  $urandom_range(0, 7));
            end else if (pick < 11) begin
              frame = order_frame(p, {16'h0200, 16'h00FF, 8'(p), 8'(index)}, len > 512 ? 512 : len,
                                  gmii ? VID_SLOW : VID_FAST, $urandom_range(0, 7));
            end else begin
              frame = order_frame(p, station(partner(p), 1), len, VID_ALL, $urandom_range(0, 7));
            end
            frames[p].push_back(frame);
            wire_ns += real'(frame.len() + 20) * (gmii ? 8.0 : 0.8);
            index++;
          end
          if (!gmii && wire_ns > span_ns) span_ns = wire_ns;
        end
      end
      for (int p = 0; p < NUM_NET_PORTS; p++) put_all(frames[p]);
      wait_done(2500);

      measure_input();
      fd = $fopen({out_folder, "/results.txt"}, "w");
      $fwrite(fd, "port  line_gbps  frames_in  in_gbps  frames_out  out_gbps  busy_gbps\n");
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        $fwrite(fd, "%4d  %9.1f  %9d  %7.3f  %10d  %8.3f  %9.3f\n", p, line_gbps(p), frames_from(p),
                input_gbps(p), scoreboard.received[p], output_gbps(p), busy_gbps(p));
        check(input_gbps(p) > 0.99 * line_gbps(p), $sformatf("port %0d offered %.3f Gb/s", p,
                                                             input_gbps(p)));
        check(busy_gbps(p) > 0.97 * line_gbps(p),
              $sformatf("port %0d sent %.3f Gb/s while it had frames to send", p, busy_gbps(p)));
        if (!is_gmii(p)) begin
          check(frames_from(p) >= FAST_FRAMES, $sformatf("port %0d offered %0d frames", p,
                                                         frames_from(p)));
        end
      end
      $fclose(fd);
      expect_no_learning_loss();
      report_quota_drops();
    endtask

    // Quota drops of each ingress port: sure ones, frames whose verdict was
    // left to timing and did not arrive, and CNT_DROP_QUOTA
    static task report_quota_drops();
      int          fd;
      int unsigned open_lost[NUM_PORTS];
      int unsigned open_total[NUM_PORTS];
      int unsigned sure_total = 0;
      int unsigned lost_total = 0;
      int unsigned seen_total = 0;
      logic [31:0] seen;

      scoreboard.settle($realtime, 1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        open_lost[p]  = 0;
        open_total[p] = 0;
      end
      foreach (scoreboard.frames[i]) begin
        nk_frame frame = scoreboard.frames[i];
        if (!frame.quota_may) continue;
        open_total[frame.in_port]++;
        if (frame.arrived_copies == 0) open_lost[frame.in_port]++;
      end

      fd = $fopen({out_folder, "/quota.txt"}, "w");
      $fwrite(fd, "port  sure  open  open_lost  cnt_drop_quota\n");
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        rd(counter_reg(p, CNT_DROP_QUOTA), seen);
        $fwrite(fd, "%4d  %4d  %4d  %9d  %14d\n", p, ref_model.quota_sure_drops[p], open_total[p],
                open_lost[p], seen);
        if (EN_STATISTICS) begin
          check(seen >= ref_model.quota_sure_drops[p] &&
                seen <= ref_model.quota_sure_drops[p] + open_lost[p],
                $sformatf("port %0d CNT_DROP_QUOTA %0d, predicted %0d sure and %0d left to timing", p,
                          seen, ref_model.quota_sure_drops[p], open_lost[p]));
        end
        sure_total += ref_model.quota_sure_drops[p];
        lost_total += open_lost[p];
        seen_total += seen;
      end
      $fwrite(fd, "total %0d sure, %0d left to timing and not sent, %0d counted\n", sure_total,
              lost_total, seen_total);
      $fwrite(fd, "%0d verdicts settled as a fit after the end of reception\n",
              ref_model.quota_late_admits);
      $fclose(fd);
      note($sformatf("quota drops: %0d sure, %0d left to timing and not sent, %0d counted by the chip",
                     sure_total, lost_total, seen_total));
    endtask

  endclass
