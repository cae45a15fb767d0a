// ============================================================================
// nk_tb_learn.svh : address learning, aging and host updates of the BE table
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  class learn_bench extends order_bench;

    // Stations of these tests live in VID 30, whose members are ports 0 to 3
    localparam int VID_LEARN = VID_CLOSED;

    // One aging period of LEARN_CTRL in ns, 2^16 core cycles
    localparam real AGE_PERIOD_NS = 65536.0 * 1000.0 / 600.0;

    static nk_learn_model lm;

    static function logic [47:0] node(int group, int index);
      return {8'h02, 8'h00, 8'h00, 8'(group), 16'(index)};
    endfunction

    static task learn_start();
      lm = new(EN_LEARNING, EN_HOSTPORT, EN_RC_POLICING, EN_RESIDENCE, EN_STATISTICS, PORT_GMII,
               NUM_CELLS, DEFAULT_BE_TABLE_SETS);
      hmodel = lm;
      start(lm);
      configure_standard();
      lm.mark_static();
    endtask

    // LEARN_CTRL reads as zero without learning
    static task set_learning(bit enable, int period);
      logic [31:0] value = {period[23:0], 7'd0, enable};
      wr(REG_LEARN_CTRL, value);
      lm.learning = enable;
      expect_reg(REG_LEARN_CTRL, EN_LEARNING ? value : 32'd0, '1, "LEARN_CTRL");
    endtask

    static task host_insert(int vid, logic [47:0] mac, int port);
      bit ok = lm.host_insert(12'(vid), mac, port);
      be_command(1, vid, mac, port, ok);
    endtask

    static task host_delete(int vid, logic [47:0] mac);
      bit ok = lm.host_delete(12'(vid), mac);
      be_command(2, vid, mac, 0, ok);
    endtask

    // A BE frame from a station, tagged with its VID
    static task send_from(int port, logic [47:0] sa, logic [47:0] da, int vid = VID_LEARN,
                          int len = 128);
      put(order_frame(port, da, len, vid, 0, sa));
    endtask

    // The entry of a key as the table window shows it
    static task read_entry(int vid, logic [47:0] mac, output bit found, output int port,
                           output bit is_static, output int age);
      int set = lm.be_set(12'(vid), mac);
      found     = 0;
      port      = 0;
      is_static = 0;
      age       = 0;
      for (int way = 0; way < BE_WAYS; way++) begin
        logic [31:0]           word[3];
        logic [CSR_ADDR_W-1:0] base = TBL_BE + CSR_ADDR_W'((set * BE_WAYS + way) * TBL_BE_STRIDE);
        for (int w = 0; w < 3; w++) rd(base + CSR_ADDR_W'(4 * w), word[w]);
        if (word[2][8] && word[0] == mac[31:0] && word[1][15:0] == mac[47:32] &&
            word[1][27:16] == 12'(vid)) begin
          found     = 1;
          port      = int'(word[2][3:0]);
          is_static = word[2][9];
          age       = int'(word[2][11:10]);
        end
      end
    endtask

    // The table window against the model, with the age of a dynamic entry
    // within the bounds given
    static task check_entry(int vid, logic [47:0] mac, string what, int age_low = 0,
                            int age_high = 0);
      logic [59:0] key = {12'(vid), mac};
      bit          found;
      int          port;
      bit          is_static;
      int          age;
      read_entry(vid, mac, found, port, is_static, age);
      check(found == lm.be_port.exists(key),
            $sformatf("%s: %012h in VID %0d %s the BE table", what, mac, vid,
                      found ? "is in" : "is not in"));
      if (!found || !lm.be_port.exists(key)) return;
      check(port == lm.be_port[key] && is_static == lm.be_static.exists(key),
            $sformatf("%s: %012h has port %0d static %0d, expected port %0d static %0d", what, mac,
                      port, is_static, lm.be_port[key], lm.be_static.exists(key)));
      if (!is_static) begin
        check(age >= age_low && age <= age_high,
              $sformatf("%s: %012h has age %0d, expected %0d to %0d", what, mac, age, age_low,
                        age_high));
      end
    endtask

    // Each port has at most one learning request waiting, so none is lost
    static task expect_learn_fail();
      expect_reg(BLK_LOOKUP + 24'h14, EN_LEARNING ? lm.learn_fail : 0, '1, "LEARN_FAIL");
      expect_reg(BLK_LOOKUP + 24'h1C, 0, '1, "LEARN_LOST");
    endtask

    // Copies of raced frames that did not arrive leave the list of waiting
    // copies, after each frame is checked to have reached exactly one of its
    // ports. Their keys name one port each and stay unmatched.
    static function void settle_races();
      foreach (lm.raced[i]) begin
        nk_frame frame = lm.raced[i];
        check(frame.arrived_copies == 1,
              $sformatf("%s raced a host command and arrived %0d times", frame.describe(),
                        frame.arrived_copies));
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int c = scoreboard.pending[p].size() - 1; c >= 0; c--) begin
            if (scoreboard.pending[p][c].frame == frame && !scoreboard.pending[p][c].arrived) begin
              scoreboard.pending[p].delete(c);
            end
          end
        end
      end
      lm.raced.delete();
    endfunction

  endclass

  // ==========================================================================
  // Learning
  // ==========================================================================

  // Stations learned from BE traffic, unicast to a learned port, a station
  // move, static entries that learning leaves alone, a full set, and frames
  // that must not be learned. Without learning every frame floods.
  class learn_test extends learn_bench;

    static task run();
      logic [47:0] a = node(10, 1);
      logic [47:0] b = node(10, 2);
      logic [47:0] c = node(10, 3);
      logic [47:0] s = node(10, 4);
      logic [47:0] base = 48'h0200_0055_6600;
      logic [47:0] colliding[5];
      nk_frame     frame;

      learn_start();
      set_learning(1, 0);

      // A learned on port 0 from a flooded frame, then found by B and C
      send_from(0, a, b);
      wait_done();
      send_from(2, b, a);
      wait_done();
      send_from(1, c, b);
      wait_done();
      check_entry(VID_LEARN, a, "learned");
      check_entry(VID_LEARN, b, "learned");
      check_entry(VID_LEARN, c, "learned");

      // A moves to port 3
      send_from(3, a, c);
      wait_done();
      send_from(1, c, a);
      wait_done();
      check_entry(VID_LEARN, a, "moved");
      check(!EN_LEARNING || lm.moved == 1, $sformatf("%0d station moves", lm.moved));

      // Static entries: a new key, and a learned key taken over by the host.
      // Frames from them on other ports move neither.
      host_insert(VID_LEARN, s, 1);
      host_insert(VID_LEARN, c, 2);
      send_from(2, s, a);
      send_from(0, c, a);
      wait_done();
      send_from(3, node(20, 3), s);
      send_from(0, node(20, 0), c);
      wait_done();
      check_entry(VID_LEARN, s, "static");
      check_entry(VID_LEARN, c, "learned key made static");

      // One set: two static keys, two learned ones, and a fifth that finds
      // the set full and floods
      foreach (colliding[i]) begin
        colliding[i] = base ^ 48'(i) ^ (48'(i) << 11);
        check(lm.be_set(12'(VID_LEARN), colliding[i]) == lm.be_set(12'(VID_LEARN), base),
              "colliding keys share a set");
      end
      host_insert(VID_LEARN, colliding[0], 1);
      host_insert(VID_LEARN, colliding[1], 2);
      send_from(0, colliding[2], a);
      send_from(3, colliding[3], s);
      wait_done();
      send_from(1, colliding[4], a);
      wait_done();
      send_from(2, node(20, 2), colliding[4]);
      send_from(1, node(20, 1), colliding[2]);
      send_from(0, node(20, 0), colliding[3]);
      wait_done();
      foreach (colliding[i]) check_entry(VID_LEARN, colliding[i], "full set");
      check(!EN_LEARNING || lm.learn_fail == 1, $sformatf("%0d learning failures", lm.learn_fail));
      expect_learn_fail();

      // Not learned: a bad FCS, a group SA, a VLAN drop, a critical frame,
      // and any frame while learning is off
      frame = order_frame(0, a, 200, VID_LEARN, 0, node(11, 1));
      frame.inject     = INJECT_FCS;
      put(frame);
      send_from(0, {8'h03, 40'h00_000B_0002}, a);
      send_from(5, node(11, 3), a);
      put(order_frame(0, critical(rc_vl(0)), 128, -1, 0, node(11, 4)));
      wait_done();
      set_learning(0, 0);
      send_from(2, node(11, 5), a);
      wait_done();
      set_learning(1, 0);
      for (int k = 1; k <= 5; k++) send_from(1, node(20, 1), node(11, k));
      wait_done();
      for (int k = 1; k <= 5; k++) check_entry(VID_LEARN, node(11, k), "not learned");
      check_entry(VID_LEARN, {8'h03, 40'h00_000B_0002}, "group SA");
      expect_learn_fail();
    endtask

  endclass

  // ==========================================================================
  // Aging
  // ==========================================================================

  // With an aging period of 2^16 core cycles, a station that sends nothing
  // is still known just before three periods and gone just after four, a
  // station refreshed every 0.8 periods stays with an age of 0 or 1, and a
  // static entry stays.
  class learn_age_test extends learn_bench;

    static bit refreshing;

    static task refresh(logic [47:0] mac);
      while (refreshing) begin
        send_from(1, mac, node(12, 9));
        #(0.8 * AGE_PERIOD_NS * 1ns);
      end
    endtask

    static task run();
      logic [47:0] a = node(12, 1);
      logic [47:0] b = node(12, 2);
      logic [47:0] s = node(12, 9);
      nk_frame     frame;
      realtime     learned_at;

      learn_start();
      host_insert(VID_LEARN, s, 2);
      set_learning(1, 1);

      frame = order_frame(0, s, 128, VID_LEARN, 0, a);
      put(frame);
      refreshing = 1;
      fork
        refresh(b);
      join_none
      while (frame.t_end == 0) #(100ns);
      learned_at = frame.t_end;

      // Just before three periods A is still there
      #(learned_at + (3.0 * AGE_PERIOD_NS - 15000.0) * 1ns - $realtime);
      send_from(3, node(12, 5), a);
      #(5us);
      check_entry(VID_LEARN, a, "before three periods", 2, 3);

      // Just after four periods A is gone and floods
      #(learned_at + (4.0 * AGE_PERIOD_NS + 15000.0) * 1ns - $realtime);
      lm.age_out(12'(VID_LEARN), a);
      send_from(3, node(12, 5), a);
      refreshing = 0;
      wait_done();
      check_entry(VID_LEARN, a, "after four periods");
      check_entry(VID_LEARN, b, "refreshed", 0, 1);
      check_entry(VID_LEARN, s, "static");
    endtask

  endclass

  // ==========================================================================
  // Host updates under traffic
  // ==========================================================================

  // The host moves a static entry back and forth while frames to it run at
  // line rate, and each of them reaches the old or the new port exactly
  // once. The host then makes a key static while it is being learned, and
  // deletes a learned key whose station keeps sending.
  class learn_host_test extends learn_bench;

    static task run();
      logic [47:0] moving = node(13, 1);
      logic [47:0] taken = node(13, 2);
      logic [47:0] removed = node(13, 3);
      int          port = 1;

      learn_start();
      set_learning(1, 0);
      host_insert(VID_ALL, moving, port);

      // Moves of a static entry between ports 1 and 3 under traffic
      lm.race_key  = {12'(VID_ALL), moving};
      lm.race_mask = (NUM_PORTS'(1) << 1) | (NUM_PORTS'(1) << 3);
      for (int i = 0; i < 600; i++) send_from(0, node(13, 10), moving, VID_ALL);
      for (int k = 0; k < 6; k++) begin
        #(6us);
        lm.race_open = 1;
        #(2us);
        port = (port == 1) ? 3 : 1;
        host_insert(VID_ALL, moving, port);
        #(2us);
        lm.race_open = 0;
      end
      wait_done();
      check(lm.raced.size() > 0, $sformatf("%0d frames raced a host command", lm.raced.size()));
      settle_races();
      check_entry(VID_ALL, moving, "moved by the host");

      // A host insert meets the learning of the same key
      for (int i = 0; i < 300; i++) send_from(2, taken, station(3, 1), VID_ALL);
      #(15us);
      host_insert(VID_ALL, taken, 5);
      wait_done();
      send_from(0, node(13, 11), taken, VID_ALL);
      wait_done();
      check_entry(VID_ALL, taken, "static over a learned key");

      // A host delete meets the learning of the same key
      for (int i = 0; i < 300; i++) send_from(4, removed, station(5, 1), VID_ALL);
      #(15us);
      host_delete(VID_ALL, removed);
      wait_done();
      send_from(0, node(13, 12), removed, VID_ALL);
      wait_done();
      check_entry(VID_ALL, removed, "learned again after a delete");
      expect_learn_fail();
    endtask

  endclass
