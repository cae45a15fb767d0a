// ============================================================================
// tb_queue_env.sv : random queue traffic against a queue model
// ============================================================================

module tb_queue_env
  import nk_pkg::*;
  import nk_queue_pkg::*;
#(
    parameter int PORT_ID   = 2,
    parameter int NUM_VLS   = 16,
    parameter int NUM_CELLS = 256,
    parameter int SEED      = 1,
    parameter int CYCLES    = 40000
) (
    input  logic i_clk,
    output int   o_pass,
    output int   o_fail,
    output logic o_done
);

  localparam bit IS_HOST = (PORT_ID == HOST_PORT);
  localparam int TT_QUEUES = IS_HOST ? 1 : NUM_VLS;
  localparam int NRQ = NUM_REG_QUEUES;

  typedef struct {
    int head;
    int len;
  } frame_t;

  typedef struct {
    bit      valid;
    bit      mine;
    nk_enq_t enq;
  } bcast_t;

  typedef struct {
    bit         valid;
    nk_tt_rsp_t rsp;
  } exp_rsp_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                         rst_n;
  logic                         enq_valid;
  nk_enq_t                      enq;
  logic       [        NRQ-1:0] rq_nonempty;
  logic       [        NRQ-1:0] rq_ready;
  nk_qhead_t  [        NRQ-1:0] rq_head;
  logic                         deq_valid;
  logic       [REG_QUEUE_W-1:0] deq_qid;
  logic                         tt_req_valid;
  nk_tt_req_t                   tt_req;
  logic                         tt_req_ready;
  logic                         tt_rsp_valid;
  nk_tt_rsp_t                   tt_rsp;
  logic                         tt_nonempty;
  logic                         refuse_valid;
  nk_refuse_t                   refuse;
  logic                         init_done;

  nk_queue #(
      .PORT_ID  (PORT_ID),
      .NUM_VLS  (NUM_VLS),
      .NUM_CELLS(NUM_CELLS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_enq_valid   (enq_valid),
      .i_enq         (enq),
      .i_rq_open     (1'b1),
      .i_tt_open     (1'b1),
      .o_rq_nonempty (rq_nonempty),
      .o_rq_ready    (rq_ready),
      .o_rq_head     (rq_head),
      // verilator lint_off PINCONNECTEMPTY
      .o_rq_old      (),
      // verilator lint_on PINCONNECTEMPTY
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

  // ==========================================================================
  // Model state
  // ==========================================================================

  frame_t     rq_model                [      NRQ] [$];
  frame_t     tt_model                [TT_QUEUES] [$];
  bit         held                    [NUM_CELLS];
  int         tt_total;
  bcast_t     bcast                   [        4];
  int         count_prev              [      NRQ];
  bit         deq_prev_valid;
  int         deq_prev_qid;
  int         deq_prev_count;
  bit         deq_prev2_valid;
  int         deq_prev2_qid;
  int         deq_prev2_count;
  exp_rsp_t   exp_rsp                 [        3];
  bit         exp_refuse_valid        [        4];
  nk_refuse_t exp_refuse              [        4];
  bit         exp_nonempty            [        3];

  // Coverage of meeting requests
  int         cov_meet_single;
  int         cov_meet_many;
  int         cov_enq_after_empty;
  int         cov_deq_first_cycle;
  int         cov_tt_enq_pop_adjacent;
  int         cov_tt_refuse;
  int         cov_tt_pop_many;
  int         cov_resets;

  int         tt_last_s0_cycle        [TT_QUEUES];
  bit         tt_last_s0_enq          [TT_QUEUES];
  int         cycle;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      o_pass++;
    end else begin
      o_fail++;
      if (o_fail < 20) $display("FAIL port %0d cycle %0d: %s", PORT_ID, cycle, what);
    end
  endtask

  function automatic int qid_of(nk_enq_t e);
    case (e.cls)
      CLASS_RC: return int'(QID_RC0) + int'(e.queue);
      CLASS_BE: return int'(QID_BE0) + int'(e.queue);
      default:  return int'(QID_SYNC);
    endcase
  endfunction

  function automatic int tt_index(int vl);
    return IS_HOST ? 0 : vl;
  endfunction

  function automatic int pick_biased(int n);
    if ($urandom_range(99) < 60) return $urandom_range((n > 3) ? 2 : n - 1);
    return $urandom_range(n - 1);
  endfunction

  function automatic int alloc_head();
    int h;
    for (int tries = 0; tries < 64; tries++) begin
      h = $urandom_range(NUM_CELLS - 1);
      if (!held[h]) return h;
    end
    for (int c = 0; c < NUM_CELLS; c++) if (!held[c]) return c;
    return -1;
  endfunction

  task automatic model_reset();
    for (int q = 0; q < NRQ; q++) begin
      rq_model[q].delete();
      count_prev[q] = 0;
    end
    for (int t = 0; t < TT_QUEUES; t++) begin
      tt_model[t].delete();
      tt_last_s0_cycle[t] = -10;
      tt_last_s0_enq[t]   = 0;
    end
    for (int c = 0; c < NUM_CELLS; c++) held[c] = 0;
    for (int i = 0; i < 4; i++) begin
      bcast[i].valid      = 0;
      exp_refuse_valid[i] = 0;
    end
    for (int i = 0; i < 3; i++) begin
      exp_rsp[i].valid = 0;
      exp_nonempty[i]  = 0;
    end
    tt_total        = 0;
    deq_prev_valid  = 0;
    deq_prev2_valid = 0;
  endtask

  // ==========================================================================
  // Checks of one cycle's outputs
  // ==========================================================================

  task automatic check_outputs();
    for (int q = 0; q < NRQ; q++) begin
      bit want_ready;
      check(rq_nonempty[q] == (rq_model[q].size() != 0), $sformatf(
            "queue %0d nonempty %0b, model holds %0d", q, rq_nonempty[q], rq_model[q].size()));
      // The successor of a dequeued head is shown two cycles later
      want_ready = (rq_model[q].size() != 0)
                 && !(deq_prev_valid && (deq_prev_qid == q) && (deq_prev_count >= 2))
                 && !(deq_prev2_valid && (deq_prev2_qid == q) && (deq_prev2_count >= 2));
      check(rq_ready[q] == want_ready, $sformatf(
            "queue %0d ready %0b, expected %0b", q, rq_ready[q], want_ready));
      if (rq_ready[q] && want_ready) begin
        check(
            (int'(rq_head[q].head) == rq_model[q][0].head)
              && (int'(rq_head[q].len) == rq_model[q][0].len),
            $sformatf(
            "queue %0d head %0d/%0d, model %0d/%0d",
            q,
            rq_head[q].head,
            rq_head[q].len,
            rq_model[q][0].head,
            rq_model[q][0].len
            ));
      end
    end

    check(tt_rsp_valid == exp_rsp[0].valid, $sformatf(
          "TT response valid %0b, expected %0b", tt_rsp_valid, exp_rsp[0].valid));
    if (tt_rsp_valid && exp_rsp[0].valid) begin
      check(
          tt_rsp.op == exp_rsp[0].rsp.op && tt_rsp.vl == exp_rsp[0].rsp.vl
            && tt_rsp.count == exp_rsp[0].rsp.count
            && (tt_rsp.count == 0 || tt_rsp.head == exp_rsp[0].rsp.head),
          $sformatf(
          "TT response vl %0d count %0d head %0d, expected count %0d head %0d",
          tt_rsp.vl,
          tt_rsp.count,
          tt_rsp.head.head,
          exp_rsp[0].rsp.count,
          exp_rsp[0].rsp.head.head
          ));
    end

    check(refuse_valid == exp_refuse_valid[0], $sformatf(
          "refusal %0b, expected %0b", refuse_valid, exp_refuse_valid[0]));
    if (refuse_valid && exp_refuse_valid[0]) begin
      check(refuse == exp_refuse[0], "refused frame");
    end

    check(tt_nonempty == exp_nonempty[0], "TT nonempty flag");
  endtask

  // ==========================================================================
  // Stimulus and model update
  // ==========================================================================

  typedef enum {
    TTC_IDLE,
    TTC_PEEK,
    TTC_PEEK_WAIT,
    TTC_POP,
    TTC_POP_WAIT
  } ttc_e;
  ttc_e ttc_state;
  int   ttc_vl;
  int   ttc_head;

  task automatic drive_inputs(input bit allow_enq);
    nk_enq_t e;
    int      q;
    int      ready_list[$];

    // Enqueue broadcast
    enq_valid = 1'b0;
    e = '0;
    if (allow_enq && ($urandom_range(99) < 55)) begin
      int r = $urandom_range(99);
      e.cls = (r < 35) ? CLASS_TT : (r < 60) ? CLASS_RC : (r < 85) ? CLASS_BE : CLASS_SYNC;
      e.queue = QUEUE_W'(pick_biased(NUM_CLASS_QUEUES));
      e.vl = VL_W'(pick_biased(NUM_VLS));
      e.len = LEN_W'($urandom_range(60, MAX_STORED_BYTES));
      e.in_port = PORT_W'($urandom_range(8));
      e.tt_limit = 4'($urandom_range(4));
      e.mask = NUM_PORTS'($urandom);
      e.mask[PORT_ID] = ($urandom_range(99) < 85);
      if (e.mask[PORT_ID]) begin
        int h = alloc_head();
        if (h < 0) begin
          e.mask[PORT_ID] = 1'b0;
          e.head = CELL_IDX_W'($urandom_range(NUM_CELLS - 1));
        end else begin
          e.head  = CELL_IDX_W'(h);
          held[h] = 1;
        end
      end else begin
        e.head = CELL_IDX_W'($urandom_range(NUM_CELLS - 1));
      end
      enq_valid = 1'b1;
    end
    enq = e;

    // Dequeue of a ready register-held queue
    deq_valid = 1'b0;
    deq_qid = '0;
    for (q = 0; q < NRQ; q++) if (rq_ready[q]) ready_list.push_back(q);
    if (ready_list.size() != 0 && ($urandom_range(99) < 45)) begin
      deq_valid = 1'b1;
      deq_qid   = REG_QUEUE_W'(ready_list[$urandom_range(ready_list.size()-1)]);
    end

    // TT client, one request at a time
    case (ttc_state)
      TTC_IDLE: begin
        if ($urandom_range(99) < 50) begin
          ttc_vl    = pick_biased(NUM_VLS);
          ttc_state = TTC_PEEK;
        end
      end
      default: ;
    endcase
    tt_req_valid = (ttc_state == TTC_PEEK) || (ttc_state == TTC_POP);
    tt_req.op    = (ttc_state == TTC_POP) ? TT_POP : TT_PEEK;
    tt_req.vl    = VL_W'(ttc_vl);
    tt_req.head  = CELL_IDX_W'(ttc_head);
  endtask

  task automatic model_edge(input bit in_reset);
    bit         tt_accept;
    int         old_counts  [NRQ];
    exp_rsp_t   rsp_next;
    bit         refuse_next;
    nk_refuse_t refuse_data;

    // Handshake of this cycle, sampled after the inputs settled
    tt_accept   = tt_req_valid && tt_req_ready && !deq_valid && !in_reset;
    rsp_next    = '{valid: 0, rsp: '0};
    refuse_next = 0;
    refuse_data = '0;

    if (in_reset) begin
      model_reset();
      bcast[0] = '{valid: enq_valid, mine: 0, enq: enq};
      return;
    end

    for (int q = 0; q < NRQ; q++) old_counts[q] = rq_model[q].size();

    // TT table order is the order of table reads
    if (bcast[0].valid && bcast[0].mine && bcast[0].enq.cls == CLASS_TT) begin
      nk_enq_t e = bcast[0].enq;
      int      t = tt_index(int'(e.vl));
      int      limit = (e.tt_limit == 0) ? 1 : int'(e.tt_limit);
      check(!tt_accept, "TT request accepted beside a TT enqueue");
      if (!IS_HOST && tt_model[t].size() >= limit) begin
        refuse_next  = 1;
        refuse_data  = '{head: e.head, vl: e.vl};
        held[e.head] = 0;
        cov_tt_refuse++;
      end else begin
        tt_model[t].push_back('{head: int'(e.head), len: int'(e.len)});
        tt_total++;
      end
      if (!tt_last_s0_enq[t] && tt_last_s0_cycle[t] == cycle - 1) cov_tt_enq_pop_adjacent++;
      tt_last_s0_cycle[t] = cycle;
      tt_last_s0_enq[t]   = 1;
    end else if (tt_accept) begin
      int t = tt_index(int'(tt_req.vl));
      if (tt_req.op == TT_POP) begin
        check(tt_model[t].size() != 0 && tt_model[t][0].head == int'(tt_req.head),
              "TT pop of the model head");
        if (tt_model[t].size() != 0) begin
          held[tt_model[t][0].head] = 0;
          void'(tt_model[t].pop_front());
          tt_total--;
        end
        if (tt_model[t].size() != 0) cov_tt_pop_many++;
        if (tt_last_s0_enq[t] && tt_last_s0_cycle[t] == cycle - 1) cov_tt_enq_pop_adjacent++;
        tt_last_s0_cycle[t] = cycle;
        tt_last_s0_enq[t]   = 0;
      end
      rsp_next.valid     = 1;
      rsp_next.rsp.op    = tt_req.op;
      rsp_next.rsp.vl    = tt_req.vl;
      rsp_next.rsp.count = QCOUNT_W'(tt_model[t].size());
      if (tt_model[t].size() != 0) begin
        rsp_next.rsp.head = '{
            head: CELL_IDX_W'(tt_model[t][0].head),
            len: LEN_W'(tt_model[t][0].len)
        };
      end
    end

    // Register-held queues: the dequeue of this cycle, the enqueue of three
    // cycles ago
    if (deq_valid) begin
      int q = int'(deq_qid);
      check(rq_model[q].size() != 0, "dequeue of an empty model queue");
      if (rq_model[q].size() != 0) begin
        held[rq_model[q][0].head] = 0;
        void'(rq_model[q].pop_front());
      end
      if (count_prev[q] == 0 && old_counts[q] != 0) cov_deq_first_cycle++;
    end
    if (bcast[2].valid && bcast[2].mine && bcast[2].enq.cls != CLASS_TT) begin
      int q = qid_of(bcast[2].enq);
      if (deq_valid && int'(deq_qid) == q) begin
        if (old_counts[q] == 1) cov_meet_single++;
        else cov_meet_many++;
      end
      if (deq_prev_valid && deq_prev_qid == q && old_counts[q] == 0) cov_enq_after_empty++;
      rq_model[q].push_back('{head: int'(bcast[2].enq.head), len: int'(bcast[2].enq.len)});
    end

    deq_prev2_valid = deq_prev_valid;
    deq_prev2_qid   = deq_prev_qid;
    deq_prev2_count = deq_prev_count;
    deq_prev_valid  = deq_valid;
    deq_prev_qid    = int'(deq_qid);
    deq_prev_count  = deq_valid ? old_counts[int'(deq_qid)] : 0;
    for (int q = 0; q < NRQ; q++) count_prev[q] = old_counts[q];

    // Expected outputs move one cycle closer
    exp_rsp[0]          = exp_rsp[1];
    exp_rsp[1]          = exp_rsp[2];
    exp_rsp[2]          = rsp_next;
    exp_refuse_valid[0] = exp_refuse_valid[1];
    exp_refuse[0]       = exp_refuse[1];
    exp_refuse_valid[1] = exp_refuse_valid[2];
    exp_refuse[1]       = exp_refuse[2];
    exp_refuse_valid[2] = refuse_next;
    exp_refuse[2]       = refuse_data;
    exp_nonempty[0]     = exp_nonempty[1];
    exp_nonempty[1]     = exp_nonempty[2];
    exp_nonempty[2]     = (tt_total != 0);

    // Broadcast history
    bcast[2]            = bcast[1];
    bcast[1]            = bcast[0];
    bcast[0]            = '{valid: enq_valid, mine: enq_valid && enq.mask[PORT_ID], enq: enq};

    // TT client progress
    if (tt_accept) begin
      ttc_state = (ttc_state == TTC_PEEK) ? TTC_PEEK_WAIT : TTC_POP_WAIT;
    end
    if (rsp_next.valid) begin
      ttc_head = int'(rsp_next.rsp.head.head);
      if (ttc_state == TTC_PEEK_WAIT) begin
        ttc_state = (rsp_next.rsp.count != 0 && $urandom_range(99) < 80) ? TTC_POP : TTC_IDLE;
      end else begin
        ttc_state = (rsp_next.rsp.count != 0 && $urandom_range(99) < 50) ? TTC_POP : TTC_IDLE;
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int reset_at;
    int reset_len;
    int init_cycles;
    bit in_reset;
    logic [95:0] raw;

    o_pass = 0;
    o_fail = 0;
    o_done = 0;
    void'($urandom(SEED));
    cov_meet_single = 0;
    cov_meet_many = 0;
    cov_enq_after_empty = 0;
    cov_deq_first_cycle = 0;
    cov_tt_enq_pop_adjacent = 0;
    cov_tt_refuse = 0;
    cov_tt_pop_many = 0;
    cov_resets = 0;
    ttc_state = TTC_IDLE;
    ttc_vl = 0;
    ttc_head = 0;
    rst_n = 1'b0;
    enq_valid = 1'b0;
    enq = '0;
    deq_valid = 1'b0;
    deq_qid = '0;
    tt_req_valid = 1'b0;
    tt_req = '0;
    model_reset();
    cycle = 0;
    reset_at = CYCLES / 3 + int'($urandom_range(CYCLES / 3));
    reset_len = 2 + int'($urandom_range(3));
    init_cycles = 0;
    in_reset = 1;

    repeat (3) @(negedge i_clk);

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);

      // Reset in mid-traffic, with broadcasts still driven
      if (cycle == 2 || cycle == reset_at) begin
        rst_n = 1'b0;
        in_reset = 1;
        init_cycles = 0;
        cov_resets++;
      end else if (in_reset && (cycle == 2 + reset_len || cycle == reset_at + reset_len)) begin
        rst_n = 1'b1;
        in_reset = 0;
        ttc_state = TTC_IDLE;
      end

      if (!in_reset) begin
        check_outputs();
        if (!init_done) begin
          init_cycles++;
          check(!tt_req_ready, "TT request taken during the table sweep");
        end
      end
      if (!in_reset && init_done && init_cycles != 0) begin
        check(init_cycles == TT_QUEUES, $sformatf("table sweep took %0d cycles", init_cycles));
        init_cycles = 0;
      end

      drive_inputs(!in_reset && init_done);
      if (in_reset) begin
        enq_valid    = 1'($urandom_range(1));
        raw          = {$urandom, $urandom, $urandom};
        enq          = raw[$bits(nk_enq_t)-1:0];
        tt_req_valid = 1'b0;
        deq_valid    = 1'b0;
      end
      #1;
      model_edge(in_reset);
    end

    // Quiet period, then every queue is emptied through its dequeue path
    for (int i = 0; i < 4000; i++) begin
      @(negedge i_clk);
      check_outputs();
      drive_inputs(1'b0);
      #1;
      model_edge(1'b0);
      cycle++;
    end
    for (int q = 0; q < NRQ; q++) check(rq_model[q].size() == 0, "queue left unemptied");

    check(cov_meet_single > 0, "cover: enqueue meets dequeue of a single frame");
    check(cov_meet_many > 0, "cover: enqueue meets dequeue of many frames");
    check(cov_enq_after_empty > 0, "cover: enqueue in the cycle after the last dequeue");
    check(cov_deq_first_cycle > 0, "cover: dequeue in the first cycle a frame is shown");
    check(IS_HOST || cov_tt_refuse > 0, "cover: TT limit refusal");
    check(cov_tt_enq_pop_adjacent > 0, "cover: TT enqueue and pop in adjacent cycles");
    check(cov_tt_pop_many > 0, "cover: TT pop leaving frames behind");
    $display("port %0d: meet-single %0d meet-many %0d after-empty %0d first-cycle %0d", PORT_ID,
             cov_meet_single, cov_meet_many, cov_enq_after_empty, cov_deq_first_cycle);
    $display("port %0d: TT refusals %0d TT adjacent %0d TT pop-many %0d resets %0d", PORT_ID,
             cov_tt_refuse, cov_tt_enq_pop_adjacent, cov_tt_pop_many, cov_resets);
    o_done = 1;
  end

endmodule
