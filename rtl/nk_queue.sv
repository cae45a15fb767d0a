// ============================================================================
// nk_queue.sv : per-port TT, RC, BE and sync frame queues
// ============================================================================

module nk_queue
  import nk_pkg::*;
  import nk_queue_pkg::*;
#(
    parameter int PORT_ID   = 0,
    parameter int NUM_VLS   = DEFAULT_NUM_VLS,
    parameter int NUM_CELLS = DEFAULT_NUM_CELLS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_enq_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The ingress port of a frame plays no part in queueing
    input nk_enq_t i_enq,
    // verilator lint_on UNUSEDSIGNAL

    // Low while the egress drains the port
    input logic i_rq_open,
    input logic i_tt_open,

    output logic      [NUM_REG_QUEUES-1:0] o_rq_nonempty,
    output logic      [NUM_REG_QUEUES-1:0] o_rq_ready,
    output nk_qhead_t [NUM_REG_QUEUES-1:0] o_rq_head,
    output logic      [NUM_REG_QUEUES-1:0] o_rq_old,
    input  logic                           i_deq_valid,
    input  logic      [   REG_QUEUE_W-1:0] i_deq_qid,

    input  logic       i_tt_req_valid,
    input  nk_tt_req_t i_tt_req,
    output logic       o_tt_req_ready,
    output logic       o_tt_rsp_valid,
    output nk_tt_rsp_t o_tt_rsp,
    output logic       o_tt_nonempty,

    output logic       o_refuse_valid,
    output nk_refuse_t o_refuse,

    output logic o_init_done
);

  localparam bit IS_HOST = (PORT_ID == HOST_PORT);
  localparam int TT_QUEUES = IS_HOST ? 1 : NUM_VLS;
  localparam int TT_INDEX_W = (TT_QUEUES > 1) ? $clog2(TT_QUEUES) : 1;
  localparam int TT_COUNT_W = IS_HOST ? QCOUNT_W : TT_LIMIT_W;
  localparam int CELL_ADDR_W = $clog2(NUM_CELLS);
  localparam int LINK_W = CELL_IDX_W + LEN_W;
  localparam int ENTRY_W = 2 * CELL_IDX_W + LEN_W + 2 * TT_COUNT_W + TT_EPOCH_W;

  // The last fresh frames of a queue were committed in the opening named by
  // epoch. They are fresh only while that opening is the current one.
  typedef struct packed {
    logic [CELL_IDX_W-1:0] head;
    logic [LEN_W-1:0]      len;
    logic [CELL_IDX_W-1:0] tail;
    logic [TT_COUNT_W-1:0] count;
    logic [TT_COUNT_W-1:0] fresh;
    logic [TT_EPOCH_W-1:0] epoch;
  } tt_entry_t;

  typedef struct packed {
    logic [CELL_IDX_W-1:0] head;
    logic [LEN_W-1:0]      len;
    logic [VL_W-1:0]       vl;
    logic [TT_LIMIT_W-1:0] tt_limit;
  } frame_t;

  typedef struct packed {
    nk_class_e          cls;
    logic [QUEUE_W-1:0] class_queue;
    frame_t             frame;
  } enq_t;

  typedef enum logic [1:0] {
    OP_INIT = 2'd0,
    OP_ENQ  = 2'd1,
    OP_PEEK = 2'd2,
    OP_POP  = 2'd3
  } tt_op_e;

  // ==========================================================================
  // Enqueue capture
  // ==========================================================================

  logic                     e0_valid_r;
  enq_t                     e0_enq_r;
  logic                     e0_tt;
  logic                     e1_valid_r;
  logic                     e1_reg_r;
  frame_t                   e1_enq_r;
  logic   [REG_QUEUE_W-1:0] e1_qid_r;
  logic                     e2_valid_r;
  logic                     e2_reg_r;
  frame_t                   e2_enq_r;
  logic   [REG_QUEUE_W-1:0] e2_qid_r;
  logic   [REG_QUEUE_W-1:0] e0_qid;

  // Openings of the TT queues
  // i_tt_open is aligned with the commit's own view of the port, which
  // reaches i_enq a cycle later. Each enqueue carries the opening in which
  // it was committed, so a frame committed before a rise never counts as
  // fresh.
  logic                     tt_open_r;
  logic                     tt_open_rr;
  logic                     tt_rise;
  logic   [ TT_EPOCH_W-1:0] epoch_r;
  logic   [ TT_EPOCH_W-1:0] e0_epoch_r;
  logic   [ TT_EPOCH_W-1:0] e1_epoch_r;
  logic   [ TT_EPOCH_W-1:0] e2_epoch_r;

  assign tt_rise = tt_open_r && !tt_open_rr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tt_open_r  <= 1'b0;
      tt_open_rr <= 1'b0;
      epoch_r    <= '0;
    end else begin
      tt_open_r  <= i_tt_open;
      tt_open_rr <= tt_open_r;
      epoch_r    <= epoch_r + TT_EPOCH_W'(tt_rise);
    end
  end

  always_ff @(posedge i_clk) begin
    e0_epoch_r <= epoch_r + TT_EPOCH_W'(tt_rise);
    e1_epoch_r <= e0_epoch_r;
    e2_epoch_r <= e1_epoch_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e0_valid_r <= 1'b0;
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
    end else begin
      e0_valid_r <= i_enq_valid && i_enq.mask[PORT_ID];
      e1_valid_r <= e0_valid_r;
      e2_valid_r <= e1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e0_enq_r <= '{
        cls: i_enq.cls,
        class_queue: i_enq.queue,
        frame: '{head: i_enq.head, len: i_enq.len, vl: i_enq.vl, tt_limit: i_enq.tt_limit}
    };
    e1_enq_r <= e0_enq_r.frame;
    e1_reg_r <= !e0_tt;
    e1_qid_r <= e0_qid;
    e2_enq_r <= e1_enq_r;
    e2_reg_r <= e1_reg_r;
    e2_qid_r <= e1_qid_r;
  end

  assign e0_tt = (e0_enq_r.cls == CLASS_TT);

  always_comb begin
    case (e0_enq_r.cls)
      CLASS_RC: e0_qid = QID_RC0 + REG_QUEUE_W'(e0_enq_r.class_queue);
      CLASS_BE: e0_qid = QID_BE0 + REG_QUEUE_W'(e0_enq_r.class_queue);
      default:  e0_qid = QID_SYNC;
    endcase
  end

  // ==========================================================================
  // Next-frame RAM
  // ==========================================================================

  logic                        link_we;
  logic      [CELL_ADDR_W-1:0] link_waddr;
  nk_qhead_t                   link_wdata;
  logic                        link_re;
  logic      [CELL_ADDR_W-1:0] link_raddr;
  nk_qhead_t                   link_rdata;

  logic                        reg_link_we;
  logic      [CELL_ADDR_W-1:0] reg_link_waddr;
  logic                        tt_link_we;
  logic      [CELL_ADDR_W-1:0] tt_link_waddr;
  logic                        deq_link_re;
  logic      [CELL_ADDR_W-1:0] deq_link_raddr;
  logic                        tt_link_re;
  logic      [CELL_ADDR_W-1:0] tt_link_raddr;

  // One enqueue per cycle, so at most one of the two writers is active
  assign link_we    = reg_link_we || tt_link_we;
  assign link_waddr = reg_link_we ? reg_link_waddr : tt_link_waddr;
  assign link_wdata = '{head: e2_enq_r.head, len: e2_enq_r.len};
  assign link_re    = deq_link_re || tt_link_re;
  assign link_raddr = deq_link_re ? deq_link_raddr : tt_link_raddr;

  // Reads are issued one cycle ahead of the RAM read, so the macro address
  // and the write forwarding compare come from flops. Links are returned two
  // cycles after the read is issued.
  nk_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (LINK_W),
      .EARLY_READ(1'b1)
  ) u_link_ram (
      .i_clk  (i_clk),
      .i_we   (link_we),
      .i_waddr(link_waddr),
      .i_wdata(link_wdata),
      .i_re   (link_re),
      .i_raddr(link_raddr),
      .o_rdata(link_rdata)
  );

  // ==========================================================================
  // Register-held queues
  // ==========================================================================

  logic      [NUM_REG_QUEUES-1:0][CELL_IDX_W-1:0] rq_tail_r;
  logic      [NUM_REG_QUEUES-1:0][  QCOUNT_W-1:0] rq_count_r;
  logic      [NUM_REG_QUEUES-1:0][  QCOUNT_W-1:0] rq_old_r;
  nk_qhead_t [NUM_REG_QUEUES-1:0]                 rq_head_r;
  logic      [NUM_REG_QUEUES-1:0]                 pend_r;
  logic      [NUM_REG_QUEUES-1:0]                 fill_r;
  logic      [NUM_REG_QUEUES-1:0]                 many;
  logic      [NUM_REG_QUEUES-1:0]                 enq_hit;
  logic      [NUM_REG_QUEUES-1:0]                 deq_hit;
  logic      [NUM_REG_QUEUES-1:0]                 pend_hit;
  logic      [NUM_REG_QUEUES-1:0]                 link_append;

  for (genvar q = 0; q < NUM_REG_QUEUES; q++) begin : g_rq
    logic                count_zero;
    logic                count_one;
    logic                takes_head;
    logic [QCOUNT_W-1:0] count_nxt;

    assign enq_hit[q]     = e2_valid_r && e2_reg_r && (e2_qid_r == REG_QUEUE_W'(q));
    assign deq_hit[q]     = i_deq_valid && (i_deq_qid == REG_QUEUE_W'(q));
    assign pend_hit[q]    = fill_r[q];
    assign many[q]        = (rq_count_r[q] > QCOUNT_W'(1));
    assign count_zero     = (rq_count_r[q] == '0);
    assign count_one      = (rq_count_r[q] == QCOUNT_W'(1));

    // An enqueue that meets the dequeue of a single frame becomes the head
    assign takes_head     = enq_hit[q] && (count_zero || (deq_hit[q] && count_one));
    assign link_append[q] = enq_hit[q] && !takes_head;

    always_comb begin
      count_nxt = rq_count_r[q];
      if (enq_hit[q] && !deq_hit[q]) begin
        count_nxt = rq_count_r[q] + 1'b1;
      end else if (deq_hit[q] && !enq_hit[q]) begin
        count_nxt = rq_count_r[q] - 1'b1;
      end
    end

    // Every frame queued while the port is closed is old, and the old
    // frames leave from the head once it opens
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rq_count_r[q] <= '0;
        rq_old_r[q]   <= '0;
      end else begin
        rq_count_r[q] <= count_nxt;
        if (!i_rq_open) begin
          rq_old_r[q] <= count_nxt;
        end else if (deq_hit[q] && (rq_old_r[q] != '0)) begin
          rq_old_r[q] <= rq_old_r[q] - 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (pend_hit[q]) begin
        rq_head_r[q] <= link_rdata;
      end else if (takes_head) begin
        rq_head_r[q] <= '{head: e2_enq_r.head, len: e2_enq_r.len};
      end
      if (enq_hit[q]) begin
        rq_tail_r[q] <= e2_enq_r.head;
      end
    end

    assign o_rq_nonempty[q] = !count_zero;
    assign o_rq_old[q]      = (rq_old_r[q] != '0);
    assign o_rq_ready[q]    = !count_zero && !pend_r[q] && !fill_r[q];
  end

  assign o_rq_head = rq_head_r;

  // Append to the tail of a register-held queue
  always_comb begin
    reg_link_we    = 1'b0;
    reg_link_waddr = '0;
    for (int q = 0; q < NUM_REG_QUEUES; q++) begin
      if (link_append[q]) begin
        reg_link_we    = 1'b1;
        reg_link_waddr = CELL_ADDR_W'(rq_tail_r[q]);
      end
    end
  end

  // Successor link read on dequeue
  // The decoded dequeue selects with AND-OR rather than an index mux,
  // which keeps the path to the RAM address short
  always_comb begin
    deq_link_re    = 1'b0;
    deq_link_raddr = '0;
    for (int q = 0; q < NUM_REG_QUEUES; q++) begin
      deq_link_re = deq_link_re | (deq_hit[q] & many[q]);
      deq_link_raddr = deq_link_raddr | ({CELL_ADDR_W{deq_hit[q]}}
                                       & CELL_ADDR_W'(rq_head_r[q].head));
    end
  end

  // The successor reaches the head two cycles after the dequeue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
      fill_r <= '0;
    end else begin
      pend_r <= deq_hit & many;
      fill_r <= pend_r;
    end
  end

  // ==========================================================================
  // TT queue table: issue
  // ==========================================================================

  logic                    init_active_r;
  logic   [TT_INDEX_W-1:0] init_index_r;
  logic                    init_done_r;
  logic                    s0_valid;
  tt_op_e                  s0_op;
  logic   [TT_INDEX_W-1:0] s0_index;
  logic                    egress_take;

  // Enqueues own the slot, then the sweep, then the egress. A register
  // dequeue also holds the TT request, but the egress applies that term
  // itself, because it drives both and the ready must not depend on its
  // own dequeue within the cycle.
  assign egress_take    = i_tt_req_valid && o_tt_req_ready && !i_deq_valid;
  assign o_tt_req_ready = init_done_r && !(e0_valid_r && e0_tt);

  always_comb begin
    s0_valid = 1'b1;
    s0_op    = OP_ENQ;
    s0_index = TT_INDEX_W'(e0_enq_r.frame.vl);
    if (e0_valid_r && e0_tt) begin
      s0_op = OP_ENQ;
    end else if (init_active_r) begin
      s0_op    = OP_INIT;
      s0_index = init_index_r;
    end else if (egress_take) begin
      s0_op    = (i_tt_req.op == TT_POP) ? OP_POP : OP_PEEK;
      s0_index = TT_INDEX_W'(i_tt_req.vl);
    end else begin
      s0_valid = 1'b0;
    end

    // Port 8 holds its index at zero on every path. The one-bit sweep index
    // is random at the first clock edge in reset, and 1 is past its one entry.
    if (IS_HOST) begin
      s0_index = '0;
    end
  end

  // Pops read the successor link alongside the table
  assign tt_link_re    = egress_take && (i_tt_req.op == TT_POP);
  assign tt_link_raddr = CELL_ADDR_W'(i_tt_req.head);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r <= 1'b1;
      init_index_r  <= '0;
      init_done_r   <= 1'b0;
    end else if (init_active_r && !(e0_valid_r && e0_tt)) begin
      init_index_r <= init_index_r + 1'b1;
      if (init_index_r == TT_INDEX_W'(TT_QUEUES - 1)) begin
        init_active_r <= 1'b0;
        init_done_r   <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ==========================================================================
  // TT queue table: read-modify-write
  // ==========================================================================

  logic                        s1_valid_r;
  tt_op_e                      s1_op_r;
  logic      [ TT_INDEX_W-1:0] s1_index_r;
  logic      [       VL_W-1:0] s1_vl_r;
  logic      [ CELL_IDX_W-1:0] s1_pop_head_r;
  logic                        s2_valid_r;
  tt_op_e                      s2_op_r;
  logic      [ TT_INDEX_W-1:0] s2_index_r;
  logic      [       VL_W-1:0] s2_vl_r;
  logic      [ CELL_IDX_W-1:0] s2_pop_head_r;
  logic                        s2_same_r;
  logic      [ TT_INDEX_W-1:0] table_waddr;
  tt_entry_t                   last_entry_r;
  logic                        last_link_valid_r;
  logic      [CELL_ADDR_W-1:0] last_link_addr_r;
  nk_qhead_t                   last_link_data_r;
  tt_entry_t                   table_rdata;
  tt_entry_t                   entry;
  tt_entry_t                   entry_nxt;
  logic      [ TT_COUNT_W-1:0] fresh;
  nk_qhead_t                   successor;
  logic      [ TT_LIMIT_W-1:0] limit;
  logic                        refuse;
  logic                        tt_accept;
  logic      [   QCOUNT_W-1:0] tt_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  // The RAM forwards the entry written in the cycle that issues the read.
  // The entry written one cycle later is taken from the last result.
  always_ff @(posedge i_clk) begin
    s1_op_r       <= s0_op;
    s1_index_r    <= s0_index;
    s1_vl_r       <= (s0_op == OP_ENQ) ? e0_enq_r.frame.vl : i_tt_req.vl;
    s1_pop_head_r <= i_tt_req.head;
    s2_op_r       <= s1_op_r;
    s2_index_r    <= s1_index_r;
    s2_vl_r       <= s1_vl_r;
    s2_pop_head_r <= s1_pop_head_r;
    s2_same_r     <= s2_valid_r && (s2_index_r == s1_index_r);
    last_entry_r  <= entry_nxt;
  end

  // Port 8 has one entry, and its index flops are not reset
  assign table_waddr = IS_HOST ? '0 : s2_index_r;

  nk_ram_1r1w #(
      .DEPTH     (TT_QUEUES),
      .WIDTH     (ENTRY_W),
      .EARLY_READ(1'b1)
  ) u_table_ram (
      .i_clk  (i_clk),
      .i_we   (s2_valid_r),
      .i_waddr(table_waddr),
      .i_wdata(entry_nxt),
      .i_re   (s0_valid),
      .i_raddr(s0_index),
      .o_rdata(table_rdata)
  );

  assign entry = s2_same_r ? last_entry_r : table_rdata;

  // Link written one cycle after the pop read it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_link_valid_r <= 1'b0;
    end else begin
      last_link_valid_r <= link_we;
    end
  end

  always_ff @(posedge i_clk) begin
    last_link_addr_r <= link_waddr;
    last_link_data_r <= link_wdata;
  end

  assign successor = (last_link_valid_r && (last_link_addr_r == CELL_ADDR_W'(s2_pop_head_r)))
                   ? last_link_data_r : link_rdata;

  // A limit of zero admits one frame
  assign limit = (e2_enq_r.tt_limit == '0) ? TT_LIMIT_W'(1) : e2_enq_r.tt_limit;
  assign refuse = !IS_HOST && (QCOUNT_W'(entry.count) >= QCOUNT_W'(limit));
  assign tt_accept = s2_valid_r && (s2_op_r == OP_ENQ) && !refuse;

  // Every access moves the entry to the current opening
  assign fresh = (entry.epoch == epoch_r) ? entry.fresh : '0;

  always_comb begin
    entry_nxt       = entry;
    entry_nxt.fresh = fresh;
    entry_nxt.epoch = epoch_r;
    tt_link_we      = 1'b0;
    tt_link_waddr   = CELL_ADDR_W'(entry.tail);
    case (s2_op_r)
      OP_INIT: begin
        entry_nxt = '0;
      end
      OP_ENQ: begin
        if (!refuse) begin
          entry_nxt.tail  = e2_enq_r.head;
          entry_nxt.count = entry.count + 1'b1;
          if (e2_epoch_r == epoch_r) begin
            entry_nxt.fresh = fresh + 1'b1;
          end
          if (entry.count == '0) begin
            entry_nxt.head = e2_enq_r.head;
            entry_nxt.len  = e2_enq_r.len;
          end else begin
            tt_link_we = s2_valid_r;
          end
        end
      end
      OP_POP: begin
        entry_nxt.count = entry.count - 1'b1;
        if (fresh == entry.count) begin
          entry_nxt.fresh = fresh - 1'b1;
        end
        if (entry.count != TT_COUNT_W'(1)) begin
          entry_nxt.head = successor.head;
          entry_nxt.len  = successor.len;
        end
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // TT responses and refusals
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tt_rsp_valid <= 1'b0;
      o_refuse_valid <= 1'b0;
      tt_total_r     <= '0;
    end else begin
      o_tt_rsp_valid <= s2_valid_r && ((s2_op_r == OP_PEEK) || (s2_op_r == OP_POP));
      o_refuse_valid <= s2_valid_r && (s2_op_r == OP_ENQ) && refuse;
      if (tt_accept) begin
        tt_total_r <= tt_total_r + 1'b1;
      end else if (s2_valid_r && (s2_op_r == OP_POP)) begin
        tt_total_r <= tt_total_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_tt_rsp.op    <= (s2_op_r == OP_POP) ? TT_POP : TT_PEEK;
    o_tt_rsp.vl    <= s2_vl_r;
    o_tt_rsp.count <= QCOUNT_W'(entry_nxt.count);
    o_tt_rsp.old   <= QCOUNT_W'(entry_nxt.count - entry_nxt.fresh);
    o_tt_rsp.head  <= '{head: entry_nxt.head, len: entry_nxt.len};
    o_refuse       <= '{head: e2_enq_r.head, vl: e2_enq_r.vl};
  end

  assign o_tt_nonempty = (tt_total_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Reference counts
  // --------------------------------------------------------------------------

  // Every enqueue is followed from the port's input. It reaches the TT
  // table one cycle later and the register-held queue three cycles later,
  // and its queue is worked out again from its class and queue.
  logic    [               2:0]               ref_valid_r;
  nk_enq_t [               2:0]               ref_enq_r;
  logic    [NUM_REG_QUEUES-1:0][QCOUNT_W-1:0] ref_count_r;
  logic    [     TT_QUEUES-1:0][QCOUNT_W-1:0] ref_tt_count_r;
  logic    [   REG_QUEUE_W-1:0]               ref_qid;
  logic                                       ref_reg_enq;
  logic                                       ref_tt_enq;
  logic    [    TT_INDEX_W-1:0]               ref_tt_index;
  logic    [    TT_LIMIT_W-1:0]               ref_limit;
  logic                                       ref_refuse;
  logic                                       ref_tt_pop;
  logic    [    TT_INDEX_W-1:0]               ref_req_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_valid_r <= '0;
    end else begin
      ref_valid_r <= {ref_valid_r[1:0], i_enq_valid && i_enq.mask[PORT_ID]};
    end
    ref_enq_r <= {ref_enq_r[1:0], i_enq};
  end

  always_comb begin
    case (ref_enq_r[2].cls)
      CLASS_RC: ref_qid = QID_RC0 + REG_QUEUE_W'(ref_enq_r[2].queue);
      CLASS_BE: ref_qid = QID_BE0 + REG_QUEUE_W'(ref_enq_r[2].queue);
      default:  ref_qid = QID_SYNC;
    endcase
  end

  assign ref_reg_enq   = ref_valid_r[2] && (ref_enq_r[2].cls != CLASS_TT);
  assign ref_tt_enq    = ref_valid_r[0] && (ref_enq_r[0].cls == CLASS_TT);
  assign ref_tt_index  = IS_HOST ? '0 : TT_INDEX_W'(ref_enq_r[0].vl);
  assign ref_limit     = (ref_enq_r[0].tt_limit == '0) ? TT_LIMIT_W'(1) : ref_enq_r[0].tt_limit;
  assign ref_refuse    = !IS_HOST && (ref_tt_count_r[ref_tt_index] >= QCOUNT_W'(ref_limit));
  assign ref_tt_pop    = egress_take && (i_tt_req.op == TT_POP);
  assign ref_req_index = IS_HOST ? '0 : TT_INDEX_W'(i_tt_req.vl);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_count_r <= '0;
      for (int v = 0; v < TT_QUEUES; v++) begin
        ref_tt_count_r[v] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_REG_QUEUES; q++) begin
        ref_count_r[q] <= ref_count_r[q]
                        + QCOUNT_W'(ref_reg_enq && (ref_qid == REG_QUEUE_W'(q)))
                        - QCOUNT_W'(i_deq_valid && (i_deq_qid == REG_QUEUE_W'(q)));
      end
      if (ref_tt_enq && !ref_refuse) begin
        ref_tt_count_r[ref_tt_index] <= ref_tt_count_r[ref_tt_index] + 1'b1;
      end else if (ref_tt_pop) begin
        ref_tt_count_r[ref_req_index] <= ref_tt_count_r[ref_req_index] - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tracked frames
  // --------------------------------------------------------------------------

  // One frame of a register-held queue and one of a TT queue are followed,
  // each with the number of frames ahead of it. In a proof the solver picks
  // them, and in simulation a random draw does.
  logic                                      track_pick;
  logic                                      rtrack_on_r;
  logic      [REG_QUEUE_W-1:0]               rtrack_qid_r;
  nk_qhead_t                                 rtrack_frame_r;
  logic      [   QCOUNT_W-1:0]               rtrack_ahead_r;
  logic                                      rtrack_deq;
  logic                                      ttrack_on_r;
  logic      [ TT_INDEX_W-1:0]               ttrack_index_r;
  nk_qhead_t                                 ttrack_frame_r;
  logic      [   QCOUNT_W-1:0]               ttrack_ahead_r;
  logic                                      ttrack_pop;
  logic      [            2:0]               expect_valid_r;
  logic      [            2:0][QCOUNT_W-1:0] expect_count_r;
  logic      [            2:0]               expect_head_r;
  nk_qhead_t [            2:0]               expect_frame_r;
  logic      [            2:0]               expect_refuse_r;
  logic      [   QCOUNT_W-1:0]               expect_count;
  logic                                      expect_head;

`ifdef FORMAL
  (* anyseq *) logic track_choice;
  assign track_pick = track_choice;
`else
  // A local LFSR rather than $urandom, so that the testbench's random
  // sequence is not disturbed
  logic [15:0] track_lfsr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_lfsr_r <= 16'hACE1;
    end else begin
      track_lfsr_r <= {track_lfsr_r[14:0], ^(track_lfsr_r & 16'hB400)};
    end
  end

  assign track_pick = (track_lfsr_r[3:0] == '0);
`endif

  assign rtrack_deq = rtrack_on_r && i_deq_valid && (i_deq_qid == rtrack_qid_r);
  assign ttrack_pop = ttrack_on_r && ref_tt_pop && (ref_req_index == ttrack_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rtrack_on_r <= 1'b0;
    end else if (!rtrack_on_r && ref_reg_enq && track_pick) begin
      rtrack_on_r    <= 1'b1;
      rtrack_qid_r   <= ref_qid;
      rtrack_frame_r <= '{head: ref_enq_r[2].head, len: ref_enq_r[2].len};
      rtrack_ahead_r <= ref_count_r[ref_qid]
                      - QCOUNT_W'(i_deq_valid && (i_deq_qid == ref_qid));
    end else if (rtrack_deq) begin
      rtrack_on_r    <= (rtrack_ahead_r != '0);
      rtrack_ahead_r <= rtrack_ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ttrack_on_r <= 1'b0;
    end else if (!ttrack_on_r && ref_tt_enq && !ref_refuse && track_pick) begin
      ttrack_on_r    <= 1'b1;
      ttrack_index_r <= ref_tt_index;
      ttrack_frame_r <= '{head: ref_enq_r[0].head, len: ref_enq_r[0].len};
      ttrack_ahead_r <= ref_tt_count_r[ref_tt_index];
    end else if (ttrack_pop) begin
      ttrack_on_r    <= (ttrack_ahead_r != '0);
      ttrack_ahead_r <= ttrack_ahead_r - 1'b1;
    end
  end

  // Expected TT response and refusal, three cycles after the table access
  assign expect_count = ref_tt_count_r[ref_req_index] - QCOUNT_W'(ref_tt_pop);
  assign expect_head  = ttrack_on_r && (ref_req_index == ttrack_index_r)
                      && (ttrack_ahead_r == QCOUNT_W'(ttrack_pop));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_valid_r  <= '0;
      expect_refuse_r <= '0;
    end else begin
      expect_valid_r  <= {expect_valid_r[1:0], egress_take};
      expect_refuse_r <= {expect_refuse_r[1:0], ref_tt_enq && ref_refuse};
    end
    expect_count_r <= {expect_count_r[1:0], expect_count};
    expect_head_r  <= {expect_head_r[1:0], expect_head && !(ttrack_pop && (ttrack_ahead_r == '0))};
    expect_frame_r <= {expect_frame_r[1:0], ttrack_frame_r};
  end

  // --------------------------------------------------------------------------
  // Order, loss and counts
  // --------------------------------------------------------------------------

  // The tracked frame is the head exactly when every frame queued before it
  // has left, so no frame is lost, duplicated or reordered
  a_reg_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(rtrack_deq && (rtrack_ahead_r == '0)) || (o_rq_head[rtrack_qid_r] == rtrack_frame_r))
  else $error("nk_queue: queue %0d dequeued out of order", rtrack_qid_r);

  a_reg_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !rtrack_on_r || (rtrack_ahead_r < ref_count_r[rtrack_qid_r]))
  else $error("nk_queue: tracked frame of queue %0d lost", rtrack_qid_r);

  a_tt_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(expect_valid_r[2] && expect_head_r[2]) || (o_tt_rsp.head == expect_frame_r[2]))
  else $error("nk_queue: TT queue head out of order");

  a_tt_pop_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(ttrack_pop && (ttrack_ahead_r == '0)) || (i_tt_req.head == ttrack_frame_r.head))
  else $error("nk_queue: TT pop of another frame than the tracked head");

  a_tt_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !ttrack_on_r || (ttrack_ahead_r < ref_tt_count_r[ttrack_index_r]))
  else $error("nk_queue: tracked TT frame lost");

  a_tt_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_tt_rsp_valid == expect_valid_r[2])
                   && (!o_tt_rsp_valid || (o_tt_rsp.count == expect_count_r[2])))
  else $error("nk_queue: TT response count %0d, expected %0d", o_tt_rsp.count, expect_count_r[2]);

  a_tt_refuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_refuse_valid == expect_refuse_r[2])
  else $error("nk_queue: TT refusal not as the limit gives");

  for (genvar q = 0; q < NUM_REG_QUEUES; q++) begin : g_count_assert
    a_count_reference :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (rq_count_r[q] == ref_count_r[q]) && (ref_count_r[q] <= QCOUNT_W'(NUM_CELLS)))
    else $error("nk_queue: queue %0d count %0d, expected %0d", q, rq_count_r[q], ref_count_r[q]);
  end

  for (genvar q = 0; q < NUM_REG_QUEUES; q++) begin : g_old_bound
    a_rq_old_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_old_r[q] <= rq_count_r[q])
    else $error("nk_queue: more old frames than frames in queue %0d", q);
  end

  a_deq_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_deq_valid || o_rq_ready[i_deq_qid])
  else $error("nk_queue: dequeue of a queue that is empty or waiting for its link");

  a_deq_qid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_deq_valid || (32'(i_deq_qid) < NUM_REG_QUEUES))
  else $error("nk_queue: dequeue of queue %0d", i_deq_qid);

  a_enq_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_enq_valid && i_enq.mask[PORT_ID]) || init_done_r)
  else $error("nk_queue: enqueue before the TT table sweep finished");

  a_enq_head_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_enq_valid && i_enq.mask[PORT_ID]) || (32'(i_enq.head) < NUM_CELLS))
  else $error("nk_queue: enqueue of cell %0d", i_enq.head);

  a_enq_vl_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_enq_valid && i_enq.mask[PORT_ID] && (i_enq.cls == CLASS_TT))
                   || (32'(i_enq.vl) < NUM_VLS))
  else $error("nk_queue: TT enqueue for VL %0d", i_enq.vl);

  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(s2_valid_r && (s2_op_r == OP_POP)) || (entry.count != '0))
  else $error("nk_queue: TT pop of an empty queue");

  a_pop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(s2_valid_r && (s2_op_r == OP_POP)) || (entry.head == s2_pop_head_r))
  else $error("nk_queue: TT pop names a frame that is not the head");

  a_host_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !tt_accept || (entry.count != '1))
  else $error("nk_queue: TT queue count wraps");

  a_tt_total_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(s2_valid_r && (s2_op_r == OP_POP)) || (tt_total_r != '0))
  else $error("nk_queue: TT frame total underflows");

  a_one_link_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(reg_link_we && tt_link_we))
  else $error("nk_queue: two next-frame writes in one cycle");

  a_one_link_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(deq_link_re && tt_link_re))
  else $error("nk_queue: two next-frame reads in one cycle");

  for (genvar q = 0; q < NUM_REG_QUEUES; q++) begin : g_rq_assert
    a_count_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !(deq_hit[q] && !enq_hit[q]) || (rq_count_r[q] != '0))
    else $error("nk_queue: queue %0d count underflows", q);

    a_count_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !(enq_hit[q] && !deq_hit[q]) || (rq_count_r[q] != QCOUNT_W'(NUM_CELLS)))
    else $error("nk_queue: queue %0d holds more frames than cells", q);
  end
`endif

endmodule
