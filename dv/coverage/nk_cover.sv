// ============================================================================
// nk_cover.sv : cover points of the verification plan
// ============================================================================

// Each module watches the ports of one RTL module and is bound to every
// instance of it; a build without that module ignores the bind. The file is
// read ahead of the RTL packages, so package types and constants are named
// only in the bind connections, which are resolved in the bound module.

// ============================================================================
// Schedule
// ============================================================================

module nk_cover_sched #(
    parameter type TIME_T = logic
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  swap,
    input logic  window_taken,
    input TIME_T window_start,
    input TIME_T cycle_start
);

  // Windows are taken ahead of time, so the window that opens the new cycle
  // can be taken before the swap. The last few are kept to be compared.
  localparam int HISTORY = 8;

  TIME_T history_r[HISTORY];
  logic  first_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int h = 0; h < HISTORY; h++) history_r[h] <= '0;
    end else if (window_taken) begin
      history_r[0] <= window_start;
      for (int h = 1; h < HISTORY; h++) history_r[h] <= history_r[h-1];
    end
  end

  always_comb begin
    first_window = window_taken && window_start == cycle_start;
    for (int h = 0; h < HISTORY; h++) begin
      if (history_r[h] == cycle_start) first_window = 1'b1;
    end
  end

  // Swap taking effect
  c_swap : cover property (@(posedge i_clk) disable iff (!i_rst_n) swap);

  // Window in the first nanosecond of the cycle that a swap starts
  c_swap_offset_zero : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    swap ##[1:64] first_window);

endmodule

bind nk_sched_port nk_cover_sched #(
    .TIME_T(type(o_win.start))
) u_cover_sched (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .swap        (o_swap),
    .window_taken(o_win_valid && i_win_take),
    .window_start(o_win.start),
    .cycle_start (o_cyc.cur_start)
);

// ============================================================================
// Time base
// ============================================================================

module nk_cover_time (
    input logic i_clk,
    input logic i_rst_n,
    input logic step_request,
    input logic slew_request,
    input logic i_step_hold,
    input logic o_step_valid
);

  // Step held while a timed frame is staged
  c_step_held : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    step_request && i_step_hold);

  // Slew started while a timed frame is staged
  c_slew_staged : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    slew_request && i_step_hold);

  // Step applied
  c_step : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_step_valid);

endmodule

bind nk_time nk_cover_time u_cover_time (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .step_request(i_cmd.step_valid),
    .slew_request(i_cmd.offset_valid),
    .i_step_hold (i_step_hold),
    .o_step_valid(o_step_valid)
);

// ============================================================================
// Guard band
// ============================================================================

module nk_cover_guard #(
    parameter int  QUEUES = 1,
    parameter type HEAD_T = logic
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     o_hold,
    input logic      [QUEUES-1:0]   i_rq_nonempty,
    input HEAD_T     [QUEUES-1:0]   i_rq_head,
    input logic      [QUEUES-1:0]   o_rq_drop
);

  localparam int LONG_BYTES = 9000;

  logic long_head;

  always_comb begin
    long_head = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      if (i_rq_nonempty[q] && int'(i_rq_head[q].len) >= LONG_BYTES) long_head = 1'b1;
    end
  end

  // Head held back by a coming window
  c_hold : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_hold && |i_rq_nonempty);

  // Jumbo frame waiting in front of a window
  c_hold_long : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_hold && long_head);

  // Head longer than the longest gap dropped
  c_drop : cover property (@(posedge i_clk) disable iff (!i_rst_n) |o_rq_drop);

endmodule

bind nk_egress_guard nk_cover_guard #(
    .QUEUES($bits(i_rq_nonempty)),
    .HEAD_T(type(i_rq_head[0]))
) u_cover_guard (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_hold       (o_hold),
    .i_rq_nonempty(i_rq_nonempty),
    .i_rq_head    (i_rq_head),
    .o_rq_drop    (o_rq_drop)
);

// ============================================================================
// Egress
// ============================================================================

module nk_cover_egress (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_step_pend,
    input logic o_staged,
    input logic o_tx_valid,
    input logic tx_eof,
    input logic i_tx_ready
);

  logic in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else if (o_tx_valid && i_tx_ready) begin
      in_frame_r <= !tx_eof;
    end
  end

  // Link lost in the middle of a frame
  c_link_down_in_frame : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    in_frame_r && $fell(i_link_up));

  // Link lost with a timed frame staged
  c_link_down_staged : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_staged && $fell(i_link_up));

  // A step is never applied while any port has a timed frame staged, so the
  // port sees it pending behind its staged frame
  c_step_staged : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_staged && i_step_pend);

endmodule

bind nk_egress nk_cover_egress u_cover_egress (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_link_up   (i_link_up),
    .i_step_pend (i_step_pend),
    .o_staged    (o_staged),
    .o_tx_valid  (o_tx_valid),
    .tx_eof      (o_tx_word.eof),
    .i_tx_ready  (i_tx_ready)
);

// ============================================================================
// Ingress
// ============================================================================

module nk_cover_ingress #(
    parameter int  PORTS      = 1,
    parameter type EVENT_T    = logic,
    parameter int  WINDOW_BIT = 0,
    parameter int  POLICE_BIT = 0
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input EVENT_T [PORTS-1:0]  o_cnt_ev
);

  logic window_drop;
  logic police_drop;

  always_comb begin
    window_drop = 1'b0;
    police_drop = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      window_drop |= o_cnt_ev[p][WINDOW_BIT];
      police_drop |= o_cnt_ev[p][POLICE_BIT];
    end
  end

  // TT frame outside its acceptance window
  c_window_drop : cover property (@(posedge i_clk) disable iff (!i_rst_n) window_drop);

  // RC frame policed
  c_police_drop : cover property (@(posedge i_clk) disable iff (!i_rst_n) police_drop);

endmodule

bind nk_ingress nk_cover_ingress #(
    .PORTS     ($size(o_cnt_ev)),
    .EVENT_T   (type(o_cnt_ev[0])),
    .WINDOW_BIT(int'(CNT_DROP_WINDOW)),
    .POLICE_BIT(int'(CNT_DROP_POLICE))
) u_cover_ingress (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .o_cnt_ev(o_cnt_ev)
);

// ============================================================================
// Queues
// ============================================================================

module nk_cover_queue #(
    parameter int QUEUES = 1
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_enq_valid,
    input logic              i_deq_valid,
    input logic              o_refuse_valid,
    input logic [QUEUES-1:0] o_rq_nonempty
);

  // Enqueue and dequeue in one cycle on a busy port
  c_enq_deq : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_valid && i_deq_valid);

  // TT frame refused by its queue limit
  c_refuse : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_refuse_valid);

  // Every regular queue of the port holding a frame
  c_all_nonempty : cover property (@(posedge i_clk) disable iff (!i_rst_n) &o_rq_nonempty);

endmodule

bind nk_queue nk_cover_queue #(
    .QUEUES($bits(o_rq_nonempty))
) u_cover_queue (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_enq_valid   (i_enq_valid),
    .i_deq_valid   (i_deq_valid),
    .o_refuse_valid(o_refuse_valid),
    .o_rq_nonempty (o_rq_nonempty)
);

// ============================================================================
// Buffer
// ============================================================================

module nk_cover_refcnt #(
    parameter int PORTS = 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [PORTS-1:0] i_rel_valid,
    input logic [PORTS-1:0] o_rel_ready
);

  logic [PORTS-1:0] taken;

  assign taken = i_rel_valid & o_rel_ready;

  // Releases from several ports waiting at once
  c_release_contention : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(i_rel_valid) >= 2);

  // Releases taken in adjacent cycles
  c_release_adjacent : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |taken ##1 |taken);

endmodule

bind nk_buf_refcnt nk_cover_refcnt #(
    .PORTS($bits(i_rel_valid))
) u_cover_refcnt (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_rel_valid(i_rel_valid),
    .o_rel_ready(o_rel_ready)
);

module nk_cover_ecc (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_ecc_corrected,
    input logic o_ecc_double
);

  // Single error corrected and double error found on a read
  c_ecc_corrected : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ecc_corrected);
  c_ecc_double : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ecc_double);

endmodule

bind nk_buf_read nk_cover_ecc u_cover_ecc (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_ecc_corrected(o_ecc_corrected),
    .o_ecc_double   (o_ecc_double)
);

// ============================================================================
// Synchronization
// ============================================================================

module nk_cover_sync (
    input logic i_clk,
    input logic i_rst_n,
    input logic integrate,
    input logic coldstart,
    input logic tentative,
    input logic synced,
    input logic o_reintegration,
    input logic i_step_valid
);

  // Each protocol state
  c_integrate : cover property (@(posedge i_clk) disable iff (!i_rst_n) integrate);
  c_coldstart : cover property (@(posedge i_clk) disable iff (!i_rst_n) coldstart);
  c_tentative : cover property (@(posedge i_clk) disable iff (!i_rst_n) tentative);
  c_sync : cover property (@(posedge i_clk) disable iff (!i_rst_n) synced);

  // Loss of synchronization
  c_reintegration : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_reintegration);

  // Clique resolved by a step while synchronized
  c_step_in_sync : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    synced && i_step_valid);

endmodule

bind nk_sync_fsm nk_cover_sync u_cover_sync (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .integrate      (o_state == ST_INTEGRATE),
    .coldstart      (o_state == ST_COLDSTART),
    .tentative      (o_state == ST_TENTATIVE),
    .synced         (o_state == ST_SYNC),
    .o_reintegration(o_reintegration),
    .i_step_valid   (i_step_valid)
);

// ============================================================================
// Host port
// ============================================================================

module nk_cover_host (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       o_axi_arvalid,
    input logic       i_axi_arready,
    input logic       i_axi_rvalid,
    input logic       o_axi_rready,
    input logic       i_axi_rlast,
    input logic       read_error,
    input logic       i_axi_bvalid,
    input logic       write_error
);

  localparam int MAX_READS = 8;

  logic [4:0] reads_r;
  logic       read_issue;
  logic       read_done;

  assign read_issue = o_axi_arvalid && i_axi_arready;
  assign read_done  = i_axi_rvalid && o_axi_rready && i_axi_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
    end else begin
      reads_r <= reads_r + 5'(read_issue) - 5'(read_done);
    end
  end

  // Every read ID in flight
  c_reads_full : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(reads_r) == MAX_READS);

  // Error responses
  c_read_error : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid && read_error);
  c_write_error : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_bvalid && write_error);

endmodule

bind nk_hostport nk_cover_host u_cover_host (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_axi_arvalid(o_axi_arvalid),
    .i_axi_arready(i_axi_arready),
    .i_axi_rvalid (i_axi_rvalid),
    .o_axi_rready (o_axi_rready),
    .i_axi_rlast  (i_axi_rlast),
    .read_error   (i_axi_rresp[1]),
    .i_axi_bvalid (i_axi_bvalid),
    .write_error  (i_axi_bresp[1])
);

// ============================================================================
// Host receive rings
// ============================================================================

module nk_cover_host_rx (
    input logic i_clk,
    input logic i_rst_n,
    input logic head_wait
);

  // A frame start held for its ring head or its descriptor
  c_head_wait : cover property (@(posedge i_clk) disable iff (!i_rst_n) head_wait);

endmodule

bind nk_host_rx nk_cover_host_rx u_cover_host_rx (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .head_wait(in_valid_r && head_wait)
);
