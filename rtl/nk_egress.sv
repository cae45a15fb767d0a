// ============================================================================
// nk_egress.sv : per-port frame choice, fetch, release and drain
// ============================================================================

module nk_egress
  import nk_pkg::*;
  import nk_queue_pkg::*;
#(
    parameter int PORT_ID      = 0,
    parameter bit GMII         = 1'b0,
    parameter int NUM_VLS      = DEFAULT_NUM_VLS,
    parameter bit EN_RESIDENCE = 1'b1
) (
    input logic     i_clk,
    input logic     i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only this port's settings are read, and the host port keeps no time
    input nk_cfg_t  i_cfg,
    input nk_time_t i_now,
    // verilator lint_on UNUSEDSIGNAL
    input logic     i_link_up,
    input logic     i_tt_active,

    // Schedule, time corrections and generated sync frames
    input  nk_time_t                           i_now_mono,
    input  logic                               i_step_valid,
    input  logic signed   [     TIME_NS_W-1:0] i_step_delta,
    input  logic                               i_step_pend,
    input  logic signed   [     TIME_NS_W-1:0] i_step_pend_ns,
    output logic                               o_step_clear,
    input  logic                               i_synced,
    input  logic                               i_sched_running,
    input  logic                               i_win_valid,
    input  nk_win_t                            i_win,
    input  logic                               i_win_known,
    input  logic          [              31:0] i_max_gap,
    input  logic                               i_gen_valid,
    input  nk_sync_gen_t                       i_gen,
    input  logic          [NUM_HOST_RINGS-1:0] i_ring_ok,
    output logic                               o_win_take,
    output logic                               o_gen_ready,
    output logic                               o_staged,
    output nk_host_meta_t                      o_tx_meta,

    input  logic       [NUM_REG_QUEUES-1:0] i_rq_nonempty,
    input  logic       [NUM_REG_QUEUES-1:0] i_rq_ready,
    input  nk_qhead_t  [NUM_REG_QUEUES-1:0] i_rq_head,
    input  logic       [NUM_REG_QUEUES-1:0] i_rq_old,
    output logic                            o_rq_open,
    output logic                            o_tt_open,
    output logic                            o_deq_valid,
    output logic       [   REG_QUEUE_W-1:0] o_deq_qid,
    output logic                            o_tt_req_valid,
    output nk_tt_req_t                      o_tt_req,
    input  logic                            i_tt_req_ready,
    input  logic                            i_tt_rsp_valid,
    input  nk_tt_rsp_t                      i_tt_rsp,
    input  logic                            i_tt_nonempty,
    input  logic                            i_refuse_valid,
    input  nk_refuse_t                      i_refuse,

    output logic        o_rd_req_valid,
    output nk_rd_req_t  o_rd_req,
    input  logic        i_rd_req_ready,
    input  logic        i_rd_rsp_valid,
    input  nk_rd_rsp_t  i_rd_rsp,
    output logic        o_rel_valid,
    output nk_release_t o_rel,
    input  logic        i_rel_ready,

    output logic     o_tx_valid,
    output nk_word_t o_tx_word,
    input  logic     i_tx_ready,
    output logic     o_ttx_valid,
    output nk_word_t o_ttx_word,
    input  logic     i_ttx_ready,
    output logic     o_ttx_launch,

    output nk_cnt_ev_t o_cnt_ev,
    output logic       o_fault_valid,
    output nk_fault_t  o_fault
);

  localparam bit IS_HOST = (PORT_ID == HOST_PORT);
  localparam int TT_QUEUES = IS_HOST ? 1 : NUM_VLS;
  localparam int REFUSE_DEPTH = 16;
  localparam int OWNER_DEPTH = 8;

  // First word on the pins after the launch instant, measured
  localparam int T_FIX_PS = GMII ? 43500 : 36400;
  localparam int T_FIX_NS = (T_FIX_PS + 999) / 1000;

  logic link_up_r;
  logic tt_active_r;
  logic tt_open;
  logic tt_open_r;
  logic tt_full;
  logic [2:0] tt_age_r;
  logic tt_settled;

  // Link and dispatch state as the commit sees them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r   <= 1'b0;
      tt_active_r <= 1'b0;
      tt_open_r   <= 1'b0;
      tt_age_r    <= '0;
    end else begin
      link_up_r   <= i_link_up;
      tt_active_r <= i_tt_active;
      tt_open_r   <= tt_open;
      if (!tt_open) begin
        tt_age_r <= '0;
      end else if (!tt_settled) begin
        tt_age_r <= tt_age_r + 1'b1;
      end
    end
  end

  // The queues open with the link, and the TT queues also with dispatch,
  // unless the TT queue walk must finish first
  assign tt_open = link_up_r && (IS_HOST || tt_active_r) && (tt_open_r || !tt_full);
  assign o_rq_open = link_up_r;
  assign o_tt_open = tt_open;

  // TT answers of the first cycles after an opening may still be reckoned
  // in the opening before, so they are taken as old
  assign tt_settled = tt_open && (tt_age_r == 3'd4);

  // ==========================================================================
  // Guard band and window take
  // ==========================================================================

  logic [  NUM_REG_QUEUES-1:0] rq_fit;
  logic [NUM_CLASS_QUEUES-1:0] be_known;
  logic [  NUM_REG_QUEUES-1:0] rq_drop;
  logic [NUM_CLASS_QUEUES-1:0] rc_first;
  logic                        first_pass;
  logic                        fit_block;
  logic                        hold;
  logic                        tt_win_valid;
  logic                        take_near;
  logic                        job_room;
  logic                        placed_valid;
  logic [                31:0] placed_launch;
  logic [                17:0] placed_wm;
  logic                        next_valid;
  logic [                31:0] next_launch;
  logic                        launched_valid;
  logic [                31:0] launched_end;
  logic                        pick_drop;

  if (IS_HOST) begin : g_no_guard
    assign rq_fit       = '1;
    assign be_known     = '1;
    assign rq_drop      = '0;
    assign rc_first     = '0;
    assign first_pass   = 1'b0;
    assign fit_block    = 1'b0;
    assign hold         = 1'b0;
    assign tt_win_valid = 1'b0;
    assign take_near    = 1'b0;
    assign o_win_take   = 1'b0;
    assign o_step_clear = 1'b1;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_sched;
    assign unused_sched = ^{i_step_valid, i_step_delta, i_step_pend, i_step_pend_ns, i_synced,
                            i_sched_running, i_win_valid, i_win, i_win_known, i_max_gap, job_room,
                            placed_valid, placed_launch, placed_wm, pick_drop, next_valid, next_launch,
                            launched_valid, launched_end};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_guard
    logic hold_choice;

    // No head fits in the cycle of the step strobe either. The strobe comes
    // late, so the choice applies it at the pick registers.
    assign fit_block = i_step_valid && i_sched_running;

    // The choice hold is not applied while the port drains
    assign hold = hold_choice && link_up_r;

    nk_egress_guard #(
        .GMII    (GMII),
        .T_FIX_NS(T_FIX_NS)
    ) u_guard (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_now           (i_now),
        .i_step_valid    (i_step_valid),
        .i_step_delta    (i_step_delta),
        .i_step_pend     (i_step_pend),
        .i_step_pend_ns  (i_step_pend_ns),
        .o_step_clear    (o_step_clear),
        .i_synced        (i_synced),
        .i_sched_running (i_sched_running),
        .i_win_valid     (i_win_valid),
        .i_win           (i_win),
        .o_win_take      (o_win_take),
        .i_win_known     (i_win_known),
        .i_max_gap       (i_max_gap),
        .i_job_room      (job_room),
        .o_tt_win_valid  (tt_win_valid),
        .o_take_near     (take_near),
        .i_rq_nonempty   (i_rq_nonempty),
        .i_rq_head       (i_rq_head),
        .o_rq_fit        (rq_fit),
        .o_be_known      (be_known),
        .o_rq_drop       (rq_drop),
        .o_rc_first      (rc_first),
        .o_first_pass    (first_pass),
        .o_hold          (hold_choice),
        .i_deq_valid     (o_deq_valid),
        .i_deq_qid       (o_deq_qid),
        .i_deq_drop      (pick_drop),
        .i_timed_valid   (placed_valid),
        .i_timed_launch  (placed_launch),
        .i_timed_wm      (placed_wm),
        .i_next_valid    (next_valid),
        .i_next_launch   (next_launch),
        .i_launched_valid(launched_valid),
        .i_launched_end  (launched_end)
    );
  end

  // ==========================================================================
  // Frame choice
  // ==========================================================================

  logic            pick_valid;
  nk_qhead_t       pick;
  logic            pick_drain;
  logic            pick_guard;
  logic            pick_ready;
  logic            pick_sync;
  logic            pick_ring;
  logic            pick_release;
  logic            sync_ready;
  logic            fetch_pick_ready;
  logic            rel_take_pick;
  logic            fetch_pick_valid;
  logic            fetch_idle;
  nk_qhead_t       fetch_pick;
  logic            tt_fetch_take;
  logic            tt_out_valid;
  logic            tt_out_for_host;
  logic            tt_out_for_ring;
  nk_qhead_t       tt_out;
  logic            tt_out_send;
  logic            tt_out_drain;
  logic      [1:0] pick_ring_index;

  nk_egress_select #(
      .TIMED_SYNC(!IS_HOST)
  ) u_select (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_drain      (!link_up_r),
      .i_be_strict  (i_cfg.port[PORT_ID].be_strict),
      .i_be_quantum (i_cfg.port[PORT_ID].be_quantum),
      .i_rq_fit     (rq_fit),
      .i_be_known   (be_known),
      .i_rq_drop    (rq_drop),
      .i_rc_first   (rc_first),
      .i_first_pass (first_pass),
      .i_fit_block  (fit_block),
      .i_hold       (hold),
      .i_untimed_ok (fetch_idle),
      .i_rq_nonempty(i_rq_nonempty),
      .i_rq_ready   (i_rq_ready),
      .i_rq_head    (i_rq_head),
      .i_rq_old     (i_rq_old),
      .o_deq_valid  (o_deq_valid),
      .o_deq_qid    (o_deq_qid),
      .o_pick_valid (pick_valid),
      .o_pick       (pick),
      .o_pick_drain (pick_drain),
      .o_pick_guard (pick_guard),
      .i_pick_ready (pick_ready)
  );

  // Receive ring of a host frame: TT and sync 0, RC 1, BE 2
  always_comb begin
    if (o_deq_qid == QID_SYNC) begin
      pick_ring_index = 2'd0;
    end else if (o_deq_qid >= QID_BE0) begin
      pick_ring_index = 2'd2;
    end else begin
      pick_ring_index = 2'd1;
    end
  end

  // Sync frames of a network port leave on the timed stream
  assign pick_sync        = !IS_HOST && pick_valid && !pick_drain && (o_deq_qid == QID_SYNC);
  assign pick_ring        = IS_HOST && pick_valid && !pick_drain && !i_ring_ok[pick_ring_index];
  assign pick_release     = pick_drain || pick_ring;
  assign pick_drop        = pick_drain;

  // A host TT frame goes ahead of the selected frame
  assign fetch_pick_valid = tt_out_send || (pick_valid && !pick_release && !pick_sync);
  assign fetch_pick       = tt_out_send ? tt_out : pick;
  assign tt_fetch_take    = tt_out_send && fetch_pick_ready;
  always_comb begin
    if (pick_release) begin
      pick_ready = rel_take_pick;
    end else if (pick_sync) begin
      pick_ready = sync_ready;
    end else begin
      pick_ready = fetch_pick_ready && !tt_out_send;
    end
  end

  // ==========================================================================
  // Untimed fetch
  // ==========================================================================

  logic                           fetch_rel_valid;
  logic          [CELL_IDX_W-1:0] fetch_rel_head;
  logic                           fetch_rel_drain;
  logic                           rel_take_fetch;
  logic                           ecc_abort;
  logic                           abort_eof;
  logic                           u_rd_valid;
  nk_rd_req_t                     u_rd_req;
  logic                           u_rd_ready;
  logic                           u_rsp_valid;
  nk_host_meta_t                  tx_meta;

  nk_egress_fetch #(
      .WITH_META(IS_HOST)
  ) u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_up     (i_link_up),
      // verilator lint_off PINCONNECTEMPTY
      .o_abort       (),
      // verilator lint_on PINCONNECTEMPTY
      .o_idle        (fetch_idle),
      .i_pick_valid  (fetch_pick_valid),
      .i_pick        (fetch_pick),
      .o_pick_ready  (fetch_pick_ready),
      .o_rd_req_valid(u_rd_valid),
      .o_rd_req      (u_rd_req),
      .i_rd_req_ready(u_rd_ready),
      .i_rd_rsp_valid(u_rsp_valid),
      .i_rd_rsp      (i_rd_rsp),
      .o_rel_valid   (fetch_rel_valid),
      .o_rel_head    (fetch_rel_head),
      .o_rel_drain   (fetch_rel_drain),
      .i_rel_ready   (rel_take_fetch),
      .o_tx_valid    (o_tx_valid),
      .o_tx_word     (o_tx_word),
      .o_tx_meta     (tx_meta),
      .i_tx_ready    (i_tx_ready),
      .o_ecc_abort   (ecc_abort),
      .o_abort_eof   (abort_eof)
  );

  assign o_tx_meta = IS_HOST ? tx_meta : '0;

  // ==========================================================================
  // Timed frames
  // ==========================================================================

  logic                        tt_busy;
  logic                        st_tt_req_valid;
  logic                        tt_req_ready;
  nk_tt_req_t                  st_tt_req;
  logic                        t_tt_req_ready;
  logic                        t_rd_valid;
  nk_rd_req_t                  t_rd_req;
  logic                        t_rd_ready;
  logic                        t_rel_valid;
  logic       [CELL_IDX_W-1:0] t_rel_head;
  logic                        t_rel_drain;
  logic                        t_rel_long;
  logic                        t_rel_ready;
  logic                        rel_take_timed;
  logic                        t_ecc_abort;
  logic                        t_abort_eof;
  logic                        t_stale;
  logic       [      VL_W-1:0] t_stale_vl;
  logic                        sweep_idle;
  logic                        owner_timed;

  if (IS_HOST) begin : g_no_timed
    assign job_room        = 1'b0;
    assign o_gen_ready     = 1'b0;
    assign sync_ready      = 1'b0;
    assign tt_busy         = 1'b0;
    assign st_tt_req_valid = 1'b0;
    assign st_tt_req       = '0;
    assign t_rd_valid      = 1'b0;
    assign t_rd_req        = '0;
    assign t_rel_valid     = 1'b0;
    assign t_rel_head      = '0;
    assign t_rel_drain     = 1'b0;
    assign t_rel_long      = 1'b0;
    assign o_ttx_valid     = 1'b0;
    assign o_ttx_word      = '0;
    assign o_ttx_launch    = 1'b0;
    assign o_staged        = 1'b0;
    assign placed_valid    = 1'b0;
    assign placed_launch   = '0;
    assign placed_wm       = '0;
    assign next_valid      = 1'b0;
    assign next_launch     = '0;
    assign launched_valid  = 1'b0;
    assign launched_end    = '0;
    assign t_ecc_abort     = 1'b0;
    assign t_abort_eof     = 1'b0;
    assign t_stale         = 1'b0;
    assign t_stale_vl      = '0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_timed;
    assign unused_timed = ^{i_now_mono, i_gen_valid, i_gen, i_ttx_ready, t_rd_ready, t_rel_ready,
                            t_tt_req_ready, tt_win_valid, take_near, sweep_idle};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_timed
    nk_egress_tt #(
        .PORT_ID     (PORT_ID),
        .GMII        (GMII),
        .EN_RESIDENCE(EN_RESIDENCE),
        .T_FIX_PS    (T_FIX_PS),
        .T_FIX_NS    (T_FIX_NS)
    ) u_tt (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_cfg           (i_cfg),
        .i_now           (i_now),
        .i_now_mono      (i_now_mono),
        .i_step_valid    (i_step_valid),
        .i_step_back     (i_step_delta[TIME_NS_W-1]),
        .i_link_up       (i_link_up),
        .i_tt_active     (i_tt_active),
        .i_tt_settled    (tt_settled),
        .i_win_valid     (tt_win_valid),
        .i_take_near     (take_near),
        .i_win           (i_win),
        .o_job_room      (job_room),
        .i_gen_valid     (i_gen_valid),
        .i_gen           (i_gen),
        .o_gen_ready     (o_gen_ready),
        .i_sync_valid    (pick_sync),
        .i_sync          (pick),
        .o_sync_ready    (sync_ready),
        .i_sweep_idle    (sweep_idle),
        .o_busy          (tt_busy),
        .o_tt_req_valid  (st_tt_req_valid),
        .o_tt_req        (st_tt_req),
        .i_tt_req_ready  (t_tt_req_ready),
        .i_tt_rsp_valid  (i_tt_rsp_valid),
        .i_tt_rsp        (i_tt_rsp),
        .o_rd_req_valid  (t_rd_valid),
        .o_rd_req        (t_rd_req),
        .i_rd_req_ready  (t_rd_ready),
        .i_rd_rsp_valid  (i_rd_rsp_valid),
        .i_rd_rsp_timed  (owner_timed),
        .i_rd_rsp        (i_rd_rsp),
        .o_rel_valid     (t_rel_valid),
        .o_rel_head      (t_rel_head),
        .o_rel_drain     (t_rel_drain),
        .o_rel_long      (t_rel_long),
        .i_rel_ready     (t_rel_ready),
        .o_ttx_valid     (o_ttx_valid),
        .o_ttx_word      (o_ttx_word),
        .i_ttx_ready     (i_ttx_ready),
        .o_ttx_launch    (o_ttx_launch),
        .o_staged        (o_staged),
        .o_placed_valid  (placed_valid),
        .o_placed_launch (placed_launch),
        .o_placed_wm     (placed_wm),
        .o_next_valid    (next_valid),
        .o_next_launch   (next_launch),
        .o_launched_valid(launched_valid),
        .o_launched_end  (launched_end),
        .o_ecc_abort     (t_ecc_abort),
        .o_abort_eof     (t_abort_eof),
        .o_stale         (t_stale),
        .o_stale_vl      (t_stale_vl)
    );
  end

  // ==========================================================================
  // Buffer read port
  // ==========================================================================

  // A request stays on the port until it is granted. Responses return in
  // grant order, so the owner of each is queued at its grant.
  logic       lock_r;
  logic       lock_timed_r;
  logic       sel_timed;
  logic       grant;
  logic       owner_valid;
  logic       owner_room;
  logic       owner_pop;

  logic       tq_rd_valid;
  nk_rd_req_t tq_rd_req;
  logic       tq_rd_pop;

  // Timed requests wait in a register pair, so that no path runs from the
  // timed path through the port choice and back
  nk_fifo #(
      .WIDTH($bits(nk_rd_req_t)),
      .DEPTH(2)
  ) u_timed_rd_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(t_rd_valid),
      .i_wr_data (t_rd_req),
      .o_wr_ready(t_rd_ready),
      .o_rd_valid(tq_rd_valid),
      .o_rd_data (tq_rd_req),
      .i_rd_ready(tq_rd_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign sel_timed = lock_r ? lock_timed_r : tq_rd_valid;
  assign o_rd_req_valid = sel_timed ? tq_rd_valid : u_rd_valid;
  assign o_rd_req = sel_timed ? tq_rd_req : u_rd_req;
  assign grant = o_rd_req_valid && i_rd_req_ready;
  assign tq_rd_pop = i_rd_req_ready && sel_timed;
  assign u_rd_ready = i_rd_req_ready && !sel_timed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r       <= 1'b0;
      lock_timed_r <= 1'b0;
    end else begin
      lock_r       <= o_rd_req_valid && !i_rd_req_ready;
      lock_timed_r <= sel_timed;
    end
  end

  nk_fifo #(
      .WIDTH(1),
      .DEPTH(OWNER_DEPTH)
  ) u_owner_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(grant),
      .i_wr_data (sel_timed),
      .o_wr_ready(owner_room),
      .o_rd_valid(owner_valid),
      .o_rd_data (owner_timed),
      .i_rd_ready(owner_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // The timed path selects its own responses by the owner bit
  assign owner_pop   = i_rd_rsp_valid && i_rd_rsp.word_idx;
  assign u_rsp_valid = i_rd_rsp_valid && !owner_timed;

  // ==========================================================================
  // TT queue sweep
  // ==========================================================================

  logic       tt_take;
  logic       rel_take_tt;
  logic       sweep_req_valid;
  nk_tt_req_t sweep_req;

  assign tt_take      = rel_take_tt || tt_fetch_take;
  assign tt_out_send  = tt_out_valid && tt_out_for_host;
  assign tt_out_drain = tt_out_valid && !tt_out_for_host;

  nk_egress_sweep #(
      .IS_HOST  (IS_HOST),
      .TT_QUEUES(TT_QUEUES)
  ) u_sweep (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_open       (tt_open),
      .i_settled    (tt_settled),
      .o_full       (tt_full),
      .i_tt_nonempty(i_tt_nonempty),
      .i_busy       (tt_busy),
      .i_ring_ok    (i_ring_ok[0]),
      .o_req_valid  (sweep_req_valid),
      .o_req        (sweep_req),
      .i_req_ready  (tt_req_ready),
      .i_rsp_valid  (i_tt_rsp_valid),
      .i_rsp        (i_tt_rsp),
      .o_idle       (sweep_idle),
      .o_out_valid  (tt_out_valid),
      .o_out        (tt_out),
      .o_out_send   (tt_out_for_host),
      .o_out_ring   (tt_out_for_ring),
      .i_out_take   (tt_take)
  );

  // Timed TT requests wait in a register pair, as the timed reads do. The
  // sweep starts only while the timed path is idle, so the two never share
  // the request port.
  logic       tq_tt_valid;
  nk_tt_req_t tq_tt_req;

  nk_fifo #(
      .WIDTH($bits(nk_tt_req_t)),
      .DEPTH(2)
  ) u_timed_tt_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(st_tt_req_valid),
      .i_wr_data (st_tt_req),
      .o_wr_ready(t_tt_req_ready),
      .o_rd_valid(tq_tt_valid),
      .o_rd_data (tq_tt_req),
      .i_rd_ready(tt_req_ready && sweep_idle),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // The queue takes no TT request in a cycle of a register dequeue
  assign tt_req_ready   = i_tt_req_ready && !o_deq_valid;
  assign o_tt_req_valid = sweep_idle ? tq_tt_valid : sweep_req_valid;
  assign o_tt_req       = sweep_idle ? tq_tt_req : sweep_req;

  // ==========================================================================
  // Release merge
  // ==========================================================================

  logic                  refuse_valid;
  logic [CELL_IDX_W-1:0] refuse_head;
  logic                  refuse_room;
  logic                  rel_take_refuse;
  logic                  rel_load;
  logic                  rel_drain;
  logic                  rel_guard;
  logic                  rel_ring;
  logic                  rel_long;

  typedef struct packed {
    logic [CELL_IDX_W-1:0] head;
    logic                  drain;
    logic                  long_head;
  } timed_rel_t;

  timed_rel_t t_rel;
  logic       tq_rel_valid;
  timed_rel_t tq_rel;

  assign t_rel = '{head: t_rel_head, drain: t_rel_drain, long_head: t_rel_long};

  // Timed releases wait in a register pair, so that the timed path never
  // sees the release handshake of the buffer
  nk_fifo #(
      .WIDTH($bits(timed_rel_t)),
      .DEPTH(2)
  ) u_timed_rel_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(t_rel_valid),
      .i_wr_data (t_rel),
      .o_wr_ready(t_rel_ready),
      .o_rd_valid(tq_rel_valid),
      .o_rd_data (tq_rel),
      .i_rd_ready(rel_take_timed),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  nk_fifo #(
      .WIDTH(CELL_IDX_W),
      .DEPTH(REFUSE_DEPTH)
  ) u_refuse_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_refuse_valid),
      .i_wr_data (i_refuse.head),
      .o_wr_ready(refuse_room),
      .o_rd_valid(refuse_valid),
      .o_rd_data (refuse_head),
      .i_rd_ready(rel_take_refuse),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Refusals cannot wait, so they go first
  assign rel_load = !o_rel_valid || i_rel_ready;
  assign rel_take_refuse = rel_load && refuse_valid;
  assign rel_take_fetch = rel_load && !refuse_valid && fetch_rel_valid;
  assign rel_take_timed = rel_load && !refuse_valid && !fetch_rel_valid && tq_rel_valid;
  assign rel_take_tt = rel_load && !refuse_valid && !fetch_rel_valid && !tq_rel_valid
                     && tt_out_drain;
  assign rel_take_pick   = rel_load && !refuse_valid && !fetch_rel_valid && !tq_rel_valid
                         && !tt_out_drain && pick_valid && pick_release;

  assign rel_drain = (rel_take_fetch && fetch_rel_drain) || (rel_take_timed && tq_rel.drain)
                   || (rel_take_tt && !tt_out_for_ring)
                   || (rel_take_pick && pick_drain && !pick_guard);
  assign rel_guard = rel_take_pick && pick_guard;
  assign rel_ring = (rel_take_pick && pick_ring) || (rel_take_tt && tt_out_for_ring);
  assign rel_long = rel_take_timed && tq_rel.long_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rel_valid <= 1'b0;
    end else if (rel_load) begin
      o_rel_valid <= refuse_valid || fetch_rel_valid || tq_rel_valid || tt_out_drain
                   || (pick_valid && pick_release);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rel_load) begin
      if (refuse_valid) begin
        o_rel.head <= refuse_head;
      end else if (fetch_rel_valid) begin
        o_rel.head <= fetch_rel_head;
      end else if (tq_rel_valid) begin
        o_rel.head <= tq_rel.head;
      end else if (tt_out_drain) begin
        o_rel.head <= tt_out.head;
      end else begin
        o_rel.head <= pick.head;
      end
    end
  end

  // ==========================================================================
  // Counters and faults
  // ==========================================================================

  nk_egress_count #(
      .PORT_ID(PORT_ID)
  ) u_count (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rel_drain   (rel_drain),
      .i_rel_guard   (rel_guard),
      .i_rel_ring    (rel_ring),
      .i_rel_long    (rel_long),
      .i_abort_eof   (abort_eof),
      .i_t_abort_eof (t_abort_eof),
      .i_ecc_abort   (ecc_abort),
      .i_t_ecc_abort (t_ecc_abort),
      .i_t_stale     (t_stale),
      .i_t_stale_vl  (t_stale_vl),
      .i_refuse_valid(i_refuse_valid),
      .i_refuse_vl   (i_refuse.vl),
      .o_cnt_ev      (o_cnt_ev),
      .o_fault_valid (o_fault_valid),
      .o_fault       (o_fault)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_refuse_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_refuse_valid || refuse_room)
  else $error("nk_egress: refusal FIFO overflow, a reference would leak");

  a_rel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ))
  else $error("nk_egress: release withdrawn");

  a_tt_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tt_req_valid && !tt_req_ready |=> o_tt_req_valid && $stable(
      o_tt_req
  ))
  else $error("nk_egress: TT request withdrawn");

  a_owner_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !grant || owner_room)
  else $error("nk_egress: read owner FIFO overflow");

  a_rsp_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_rsp_valid || owner_valid)
  else $error("nk_egress: read response with no grant");

`endif

endmodule
