// ============================================================================
// tb_egress_env.sv : queue and egress with buffer and MAC models
// ============================================================================

module tb_egress_env
  import nk_pkg::*;
  import nk_queue_pkg::*;
#(
    parameter int PORT_ID   = 1,
    parameter int NUM_VLS   = 16,
    parameter int NUM_CELLS = 512,
    parameter int SEED      = 7
) (
    input  logic i_clk,
    output int   o_pass,
    output int   o_fail,
    output logic o_done
);

  localparam int NRQ = NUM_REG_QUEUES;

  typedef struct {
    int len;
    int qkey;
    int cells[$];
    int ecc_word;
    bit enqueued;
    bit refused;
    bit released;
    bit started;
    bit finished;
    bit cut;
    int cells_read;
    int vl;
  } frame_t;

  typedef struct {
    bit         valid;
    nk_rd_rsp_t rsp;
  } rsp_slot_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                            rst_n;
  nk_cfg_t                         cfg;
  nk_time_t                        now;
  logic                            link_up;
  logic                            tt_active;
  logic                            enq_valid;
  nk_enq_t                         enq;
  logic          [        NRQ-1:0] rq_nonempty;
  logic          [        NRQ-1:0] rq_ready;
  nk_qhead_t     [        NRQ-1:0] rq_head;
  logic          [        NRQ-1:0] rq_old;
  logic                            rq_open;
  logic                            tt_open;
  logic                            deq_valid;
  logic          [REG_QUEUE_W-1:0] deq_qid;
  logic                            tt_req_valid;
  nk_tt_req_t                      tt_req;
  logic                            tt_req_ready;
  logic                            tt_rsp_valid;
  nk_tt_rsp_t                      tt_rsp;
  logic                            tt_nonempty;
  logic                            refuse_valid;
  nk_refuse_t                      refuse;
  logic                            init_done;
  logic                            rd_req_valid;
  nk_rd_req_t                      rd_req;
  logic                            rd_req_ready;
  logic                            rd_rsp_valid;
  nk_rd_rsp_t                      rd_rsp;
  logic                            rel_valid;
  nk_release_t                     rel;
  logic                            rel_ready;
  logic                            tx_valid;
  nk_word_t                        tx_word;
  logic                            tx_ready;
  logic                            ttx_valid;
  nk_word_t                        ttx_word;
  logic                            ttx_launch;
  logic                            win_take;
  logic                            gen_ready;
  logic                            staged;
  nk_host_meta_t                   tx_meta;
  nk_cnt_ev_t                      cnt_ev;
  logic                            fault_valid;
  nk_fault_t                       fault;

  nk_queue #(
      .PORT_ID  (PORT_ID),
      .NUM_VLS  (NUM_VLS),
      .NUM_CELLS(NUM_CELLS)
  ) u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_enq_valid   (enq_valid),
      .i_enq         (enq),
      .i_rq_open     (rq_open),
      .i_tt_open     (tt_open),
      .o_rq_nonempty (rq_nonempty),
      .o_rq_ready    (rq_ready),
      .o_rq_head     (rq_head),
      .o_rq_old      (rq_old),
      .i_deq_valid   (deq_valid),
      .i_deq_qid     (deq_qid),
      .i_tt_req_valid(tt_req_valid),
      .i_tt_req      (tt_req),
      .o_tt_req_ready(tt_req_ready),
      .o_tt_rsp_valid(tt_rsp_valid),
      .o_tt_rsp      (tt_rsp),
      .o_tt_nonempty (tt_nonempty),
      .o_refuse_valid(refuse_valid),
      .o_refuse      (refuse),
      .o_init_done   (init_done)
  );

  // No schedule runs, so every head passes the guard band. Sync frames of a
  // network port leave on the timed stream, with the transparent clock left
  // alone so that their bytes can be checked.
  nk_egress #(
      .PORT_ID     (PORT_ID),
      .GMII        (1'b0),
      .NUM_VLS     (NUM_VLS),
      .EN_RESIDENCE(1'b0)
  ) u_egress (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_now          (now),
      .i_link_up      (link_up),
      .i_tt_active    (tt_active),
      .i_now_mono     (now),
      .i_step_valid   (1'b0),
      .i_step_delta   ('0),
      .i_synced       (1'b0),
      .i_sched_running(1'b0),
      .i_win_valid    (1'b0),
      .i_win          ('0),
      .i_win_known    (1'b1),
      .i_max_gap      ('0),
      .i_gen_valid    (1'b0),
      .i_gen          ('0),
      .i_ring_ok      ('1),
      .o_win_take     (win_take),
      .o_gen_ready    (gen_ready),
      .o_staged       (staged),
      .o_tx_meta      (tx_meta),
      .i_rq_nonempty  (rq_nonempty),
      .i_rq_ready     (rq_ready),
      .i_rq_head      (rq_head),
      .i_rq_old       (rq_old),
      .o_rq_open      (rq_open),
      .o_tt_open      (tt_open),
      .o_deq_valid    (deq_valid),
      .o_deq_qid      (deq_qid),
      .o_tt_req_valid (tt_req_valid),
      .o_tt_req       (tt_req),
      .i_tt_req_ready (tt_req_ready),
      .i_tt_rsp_valid (tt_rsp_valid),
      .i_tt_rsp       (tt_rsp),
      .i_tt_nonempty  (tt_nonempty),
      .i_refuse_valid (refuse_valid),
      .i_refuse       (refuse),
      .o_rd_req_valid (rd_req_valid),
      .o_rd_req       (rd_req),
      .i_rd_req_ready (rd_req_ready),
      .i_rd_rsp_valid (rd_rsp_valid),
      .i_rd_rsp       (rd_rsp),
      .o_rel_valid    (rel_valid),
      .o_rel          (rel),
      .i_rel_ready    (rel_ready),
      .o_tx_valid     (tx_valid),
      .o_tx_word      (tx_word),
      .i_tx_ready     (tx_ready),
      .o_ttx_valid    (ttx_valid),
      .o_ttx_word     (ttx_word),
      .i_ttx_ready    (1'b1),
      .o_ttx_launch   (ttx_launch),
      .o_cnt_ev       (cnt_ev),
      .o_fault_valid  (fault_valid),
      .o_fault        (fault)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================

  frame_t    frames          [NUM_CELLS];
  int        cell_owner      [NUM_CELLS];
  int        cell_pos        [NUM_CELLS];
  int        free_cells      [        $];
  int        qorder          [  NRQ + 1] [$];
  rsp_slot_t rsp_pipe        [        8];
  int        cycle;
  int        last_grant;
  int        cur_head;
  int        cur_bytes;
  bit        cur_link_drop;
  bit        link_drop_seen;

  // Modes
  int        ready_mode;
  int        tx_mode;
  int        rel_pct;
  bit        bus_noise;

  // Tallies
  int        n_enq;
  int        n_refused_model;
  int        n_good;
  int        n_err;
  int        n_ecc_expected;
  int        n_ecc_errored;
  int        up_cycles;
  int        cnt_tx;
  int        cnt_ecc;
  int        cnt_drain;
  int        cnt_limit;
  int        n_faults;
  int        n_released;
  int        sent_order      [        $];
  int        sync_order      [        $];
  int        cur_head_t;
  int        cur_bytes_t;
  bit        cur_link_drop_t;
  int        n_launch;
  int        n_timed;

  // MAC line-rate model
  int        mac_fifo        [        $];
  nk_word_t  mac_words       [        $];
  real       mac_credit;
  bit        mac_in_frame;
  bit        mac_started;
  int        mac_gap;
  int        underruns;
  longint    mac_busy;
  longint    mac_cycles;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      o_pass++;
    end else begin
      o_fail++;
      if (o_fail < 20) $display("FAIL egress cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [7:0] frame_byte(int head, int i);
    if (i == 0) return 8'(head);
    if (i == 1) return 8'(head >> 8);
    return 8'(head * 31 + i * 7 + (i >> 8));
  endfunction

  function automatic int qid_of(nk_class_e cls, int queue);
    case (cls)
      CLASS_RC: return int'(QID_RC0) + queue;
      CLASS_BE: return int'(QID_BE0) + queue;
      CLASS_SYNC: return int'(QID_SYNC);
      default: return NRQ;
    endcase
  endfunction

  // ==========================================================================
  // Commit broadcast
  // ==========================================================================

  // Returns the head, or -1 when the buffer model has no room
  function automatic int commit(nk_class_e cls, int queue, int vl, int len, int limit, bit ecc);
    int n = (len + 63) / 64;
    int head;
    if (free_cells.size() < n + 2) return -1;
    free_cells.shuffle();
    head = free_cells[0];
    if (frames[head].enqueued && !frames[head].released) return -1;
    frames[head].len  = len;
    frames[head].qkey = qid_of(cls, queue);
    frames[head].cells.delete();
    frames[head].ecc_word   = -1;
    frames[head].enqueued   = 1;
    frames[head].refused    = 0;
    frames[head].released   = 0;
    frames[head].started    = 0;
    frames[head].finished   = 0;
    frames[head].cut        = 0;
    frames[head].cells_read = 0;
    frames[head].vl         = vl;
    for (int c = 0; c < n; c++) begin
      int cell_index = free_cells.pop_front();
      frames[head].cells.push_back(cell_index);
      cell_owner[cell_index] = head;
      cell_pos[cell_index]   = c;
    end
    if (ecc) frames[head].ecc_word = $urandom_range((len - 1) / 32);
    enq          = '0;
    enq.mask     = '1;
    enq.cls      = cls;
    enq.queue    = QUEUE_W'(queue);
    enq.vl       = VL_W'(vl);
    enq.head     = CELL_IDX_W'(head);
    enq.len      = LEN_W'(len);
    enq.in_port  = PORT_W'(0);
    enq.tt_limit = 4'(limit);
    enq_valid    = 1'b1;
    qorder[frames[head].qkey].push_back(head);
    n_enq++;
    return head;
  endfunction

  // ==========================================================================
  // Buffer read and release
  // ==========================================================================

  task automatic buffer_cycle();
    int slot;
    int gap = cycle - last_grant;

    // Response words of this cycle
    slot         = cycle % 8;
    rd_rsp_valid = rsp_pipe[slot].valid;
    rd_rsp       = rsp_pipe[slot].rsp;
    if (!rsp_pipe[slot].valid && bus_noise) begin
      logic [415:0] noise;
      noise = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      rd_rsp = noise[$bits(nk_rd_rsp_t)-1:0];
    end
    rsp_pipe[slot].valid = 0;

    // Grants at most every second cycle, and at least every 18 when asked
    case (ready_mode)
      0: rd_req_ready = (gap >= 2) && (($urandom_range(99) < 35) || gap >= 17);
      1: rd_req_ready = (gap >= 18);
      default: rd_req_ready = 1'b0;
    endcase

    rel_ready = ($urandom_range(99) < rel_pct);
  endtask

  // Cells of a frame go back to the pool once the MAC has seen its end, so
  // that a head is never reused while its words are still queued
  task automatic free_frame(int head);
    foreach (frames[head].cells[c]) begin
      cell_owner[frames[head].cells[c]] = -1;
      free_cells.push_back(frames[head].cells[c]);
    end
    frames[head].cells.delete();
  endtask

  task automatic unqueue(int head);
    int key = frames[head].qkey;
    foreach (qorder[key][i]) begin
      if (qorder[key][i] == head) begin
        qorder[key].delete(i);
        return;
      end
    end
  endtask

  task automatic buffer_sample();
    if (rd_req_valid && rd_req_ready) begin
      int cell_index = int'(rd_req.cell_idx);
      int head = cell_owner[cell_index];
      last_grant = cycle;
      check(head >= 0 && frames[head].enqueued && !frames[head].released, $sformatf(
            "read of cell_index %0d that no held frame owns", cell_index));
      if (head >= 0) begin
        int pos = cell_pos[cell_index];
        check(rd_req.first == (pos == 0), "first flag on the head cell_index only");
        check(pos == frames[head].cells_read, "cells read in chain order");
        frames[head].cells_read++;
        for (int w = 0; w < 2; w++) begin
          int slot = (cycle + RD_LATENCY + w) % 8;
          nk_rd_rsp_t r;
          r = '0;
          for (int b = 0; b < 32; b++) begin
            r.data[8*b+:8] = frame_byte(head, pos * 64 + w * 32 + b);
          end
          r.word_idx = 1'(w);
          r.dbl_err = (frames[head].ecc_word == pos * 2 + w);
          r.next     = (pos + 1 < frames[head].cells.size())
                     ? CELL_IDX_W'(frames[head].cells[pos + 1])
                     : CELL_IDX_W'($urandom_range(NUM_CELLS - 1));
          r.desc.len = LEN_W'(frames[head].len);
          rsp_pipe[slot] = '{valid: 1, rsp: r};
        end
      end
    end

    if (rel_valid && rel_ready) begin
      int head = int'(rel.head);
      check(frames[head].enqueued && !frames[head].released, $sformatf(
            "release of frame %0d that is not held", head));
      if (frames[head].enqueued && !frames[head].released) begin
        frames[head].released = 1;
        n_released++;
        if (frames[head].cells_read == 0) begin
          unqueue(head);
          free_frame(head);
        end else if (frames[head].finished) begin
          free_frame(head);
        end
      end
    end
  endtask

  // ==========================================================================
  // MAC
  // ==========================================================================

  task automatic mac_drive();
    if (tx_mode == 0) begin
      tx_ready = ($urandom_range(99) < 80);
    end else begin
      tx_ready = (mac_words.size() < 16);
    end
  endtask

  // Frame order within a queue, skipping frames that were drained unread
  task automatic check_order(int head);
    int key = frames[head].qkey;
    while (qorder[key].size() != 0) begin
      int front = qorder[key][0];
      if (front == head) begin
        void'(qorder[key].pop_front());
        return;
      end
      if (frames[front].started) begin
        void'(qorder[key].pop_front());
      end else begin
        check(0, $sformatf("frame %0d of queue %0d sent before frame %0d", head, key, front));
        return;
      end
    end
    check(0, $sformatf("frame %0d not in its queue order", head));
  endtask

  task automatic mac_word(nk_word_t w);
    if (w.sof) begin
      int head = {w.data[13:8], w.data[7:0]};
      check(cur_head < 0, "start of frame inside a frame");
      check(head < NUM_CELLS && frames[head].enqueued && !frames[head].started, $sformatf(
            "frame %0d started twice or never queued", head));
      cur_head      = head;
      cur_bytes     = 0;
      cur_link_drop = link_drop_seen;
      if (head < NUM_CELLS) begin
        frames[head].started = 1;
        check_order(head);
        sent_order.push_back(head);
      end
    end
    check(cur_head >= 0, "word outside a frame");
    if (cur_head < 0) return;
    if (!(w.eof && w.err && (cur_link_drop || link_drop_seen))) begin
      check(w.eof || w.nbytes == 6'd32, "full word before the end");
      for (int b = 0; b < int'(w.nbytes); b++) begin
        if (w.data[8*b+:8] != frame_byte(cur_head, cur_bytes + b)) begin
          check(0, $sformatf("frame %0d byte %0d", cur_head, cur_bytes + b));
          break;
        end
      end
    end
    cur_bytes += int'(w.nbytes);
    if (w.eof) begin
      bit ecc = (frames[cur_head].ecc_word >= 0);
      bit dropped = cur_link_drop || link_drop_seen;
      if (!w.err) begin
        check(cur_bytes == frames[cur_head].len, $sformatf(
              "frame %0d length %0d, queued %0d", cur_head, cur_bytes, frames[cur_head].len));
        check(!ecc, "frame with a double error sent good");
        n_good++;
      end else begin
        check(ecc || dropped, "frame ended with an error for no reason");
        if (!dropped) begin
          check(cur_bytes == frames[cur_head].len, "aborted frame length");
        end
        n_err++;
      end
      if (ecc && !dropped) n_ecc_expected++;
      if (ecc && w.err) n_ecc_errored++;
      frames[cur_head].finished = 1;
      frames[cur_head].cut = w.err;
      if (frames[cur_head].released) free_frame(cur_head);
      cur_head = -1;
    end
  endtask

  // Timed stream: sync frames only, checked like untimed ones
  task automatic timed_word(nk_word_t w);
    if (w.sof) begin
      int head = {w.data[13:8], w.data[7:0]};
      check(cur_head_t < 0, "timed start of frame inside a frame");
      check(head < NUM_CELLS && frames[head].enqueued && !frames[head].started, $sformatf(
            "timed frame %0d started twice or never queued", head));
      cur_head_t      = head;
      cur_bytes_t     = 0;
      cur_link_drop_t = link_drop_seen;
      n_timed++;
      if (head < NUM_CELLS) begin
        check(frames[head].qkey == int'(QID_SYNC), "only sync frames are timed");
        frames[head].started = 1;
        check_order(head);
        sync_order.push_back(head);
      end
    end
    check(cur_head_t >= 0, "timed word outside a frame");
    if (cur_head_t < 0) return;
    if (!(w.eof && w.err && (cur_link_drop_t || link_drop_seen))) begin
      check(w.eof || w.nbytes == 6'd32, "timed full word before the end");
      for (int b = 0; b < int'(w.nbytes); b++) begin
        if (w.data[8*b+:8] != frame_byte(cur_head_t, cur_bytes_t + b)) begin
          check(0, $sformatf("timed frame %0d byte %0d", cur_head_t, cur_bytes_t + b));
          break;
        end
      end
    end
    cur_bytes_t += int'(w.nbytes);
    if (w.eof) begin
      bit ecc = (frames[cur_head_t].ecc_word >= 0);
      bit dropped = cur_link_drop_t || link_drop_seen;
      if (!w.err) begin
        check(cur_bytes_t == frames[cur_head_t].len, "timed frame length");
        check(!ecc, "timed frame with a double error sent good");
        n_good++;
      end else begin
        check(ecc || dropped, "timed frame ended with an error for no reason");
        n_err++;
      end
      if (ecc && !dropped) n_ecc_expected++;
      if (ecc && w.err) n_ecc_errored++;
      frames[cur_head_t].finished = 1;
      frames[cur_head_t].cut = w.err;
      if (frames[cur_head_t].released) free_frame(cur_head_t);
      cur_head_t = -1;
    end
  endtask

  task automatic mac_sample();
    if (tx_valid && tx_ready) begin
      if (tx_mode == 0) mac_word(tx_word);
      else mac_words.push_back(tx_word);
    end

    // Line-rate drain: 2.0833 bytes per core cycle at 10 Gb/s
    if (tx_mode != 0) begin
      mac_cycles++;
      if (!mac_in_frame) begin
        if (mac_gap > 0) begin
          mac_gap--;
        end else if (mac_words.size() != 0) begin
          bit whole = 0;
          foreach (mac_words[i]) if (mac_words[i].eof) whole = 1;
          if (mac_words.size() >= 4 || whole) begin
            mac_in_frame = 1;
            mac_credit   = 32.0;
          end
        end
      end
      if (mac_in_frame) begin
        mac_busy++;
        mac_credit += 10.0 / 8.0 * 1000.0 / 600.0;
        if (mac_credit >= 32.0) begin
          if (mac_words.size() == 0) begin
            underruns++;
            check(0, "transmit underrun at line rate");
            mac_in_frame = 0;
          end else begin
            nk_word_t w = mac_words.pop_front();
            mac_credit -= real'(w.nbytes);
            mac_word(w);
            if (w.eof) begin
              mac_in_frame = 0;
              mac_gap = 12;
            end
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Counters
  // ==========================================================================

  task automatic count_sample();
    if (cnt_ev[CNT_TX_FRAMES]) cnt_tx++;
    if (cnt_ev[CNT_TX_ECC_ABORT]) cnt_ecc++;
    if (cnt_ev[CNT_DROP_DRAIN]) cnt_drain++;
    if (cnt_ev[CNT_DROP_TT_LIMIT]) cnt_limit++;
    if (fault_valid) begin
      n_faults++;
      check(fault.code == FAULT_TT_LIMIT && fault.port == PORT_W'(PORT_ID), "fault record");
    end
    if (PORT_ID == HOST_PORT) begin
      check(!ttx_valid && !ttx_launch, "timed stream idle");
    end else begin
      if (ttx_valid) timed_word(ttx_word);
      if (ttx_launch) n_launch++;
    end
    check(!win_take && !gen_ready, "no window or generated frame taken");
    check(PORT_ID != HOST_PORT || !staged, "host port stages nothing");
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  task automatic step();
    @(negedge i_clk);
    cycle++;
    now.ns = now.ns + 64'd2;
    buffer_cycle();
    mac_drive();
    #1;
    buffer_sample();
    mac_sample();
    count_sample();
    enq_valid = 1'b0;
  endtask

  task automatic idle_until_empty(int limit);
    int n = 0;
    while (n < limit) begin
      bit busy = 0;
      for (int h = 0; h < NUM_CELLS; h++) begin
        if (frames[h].enqueued && !frames[h].released) busy = 1;
      end
      if (!busy && cur_head < 0 && cur_head_t < 0 && mac_words.size() == 0 && !tx_valid
          && !ttx_valid && !staged)
        break;
      step();
      n++;
    end
    check(n < limit, "port did not empty");
    repeat (16) step();
  endtask

  // ==========================================================================
  // Directed: class order
  // ==========================================================================

  task automatic order_test();
    int expect_seq [$];
    int rc_q [8][$];
    int st_q [8][$];
    int wq   [8][$];
    int sync_q [$];
    int quantum [8];
    int deficit [8];
    int h;
    int blockers [3];

    ready_mode = 2;
    tx_mode    = 0;
    cfg.port[PORT_ID].be_strict = 8'b1010_0000;
    for (int q = 0; q < 8; q++) begin
      quantum[q] = 700 + 150 * q;
      cfg.port[PORT_ID].be_quantum[q] = 16'(quantum[q]);
    end

    // The first strict BE frame holds the fetch while the rest is queued. No
    // word of it reaches the MAC, so the late choice leaves the other two at
    // the head of their queue, where they compete with everything behind.
    for (int b = 0; b < 3; b++) begin
      blockers[b] = commit(CLASS_BE, 7, 0, 100, 0, 0);
      step();
      step();
    end
    st_q[7].push_back(blockers[1]);
    st_q[7].push_back(blockers[2]);
    repeat (12) step();

    // Weighted queues are filled in increasing order so the first round
    // starts at the lowest one
    for (int q = 0; q < 8; q++) begin
      if (!cfg.port[PORT_ID].be_strict[q] && q != 2) begin
        for (int i = 0; i < 5; i++) begin
          h = commit(CLASS_BE, q, 0, 60 + $urandom_range(640), 0, 0);
          check(h >= 0, "buffer model holds the order test");
          wq[q].push_back(h);
          step();
        end
      end
    end
    for (int i = 0; i < 12; i++) begin
      int q = $urandom_range(7);
      if (q == 4) q = 3;
      h = commit(CLASS_RC, q, 0, 60 + $urandom_range(400), 0, 0);
      rc_q[q].push_back(h);
      step();
      h = commit(CLASS_BE, (i % 2) ? 7 : 5, 0, 60 + $urandom_range(400), 0, 0);
      st_q[(i%2)?7 : 5].push_back(h);
      step();
      if (i % 4 == 0) begin
        h = commit(CLASS_SYNC, 0, 0, 80, 0, 0);
        sync_q.push_back(h);
        step();
      end
    end
    repeat (8) step();

    // Expected order from the rules
    expect_seq.push_back(blockers[0]);
    if (PORT_ID == HOST_PORT) begin
      foreach (sync_q[i]) expect_seq.push_back(sync_q[i]);
    end
    begin
      int last = 7;
      bit any = 1;
      while (any) begin
        any = 0;
        for (int step_q = 1; step_q <= 8; step_q++) begin
          int q = (last + step_q) % 8;
          if (rc_q[q].size() != 0) begin
            expect_seq.push_back(rc_q[q].pop_front());
            last = q;
            any  = 1;
            break;
          end
        end
      end
    end
    for (int q = 7; q >= 0; q--) begin
      while (st_q[q].size() != 0) expect_seq.push_back(st_q[q].pop_front());
    end
    for (int q = 0; q < 8; q++) deficit[q] = 0;
    begin
      bit any = 1;
      while (any) begin
        any = 0;
        for (int q = 0; q < 8; q++) begin
          if (wq[q].size() != 0) begin
            any = 1;
            deficit[q] += quantum[q];
            while (wq[q].size() != 0 && frames[wq[q][0]].len <= deficit[q]) begin
              deficit[q] -= frames[wq[q][0]].len;
              expect_seq.push_back(wq[q].pop_front());
            end
            if (wq[q].size() == 0) deficit[q] = 0;
          end
        end
      end
    end

    foreach (expect_seq[i]) check(expect_seq[i] >= 0, "order test frame queued");

    // Release the reads and compare
    sent_order.delete();
    sync_order.delete();
    ready_mode = 0;
    idle_until_empty(200000);
    if (PORT_ID != HOST_PORT) begin
      check(sync_order.size() == sync_q.size(), "order test timed frames");
      foreach (sync_q[i]) begin
        check(i < sync_order.size() && sync_order[i] == sync_q[i], "sync frame order");
      end
      check(n_launch == n_timed, $sformatf("%0d launches for %0d timed frames", n_launch, n_timed));
    end
    check(sent_order.size() == expect_seq.size(), $sformatf(
          "order test sent %0d frames, expected %0d", sent_order.size(), expect_seq.size()));
    foreach (expect_seq[i]) begin
      if (i < sent_order.size() && sent_order[i] != expect_seq[i]) begin
        $display("  %0d: sent %0d q%0d len %0d / expected %0d q%0d len %0d", i, sent_order[i],
                 frames[sent_order[i]].qkey, frames[sent_order[i]].len, expect_seq[i],
                 frames[expect_seq[i]].qkey, frames[expect_seq[i]].len);
      end
      if (i < sent_order.size()) begin
        check(sent_order[i] == expect_seq[i], $sformatf(
              "order position %0d: frame %0d (queue %0d), expected %0d (queue %0d)",
              i,
              sent_order[i],
              frames[sent_order[i]].qkey,
              expect_seq[i],
              frames[expect_seq[i]].qkey
              ));
      end
    end
  endtask

  // ==========================================================================
  // Directed: TT limit and drain
  // ==========================================================================

  task automatic tt_limit_test();
    int limit_before = cnt_limit;
    int drain_before = cnt_drain;
    int heads[$];

    tt_active = 1'b1;
    repeat (4) step();
    for (int i = 0; i < 5; i++) begin
      heads.push_back(commit(CLASS_TT, 0, 3, 200, 2, 0));
      step();
    end
    for (int i = 0; i < 2; i++) begin
      heads.push_back(commit(CLASS_TT, 0, 5, 200, 0, 0));
      step();
    end
    repeat (40) step();
    check(cnt_limit - limit_before == 4, $sformatf(
          "TT limit refusals %0d, expected 4", cnt_limit - limit_before));
    check(n_faults == cnt_limit, "one fault per refusal");
    check(cnt_limit > 0, "cover: TT limit refusal");
    foreach (heads[i]) begin
      bit over = (i >= 2 && i < 5) || (i == 6);
      check(frames[heads[i]].released == over, $sformatf(
            "TT frame %0d released %0b", i, frames[heads[i]].released));
      if (over) frames[heads[i]].refused = 1;
    end

    // Dispatch stops: the rest is drained
    tt_active = 1'b0;
    idle_until_empty(20000);
    check(cnt_drain - drain_before == 3, $sformatf(
          "TT frames drained %0d, expected 3", cnt_drain - drain_before));
  endtask

  // ==========================================================================
  // Directed: short link down
  // ==========================================================================

  // Frames are queued with no read granted, the link goes down for a few
  // cycles, far fewer than a drain of every queue takes, and more frames are
  // queued once it is back. Every frame queued before the link went down is
  // drained, and every later one is kept: RC and BE frames are sent, and TT
  // frames of a network port wait for a window that never comes until
  // dispatch stops.
  task automatic short_down_test(int down_cycles);
    int old_heads[$];
    int new_heads[$];
    int new_tt[$];
    int drain_before;
    int h;
    int vls[3];
    int cut = 0;

    vls[0] = NUM_VLS - 1;
    vls[1] = 2;
    vls[2] = 9;
    ready_mode = 2;
    tx_mode    = 0;
    tt_active  = 1'b1;
    repeat (8) step();
    drain_before = cnt_drain;

    for (int i = 0; i < 12; i++) begin
      h = commit((i % 2) ? CLASS_BE : CLASS_RC, i % 4, 0, 80 + 20 * i, 0, 0);
      check(h >= 0, "buffer model holds the short link-down test");
      old_heads.push_back(h);
      step();
    end
    for (int i = 0; i < 6; i++) begin
      h = commit(CLASS_TT, 0, vls[i%3], 100 + 10 * i, 15, 0);
      old_heads.push_back(h);
      step();
    end
    repeat (12) step();

    link_up = 1'b0;
    link_drop_seen = 1;
    repeat (down_cycles) step();
    link_up = 1'b1;
    repeat (4) step();

    for (int i = 0; i < 6; i++) begin
      h = commit((i % 2) ? CLASS_RC : CLASS_BE, (i + 1) % 4, 0, 90 + 10 * i, 0, 0);
      new_heads.push_back(h);
      step();
    end
    for (int i = 0; i < 3; i++) begin
      h = commit(CLASS_TT, 0, (i == 2) ? 5 : vls[i], 120, 15, 0);
      if (PORT_ID == HOST_PORT) new_heads.push_back(h);
      else new_tt.push_back(h);
      step();
    end
    foreach (old_heads[i]) check(old_heads[i] >= 0, "short link-down test frame queued");
    foreach (new_heads[i]) check(new_heads[i] >= 0, "short link-down test frame queued");
    foreach (new_tt[i]) check(new_tt[i] >= 0, "short link-down test frame queued");

    // A drain of every TT queue takes NUM_VLS peeks and a few cycles a frame
    ready_mode = 0;
    repeat (NUM_VLS * 4 + 2000) step();
    // The frame in the fetch at the link down had its first read asked for,
    // so it is the frame in flight, which is cut with an error instead and
    // counted drained all the same
    foreach (old_heads[i]) begin
      frame_t f = frames[old_heads[i]];
      if (f.started && f.cut) cut++;
      check(f.released && (!f.started || f.cut), $sformatf(
            "frame %0d of queue %0d queued before a %0d-cycle link down drained (released %0b, started %0b)",
            old_heads[i], f.qkey, down_cycles, f.released, f.started));
    end
    check(cut <= 1, $sformatf("%0d frames in flight at a link down", cut));
    foreach (new_heads[i]) begin
      check(frames[new_heads[i]].started, $sformatf(
            "frame %0d of queue %0d queued after a %0d-cycle link down sent", new_heads[i],
            frames[new_heads[i]].qkey, down_cycles));
    end
    foreach (new_tt[i]) begin
      check(!frames[new_tt[i]].released, $sformatf(
            "TT frame %0d queued after a %0d-cycle link down kept", new_tt[i], down_cycles));
    end
    check(cnt_drain - drain_before == old_heads.size(), $sformatf(
          "%0d frames counted drained and %0d cut, %0d queued before a %0d-cycle link down",
          cnt_drain - drain_before, cut, old_heads.size(), down_cycles));

    // Dispatch stops, and the kept TT frames go too
    tt_active = 1'b0;
    idle_until_empty(20000);
    check(cnt_drain - drain_before == old_heads.size() + new_tt.size(), $sformatf(
          "%0d frames counted drained, expected %0d", cnt_drain - drain_before,
          old_heads.size() + new_tt.size()));
  endtask

  // ==========================================================================
  // Random traffic with link flaps and errors
  // ==========================================================================

  task automatic random_test(int cycles, int reset_at);
    int down_left = 0;
    ready_mode = 0;
    tx_mode    = 0;
    for (int n = 0; n < cycles; n++) begin
      if ($urandom_range(99) < 20) begin
        int r = $urandom_range(99);
        nk_class_e cls = (r < 10) ? CLASS_TT : (r < 40) ? CLASS_RC : (r < 90) ? CLASS_BE
                       : CLASS_SYNC;
        int len = ($urandom_range(9) == 0) ? $urandom_range(60, 9212) : $urandom_range(60, 700);
        void'(commit(
            cls, $urandom_range(7), $urandom_range(NUM_VLS - 1), len, 15, $urandom_range(99) < 4
        ));
      end
      if (down_left > 0) begin
        down_left--;
        if (down_left == 0) link_up = 1'b1;
      end else if ($urandom_range(9999) < 4) begin
        link_up        = 1'b0;
        link_drop_seen = 1;
        down_left      = $urandom_range(3, 400);
      end
      if ($urandom_range(999) == 0) tt_active = !tt_active;
      if ($urandom_range(999) == 0) cfg.port[PORT_ID].be_strict = 8'($urandom);
      if (n == reset_at) core_reset();
      step();
      up_cycles = link_up ? up_cycles + 1 : 0;
      if (up_cycles > 300 && cur_head < 0) link_drop_seen = 0;
    end
    link_up   = 1'b1;
    tt_active = 1'b0;
    idle_until_empty(400000);
  endtask

  // ==========================================================================
  // Line rate with the slowest read grants
  // ==========================================================================

  task automatic line_rate_test(int frames_to_send);
    int sent = 0;
    int busy_before;
    ready_mode = 1;
    tx_mode    = 1;
    link_drop_seen = 0;
    mac_busy   = 0;
    mac_cycles = 0;
    cfg.port[PORT_ID].be_strict = 8'hFF;
    while (sent < frames_to_send) begin
      int backlog = 0;
      for (int h = 0; h < NUM_CELLS; h++) begin
        if (frames[h].enqueued && !frames[h].released) backlog++;
      end
      if (backlog < 6) begin
        int r = $urandom_range(99);
        int len = (r < 30) ? 60 : (r < 60) ? 65 : (r < 70) ? 129 : (r < 95) ? $urandom_range(
            60, 1514
        ) : 9212;
        if (commit(CLASS_BE, $urandom_range(7), 0, len, 0, 0) >= 0) sent++;
      end
      step();
    end
    idle_until_empty(400000);
    check(underruns == 0, $sformatf("%0d underruns at line rate", underruns));
    $display("egress port %0d line rate: wire busy %0d of %0d cycles", PORT_ID, mac_busy,
             mac_cycles);
    tx_mode = 0;
  endtask

  // ==========================================================================
  // Accounting
  // ==========================================================================

  task automatic account();
    // Every frame taken by the port is accounted for exactly once
    for (int h = 0; h < NUM_CELLS; h++) begin
      if (frames[h].enqueued) begin
        check(frames[h].released, $sformatf("frame %0d never released", h));
      end
    end
    check(n_released == n_enq, $sformatf("%0d releases for %0d frames", n_released, n_enq));
    // Sent frames are counted where they end, by the MAC on its pins or by
    // the host port at write-back, so the egress hands each good frame over
    // uncounted
    check(cnt_tx == 0, $sformatf("egress counted TX_FRAMES %0d times", cnt_tx));
    check(cnt_ecc >= n_ecc_expected && cnt_ecc <= n_ecc_errored, $sformatf(
          "ECC aborts %0d, expected %0d to %0d", cnt_ecc, n_ecc_expected, n_ecc_errored));
    check(n_good + cnt_ecc + cnt_drain + cnt_limit == n_enq, $sformatf(
          "handed %0d good, counted %0d ECC, %0d drained, %0d refused for %0d frames",
          n_good,
          cnt_ecc,
          cnt_drain,
          cnt_limit,
          n_enq
          ));
    $display("egress port %0d: %0d frames, %0d good, %0d errored, %0d drained, %0d refused",
             PORT_ID, n_enq, n_good, n_err, cnt_drain, cnt_limit);
  endtask

  task automatic zero_tallies();
    n_enq = 0;
    n_good = 0;
    n_err = 0;
    n_ecc_expected = 0;
    n_ecc_errored = 0;
    cnt_tx = 0;
    cnt_ecc = 0;
    cnt_drain = 0;
    cnt_limit = 0;
    n_faults = 0;
    n_released = 0;
  endtask

  // ==========================================================================
  // Core reset in mid-traffic
  // ==========================================================================

  // Frames held at the reset are lost with the buffer, so the tallies start
  // again from the first cycle after it
  task automatic core_reset();
    rst_n     = 1'b0;
    enq_valid = 1'b0;
    for (int h = 0; h < NUM_CELLS; h++) begin
      if (frames[h].enqueued && frames[h].cells.size() != 0) free_frame(h);
      frames[h].enqueued = 0;
    end
    for (int q = 0; q <= NRQ; q++) qorder[q].delete();
    for (int slot = 0; slot < 8; slot++) rsp_pipe[slot].valid = 0;
    cur_head   = -1;
    cur_head_t = -1;
    mac_words.delete();
    mac_in_frame = 0;
    repeat (3) begin
      @(negedge i_clk);
      cycle++;
      rd_rsp_valid = 1'b0;
      #1;
      check(!rd_req_valid && !rel_valid && !tx_valid && !deq_valid && !fault_valid,
            "outputs idle in reset");
    end
    rst_n = 1'b1;
    zero_tallies();
    @(negedge i_clk);
    cycle++;
    #1;
    check(
        !rd_req_valid && !rel_valid && !tx_valid && !deq_valid
          && (!init_done || PORT_ID == HOST_PORT),
        $sformatf(
        "outputs idle in the first cycle after reset: %0b%0b%0b%0b%0b port %0d",
        rd_req_valid,
        rel_valid,
        tx_valid,
        deq_valid,
        init_done,
        PORT_ID
        ));
    while (!init_done) step();
    void'(commit(CLASS_BE, 0, 0, 100, 0, 0));
    step();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    o_pass = 0;
    o_fail = 0;
    o_done = 0;
    void'($urandom(SEED));
    cycle = 0;
    last_grant = -100;
    cur_head = -1;
    cur_head_t = -1;
    cur_link_drop = 0;
    n_launch = 0;
    n_timed = 0;
    link_drop_seen = 0;
    n_enq = 0;
    n_refused_model = 0;
    n_good = 0;
    n_err = 0;
    n_ecc_expected = 0;
    n_ecc_errored = 0;
    up_cycles = 0;
    cnt_tx = 0;
    cnt_ecc = 0;
    cnt_drain = 0;
    cnt_limit = 0;
    n_faults = 0;
    n_released = 0;
    underruns = 0;
    mac_in_frame = 0;
    mac_gap = 0;
    mac_credit = 0.0;
    rel_pct = 70;
    bus_noise = 1;
    ready_mode = 0;
    tx_mode = 0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      cell_owner[c] = -1;
      free_cells.push_back(c);
      frames[c].enqueued = 0;
      frames[c].released = 0;
    end
    for (int s = 0; s < 8; s++) rsp_pipe[s].valid = 0;
    cfg = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].be_strict = 8'hFF;
      for (int q = 0; q < 8; q++) cfg.port[p].be_quantum[q] = 16'd2048;
    end
    now = '0;
    link_up = 1'b1;
    tt_active = 1'b0;
    enq_valid = 1'b0;
    enq = '0;
    rd_req_ready = 1'b0;
    rd_rsp_valid = 1'b0;
    rd_rsp = '0;
    rel_ready = 1'b0;
    tx_ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;
    while (!init_done) step();

    order_test();
    if (PORT_ID != HOST_PORT) tt_limit_test();
    short_down_test(1);
    short_down_test(6);
    random_test(30000, -1);
    check(n_ecc_expected > 0, "cover: frame with a double error");
    check(cnt_drain > 10, "cover: frames drained at link down");
    account();
    random_test(30000, 10000 + $urandom_range(10000));
    account();
    zero_tallies();
    line_rate_test(400);
    account();

    o_done = 1;
  end

endmodule
