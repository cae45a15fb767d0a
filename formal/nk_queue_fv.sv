// ============================================================================
// nk_queue_fv.sv : frame queue proof harness
// ============================================================================

module nk_queue_fv
  import nk_pkg::*;
  import nk_queue_pkg::*;
#(
    parameter int PORT_ID   = 0,
    parameter int NUM_VLS   = 2,
    parameter int NUM_CELLS = 4,
    parameter bit REG_ONLY  = 1'b0,
    parameter bit TT_ONLY   = 1'b0
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_enq_valid,
    input nk_enq_t                      i_enq,
    input logic                         i_deq_valid,
    input logic       [REG_QUEUE_W-1:0] i_deq_qid,
    input logic                         i_tt_req_valid,
    input nk_tt_req_t                   i_tt_req,
    input logic                         i_rq_open,
    input logic                         i_tt_open
);

  logic       [NUM_REG_QUEUES-1:0] rq_nonempty;
  logic       [NUM_REG_QUEUES-1:0] rq_ready;
  nk_qhead_t  [NUM_REG_QUEUES-1:0] rq_head;
  logic       [NUM_REG_QUEUES-1:0] rq_old;
  logic                            tt_req_ready;
  logic                            tt_rsp_valid;
  nk_tt_rsp_t                      tt_rsp;
  logic                            tt_nonempty;
  logic                            refuse_valid;
  nk_refuse_t                      refuse;
  logic                            init_done;

  nk_queue #(
      .PORT_ID  (PORT_ID),
      .NUM_VLS  (NUM_VLS),
      .NUM_CELLS(NUM_CELLS)
  ) u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enq_valid   (i_enq_valid),
      .i_enq         (i_enq),
      .i_rq_open     (i_rq_open),
      .i_tt_open     (i_tt_open),
      .o_rq_nonempty (rq_nonempty),
      .o_rq_ready    (rq_ready),
      .o_rq_head     (rq_head),
      .o_rq_old      (rq_old),
      .i_deq_valid   (i_deq_valid),
      .i_deq_qid     (i_deq_qid),
      .i_tt_req_valid(i_tt_req_valid),
      .i_tt_req      (i_tt_req),
      .o_tt_req_ready(tt_req_ready),
      .o_tt_rsp_valid(tt_rsp_valid),
      .o_tt_rsp      (tt_rsp),
      .o_tt_nonempty (tt_nonempty),
      .o_refuse_valid(refuse_valid),
      .o_refuse      (refuse),
      .o_init_done   (init_done)
  );

  localparam int TT_QUEUES = (PORT_ID == HOST_PORT) ? 1 : NUM_VLS;
  localparam int TT_INDEX_W = (TT_QUEUES > 1) ? $clog2(TT_QUEUES) : 1;

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The buffer never hands out a head cell that this port still holds. The
  // egress dequeues only a ready queue, keeps one TT request open at a time,
  // and pops only the head that the last response of that VL named. The
  // register-held queues are alike, so traffic goes to one RC, one BE and
  // the sync queue only.
  logic                                  start_r;
  logic [ NUM_CELLS-1:0]                 busy_r;
  logic                                  enq;
  logic [TT_INDEX_W-1:0]                 req_index;
  logic [           2:0]                 open_r;
  logic [ TT_QUEUES-1:0]                 known_r;
  logic [ TT_QUEUES-1:0][  QCOUNT_W-1:0] known_count_r;
  logic [ TT_QUEUES-1:0][CELL_IDX_W-1:0] known_head_r;
  logic                                  take;
  logic [TT_INDEX_W-1:0]                 rsp_index;

  initial start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  assign enq       = i_enq_valid && i_enq.mask[PORT_ID];
  assign req_index = (TT_QUEUES > 1) ? TT_INDEX_W'(i_tt_req.vl) : '0;
  assign rsp_index = (TT_QUEUES > 1) ? TT_INDEX_W'(tt_rsp.vl) : '0;
  assign take      = i_tt_req_valid && tt_req_ready && !i_deq_valid;

  always_comb begin
    // The table indexes are not reset before the first edge, and a spare
    // value in the one-entry table of port 8 would trip the RAM range check
    if (start_r) begin
      assume (!i_rst_n);
      assume ((u_queue.init_index_r == '0) && (u_queue.s1_index_r == '0)
              && (u_queue.s2_index_r == '0));
    end
    if (enq) begin
      assume (init_done);
      assume (32'(i_enq.head) < NUM_CELLS);
      assume (!busy_r[i_enq.head[$clog2(NUM_CELLS)-1:0]]);
      assume ((i_enq.cls != CLASS_TT) || (32'(i_enq.vl) < NUM_VLS));
      assume (!REG_ONLY || (i_enq.cls != CLASS_TT));
      assume (!TT_ONLY || (i_enq.cls == CLASS_TT));
      assume ((i_enq.cls != CLASS_RC) || (i_enq.queue == QUEUE_W'(1)));
      assume ((i_enq.cls != CLASS_BE) || (i_enq.queue == QUEUE_W'(6)));
    end
    if (i_deq_valid) begin
      assume ((32'(i_deq_qid) < NUM_REG_QUEUES) && rq_ready[i_deq_qid]);
    end
    if (i_tt_req_valid) begin
      assume (!REG_ONLY);
      assume (32'(i_tt_req.vl) < NUM_VLS);
      assume (open_r == '0);
      if (i_tt_req.op == TT_POP) begin
        assume (known_r[req_index] && (known_count_r[req_index] != '0));
        assume (i_tt_req.head == known_head_r[req_index]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      open_r  <= '0;
      known_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        if (enq && (32'(i_enq.head) == c)) begin
          busy_r[c] <= 1'b1;
        end
        if ((i_deq_valid && (32'(rq_head[i_deq_qid].head) == c))
            || (take && (i_tt_req.op == TT_POP) && (32'(i_tt_req.head) == c))
            || (refuse_valid && (32'(refuse.head) == c))) begin
          busy_r[c] <= 1'b0;
        end
      end
      open_r <= {open_r[1:0], take};
      if (take) begin
        known_r[req_index] <= 1'b0;
      end
      if (tt_rsp_valid) begin
        known_r[rsp_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tt_rsp_valid) begin
      known_count_r[rsp_index] <= tt_rsp.count;
      known_head_r[rsp_index]  <= tt_rsp.head.head;
    end
  end

endmodule
