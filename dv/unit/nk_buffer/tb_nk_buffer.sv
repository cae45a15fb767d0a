// ============================================================================
// tb_nk_buffer.sv : shared buffer unit testbench
// ============================================================================

module tb_nk_buffer;

  import nk_pkg::*;
  import nk_buffer_model_pkg::*;

  parameter int NUM_CELLS = 256;

  // ==========================================================================
  // Test settings
  // ==========================================================================

  localparam longint QUOTA_LATENCY = 3;
  localparam longint READ_LATENCY = longint'(RD_LATENCY);
  localparam longint LINK_HISTORY = 16;
  localparam longint WATCHDOG = 400000;
  localparam longint CELLS = longint'(NUM_CELLS);
  localparam int FLOOD_FRAMES = 8;

  int   seed;
  int   frames_total;
  int   frames_total_run;
  int   flood_close;
  int   reset_frame;
  int   error_percent;
  int   inject_percent;
  int   read_load;
  int   big_percent;

  // ==========================================================================
  // Clock, reset and the buffer
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  nk_cfg_t                                           cfg;
  logic           [   NUM_PORTS-1:0]                 cell_valid;
  nk_cell_t       [   NUM_PORTS-1:0]                 cell_data;
  nk_frame_info_t [   NUM_PORTS-1:0]                 cell_info;
  logic           [   NUM_PORTS-1:0]                 cell_ready;
  logic           [   NUM_PORTS-1:0]                 link_up;
  logic           [   NUM_PORTS-1:0]                 tt_active;
  logic                                              enq_valid;
  nk_enq_t                                           enq;
  logic           [   NUM_PORTS-1:0]                 rd_req_valid;
  nk_rd_req_t     [   NUM_PORTS-1:0]                 rd_req;
  logic           [   NUM_PORTS-1:0]                 rd_req_ready;
  logic           [   NUM_PORTS-1:0]                 rd_rsp_valid;
  nk_rd_rsp_t                                        rd_rsp;
  logic           [   NUM_PORTS-1:0]                 rel_valid;
  nk_release_t    [   NUM_PORTS-1:0]                 rel;
  logic           [   NUM_PORTS-1:0]                 rel_ready;
  nk_cnt_ev_t     [   NUM_PORTS-1:0]                 cnt_ev;
  logic                                              fault_valid;
  nk_fault_t                                         fault;
  logic                                              ecc_corrected;
  logic                                              ecc_double;
  logic           [  CELL_CNT_W-1:0]                 free_cells;
  logic           [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] used_cells;
  logic                                              init_done;

  // Inputs for the next cycle, applied just after the rising edge
  logic           [   NUM_PORTS-1:0]                 cell_valid_n;
  nk_cell_t       [   NUM_PORTS-1:0]                 cell_data_n;
  nk_frame_info_t [   NUM_PORTS-1:0]                 cell_info_n;
  logic           [   NUM_PORTS-1:0]                 rd_req_valid_n;
  nk_rd_req_t     [   NUM_PORTS-1:0]                 rd_req_n;
  logic           [   NUM_PORTS-1:0]                 rel_valid_n;
  nk_release_t    [   NUM_PORTS-1:0]                 rel_n;
  logic           [   NUM_PORTS-1:0]                 link_up_n;
  logic           [   NUM_PORTS-1:0]                 tt_active_n;

  nk_buffer #(
      .NUM_CELLS(NUM_CELLS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_cell_valid   (cell_valid),
      .i_cell         (cell_data),
      .i_cell_info    (cell_info),
      .o_cell_ready   (cell_ready),
      .i_link_up      (link_up),
      .i_tt_active    (tt_active),
      .o_enq_valid    (enq_valid),
      .o_enq          (enq),
      .i_rd_req_valid (rd_req_valid),
      .i_rd_req       (rd_req),
      .o_rd_req_ready (rd_req_ready),
      .o_rd_rsp_valid (rd_rsp_valid),
      .o_rd_rsp       (rd_rsp),
      .i_rel_valid    (rel_valid),
      .i_rel          (rel),
      .o_rel_ready    (rel_ready),
      .o_cnt_ev       (cnt_ev),
      .o_fault_valid  (fault_valid),
      .o_fault        (fault),
      .o_ecc_corrected(ecc_corrected),
      .o_ecc_double   (ecc_double),
      .o_free_cells   (free_cells),
      .o_used_cells   (used_cells),
      .o_init_done    (init_done)
  );

  // ==========================================================================
  // Model and test state
  // ==========================================================================

  nk_buffer_model model;

  longint         edge_count;
  int             next_id;
  bit             generating;
  bit             draining;
  bit             flood;
  bit             hold_reads;
  bit             steady;
  int             phase_class;
  int             phase_cells;
  int             frames_sent;

  // Writers
  nk_bm_frame     wr_frame    [NUM_PORTS];
  int             wr_index    [NUM_PORTS];
  int             wr_gap      [NUM_PORTS];

  // Cell handshakes waiting for their quota outcome
  longint         hs_edge     [        $];
  int             hs_port     [        $];
  nk_bm_frame     hs_frame    [        $];
  int             hs_index    [        $];

  // Readers
  typedef enum int {
    READER_IDLE,
    READER_REQUEST,
    READER_WAIT,
    READER_DELAY,
    READER_RELEASE
  } reader_state_e;

  reader_state_e                 rd_state           [   NUM_PORTS];
  nk_bm_frame                    rd_frame           [   NUM_PORTS];
  int                            rd_pos             [   NUM_PORTS];
  int                            rd_cell            [   NUM_PORTS];
  int                            rd_stop            [   NUM_PORTS];
  int                            rd_delay           [   NUM_PORTS];
  longint                        rd_hs_edge         [   NUM_PORTS];
  int                            rd_next            [   NUM_PORTS];
  int                            rd_tail            [   NUM_PORTS];
  int                            queue_heads        [   NUM_PORTS] [           $];
  nk_bm_frame                    inject_next        [           $];

  // Port state history, indexed by edge
  logic          [NUM_PORTS-1:0] link_hist          [LINK_HISTORY];
  logic          [NUM_PORTS-1:0] tt_hist            [LINK_HISTORY];
  int                            link_hold          [   NUM_PORTS];
  int                            tt_hold;

  // Scenario coverage
  int                            seen_commit;
  int                            seen_no_dest;
  int                            seen_quota;
  int                            seen_link;
  int                            seen_backlog;
  int                            seen_tt_stop;
  int                            seen_mac_error;
  int                            seen_words;
  int                            seen_single;
  int                            seen_double;
  int                            seen_release;
  int                            seen_close_release;
  int                            seen_big;
  int                            seen_starved;
  int                            seen_full_taken;
  int                            seen_empty_append;
  int                            seen_alloc_margin;
  longint                        last_release       [int];

  // Class count bounds of the last edges
  int                            used_lo_hist       [           3] [NUM_QCLASSES];
  int                            used_hi_hist       [           3] [NUM_QCLASSES];

  // ==========================================================================
  // Random helpers
  // ==========================================================================

  function automatic int urand(int range);
    return int'($urandom % unsigned'(range));
  endfunction

  function automatic logic [CELL_BITS-1:0] random_cell();
    logic [CELL_BITS-1:0] value;
    for (int i = 0; i < CELL_BITS / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic nk_bm_frame new_frame(int port);
    nk_bm_frame f;
    int         ncells;
    int         pick;
    int         len;
    int         choice = urand(100);
    if (flood) begin
      ncells = 1 + urand(2);
    end else if (phase_cells > 0) begin
      ncells = 1 + urand(phase_cells);
    end else if (choice < big_percent) begin
      ncells = 33 + urand(MAX_FRAME_CELLS - 32);
    end else if (choice < big_percent + 30) begin
      ncells = 5 + urand(28);
    end else begin
      ncells = 1 + urand(4);
    end
    f = new(next_id, port, ncells);
    next_id++;
    pick = urand(100);
    f.info.cls = (pick < 25) ? CLASS_TT : (pick < 35) ? CLASS_SYNC : (pick < 60) ? CLASS_RC
                                                                                : CLASS_BE;
    f.info.mask = NUM_PORTS'($urandom) & ~(NUM_PORTS'(1) << port);
    if (urand(4) == 0) begin
      f.info.mask = '1 & ~(NUM_PORTS'(1) << port);
    end
    if (urand(10) == 0) begin
      f.info.mask = NUM_PORTS'(1) << ((port + 1 + urand(NUM_PORTS - 1)) % NUM_PORTS);
    end
    if (f.info.mask == '0) begin
      f.info.mask[(port+1+urand(NUM_PORTS-1))%NUM_PORTS] = 1'b1;
    end
    f.info.queue   = QUEUE_W'($urandom);
    f.info.vl      = VL_W'($urandom);
    f.info.in_port = PORT_W'(port);
    f.info.ts      = {16'($urandom), $urandom, $urandom};
    len            = ncells * CELL_BYTES - urand(CELL_BYTES);
    if (len < MIN_FRAME_BYTES - FCS_BYTES) begin
      len = MIN_FRAME_BYTES - FCS_BYTES;
    end
    f.info.len      = LEN_W'(len);
    f.info.tt_limit = 4'($urandom);
    f.err           = (urand(100) < error_percent);
    if (flood) begin
      f.info.cls  = CLASS_BE;
      f.info.mask = '1 & ~(NUM_PORTS'(1) << port);
      f.err       = 1'b0;
    end
    if (phase_class >= 0) begin
      f.info.cls = nk_class_e'(phase_class);
      f.err      = 1'b0;
    end
    for (int i = 0; i < ncells; i++) begin
      f.data[i] = random_cell();
    end
    return f;
  endfunction

  function automatic nk_cell_t make_cell(nk_bm_frame f, int index);
    nk_cell_t c;
    c.data = f.data[index];
    c.sof = (index == 0);
    c.eof = (index == f.ncells - 1);
    c.err = c.eof && f.err;
    c.nbytes = c.eof ? CELL_NB_W'(32'(f.info.len) - (f.ncells - 1) * CELL_BYTES)
                     : CELL_NB_W'(CELL_BYTES);
    return c;
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================

  task automatic configure();
    cfg = '0;
    if (NUM_CELLS <= 1024) begin
      cfg.quota[QCLASS_TT] = CELL_CNT_W'(NUM_CELLS * 3 / 16);
      cfg.quota[QCLASS_RC] = CELL_CNT_W'(NUM_CELLS / 4);
      cfg.quota[QCLASS_BE] = CELL_CNT_W'(NUM_CELLS * 9 / 16);
    end else begin
      cfg.quota[QCLASS_TT] = CELL_CNT_W'(NUM_CELLS / 32);
      cfg.quota[QCLASS_RC] = CELL_CNT_W'(NUM_CELLS / 16);
      cfg.quota[QCLASS_BE] = CELL_CNT_W'(NUM_CELLS / 8);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_QCLASSES; q++) begin
        int limit = (urand(3) == 0) ? 20 + urand(60) : NUM_CELLS;
        cfg.port[p].backlog[q] = CELL_CNT_W'(limit);
        model.limit[p][q]      = limit;
      end
    end
    for (int q = 0; q < NUM_QCLASSES; q++) begin
      model.quota[q] = int'(cfg.quota[q]);
    end
  endtask

  // ==========================================================================
  // Driver and checker, one step per clock edge
  // ==========================================================================

  nk_cnt_ev_t ev_left[NUM_PORTS];

  function automatic void clear_drivers();
    cell_valid_n   = '0;
    rd_req_valid_n = '0;
    rel_valid_n    = '0;
    cell_valid     = '0;
    rd_req_valid   = '0;
    rel_valid      = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr_frame[p] = null;
      wr_index[p] = 0;
      wr_gap[p]   = 0;
      rd_state[p] = READER_IDLE;
      rd_frame[p] = null;
      queue_heads[p].delete();
    end
    hs_edge.delete();
    hs_port.delete();
    hs_frame.delete();
    hs_index.delete();
    inject_next.delete();
  endfunction

  // Writers
  function automatic void step_writers();
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit free_slot = !cell_valid[p];
      if (cell_valid[p] && cell_ready[p]) begin
        hs_edge.push_back(edge_count);
        hs_port.push_back(p);
        hs_frame.push_back(wr_frame[p]);
        hs_index.push_back(wr_index[p]);
        if (wr_index[p] == wr_frame[p].ncells - 1) begin
          wr_frame[p].eof_edge = edge_count;
          wr_frame[p]          = null;
        end else begin
          wr_index[p]++;
        end
        free_slot = 1'b1;
        wr_gap[p] = (urand(4) == 0) ? urand(6) : 0;
      end
      if (free_slot) begin
        if (wr_frame[p] == null && generating && frames_sent < frames_total && urand(
                8
            ) == 0 && (!flood || p == 0)) begin
          wr_frame[p] = new_frame(p);
          wr_index[p] = 0;
          frames_sent++;
        end
        if (wr_frame[p] != null && wr_gap[p] == 0) begin
          cell_valid_n[p] = 1'b1;
          cell_data_n[p]  = make_cell(wr_frame[p], wr_index[p]);
          cell_info_n[p]  = wr_frame[p].info;
        end else begin
          cell_valid_n[p] = 1'b0;
          if (wr_gap[p] > 0) begin
            wr_gap[p]--;
          end
        end
      end
    end
  endfunction

  // Quota outcomes of cells taken three edges ago
  function automatic void step_cells();
    while (hs_edge.size() > 0 && hs_edge[0] <= edge_count - QUOTA_LATENCY) begin
      int p = hs_port[0];
      model.check(hs_edge[0] == edge_count - QUOTA_LATENCY, "cell outcome processed late");
      model.cell_taken(edge_count, hs_frame[0], hs_index[0], cnt_ev[p][CNT_DROP_QUOTA]);
      seen_quota += int'(cnt_ev[p][CNT_DROP_QUOTA]);
      if (hs_frame[0].err && hs_index[0] == hs_frame[0].ncells - 1) begin
        seen_mac_error++;
      end
      ev_left[p][CNT_DROP_QUOTA] = 1'b0;
      void'(hs_edge.pop_front());
      void'(hs_port.pop_front());
      void'(hs_frame.pop_front());
      void'(hs_index.pop_front());
    end
  endfunction

  // Commits
  function automatic void step_commit();
    int                         no_dest_port = -1;
    nk_bm_frame                 f;
    logic       [NUM_PORTS-1:0] link_any_down = '0;
    logic       [NUM_PORTS-1:0] link_any_up = '0;
    logic       [NUM_PORTS-1:0] tt_any_down = '0;
    logic       [NUM_PORTS-1:0] tt_any_up = '0;
    nk_cnt_ev_t                 ev                 [NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) begin
      ev[p] = cnt_ev[p];
      if (cnt_ev[p][CNT_DROP_NO_DEST]) begin
        model.check(no_dest_port < 0, "two no-destination counts in one cycle");
        no_dest_port = p;
      end
    end
    if (!enq_valid && no_dest_port < 0) begin
      return;
    end
    model.check(!(enq_valid && no_dest_port >= 0), "enqueue and no-destination together");
    if (model.ends.size() > 0) begin
      longint first = model.ends[0].eof_edge;
      if (first < edge_count - LINK_HISTORY + 1) begin
        first = edge_count - LINK_HISTORY + 1;
      end
      for (longint e = first; e <= edge_count; e++) begin
        link_any_down |= ~link_hist[int'(e%LINK_HISTORY)];
        link_any_up |= link_hist[int'(e%LINK_HISTORY)];
        tt_any_down |= ~tt_hist[int'(e%LINK_HISTORY)];
        tt_any_up |= tt_hist[int'(e%LINK_HISTORY)];
      end
    end
    f = model.commit(
        edge_count,
        enq_valid,
        enq,
        no_dest_port,
        ev,
        link_any_down,
        link_any_up,
        tt_any_down,
        tt_any_up
    );
    seen_commit += int'(enq_valid);
    seen_no_dest += int'(!enq_valid);
    for (int p = 0; p < NUM_PORTS; p++) begin
      seen_link += int'(ev[p][CNT_DROP_LINK]);
      seen_backlog += int'(ev[p][CNT_DROP_BACKLOG]);
      seen_tt_stop += int'(ev[p][CNT_DROP_TT_STOP]);
    end
    if (f != null && f.ncells > 32) begin
      seen_big++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      ev_left[p][CNT_DROP_LINK]    = 1'b0;
      ev_left[p][CNT_DROP_TT_STOP] = 1'b0;
      ev_left[p][CNT_DROP_BACKLOG] = 1'b0;
      ev_left[p][CNT_DROP_NO_DEST] = 1'b0;
    end
    if (f == null || f.accept == '0) begin
      return;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (f.accept[p]) begin
        queue_heads[p].push_back(f.head);
      end
    end
    // Word 0 of the head cell is written in the cycle of the commit, so the
    // bit flips wait for the next cycle
    if (urand(100) < inject_percent) begin
      inject_next.push_back(f);
    end
  endfunction

  // Backdoor bit flips in the head cell of a committed frame
  function automatic void inject_error(nk_bm_frame f);
    int lane = urand(4);
    int bit_a = urand(72);
    int bit_b = (bit_a + 1 + urand(71)) % 72;
    f.inject_kind = (urand(10) < 7) ? 1 : 2;
    f.inject_word = urand(2);
    if (f.inject_word == 0) begin
      u_dut.u_bank0.g_model.mem_r[f.head][lane*72+bit_a] ^= 1'b1;
      if (f.inject_kind == 2) u_dut.u_bank0.g_model.mem_r[f.head][lane*72+bit_b] ^= 1'b1;
    end else begin
      u_dut.u_bank1.g_model.mem_r[f.head][lane*72+bit_a] ^= 1'b1;
      if (f.inject_kind == 2) u_dut.u_bank1.g_model.mem_r[f.head][lane*72+bit_b] ^= 1'b1;
    end
  endfunction

  // Readers
  function automatic void start_read(int p);
    int pick = (urand(5) == 0) ? urand(queue_heads[p].size()) : 0;
    int head = queue_heads[p][pick];
    int mode = urand(100);
    queue_heads[p].delete(pick);
    model.check(model.live.exists(head), $sformatf("port %0d queue holds dead head %0d", p, head));
    if (!model.live.exists(head)) begin
      return;
    end
    rd_frame[p] = model.live[head];
    rd_pos[p]   = 0;
    rd_cell[p]  = head;
    rd_stop[p]  = rd_frame[p].ncells;
    if (flood || (draining ? (mode < 50) : (mode < 25))) begin
      rd_state[p] = READER_RELEASE;
      rel_valid_n[p] = 1'b1;
      rel_n[p].head = CELL_IDX_W'(head);
      return;
    end
    if (mode > 85) begin
      rd_stop[p] = 1 + urand(rd_frame[p].ncells);
    end
    rd_state[p] = READER_REQUEST;
    rd_req_valid_n[p]    = 1'b1;
    rd_req_n[p].cell_idx = CELL_IDX_W'(head);
    rd_req_n[p].first    = 1'b1;
  endfunction

  function automatic void check_word(int p);
    nk_bm_frame f = rd_frame[p];
    int         word = int'(edge_count - rd_hs_edge[p] - READ_LATENCY);
    bit         injected = (rd_pos[p] == 0) && (f.inject_kind != 0) && (f.inject_word == word);
    bit         single = injected && (f.inject_kind == 1);
    bit         double = injected && (f.inject_kind == 2);
    model.check(word == int'(rd_rsp.word_idx), $sformatf(
                "port %0d frame %0d: word %0d came as word_idx %0d", p, f.id, word, rd_rsp.word_idx
                ));
    model.check(rd_rsp.dbl_err == double, $sformatf(
                "port %0d frame %0d cell %0d word %0d: dbl_err %0b",
                p,
                f.id,
                rd_pos[p],
                word,
                rd_rsp.dbl_err
                ));
    model.check(ecc_corrected == single && ecc_double == double, $sformatf(
                "port %0d frame %0d: ECC pulses %0b%0b, expected %0b%0b",
                p,
                f.id,
                ecc_corrected,
                ecc_double,
                single,
                double
                ));
    seen_words += 1;
    seen_single += int'(single);
    seen_double += int'(double);
    if (!double) begin
      model.check(rd_rsp.data == f.data[rd_pos[p]][word*WORD_W+:WORD_W], $sformatf(
                  "port %0d frame %0d cell %0d word %0d: data differs", p, f.id, rd_pos[p], word));
    end
    if (rd_pos[p] == 0) begin
      model.check(
          rd_rsp.desc.len == f.info.len && 32'(rd_rsp.desc.cells) == f.ncells &&
                  rd_rsp.desc.cls == f.info.cls && rd_rsp.desc.vl == f.info.vl &&
                  rd_rsp.desc.in_port == f.info.in_port && rd_rsp.desc.ts == f.info.ts,
          $sformatf("port %0d frame %0d: descriptor differs", p, f.id));
      rd_tail[p] = int'(rd_rsp.desc.tail);
    end
    if (rd_pos[p] == 0 && f.inject_kind == 2 && word == 1) begin
      model.expect_fault(edge_count, FAULT_ECC_DOUBLE, p);
    end
    if (word == 1) begin
      rd_next[p] = int'(rd_rsp.next);
    end
  endfunction

  function automatic void step_readers();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rd_req_valid[p] && rd_req_ready[p]) begin
        rd_req_valid_n[p] = 1'b0;
        rd_hs_edge[p] = edge_count;
        rd_state[p] = READER_WAIT;
      end else if (rd_rsp_valid[p]) begin
        model.check(
            rd_state[p] == READER_WAIT &&
                    (edge_count - rd_hs_edge[p] == READ_LATENCY ||
                     edge_count - rd_hs_edge[p] == READ_LATENCY + 1),
            $sformatf("port %0d: response at the wrong time", p));
        if (rd_state[p] == READER_WAIT) begin
          check_word(p);
          if (edge_count - rd_hs_edge[p] == READ_LATENCY + 1) begin
            rd_pos[p]++;
            if (rd_pos[p] == rd_frame[p].ncells) begin
              model.check(rd_cell[p] == rd_tail[p], $sformatf(
                          "port %0d frame %0d: chain ends at %0d, tail %0d",
                          p,
                          rd_frame[p].id,
                          rd_cell[p],
                          rd_tail[p]
                          ));
            end
            if (rd_pos[p] >= rd_stop[p]) begin
              rd_state[p] = READER_RELEASE;
              rel_valid_n[p] = 1'b1;
              rel_n[p].head = CELL_IDX_W'(rd_frame[p].head);
            end else begin
              rd_cell[p]  = rd_next[p];
              rd_state[p] = READER_DELAY;
              rd_delay[p] = (urand(3) == 0) ? urand(8) : 0;
            end
          end
        end
      end else if (rd_state[p] == READER_WAIT &&
                   edge_count - rd_hs_edge[p] > READ_LATENCY + 1) begin
        model.check(1'b0, $sformatf("port %0d: read response missing", p));
        rd_state[p] = READER_IDLE;
      end

      if (rel_valid[p] && rel_ready[p]) begin
        rel_valid_n[p] = 1'b0;
        model.release_frame(edge_count, p, int'(rel[p].head));
        seen_release++;
        if (last_release.exists(
                int'(rel[p].head)
            ) && edge_count - last_release[int'(rel[p].head)] <= 2) begin
          seen_close_release++;
        end
        last_release[int'(rel[p].head)] = edge_count;
        rd_state[p] = READER_IDLE;
        rd_frame[p] = null;
      end

      case (rd_state[p])
        READER_DELAY: begin
          if (rd_delay[p] > 0) begin
            rd_delay[p]--;
          end else begin
            rd_state[p] = READER_REQUEST;
            rd_req_valid_n[p]    = 1'b1;
            rd_req_n[p].cell_idx = CELL_IDX_W'(rd_cell[p]);
            rd_req_n[p].first    = 1'b0;
          end
        end
        READER_IDLE: begin
          if (queue_heads[p].size() > 0 && !hold_reads && (draining || urand(
                  100
              ) < read_load)) begin
            start_read(p);
          end
        end
        default: ;
      endcase
    end
  endfunction

  // Link and TT dispatch changes
  function automatic void step_ports();
    logic [NUM_PORTS-1:0] link_next = link_up;
    logic [NUM_PORTS-1:0] tt_next = tt_active;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (link_hold[p] > 0) begin
        link_hold[p]--;
      end else if (!link_next[p]) begin
        link_next[p] = 1'b1;
      end else if (!draining && !steady && urand(3000) == 0) begin
        link_next[p] = 1'b0;
        link_hold[p] = 20 + urand(400);
      end
    end
    if (tt_hold > 0) begin
      tt_hold--;
    end else if (tt_next != '1) begin
      tt_next = '1;
    end else if (!draining && !steady && urand(4000) == 0) begin
      tt_next = NUM_PORTS'($urandom);
      tt_hold = 20 + urand(400);
    end
    link_up_n = link_next;
    tt_active_n = tt_next;
    link_hist[int'((edge_count+1)%LINK_HISTORY)] = link_next;
    tt_hist[int'((edge_count+1)%LINK_HISTORY)] = tt_next;
  endfunction

  // Interface rules and counters
  function automatic void step_checks();
    logic [CELL_CNT_W+1:0] total;
    if (!init_done) begin
      model.check(cell_ready == '0 && rd_req_ready == '0 && rel_ready == '0,
                  "a port is ready before the buffer is initialized");
      model.check(
          !fault_valid && !ecc_corrected && !ecc_double && !enq_valid
                  && rd_rsp_valid == '0 && cnt_ev == '0,
          "an output event before the buffer is initialized");
      return;
    end
    model.check($onehot0(rd_rsp_valid), "read responses to two ports at once");
    if (rd_rsp_valid == '0) begin
      model.check(!ecc_corrected && !ecc_double, "ECC pulse without a response");
    end
    total = (CELL_CNT_W + 2)'(free_cells) + (CELL_CNT_W + 2)'(used_cells[0])
          + (CELL_CNT_W + 2)'(used_cells[1]) + (CELL_CNT_W + 2)'(used_cells[2]);
    model.check(total == (CELL_CNT_W + 2)'(NUM_CELLS), $sformatf(
                "free %0d and used cells add up to %0d", free_cells, total));
    for (int q = 0; q < NUM_QCLASSES; q++) begin
      int lo = used_lo_hist[0][q];
      int hi = used_hi_hist[0][q];
      for (int k = 1; k < 3; k++) begin
        lo = (used_lo_hist[k][q] < lo) ? used_lo_hist[k][q] : lo;
        hi = (used_hi_hist[k][q] > hi) ? used_hi_hist[k][q] : hi;
      end
      model.check(int'(used_cells[q]) >= lo && int'(used_cells[q]) <= hi, $sformatf(
                  "class %0d holds %0d cells, model %0d..%0d", q, used_cells[q], lo, hi));
    end
  endfunction

  // A quota fault may come in the cycle of its drop event
  function automatic void step_faults();
    if (init_done && fault_valid) begin
      model.fault_seen(fault);
    end
  endfunction

  function automatic void record_bounds();
    for (int k = 2; k > 0; k--) begin
      used_lo_hist[k] = used_lo_hist[k-1];
      used_hi_hist[k] = used_hi_hist[k-1];
    end
    for (int q = 0; q < NUM_QCLASSES; q++) begin
      used_lo_hist[0][q] = model.used_lo[q];
      used_hi_hist[0][q] = model.used_hi[q];
    end
  endfunction

  function automatic void step();
    cell_valid_n   = cell_valid;
    cell_data_n    = cell_data;
    cell_info_n    = cell_info;
    rd_req_valid_n = rd_req_valid;
    rd_req_n       = rd_req;
    rel_valid_n    = rel_valid;
    rel_n          = rel;
    link_up_n      = link_up;
    tt_active_n    = tt_active;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ev_left[p] = cnt_ev[p];
    end
    model.settle(edge_count);
    if (init_done) probe_free_list();
    foreach (inject_next[i]) inject_error(inject_next[i]);
    inject_next.delete();
    step_checks();
    step_cells();
    step_faults();
    step_commit();
    step_readers();
    step_writers();
    step_ports();
    record_bounds();
    for (int p = 0; p < NUM_PORTS; p++) begin
      model.check(ev_left[p] == '0, $sformatf(
                  "unexpected counter event %h at port %0d", ev_left[p], p));
    end
  endfunction

  // ==========================================================================
  // Free list run dry
  // ==========================================================================

  // Cases that only an empty or nearly empty free list reaches, seen inside
  // the buffer
  function automatic void probe_free_list();
    seen_empty_append += int'(u_dut.u_free.append && u_dut.u_free.fl_count_r == '0);
    seen_alloc_margin += int'(u_dut.u_write.i_phase && u_dut.u_write.w1_valid_r
                              && u_dut.u_write.i_alloc_count == 1
                              && u_dut.u_free.fl_count_r == '0);
  endfunction

  function automatic bit writers_idle();
    bit idle = (hs_edge.size() == 0) && (model.ends.size() == 0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      idle &= (wr_frame[p] == null) && !cell_valid[p];
    end
    return idle;
  endfunction

  function automatic void set_quotas(logic [CELL_CNT_W-1:0] tt, logic [CELL_CNT_W-1:0] rc,
                                     logic [CELL_CNT_W-1:0] be);
    cfg.quota[QCLASS_TT] = tt;
    cfg.quota[QCLASS_RC] = rc;
    cfg.quota[QCLASS_BE] = be;
    for (int q = 0; q < NUM_QCLASSES; q++) begin
      model.quota[q] = int'(cfg.quota[q]);
    end
  endfunction

  // TT fills half the buffer with one-cell frames, and its quota is then
  // lowered to 0 while BE is allowed the whole buffer, so the quotas still
  // sum to NUM_CELLS. BE takes the other half and the free list runs dry
  // with BE under its quota: writers must wait for cells, with no quota drop,
  // until the reads free frames onto the empty list.
  task automatic starve_phase();
    localparam int HALF = NUM_CELLS / 2;
    int     saved_quota  [NUM_QCLASSES];
    int     saved_limit  [   NUM_PORTS] [NUM_QCLASSES];
    int     drops_before;
    longint start;
    for (int q = 0; q < NUM_QCLASSES; q++) saved_quota[q] = model.quota[q];
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_QCLASSES; q++) begin
        saved_limit[p][q]      = model.limit[p][q];
        model.limit[p][q]      = NUM_CELLS;
        cfg.port[p].backlog[q] = CELL_CNT_W'(NUM_CELLS);
      end
    end
    set_quotas(CELL_CNT_W'(HALF), '0, CELL_CNT_W'(HALF));
    steady       = 1'b1;
    hold_reads   = 1'b1;
    frames_total = 1 << 30;
    frames_sent  = 0;
    start        = edge_count;
    while ((link_up != '1 || tt_active != '1) && edge_count - start < WATCHDOG) cycle();
    repeat (4) cycle();

    phase_class = int'(CLASS_TT);
    phase_cells = 1;
    generating  = 1'b1;
    start       = edge_count;
    while (model.used_lo[QCLASS_TT] < HALF && edge_count - start < WATCHDOG) cycle();
    generating = 1'b0;
    while (!writers_idle() && edge_count - start < WATCHDOG) cycle();
    repeat (int'(SETTLE_CYCLES) + 8) cycle();
    model.check(
        model.used_lo[QCLASS_TT] == HALF && model.used_hi[QCLASS_TT] == HALF, $sformatf(
        "TT holds %0d..%0d cells, not %0d", model.used_lo[QCLASS_TT], model.used_hi[QCLASS_TT], HALF
        ));

    set_quotas('0, '0, CELL_CNT_W'(NUM_CELLS));
    repeat (4) cycle();
    drops_before = seen_quota;
    phase_class  = int'(CLASS_BE);
    phase_cells  = 4;
    generating   = 1'b1;
    while (model.used_lo[QCLASS_BE] < HALF && edge_count - start < WATCHDOG) cycle();
    model.check(model.used_lo[QCLASS_BE] == HALF, $sformatf(
                "BE took %0d cells of the %0d left", model.used_lo[QCLASS_BE], HALF));
    for (int k = 0; k < 400; k++) begin
      cycle();
      seen_starved += int'(free_cells == '0 && cell_valid != '0);
    end
    model.check(
        free_cells == '0 && used_cells[QCLASS_TT] == CELL_CNT_W'(HALF)
                && used_cells[QCLASS_BE] == CELL_CNT_W'(HALF),
        $sformatf(
        "dry free list: free %0d, TT %0d, BE %0d",
        free_cells,
        used_cells[QCLASS_TT],
        used_cells[QCLASS_BE]
        ));
    model.check(seen_starved >= 300, $sformatf(
                "writers waited for cells in only %0d of 400 cycles", seen_starved));
    model.check(seen_quota == drops_before, "quota drop while the class was under its quota");

    // Reads resume, and the frees land on the empty list while writers wait
    hold_reads = 1'b0;
    while (frames_sent < 400 && edge_count - start < WATCHDOG) cycle();
    generating = 1'b0;
    draining   = 1'b1;
    while (!quiet() && edge_count - start < WATCHDOG) cycle();
    model.check(quiet(), "frames still held after the dry free list");
    repeat (int'(SETTLE_CYCLES) + 8) cycle();
    model.check(free_cells == CELL_CNT_W'(NUM_CELLS), $sformatf(
                "%0d of %0d cells free after the dry free list", free_cells, NUM_CELLS));
    $display("nk_buffer: dry free list for %0d cycles, %0d appends to the empty list",
             seen_starved, seen_empty_append);

    draining    = 1'b0;
    steady      = 1'b0;
    phase_class = -1;
    phase_cells = 0;
    set_quotas(CELL_CNT_W'(saved_quota[QCLASS_TT]), CELL_CNT_W'(saved_quota[QCLASS_RC]),
               CELL_CNT_W'(saved_quota[QCLASS_BE]));
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_QCLASSES; q++) begin
        model.limit[p][q]      = saved_limit[p][q];
        cfg.port[p].backlog[q] = CELL_CNT_W'(saved_limit[p][q]);
      end
    end
    repeat (4) cycle();
  endtask

  // ==========================================================================
  // Buffer full at every quota
  // ==========================================================================

  // TT and BE fill the buffer to their quotas, which sum to NUM_CELLS with RC
  // at 0, while reads are held. Every class is then at its quota with no cell
  // free, and the writers must go on taking cells and refusing them for quota
  // rather than wait for a free cell.
  task automatic full_phase();
    localparam int HALF = NUM_CELLS / 2;
    int     saved_quota  [NUM_QCLASSES];
    int     saved_limit  [   NUM_PORTS] [NUM_QCLASSES];
    int     drops_before;
    int     refused;
    longint start;
    for (int q = 0; q < NUM_QCLASSES; q++) saved_quota[q] = model.quota[q];
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_QCLASSES; q++) begin
        saved_limit[p][q]      = model.limit[p][q];
        model.limit[p][q]      = NUM_CELLS;
        cfg.port[p].backlog[q] = CELL_CNT_W'(NUM_CELLS);
      end
    end
    set_quotas(CELL_CNT_W'(HALF), '0, CELL_CNT_W'(HALF));
    steady       = 1'b1;
    hold_reads   = 1'b1;
    frames_total = 1 << 30;
    frames_sent  = 0;
    start        = edge_count;
    while ((link_up != '1 || tt_active != '1) && edge_count - start < WATCHDOG) cycle();
    repeat (4) cycle();

    // Fill
    phase_class = int'(CLASS_TT);
    phase_cells = 1;
    generating  = 1'b1;
    while (model.used_lo[QCLASS_TT] < HALF && edge_count - start < WATCHDOG) cycle();
    generating = 1'b0;
    while (!writers_idle() && edge_count - start < WATCHDOG) cycle();
    // A frame cut by the quota frees its cells again, so the fill is repeated
    // until BE holds its quota with no frame open
    phase_class = int'(CLASS_BE);
    phase_cells = 4;
    do begin
      generating = 1'b1;
      while (model.used_lo[QCLASS_BE] < HALF && edge_count - start < WATCHDOG) cycle();
      generating = 1'b0;
      while (!writers_idle() && edge_count - start < WATCHDOG) cycle();
    end while (model.used_lo[QCLASS_BE] < HALF && edge_count - start < WATCHDOG);
    generating = 1'b1;
    model.check(model.used_lo[QCLASS_TT] == HALF && model.used_lo[QCLASS_BE] == HALF, $sformatf(
                "buffer not filled to the quotas: TT %0d, BE %0d of %0d each",
                model.used_lo[QCLASS_TT],
                model.used_lo[QCLASS_BE],
                HALF
                ));

    // Every class at its quota
    phase_class  = -1;
    phase_cells  = 4;
    drops_before = seen_quota;
    for (int k = 0; k < 400; k++) begin
      cycle();
      seen_full_taken += int'(free_cells == '0 && (cell_valid & cell_ready) != '0);
    end
    model.check(
        free_cells == '0 && used_cells[QCLASS_TT] == CELL_CNT_W'(HALF)
                && used_cells[QCLASS_RC] == '0 && used_cells[QCLASS_BE] == CELL_CNT_W'(HALF),
        $sformatf(
        "full buffer: free %0d, TT %0d, RC %0d, BE %0d",
        free_cells,
        used_cells[QCLASS_TT],
        used_cells[QCLASS_RC],
        used_cells[QCLASS_BE]
        ));
    refused = seen_quota - drops_before;
    model.check(seen_full_taken >= 20 && refused >= 20, $sformatf(
                "full buffer: %0d cells taken and %0d refused for quota in 400 cycles",
                seen_full_taken,
                refused
                ));

    // Reads resume and the buffer empties
    hold_reads = 1'b0;
    while (frames_sent < 400 && edge_count - start < WATCHDOG) cycle();
    generating = 1'b0;
    draining   = 1'b1;
    while (!quiet() && edge_count - start < WATCHDOG) cycle();
    model.check(quiet(), "frames still held after the full buffer");
    repeat (int'(SETTLE_CYCLES) + 8) cycle();
    model.check(free_cells == CELL_CNT_W'(NUM_CELLS), $sformatf(
                "%0d of %0d cells free after the full buffer", free_cells, NUM_CELLS));
    $display("nk_buffer: full buffer, %0d cells taken and %0d refused for quota in 400 cycles",
             seen_full_taken, refused);

    draining    = 1'b0;
    steady      = 1'b0;
    phase_cells = 0;
    set_quotas(CELL_CNT_W'(saved_quota[QCLASS_TT]), CELL_CNT_W'(saved_quota[QCLASS_RC]),
               CELL_CNT_W'(saved_quota[QCLASS_BE]));
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_QCLASSES; q++) begin
        model.limit[p][q]      = saved_limit[p][q];
        cfg.port[p].backlog[q] = CELL_CNT_W'(saved_limit[p][q]);
      end
    end
    repeat (4) cycle();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Outputs are sampled at the falling edge, and inputs change just after
  // the rising edge that took the previous ones.
  task automatic cycle();
    @(negedge clk);
    edge_count++;
    step();
    @(posedge clk);
    #1;
    cell_valid   = cell_valid_n;
    cell_data    = cell_data_n;
    cell_info    = cell_info_n;
    rd_req_valid = rd_req_valid_n;
    rd_req       = rd_req_n;
    rel_valid    = rel_valid_n;
    rel          = rel_n;
    link_up      = link_up_n;
    tt_active    = tt_active_n;
  endtask

  task automatic reset_buffer(int cycles);
    rst_n = 1'b0;
    clear_drivers();
    repeat (cycles) @(posedge clk);
    #1;
    model.faults_settled(edge_count, 8);
    model.reset();
    for (int k = 0; k < 3; k++) begin
      used_lo_hist[k] = '{default: 0};
      used_hi_hist[k] = '{default: 0};
    end
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    longint start = edge_count;
    while (!init_done) begin
      cycle();
      if (edge_count - start > CELLS + 100) begin
        model.check(1'b0, "buffer initialization did not finish");
        return;
      end
    end
    model.check(edge_count - start >= CELLS - 1, "initialization was too quick");
    cycle();
    model.check(free_cells == CELL_CNT_W'(NUM_CELLS), $sformatf(
                "%0d free cells after initialization", free_cells));
  endtask

  function automatic bit quiet();
    bit idle = (model.live.size() == 0) && (model.ends.size() == 0) && (hs_edge.size() == 0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      idle &= (wr_frame[p] == null) && !cell_valid[p] && (rd_state[p] == READER_IDLE);
    end
    return idle;
  endfunction

  initial begin
    longint start;
    bit     reset_done;

    reset_done = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames_total_run)) frames_total_run = 3000;
    if (!$value$plusargs("error_percent=%d", error_percent)) error_percent = 5;
    if (!$value$plusargs("inject_percent=%d", inject_percent)) inject_percent = 8;
    if (!$value$plusargs("read_load=%d", read_load)) read_load = 30;
    if (!$value$plusargs("big_percent=%d", big_percent)) big_percent = 8;
    reset_frame = frames_total_run / 2;
    void'($urandom(seed));

    model              = new(NUM_CELLS);
    edge_count         = 0;
    next_id            = 0;
    generating         = 1'b0;
    draining           = 1'b0;
    flood              = 1'b0;
    hold_reads         = 1'b0;
    steady             = 1'b0;
    phase_class        = -1;
    phase_cells        = 0;
    frames_sent        = 0;
    seen_commit        = 0;
    seen_no_dest       = 0;
    seen_quota         = 0;
    seen_link          = 0;
    seen_backlog       = 0;
    seen_tt_stop       = 0;
    seen_mac_error     = 0;
    seen_words         = 0;
    seen_single        = 0;
    seen_double        = 0;
    seen_release       = 0;
    seen_close_release = 0;
    seen_big           = 0;
    seen_starved       = 0;
    seen_full_taken    = 0;
    seen_empty_append  = 0;
    seen_alloc_margin  = 0;
    link_up            = '1;
    tt_active          = '1;
    tt_hold            = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      link_hold[p] = 0;
    end
    for (int e = 0; e < int'(LINK_HISTORY); e++) begin
      link_hist[e] = '1;
      tt_hist[e]   = '1;
    end
    cell_data = '0;
    cell_info = '0;
    rd_req    = '0;
    rel       = '0;
    configure();
    $display("nk_buffer: NUM_CELLS %0d seed %0d frames %0d", NUM_CELLS, seed, frames_total_run);

    // Reset and initialization, with requests pending from the first cycle
    reset_buffer(5);
    wait_init();

    // Flooded frames from port 0, then released by eight ports in adjacent
    // cycles, so that the reference count pipeline must forward every time
    flood        = 1'b1;
    hold_reads   = 1'b1;
    generating   = 1'b1;
    frames_total = FLOOD_FRAMES;
    start        = edge_count;
    while (seen_commit + seen_no_dest < FLOOD_FRAMES && edge_count - start < WATCHDOG) begin
      cycle();
    end
    flood_close = seen_close_release;
    generating  = 1'b0;
    hold_reads  = 1'b0;
    draining    = 1'b1;
    while (!quiet() && edge_count - start < WATCHDOG) begin
      cycle();
    end
    model.check(quiet(), "flooded frames still held");
    model.check(
        seen_close_release - flood_close >= 2 * FLOOD_FRAMES, $sformatf(
        "flooded frames released close together only %0d times", seen_close_release - flood_close));
    $display("nk_buffer: flood of %0d frames, %0d releases in adjacent slots", FLOOD_FRAMES,
             seen_close_release - flood_close);
    flood    = 1'b0;
    draining = 1'b0;
    if (NUM_CELLS <= 1024) begin
      starve_phase();
      full_phase();
    end
    frames_total = frames_total_run;
    frames_sent  = 0;

    // Traffic with a reset half way
    generating   = 1'b1;
    start        = edge_count;
    while (frames_sent < frames_total && edge_count - start < WATCHDOG) begin
      cycle();
      if (!reset_done && frames_sent >= reset_frame) begin
        $display("nk_buffer: reset at edge %0d with %0d frames live", edge_count,
                 model.live.size());
        reset_done = 1'b1;
        reset_buffer(4);
        wait_init();
      end
    end
    model.check(frames_sent == frames_total, "traffic did not finish in time");

    // Drain every queue and let the frees settle
    generating = 1'b0;
    draining   = 1'b1;
    start      = edge_count;
    while (!quiet() && edge_count - start < WATCHDOG) begin
      cycle();
    end
    model.check(quiet(), "frames still held after the drain");
    repeat (int'(SETTLE_CYCLES) + 8) cycle();
    model.check(free_cells == CELL_CNT_W'(NUM_CELLS), $sformatf(
                "%0d of %0d cells free after the drain", free_cells, NUM_CELLS));
    model.check(used_cells == '0, "cells still counted as used after the drain");
    model.faults_settled(edge_count, 0);
    for (int q = 0; q < NUM_QCLASSES; q++) begin
      model.check(model.used_lo[q] == 0 && model.used_hi[q] == 0, "model class count left");
    end

    $display("nk_buffer: %0d frames, %0d edges", next_id, edge_count);
    $display("nk_buffer: commits %0d, no destination %0d, quota drops %0d, MAC errors %0d",
             seen_commit, seen_no_dest, seen_quota, seen_mac_error);
    $display("nk_buffer: pruned for link %0d, backlog %0d, TT stop %0d, frames over 32 cells %0d",
             seen_link, seen_backlog, seen_tt_stop, seen_big);
    $display("nk_buffer: words read %0d, corrected %0d, double %0d, releases %0d, close %0d",
             seen_words, seen_single, seen_double, seen_release, seen_close_release);
    model.check(seen_commit > 0 && seen_no_dest > 0 && seen_quota > 0 && seen_mac_error > 0,
                "a commit, a no-destination, a quota drop or a MAC error never happened");
    model.check(seen_link > 0 && seen_backlog > 0 && seen_tt_stop > 0 && seen_big > 0,
                "a link, backlog or TT stop prune or a long frame never happened");
    model.check(seen_single > 0 && seen_double > 0 && seen_close_release > 0,
                "a corrected error, a double error or close releases never happened");
    if (NUM_CELLS <= 1024) begin
      model.check(seen_empty_append > 0 && seen_alloc_margin > 0, $sformatf(
                  "appends to an empty free list %0d, allocations at the prefetch margin %0d",
                  seen_empty_append,
                  seen_alloc_margin
                  ));
    end
    $display("%0d passed, %0d failed", model.passed, model.failed);
    if (model.failed != 0) begin
      $fatal(1);
    end
    $finish(0);
  end

endmodule
