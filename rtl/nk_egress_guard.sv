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
    input  nk_time_t                    i_now,
    input  logic                        i_step_valid,
    input  logic signed [TIME_NS_W-1:0] i_step_delta,
    input  logic                        i_step_pend,
    input  logic signed [TIME_NS_W-1:0] i_step_pend_ns,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        o_step_clear,
    input  logic                        i_synced,
    input  logic                        i_sched_running,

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
    output logic           o_take_near,

    // Register queue heads
    input  logic      [  NUM_REG_QUEUES-1:0] i_rq_nonempty,
    input  nk_qhead_t [  NUM_REG_QUEUES-1:0] i_rq_head,
    output logic      [  NUM_REG_QUEUES-1:0] o_rq_fit,
    output logic      [NUM_CLASS_QUEUES-1:0] o_be_known,
    output logic      [  NUM_REG_QUEUES-1:0] o_rq_drop,
    output logic      [NUM_CLASS_QUEUES-1:0] o_rc_first,
    output logic                             o_first_pass,
    output logic                             o_hold,

    // Choices and timed placements
    input logic                   i_deq_valid,
    input logic [REG_QUEUE_W-1:0] i_deq_qid,
    input logic                   i_deq_drop,
    input logic                   i_timed_valid,
    input logic [           31:0] i_timed_launch,
    input logic [           17:0] i_timed_wm,
    input logic                   i_next_valid,
    input logic [           31:0] i_next_launch,
    input logic                   i_launched_valid,
    input logic [           31:0] i_launched_end
);

  localparam int WM_W = 18;
  localparam int RES_DEPTH = 8;
  localparam int HOLD_CYCLES = 8;
  localparam int HOLD_W = 4;
  localparam int AGE_W = 2;

  typedef logic [WM_W-1:0] wm_t;

  // Only the sign of b - a is needed. Its high half is formed for both
  // borrows and picked by the borrow of the low half (carry select), because
  // the adders are ripple carry.
  function automatic logic later(input logic [31:0] a, input logic [31:0] b);
    // verilator lint_off UNUSEDSIGNAL
    logic [16:0] low;
    logic [15:0] high_plain;
    logic [15:0] high_borrow;
    // verilator lint_on UNUSEDSIGNAL
    low         = {1'b0, b[15:0]} - {1'b0, a[15:0]};
    high_plain  = b[31:16] - a[31:16];
    high_borrow = b[31:16] + ~a[31:16];
    return (low[16] && high_borrow[15]) || (!low[16] && high_plain[15]);
  endfunction

  // A slack of at least the margin, split at the margin width
  function automatic logic covers(input logic signed [31:0] slack, input wm_t wm);
    return !slack[31] && ((slack[30:WM_W] != '0) || (slack[WM_W-1:0] >= wm));
  endfunction

  // ==========================================================================
  // Time
  // ==========================================================================

  logic [31:0] now_r;
  logic [31:0] now_start_r;
  logic [31:0] now_lead_r;
  logic [31:0] now_lead_fix_r;
  logic [31:0] step_delta_r;

  logic step_r;
  logic step_fwd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r     <= 1'b0;
      step_fwd_r <= 1'b0;
    end else begin
      step_r     <= i_step_valid;
      step_fwd_r <= i_step_valid && !i_step_delta[TIME_NS_W-1];
    end
  end

  localparam int D_START_NS = GMII ? D_START_GMII_NS : D_START_XGMII_NS;

  // The fit bits reach the choice five cycles after the local time they
  // use, so the earliest start is counted from that much later, rounded up
  localparam int CHOICE_LAG_NS = 9;

  // A head waiting at a window end starts up to this much after the end, so
  // a head that needs more than the rest of the longest gap would wait for
  // good. The choice itself can take 16 cycles, rounded up to 32 ns.
  localparam int GAP_LOSS_NS = T_FIX_NS + D_START_NS + CHOICE_LAG_NS + 32;

  logic [31:0] max_gap_r;
  logic [31:0] usable_gap;
  wm_t         usable_gap_r;
  logic        gap_short_r;

  assign usable_gap = (max_gap_r > 32'(GAP_LOSS_NS)) ? max_gap_r - 32'(GAP_LOSS_NS) : '0;

  always_ff @(posedge i_clk) begin
    max_gap_r    <= i_max_gap;
    usable_gap_r <= usable_gap[WM_W-1:0];
    gap_short_r  <= (usable_gap[31:WM_W] == '0);
  end

  // Running state for the fit outputs
  logic running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= i_sched_running;
    end
  end

  always_ff @(posedge i_clk) begin
    now_r          <= i_now.ns[31:0];
    now_start_r    <= i_now.ns[31:0] + 32'(D_START_NS + CHOICE_LAG_NS);
    now_lead_r     <= i_now.ns[31:0] + 32'(L_TT_NS);
    now_lead_fix_r <= i_now.ns[31:0] + 32'(L_TT_NS + T_FIX_NS);
    step_delta_r   <= i_step_delta[31:0];
  end

  // ==========================================================================
  // Window take
  // ==========================================================================

  typedef struct packed {
    logic [31:0] start;
    logic [31:0] finish;
  } res_t;

  logic [31:0] win_start_r;
  logic [31:0] win_len_r;
  logic [31:0] win_end_r;
  logic [31:0] win_free_r;
  logic        take_due_r;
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
  logic        take;
  logic [ 3:0] res_count;
  logic [ 3:0] tt_count;
  logic        res_pop_r;
  logic        tt_pop_r;

  // Every term of the take but the stream valid is formed a cycle ahead in
  // flops, so that the take leaves on one gate. A head offered in two cycles
  // without a take is the same head, because the schedule changes it only
  // after a take or a flush and a flush also drops the valid. The job FIFO
  // room is judged a cycle early in a cycle in which o_take_near holds off
  // every other job push, so it can only have grown. The schedule has no
  // head in the first cycle without a running schedule, so a registered
  // running flag is enough. The output copies are kept apart from the copy
  // that loads the window FIFOs.
  //
  // A forward step drops the taken windows, which the schedule offers again.
  // A backward step keeps them, because they keep their starts in local time
  // and the schedule does not offer them again.
  logic        take_due_nxt;
  logic        passed_nxt;
  logic        take_nxt;

  (* keep *) logic take_r;
  (* keep *) logic take_out_r;
  (* keep *) logic tt_out_r;

  assign take_due_nxt = !later(win_start_r, now_lead_r);
  assign passed_nxt = later(now_r, win_start_r);

  assign take_nxt = i_win_valid && !take && (win_age_r != 2'd0) && take_due_nxt
                  && (flush || res_pop_r || (res_count < 4'(RES_DEPTH)))
                  && (flush || tt_pop_r || (tt_count < 4'(RES_DEPTH)))
                  && i_sched_running && !i_step_valid && i_job_room && o_take_near;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r     <= 1'b0;
      take_out_r <= 1'b0;
      tt_out_r   <= 1'b0;
    end else begin
      take_r     <= take_nxt;
      take_out_r <= take_nxt;
      tt_out_r   <= take_nxt && !i_win.sync && !passed_nxt;
    end
  end

  assign res_in = '{start: i_win.start[31:0], finish: win_free_r};
  assign flush = step_fwd_r || !i_sched_running;
  assign o_win_take = i_win_valid && take_out_r;
  assign o_tt_win_valid = i_win_valid && tt_out_r;
  assign take = i_win_valid && take_r;
  assign res_push = take;
  assign tt_push = take && !i_win.sync;

  // A take needs the head offered for two cycles and due, so this register
  // pair is set in every cycle that can take a window
  logic win_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_valid_r <= 1'b0;
    end else begin
      win_valid_r <= i_win_valid;
    end
  end

  assign o_take_near = take_due_r && win_valid_r;

  always_ff @(posedge i_clk) begin
    win_start_r <= i_win.start[31:0];
    win_len_r   <= i_win.len;
    win_end_r   <= win_start_r + win_len_r;
    win_free_r  <= win_start_r + win_len_r + 32'(T_FIX_NS);
    take_due_r  <= take_due_nxt;
  end

  // The registered checks follow a new stream head two cycles late, so a
  // head is taken only once it has been offered for two cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_age_r   <= '0;
      cycle_len_r <= 32'hFFFF_FFFF;
    end else begin
      if (take || !i_win_valid) begin
        win_age_r <= '0;
      end else if (win_age_r != 2'd2) begin
        win_age_r <= win_age_r + 1'b1;
      end
      if (take) begin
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
      .o_count   (res_count)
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
      .o_count   (tt_count)
  );

  // A started window leaves its FIFO a cycle after the compare, and the head
  // is not compared again in that cycle
  logic [31:0] res_finish_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      res_pop_r <= 1'b0;
      tt_pop_r  <= 1'b0;
    end else begin
      res_pop_r <= res_valid && !res_pop_r && !later(res_head.start, now_r);
      tt_pop_r  <= tt_valid && !tt_pop_r && !later(tt_head, now_r);
    end
  end

  always_ff @(posedge i_clk) begin
    res_finish_r <= res_head.finish;
  end

  assign res_pop = res_pop_r;
  assign tt_pop  = tt_pop_r;

  // ==========================================================================
  // Sync window in use
  // ==========================================================================

  logic        sync_open_r;
  logic [31:0] sync_start_r;
  logic [31:0] sync_win_end_r;

  // An open sync window ends at an instant that a step would move, so it is
  // given up at every step and sync frames wait for the next one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || step_r || !i_sched_running) begin
      sync_open_r <= 1'b0;
    end else if (take && i_win.sync) begin
      sync_open_r <= 1'b1;
    end else if (sync_open_r && !later(sync_win_end_r, now_r)) begin
      sync_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && i_win.sync) begin
      sync_start_r   <= i_win.start[31:0];
      sync_win_end_r <= win_end_r;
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
  logic        snap_res_valid_r;
  logic [31:0] snap_res_start_r;
  logic        snap_win_valid_r;
  logic [31:0] snap_win_start_r;
  logic        snap_timed_valid_r;
  logic [31:0] snap_timed_r;

  // The next instant is found from one registered snapshot of the window
  // FIFO, the stream head and the staged frames, so it follows them a cycle
  // late and never shows a later instant than they did
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_res_valid_r   <= 1'b0;
      snap_win_valid_r   <= 1'b0;
      snap_timed_valid_r <= 1'b0;
    end else begin
      snap_res_valid_r   <= res_valid;
      snap_win_valid_r   <= i_win_valid;
      snap_timed_valid_r <= i_next_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    snap_res_start_r <= res_head.start;
    snap_win_start_r <= i_win.start[31:0];
    snap_timed_r     <= i_next_launch;
  end

  assign win_next_valid = snap_res_valid_r || snap_win_valid_r;
  assign win_next = snap_res_valid_r ? snap_res_start_r : snap_win_start_r;

  // Staged timed frames outside windows also end the gap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r    <= 1'b0;
      next_tt_valid_r <= 1'b0;
    end else begin
      next_valid_r    <= i_sched_running && (win_next_valid || snap_timed_valid_r);
      next_tt_valid_r <= i_sched_running && (tt_valid || i_win_valid);
    end
  end

  // A sync window at the stream head stands in for the TT window behind it
  always_ff @(posedge i_clk) begin
    if (snap_timed_valid_r && (!win_next_valid || later(win_next, snap_timed_r))) begin
      next_r <= snap_timed_r;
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

  // A choice is registered with the start of its cycle, and its margin is
  // added a cycle later, away from the pins. Like the candidate, the register
  // keeps its choice through the cycle after a step, and moves its start.
  logic                      deq_in_r;
  logic [   REG_QUEUE_W-1:0] deq_qid_r;
  logic [              31:0] deq_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_in_r <= 1'b0;
    end else if (!step_r) begin
      deq_in_r <= i_deq_valid && !i_deq_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r) begin
      deq_base_r <= deq_base_r + step_delta_r;
    end else begin
      deq_qid_r  <= i_deq_qid;
      deq_base_r <= (i_deq_qid == QID_SYNC) ? now_lead_fix_r : start_r;
    end
  end

  assign deq_event = deq_in_r;
  assign deq_sync  = (deq_qid_r == QID_SYNC);
  assign deq_wm    = wm_r[deq_qid_r];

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
    timed_wm_a_r     <= i_timed_wm;
  end

  logic frames_past_r;
  logic untimed_past_r;
  logic res_past_r;

  // Three-way latest of F and both candidates, with the compares side by side
  logic deq_after_frames;
  logic timed_after_frames;
  logic timed_after_deq;

  assign deq_after_frames   = later(deq_cand_r, free_frames_r);
  assign timed_after_frames = later(timed_cand_r, free_frames_r);
  assign timed_after_deq    = later(timed_cand_r, deq_cand_r);

  always_comb begin
    if (timed_pend_r && timed_after_frames && (!deq_pend_r || timed_after_deq)) begin
      frames_max = timed_cand_r;
    end else if (deq_pend_r && deq_after_frames) begin
      frames_max = deq_cand_r;
    end else begin
      frames_max = free_frames_r;
    end
    untimed_max = free_untimed_r;
    if (deq_untimed_r && later(deq_cand_r, free_untimed_r)) begin
      untimed_max = deq_cand_r;
    end
  end

  // Window starts and timed launches reach F a cycle after the event
  logic        launched_r;
  logic [31:0] launched_end_r;
  logic        res_over_launched;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launched_r <= 1'b0;
    end else begin
      launched_r <= i_launched_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    launched_end_r <= i_launched_end;
  end

  assign res_over_launched = res_pop_r && later(res_finish_r, launched_end_r);

  // A window that opens in the cycle of a backward step leaves its FIFO
  // then, and its end is moved with the step and taken into F a cycle later
  logic        pop_step_r;
  logic [31:0] pop_step_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_step_r <= 1'b0;
    end else begin
      pop_step_r <= step_r && res_pop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pop_step_end_r <= res_finish_r + step_delta_r;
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
      free_frames_r  <= frames_past_r ? now_r : frames_max;
      free_untimed_r <= untimed_past_r ? now_r : untimed_max;
      if (launched_r && later(launched_end_r, free_res_r) && !res_over_launched) begin
        free_res_r <= launched_end_r;
      end else if (res_pop_r && later(res_finish_r, free_res_r)) begin
        free_res_r <= res_finish_r;
      end else if (pop_step_r && later(pop_step_end_r, free_res_r)) begin
        free_res_r <= pop_step_end_r;
      end else if (res_past_r) begin
        free_res_r <= now_r;
      end
      deq_cand_r   <= deq_base_r + 32'(deq_wm);
      timed_cand_r <= timed_launch_a_r + 32'(timed_wm_a_r);
    end
  end

  // Instants are kept modulo 2^32 ns, so one left in the past would look
  // ahead again after 2^31 ns. Each is moved up to now once it has passed
  // and no candidate has changed it in the cycle before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_past_r  <= 1'b0;
      untimed_past_r <= 1'b0;
      res_past_r     <= 1'b0;
    end else begin
      frames_past_r  <= !step_r && !deq_pend_r && !timed_pend_r && !deq_event && !timed_a_r
                      && !later(
          free_frames_r, now_r
      );
      untimed_past_r <= !step_r && !deq_untimed_r && !deq_event && !later(free_untimed_r, now_r);
      res_past_r <= !step_r && !launched_r && !res_pop_r && !pop_step_r && !i_launched_valid
                  && !later(free_res_r, now_r);
    end
  end

  // Untimed start S and the slack to the next window
  logic               constrained_r;
  logic signed [31:0] slack_r;
  logic               reserved_r;

  always_ff @(posedge i_clk) begin
    free_all_r  <= later(free_res_r, free_untimed_r) ? free_res_r : free_untimed_r;
    free_sync_r <= later(free_res_r, free_frames_r) ? free_res_r : free_frames_r;
    start_r     <= later(free_all_r, now_start_r) ? free_all_r : now_start_r;
    slack_r     <= $signed(next_r - start_r);
    reserved_r  <= later(free_res_r, now_r) || res_pop_r || pop_step_r || launched_r;
  end

  // Forward step waiting
  logic               pend_wait;
  logic               pend_block;
  logic signed [31:0] slack_step;

  nk_egress_step u_step (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_step_pend   (i_step_pend),
      .i_step_pend_ns(i_step_pend_ns),
      .i_running     (i_sched_running),
      .i_now         (now_r),
      .i_free        (free_frames_r),
      .i_next_valid  (next_valid_r),
      .i_next        (next_r),
      .i_slack       (slack_r),
      .o_wait        (pend_wait),
      .o_block       (pend_block),
      .o_slack       (slack_step),
      .o_clear       (o_step_clear)
  );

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
  logic [NUM_REG_QUEUES-1:0]                 nonempty_prev_r;
  logic [NUM_REG_QUEUES-1:0][     AGE_W-1:0] age_r;
  logic [NUM_REG_QUEUES-1:0]                 settled;

  // The margin of a head is ready four cycles after it appears, as it
  // settles. The first cycle of a frame in an empty queue counts as a head
  // change, because the head register of an empty queue keeps the cell and
  // length of its last frame (or of no frame after reset). A new frame in
  // the same cell would otherwise settle a cycle before its own margin and
  // pass on the margin of that stale length.
  for (genvar q = 0; q < NUM_REG_QUEUES; q++) begin : g_head
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        age_r[q]           <= '0;
        nonempty_prev_r[q] <= 1'b0;
      end else begin
        nonempty_prev_r[q] <= i_rq_nonempty[q];
        if (!i_rq_nonempty[q] || !nonempty_prev_r[q]
            || (i_rq_head[q].head != head_prev_r[q])) begin
          age_r[q] <= '0;
        end else if (age_r[q] != '1) begin
          age_r[q] <= age_r[q] + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      head_prev_r[q] <= i_rq_head[q].head;
    end

    nk_egress_margin #(
        .GMII(GMII),
        .WM_W(WM_W)
    ) u_margin (
        .i_clk(i_clk),
        .i_len(i_rq_head[q].len),
        .o_wm (wm_r[q])
    );

    assign settled[q] = (age_r[q] == '1);
  end

  // A head that has just changed waits for its own margin. Its age is
  // cleared a cycle after the change, and the choice hold of eight cycles
  // after each dequeue covers that cycle.
  logic [NUM_REG_QUEUES-1:0] current;

  assign current = settled;

  // ==========================================================================
  // Fit and drop
  // ==========================================================================

  logic [NUM_REG_QUEUES-1:0] fit_nxt;
  logic [NUM_REG_QUEUES-1:0] fit_r;
  logic [NUM_REG_QUEUES-1:0] drop_r;
  logic                      sync_fit;
  logic [              31:0] sync_end_r;
  logic                      sync_settled_r;
  logic                      frames_late;
  logic                      sync_late;
  logic                      synced_ok;
  logic                      unsynced_ok;

  // The end of a sync frame launched L_TT from now is summed from the lead
  // time of the cycle before, plus 2 ns for the cycle, so it is never early.
  // Its head is judged a cycle after it settles.
  always_ff @(posedge i_clk) begin
    sync_end_r <= now_lead_r + 32'(wm_r[QID_SYNC]) + 32'd2;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_settled_r <= 1'b0;
    end else begin
      sync_settled_r <= current[QID_SYNC];
    end
  end

  // A sync frame is launched L_TT from now, once the wire is free then. The
  // compares are made for both sync states and picked last, because the
  // state comes late from nk_sync.
  assign frames_late = later(free_frames_r, now_lead_fix_r);
  assign sync_late = later(free_sync_r, now_lead_fix_r);
  assign synced_ok = sync_open_r && !later(sync_start_r, now_lead_r)
                   && !later(sync_end_r, sync_win_end_r);
  assign unsynced_ok = !next_tt_valid_r || !later(sync_end_r, next_tt_r);

  always_comb begin
    if (i_synced) begin
      sync_fit = !frames_late && (!i_sched_running || synced_ok);
    end else begin
      sync_fit = !sync_late && (!i_sched_running || unsynced_ok);
    end
    sync_fit = sync_fit && sync_settled_r && current[QID_SYNC];
  end

  // While a forward step waits, a head must also leave room for it
  always_comb begin
    for (int q = 0; q < NUM_REG_QUEUES; q++) begin
      if (pend_block) begin
        fit_nxt[q] = 1'b0;
      end else if (pend_wait) begin
        fit_nxt[q] = !reserved_r && constrained_r && settled[q] && covers(slack_step, wm_r[q]);
      end else begin
        fit_nxt[q] = !reserved_r && (!constrained_r || (settled[q] && covers(slack_r, wm_r[q])));
      end
    end
    fit_nxt[QID_SYNC] = sync_fit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_r  <= '1;
      drop_r <= '0;
    end else begin
      fit_r <= fit_nxt;
      for (int q = 0; q < NUM_REG_QUEUES; q++) begin
        drop_r[q] <= i_sched_running && settled[q] && i_rq_nonempty[q] && gap_short_r
                   && (wm_r[q] > usable_gap_r);
      end
      drop_r[QID_SYNC] <= 1'b0;
    end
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
  // window again and the fit bits have followed it for five cycles, because
  // during the catch-up no window is offered and every head would pass
  logic       after_step_r;
  logic [2:0] known_count_r;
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
      end else if (known_count_r == 3'd4) begin
        after_step_r <= 1'b0;
      end else begin
        known_count_r <= known_count_r + 1'b1;
      end
    end
  end

  assign step_hold  = step_r || after_step_r;

  // Without a running schedule every head passes at once
  assign o_rq_fit   = running_r ? (step_hold ? '0 : (fit_r & current)) : '1;
  assign o_be_known = running_r ? (known_r & current[QID_BE0+:NUM_CLASS_QUEUES]) : '1;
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

  assign o_hold = (hold_r != '0);

  // ==========================================================================
  // RC heads passed over for a whole cycle
  // ==========================================================================

  logic [NUM_CLASS_QUEUES-1:0]       skip_on_r;
  logic [NUM_CLASS_QUEUES-1:0][31:0] skip_start_r;
  logic [NUM_CLASS_QUEUES-1:0][31:0] skip_age_r;
  logic [NUM_CLASS_QUEUES-1:0]       first_r;
  logic                              first_pass_r;

  // A head that passes the guard band while another head holds first place
  // has its cycle counted again from its next skip. Otherwise a short head
  // that lost the long gap to the held head would also come first there.
  logic [NUM_CLASS_QUEUES-1:0] held;

  for (genvar q = 0; q < NUM_CLASS_QUEUES; q++) begin : g_rc_skip
    localparam int QID = int'(QID_RC0) + q;

    assign held[q] = skip_on_r[q] && !first_r[q] && (first_r != '0) && settled[QID]
                     && fit_r[QID];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_sched_running) begin
        skip_on_r[q] <= 1'b0;
        first_r[q]   <= 1'b0;
      end else if ((i_deq_valid && (i_deq_qid == REG_QUEUE_W'(QID))) || held[q]) begin
        skip_on_r[q] <= 1'b0;
        first_r[q]   <= 1'b0;
      end else begin
        if (!skip_on_r[q] && i_rq_nonempty[QID] && settled[QID] && !fit_r[QID]) begin
          skip_on_r[q] <= 1'b1;
        end
        first_r[q] <= skip_on_r[q] && ($signed(skip_age_r[q]) >= $signed(cycle_len_r));
      end
    end

    // The age is cleared with the count, so a skip that starts again at
    // once does not see the age of the last one for a cycle
    always_ff @(posedge i_clk) begin
      if (!skip_on_r[q]) begin
        skip_start_r[q] <= now_r;
        skip_age_r[q]   <= '0;
      end else begin
        skip_age_r[q] <= now_r - skip_start_r[q];
      end
    end
  end

  assign o_rc_first = first_r;

  // Whether a held head passes, formed beside its fit bit so that the class
  // order reads it from a flop. Every head is judged from the same slack in
  // the same cycle, so the other heads never see a gap before the held one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_sched_running) begin
      first_pass_r <= 1'b0;
    end else begin
      first_pass_r <= (first_r & i_rq_nonempty[QID_RC0+:NUM_CLASS_QUEUES]
                       & fit_nxt[QID_RC0+:NUM_CLASS_QUEUES]) != '0;
    end
  end

  assign o_first_pass = first_pass_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_take_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_take |-> i_win_valid)
  else $error("nk_egress_guard: window taken with none offered");

  a_win_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_win_valid && !take |=> !i_win_valid || $stable(i_win))
  else $error("nk_egress_guard: stream head changed without a take");

  a_res_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !res_push || res_room)
  else $error("nk_egress_guard: reservation FIFO overflow");

  a_tt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !tt_push || tt_room)
  else $error("nk_egress_guard: TT window FIFO overflow");

  a_first_pass_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_sched_running && $past(i_sched_running) |->
                   first_pass_r == (($past(
                       first_r & i_rq_nonempty[QID_RC0+:NUM_CLASS_QUEUES]
                   ) & fit_r[QID_RC0+:NUM_CLASS_QUEUES]) != '0))
  else $error("nk_egress_guard: held head pass flag out of step with its fit bit");

  a_hold_after_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_deq_valid && i_sched_running |=> o_hold)
  else $error("nk_egress_guard: no hold after a choice");
`endif

endmodule
