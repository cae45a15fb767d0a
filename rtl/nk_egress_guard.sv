// ============================================================================
// nk_egress_guard.sv : window take, wire_ns-free instant and guard band
// ============================================================================

module nk_egress_guard
  import nk_pkg::*;
  import nk_queue_pkg::*;
#(
    parameter bit GMII     = 1'b0,
    parameter int T_FIX_NS = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Differences of local time are taken modulo 2^32 ns
    input nk_time_t                    i_now,
    input logic                        i_step_valid,
    input logic signed [TIME_NS_W-1:0] i_step_delta,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        i_synced,
    input logic                        i_sched_running,
    input logic                        i_link_up,

    // Window stream
    input  logic           i_win_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  nk_win_t        i_win,
    // verilator lint_on UNUSEDSIGNAL
    output logic           o_win_take,
    input  logic           i_win_known,
    input  logic    [31:0] i_max_gap,
    input  logic           i_job_room,
    output logic           o_tt_win_valid,

    // Register queue heads
    input  logic      [  NUM_REG_QUEUES-1:0] i_rq_nonempty,
    input  nk_qhead_t [  NUM_REG_QUEUES-1:0] i_rq_head,
    output logic      [  NUM_REG_QUEUES-1:0] o_rq_fit,
    output logic      [NUM_CLASS_QUEUES-1:0] o_be_known,
    output logic      [  NUM_REG_QUEUES-1:0] o_rq_drop,
    output logic      [NUM_CLASS_QUEUES-1:0] o_rc_first,
    output logic                             o_hold,

    // Choices and timed placements
    input logic                   i_deq_valid,
    input logic [REG_QUEUE_W-1:0] i_deq_qid,
    input logic                   i_deq_drop,
    input logic                   i_timed_valid,
    input logic [           31:0] i_timed_launch,
    input logic [      LEN_W-1:0] i_timed_len,
    input logic                   i_next_valid,
    input logic [           31:0] i_next_launch,
    input logic                   i_launched_valid,
    input logic [           31:0] i_launched_end
);

  localparam int WM_W = 18;
  localparam int GAP_BYTES = GMII ? 12 : 15;
  localparam int OVERHEAD_BYTES = FCS_BYTES + 8 + GAP_BYTES;
  localparam int RES_DEPTH = 8;
  localparam int HOLD_CYCLES = 8;
  localparam int HOLD_W = 4;
  localparam int AGE_W = 2;

  typedef logic [WM_W-1:0] wm_t;

  // Whole ns of wire_ns time plus the rate margin, rounded up. On XGMII
  // ceil(0.8 b) is b - floor(b / 5), and the reciprocal is exact below 2^16.
  function automatic wm_t wire_margin(input logic [LEN_W-1:0] len);
    logic [15:0] bytes;
    logic [33:0] product;
    wm_t         wire_ns;
    bytes = 16'(len) + 16'(OVERHEAD_BYTES);
    if (GMII) begin
      wire_ns = WM_W'(bytes) << 3;
    end else begin
      product = 34'(bytes) * 34'h0CCCD;
      wire_ns = WM_W'(bytes) - WM_W'(product >> 18);
    end
    return wire_ns + (wire_ns >> 10);
  endfunction

  function automatic logic later(input logic [31:0] a, input logic [31:0] b);
    return $signed(a - b) > 0;
  endfunction

  // ==========================================================================
  // Time
  // ==========================================================================

  logic [31:0] now_r;
  logic [31:0] now_start_r;
  logic [31:0] now_lead_r;
  logic        step_r;
  logic [31:0] step_delta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= 1'b0;
    end else begin
      step_r <= i_step_valid;
    end
  end

  // The fit bits reach the choice five cycles after the local time they
  // use, so the earliest start is counted from that much later, rounded up
  localparam int CHOICE_LAG_NS = 9;

  // A head waiting at a window end starts up to this much after the end, so
  // a head that needs more than the rest of the longest gap would wait for
  // good. The choice itself can take 16 cycles, rounded up to 32 ns.
  localparam int GAP_LOSS_NS = T_FIX_NS + D_START_NS + CHOICE_LAG_NS + 32;

  logic [31:0] usable_gap_r;

  always_ff @(posedge i_clk) begin
    usable_gap_r <= (i_max_gap > 32'(GAP_LOSS_NS)) ? i_max_gap - 32'(GAP_LOSS_NS) : '0;
  end

  always_ff @(posedge i_clk) begin
    now_r        <= i_now.ns[31:0];
    now_start_r  <= i_now.ns[31:0] + 32'(D_START_NS + CHOICE_LAG_NS);
    now_lead_r   <= i_now.ns[31:0] + 32'(L_TT_NS);
    step_delta_r <= i_step_delta[31:0];
  end

  // ==========================================================================
  // Window take
  // ==========================================================================

  typedef struct packed {
    logic [31:0] start;
    logic [31:0] finish;
  } res_t;

  logic [31:0] take_at_r;
  logic [31:0] win_end_r;
  logic [31:0] win_free_r;
  logic        take_due_r;
  logic        passed_r;
  logic [ 1:0] win_age_r;
  logic        res_room;
  logic        tt_room;
  logic        res_valid;
  res_t        res_head;
  logic        res_pop;
  logic        tt_valid;
  logic [31:0] tt_head;
  logic        tt_pop;
  logic        flush;
  logic        res_push;
  logic        tt_push;
  logic [31:0] cycle_len_r;
  res_t        res_in;

  assign res_in = '{start: i_win.start[31:0], finish: win_free_r};
  assign flush = step_r || !i_sched_running;
  assign o_win_take = i_win_valid && take_due_r && (win_age_r == 2'd2) && res_room && tt_room
                    && i_job_room && !flush;
  assign res_push = o_win_take;
  assign tt_push = o_win_take && !i_win.sync;
  assign o_tt_win_valid = o_win_take && !i_win.sync && !passed_r;

  always_ff @(posedge i_clk) begin
    take_at_r  <= i_win.start[31:0] - 32'(L_TT_NS);
    win_end_r  <= i_win.start[31:0] + i_win.len;
    win_free_r <= i_win.start[31:0] + i_win.len + 32'(T_FIX_NS);
    take_due_r <= !later(take_at_r, now_r);
    passed_r   <= later(now_r, i_win.start[31:0]);
  end

  // The registered checks follow a new stream head two cycles late, so a
  // head is taken only once it has been offered for two cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_age_r   <= '0;
      cycle_len_r <= 32'hFFFF_FFFF;
    end else begin
      if (o_win_take || !i_win_valid) begin
        win_age_r <= '0;
      end else if (win_age_r != 2'd2) begin
        win_age_r <= win_age_r + 1'b1;
      end
      if (o_win_take) begin
        cycle_len_r <= i_win.cycle_len;
      end
    end
  end

  // Taken windows that have not started
  nk_fifo #(
      .WIDTH($bits(res_t)),
      .DEPTH(RES_DEPTH)
  ) u_res_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n && !flush),
      .i_wr_valid(res_push),
      .i_wr_data (res_in),
      .o_wr_ready(res_room),
      .o_rd_valid(res_valid),
      .o_rd_data (res_head),
      .i_rd_ready(res_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Taken TT windows that have not started, for sync frames
  nk_fifo #(
      .WIDTH(32),
      .DEPTH(RES_DEPTH)
  ) u_tt_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n && !flush),
      .i_wr_valid(tt_push),
      .i_wr_data (i_win.start[31:0]),
      .o_wr_ready(tt_room),
      .o_rd_valid(tt_valid),
      .o_rd_data (tt_head),
      .i_rd_ready(tt_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign res_pop = res_valid && !later(res_head.start, now_r);
  assign tt_pop  = tt_valid && !later(tt_head, now_r);

  // ==========================================================================
  // Sync window in use
  // ==========================================================================

  logic        sync_open_r;
  logic [31:0] sync_start_r;
  logic [31:0] sync_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      sync_open_r <= 1'b0;
    end else if (o_win_take && i_win.sync) begin
      sync_open_r <= 1'b1;
    end else if (sync_open_r && !later(sync_end_r, now_r)) begin
      sync_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_win_take && i_win.sync) begin
      sync_start_r <= i_win.start[31:0];
      sync_end_r   <= win_end_r;
    end
  end

  // ==========================================================================
  // Next window
  // ==========================================================================

  logic        next_valid_r;
  logic [31:0] next_r;
  logic        next_tt_valid_r;
  logic [31:0] next_tt_r;

  logic        win_next_valid;
  logic [31:0] win_next;

  assign win_next_valid = res_valid || i_win_valid;
  assign win_next = res_valid ? res_head.start : i_win.start[31:0];

  // Staged timed frames outside windows also end the gap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r    <= 1'b0;
      next_tt_valid_r <= 1'b0;
    end else begin
      next_valid_r    <= i_sched_running && (win_next_valid || i_next_valid);
      next_tt_valid_r <= i_sched_running && (tt_valid || i_win_valid);
    end
  end

  // A sync window at the stream head stands in for the TT window behind it
  always_ff @(posedge i_clk) begin
    if (i_next_valid && (!win_next_valid || later(win_next, i_next_launch))) begin
      next_r <= i_next_launch;
    end else begin
      next_r <= win_next;
    end
    next_tt_r <= tt_valid ? tt_head : i_win.start[31:0];
  end

  // ==========================================================================
  // Wire-free instant
  // ==========================================================================

  // Frames only, untimed frames only, and the ends of started windows and
  // launched timed frames. A staged timed frame holds untimed ones off by its
  // launch instant as T_next, and moves their F only when it is launched.
  logic [              31:0] free_frames_r;
  logic [              31:0] free_untimed_r;
  logic [              31:0] free_res_r;
  logic                      deq_pend_r;
  logic                      deq_untimed_r;
  logic [              31:0] deq_cand_r;
  logic                      timed_pend_r;
  logic [              31:0] timed_cand_r;
  logic                      timed_a_r;
  logic [              31:0] timed_launch_a_r;
  wm_t                       timed_wm_a_r;
  logic [              31:0] start_r;
  logic [              31:0] free_all_r;
  logic [              31:0] free_sync_r;
  wm_t                       deq_wm;
  logic                      deq_event;
  logic                      deq_sync;
  logic [              31:0] frames_max;
  logic [              31:0] untimed_max;

  wm_t  [NUM_REG_QUEUES-1:0] wm_r;

  assign deq_event = i_deq_valid && !i_deq_drop;
  assign deq_sync  = (i_deq_qid == QID_SYNC);
  assign deq_wm    = wm_r[i_deq_qid];

  // Candidates wait a cycle in registers so that each update is one compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timed_a_r <= 1'b0;
    end else begin
      timed_a_r <= i_timed_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    timed_launch_a_r <= i_timed_launch + 32'(T_FIX_NS);
    timed_wm_a_r     <= wire_margin(i_timed_len);
  end

  always_comb begin
    frames_max = free_frames_r;
    if (deq_pend_r && later(deq_cand_r, frames_max)) begin
      frames_max = deq_cand_r;
    end
    if (timed_pend_r && later(timed_cand_r, frames_max)) begin
      frames_max = timed_cand_r;
    end
    untimed_max = free_untimed_r;
    if (deq_untimed_r && later(deq_cand_r, untimed_max)) begin
      untimed_max = deq_cand_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_pend_r    <= 1'b0;
      deq_untimed_r <= 1'b0;
      timed_pend_r  <= 1'b0;
    end else if (step_r) begin
      deq_pend_r    <= deq_pend_r;
      deq_untimed_r <= deq_untimed_r;
      timed_pend_r  <= timed_pend_r;
    end else begin
      deq_pend_r    <= deq_event;
      deq_untimed_r <= deq_event && !deq_sync;
      timed_pend_r  <= timed_a_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_frames_r  <= '0;
      free_untimed_r <= '0;
      free_res_r     <= '0;
    end else if (step_r) begin
      free_frames_r  <= free_frames_r + step_delta_r;
      free_untimed_r <= free_untimed_r + step_delta_r;
      free_res_r    <= free_res_r + step_delta_r;
      deq_cand_r    <= deq_cand_r + step_delta_r;
      timed_cand_r  <= timed_cand_r + step_delta_r;
    end else begin
      free_frames_r  <= frames_max;
      free_untimed_r <= untimed_max;
      if (i_launched_valid && later(
              i_launched_end, free_res_r
          ) && !(res_pop && later(
              res_head.finish, i_launched_end
          ))) begin
        free_res_r <= i_launched_end;
      end else if (res_pop && later(res_head.finish, free_res_r)) begin
        free_res_r <= res_head.finish;
      end
      deq_cand_r   <= (deq_sync ? (now_lead_r + 32'(T_FIX_NS)) : start_r) + 32'(deq_wm);
      timed_cand_r <= timed_launch_a_r + 32'(timed_wm_a_r);
    end
  end

  // Untimed start S and the slack to the next window
  logic               constrained_r;
  logic signed [31:0] slack_r;
  logic               reserved_r;

  always_ff @(posedge i_clk) begin
    free_all_r  <= later(free_res_r, free_untimed_r) ? free_res_r : free_untimed_r;
    free_sync_r <= later(free_res_r, free_frames_r) ? free_res_r : free_frames_r;
    start_r    <= later(free_all_r, now_start_r) ? free_all_r : now_start_r;
    slack_r    <= $signed(next_r - start_r);
    reserved_r <= later(free_res_r, now_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      constrained_r <= 1'b0;
    end else begin
      constrained_r <= next_valid_r;
    end
  end

  // ==========================================================================
  // Queue heads
  // ==========================================================================

  logic [NUM_REG_QUEUES-1:0][CELL_IDX_W-1:0] head_prev_r;
  logic [NUM_REG_QUEUES-1:0][     AGE_W-1:0] age_r;
  logic [NUM_REG_QUEUES-1:0][     LEN_W-1:0] len_r;
  logic [NUM_REG_QUEUES-1:0]                 settled;

  // The margin of a head is ready three cycles after it appears. An empty
  // queue keeps its age at zero, because a frame that reuses the head cell of
  // the last one would otherwise inherit its settled margin.
  for (genvar q = 0; q < NUM_REG_QUEUES; q++) begin : g_head
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        age_r[q] <= '0;
      end else if (!i_rq_nonempty[q] || (i_rq_head[q].head != head_prev_r[q])) begin
        age_r[q] <= '0;
      end else if (age_r[q] != '1) begin
        age_r[q] <= age_r[q] + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      head_prev_r[q] <= i_rq_head[q].head;
      len_r[q]       <= i_rq_head[q].len;
      wm_r[q]        <= wire_margin(len_r[q]);
    end

    assign settled[q] = (age_r[q] == '1);
  end

  // ==========================================================================
  // Fit and drop
  // ==========================================================================

  logic [NUM_REG_QUEUES-1:0] fit_r;
  logic [NUM_REG_QUEUES-1:0] drop_r;
  logic                      sync_fit;
  logic [              31:0] sync_end;
  logic [              31:0] sync_free;
  logic [              31:0] sync_launch_fix;

  assign sync_launch_fix = now_lead_r + 32'(T_FIX_NS);
  assign sync_end = now_lead_r + 32'(wm_r[QID_SYNC]);
  assign sync_free = i_synced ? free_frames_r : free_sync_r;

  // A sync frame is launched L_TT from now, once the wire_ns is free then
  always_comb begin
    sync_fit = settled[QID_SYNC] && !later(sync_free, sync_launch_fix);
    if (i_sched_running) begin
      if (i_synced) begin
        sync_fit = sync_fit && sync_open_r && !later(sync_start_r, now_lead_r) &&
            !later(sync_end, sync_end_r);
      end else if (next_tt_valid_r) begin
        sync_fit = sync_fit && !later(sync_end, next_tt_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_r  <= '1;
      drop_r <= '0;
    end else begin
      for (int q = 0; q < NUM_REG_QUEUES; q++) begin
        fit_r[q] <= !reserved_r && (!constrained_r || (settled[q] && (slack_r >= $signed(
            {14'd0, wm_r[q]}
        ))));
        drop_r[q] <= i_sched_running && settled[q]
                   && i_rq_nonempty[q] && (32'(wm_r[q]) > usable_gap_r);
      end
      fit_r[QID_SYNC]  <= sync_fit;
      drop_r[QID_SYNC] <= 1'b0;
    end
  end

  // A head that has just changed waits for its own margin
  logic [NUM_REG_QUEUES-1:0] current;

  for (genvar q = 0; q < NUM_REG_QUEUES; q++) begin : g_current
    assign current[q] = settled[q] && (i_rq_head[q].head == head_prev_r[q]);
  end

  // The fit bit of a head is valid a cycle after its margin settles
  logic [NUM_CLASS_QUEUES-1:0] known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else begin
      known_r <= current[QID_BE0+:NUM_CLASS_QUEUES];
    end
  end

  // After a step no head passes until the window stream shows the next
  // window again and the fit bits have followed it for four cycles, because
  // during the catch-up no window is offered and every head would pass
  logic       after_step_r;
  logic [1:0] known_count_r;
  logic       step_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_sched_running) begin
      after_step_r  <= 1'b0;
      known_count_r <= '0;
    end else if (step_r) begin
      after_step_r  <= 1'b1;
      known_count_r <= '0;
    end else if (after_step_r) begin
      if (!i_win_known) begin
        known_count_r <= '0;
      end else if (known_count_r == '1) begin
        after_step_r <= 1'b0;
      end else begin
        known_count_r <= known_count_r + 1'b1;
      end
    end
  end

  assign step_hold  = i_step_valid || step_r || after_step_r;

  // Without a running schedule every head passes at once
  assign o_rq_fit   = i_sched_running ? (step_hold ? '0 : (fit_r & current)) : '1;
  assign o_be_known = i_sched_running ? (known_r & current[QID_BE0+:NUM_CLASS_QUEUES]) : '1;
  assign o_rq_drop  = drop_r & current;

  // ==========================================================================
  // Choice hold
  // ==========================================================================

  // After a choice the new wire_ns-free instant takes a few cycles to reach
  // the fit bits, and no other head is chosen meanwhile
  logic [HOLD_W-1:0] hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else if ((i_deq_valid || i_timed_valid) && i_sched_running) begin
      hold_r <= HOLD_W'(HOLD_CYCLES);
    end else if (hold_r != '0) begin
      hold_r <= hold_r - 1'b1;
    end
  end

  assign o_hold = (hold_r != '0) && i_link_up;

  // ==========================================================================
  // RC heads passed over for a whole cycle
  // ==========================================================================

  logic [NUM_CLASS_QUEUES-1:0]       skip_on_r;
  logic [NUM_CLASS_QUEUES-1:0][31:0] skip_start_r;
  logic [NUM_CLASS_QUEUES-1:0]       first_r;

  for (genvar q = 0; q < NUM_CLASS_QUEUES; q++) begin : g_rc_skip
    localparam int QID = int'(QID_RC0) + q;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_sched_running) begin
        skip_on_r[q] <= 1'b0;
        first_r[q]   <= 1'b0;
      end else if (i_deq_valid && (i_deq_qid == REG_QUEUE_W'(QID))) begin
        skip_on_r[q] <= 1'b0;
        first_r[q]   <= 1'b0;
      end else begin
        if (!skip_on_r[q] && i_rq_nonempty[QID] && settled[QID] && !fit_r[QID]) begin
          skip_on_r[q] <= 1'b1;
        end
        first_r[q] <= skip_on_r[q] && ($signed(now_r - skip_start_r[q]) >= $signed(cycle_len_r));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!skip_on_r[q]) begin
        skip_start_r[q] <= now_r;
      end
    end
  end

  assign o_rc_first = first_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_take_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_take |-> i_win_valid)
  else $error("nk_egress_guard: window taken with none offered");

  a_res_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !res_push || res_room)
  else $error("nk_egress_guard: reservation FIFO overflow");

  a_hold_after_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_deq_valid && i_sched_running && i_link_up |=> o_hold)
  else $error("nk_egress_guard: no hold after a choice");
`endif

endmodule
