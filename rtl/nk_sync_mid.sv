// ============================================================================
// nk_sync_mid.sv : collection, sorting, midpoint and agreeing groups
// ============================================================================

module nk_sync_mid
  import nk_pkg::*;
  import nk_sync_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Only k and the window are read
    // verilator lint_off UNUSEDSIGNAL
    input nk_sync_cfg_t        i_sync_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [15:0] i_col_num,
    input logic                i_judge,
    input logic                i_all_candidates,
    input logic                i_flush,

    // Frames from the receive path
    input logic           i_valid,
    input nk_sync_frame_t i_frame,

    // Events as frames are taken
    output logic                     o_cs_valid,
    output logic      [MASTER_W-1:0] o_cs_master,
    output logic                     o_outside,
    output nk_fault_t                o_outside_fault,

    // Close of the collection
    input  logic            i_close,
    output logic            o_result_valid,
    output nk_sync_result_t o_result
);

  localparam int FIFO_DEPTH = 16;
  localparam int FRAME_W = $bits(nk_sync_frame_t);
  localparam int IDX_W = $clog2(NUM_MASTERS);
  localparam int SCAN_END = NUM_MASTERS + 3;

  // ==========================================================================
  // Frame queue
  // ==========================================================================

  // Frames wait here while a close is worked out, and between the two-cycle
  // inserts
  logic           [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic                                      fifo_wr_ready;
  logic                                      fifo_valid;
  logic                                      fifo_pop;
  nk_sync_frame_t                            fifo_frame;

  nk_fifo #(
      .WIDTH(FRAME_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_valid),
      .i_wr_data (i_frame),
      .o_wr_ready(fifo_wr_ready),
      .o_rd_valid(fifo_valid),
      .o_rd_data (fifo_frame),
      .i_rd_ready(fifo_pop),
      .o_count   (fifo_count)
  );

  // ==========================================================================
  // Sorted insert
  // ==========================================================================

  nk_sync_entry_t [NUM_MASTERS-1:0] entry_r;
  logic           [NUM_MASTERS-1:0] valid_r;
  logic           [NUM_MASTERS-1:0] seen_r;
  logic                             head_valid_r;
  nk_sync_frame_t                   head_r;
  logic                             head_inside_r;
  logic                             cmp_valid_r;
  nk_sync_frame_t                   cmp_r;
  logic                             cmp_inside_r;
  logic           [NUM_MASTERS-1:0] cmp_le_r;
  logic                             cmp_dup_r;
  logic                             close_pend_r;
  logic                             busy_r;
  logic                             insert;
  logic                             clear;

  // A flush after a step or a period change drops every frame taken so far,
  // because their steps were worked out in the old time
  assign fifo_pop = fifo_valid && (i_flush || (!head_valid_r && !close_pend_r && !busy_r));
  assign insert   = cmp_valid_r && !cmp_r.is_cs && !cmp_dup_r && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      cmp_valid_r  <= 1'b0;
    end else begin
      head_valid_r <= fifo_pop && !i_flush;
      cmp_valid_r  <= head_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      head_r        <= fifo_frame;
      head_inside_r <= fifo_frame.in_window && (fifo_frame.cycle == i_col_num);
    end
    cmp_r        <= head_r;
    cmp_inside_r <= head_inside_r;
    cmp_dup_r    <= seen_r[head_r.master];
    for (int i = 0; i < NUM_MASTERS; i++) begin
      cmp_le_r[i] <= valid_r[i] && (entry_r[i].step <= head_r.step);
    end
  end

  nk_sync_entry_t new_entry;

  always_comb begin
    new_entry.in_set     = cmp_inside_r;
    new_entry.master     = cmp_r.master;
    new_entry.cycle      = cmp_r.cycle;
    new_entry.membership = cmp_r.membership;
    new_entry.step       = cmp_r.step;
    new_entry.expect_ns  = cmp_r.expect_ns;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      seen_r  <= '0;
    end else if (clear || i_flush) begin
      valid_r <= '0;
      seen_r  <= '0;
    end else if (insert) begin
      valid_r              <= {valid_r[NUM_MASTERS-2:0], 1'b1} | valid_r;
      seen_r[cmp_r.master] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (insert) begin
      for (int i = 0; i < NUM_MASTERS; i++) begin
        if (!cmp_le_r[i]) begin
          if (i == 0 || cmp_le_r[(i+NUM_MASTERS-1)%NUM_MASTERS]) begin
            entry_r[i] <= new_entry;
          end else begin
            entry_r[i] <= entry_r[(i+NUM_MASTERS-1)%NUM_MASTERS];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cs_valid      <= 1'b0;
      o_cs_master     <= '0;
      o_outside       <= 1'b0;
      o_outside_fault <= '0;
    end else begin
      o_cs_valid <= head_valid_r && head_r.is_cs && !i_flush;
      o_cs_master <= head_r.master;
      o_outside <= head_valid_r && !head_r.is_cs && i_judge && !head_inside_r && !i_flush;
      o_outside_fault <= '{code: FAULT_SYNC_WINDOW, port: head_r.port, vl: head_r.vl};
    end
  end

  // ==========================================================================
  // Close: inside set and midpoint
  // ==========================================================================

  logic        [            4:0]          scan_r;
  logic        [NUM_MASTERS-1:0]          inside_r;
  logic        [NUM_MASTERS-1:0]          cand_r;
  logic        [    COUNT_W-1:0]          in_count_r;
  logic        [NUM_MASTERS-1:0]          in_mask_r;
  logic        [NUM_MASTERS-1:0][IDX_W:0] rank_r;
  logic        [    COUNT_W-1:0]          in_count;
  logic        [NUM_MASTERS-1:0]          in_mask;
  logic        [NUM_MASTERS-1:0][IDX_W:0] rank;
  logic        [NUM_MASTERS-1:0]          inside_now;
  logic        [        IDX_W:0]          lo_rank;
  logic        [        IDX_W:0]          hi_rank;
  logic signed [      KEY_W-1:0]          lo_r;
  logic signed [      KEY_W-1:0]          hi_r;
  logic                                   mid_valid_r;
  logic signed [        KEY_W:0]          mid_sum_r;

  always_comb begin
    in_count = '0;
    in_mask  = '0;
    for (int i = 0; i < NUM_MASTERS; i++) begin
      inside_now[i] = valid_r[i] && entry_r[i].in_set;
      rank[i]       = in_count;
      if (inside_now[i]) begin
        in_count                   = in_count + 1'b1;
        in_mask[entry_r[i].master] = 1'b1;
      end
    end
  end

  assign lo_rank = (IDX_W + 1)'(i_sync_cfg.k);
  assign hi_rank = (IDX_W + 1)'(in_count_r) - 1'b1 - (IDX_W + 1)'(i_sync_cfg.k);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_pend_r <= 1'b0;
      busy_r       <= 1'b0;
      scan_r       <= '0;
    end else if (i_flush) begin
      // A flush ends the close being worked out, whose frames it drops
      close_pend_r <= 1'b0;
      busy_r       <= 1'b0;
      scan_r       <= '0;
    end else begin
      if (i_close) begin
        close_pend_r <= 1'b1;
      end
      if (close_pend_r && !busy_r && !head_valid_r && !cmp_valid_r) begin
        close_pend_r <= 1'b0;
        busy_r       <= 1'b1;
        scan_r       <= '0;
      end else if (busy_r) begin
        scan_r <= scan_r + 1'b1;
        if (scan_r == 5'(SCAN_END + 1)) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  assign clear = busy_r && (scan_r == 5'(SCAN_END + 1));

  always_ff @(posedge i_clk) begin
    if (busy_r && scan_r == '0) begin
      inside_r   <= inside_now;
      cand_r     <= valid_r & (i_all_candidates ? '1 : ~inside_now);
      in_count_r <= in_count;
      in_mask_r  <= in_mask;
      rank_r     <= rank;
    end
    if (busy_r && scan_r == 5'd1) begin
      lo_r        <= '0;
      hi_r        <= '0;
      mid_valid_r <= {1'b0, in_count_r} >= {2'd0, i_sync_cfg.k, 1'b1};
      for (int i = 0; i < NUM_MASTERS; i++) begin
        if (inside_r[i] && rank_r[i] == lo_rank) lo_r <= entry_r[i].step;
        if (inside_r[i] && rank_r[i] == hi_rank) hi_r <= entry_r[i].step;
      end
    end
    if (busy_r && scan_r == 5'd2) begin
      mid_sum_r <= {lo_r[KEY_W-1], lo_r} + {hi_r[KEY_W-1], hi_r};
    end
  end

  // ==========================================================================
  // Close: largest agreeing group
  // ==========================================================================

  // One group start per cycle. A start takes every later candidate whose
  // step is within ACC_WINDOW of its own, which in sorted order is a run.
  logic                          start_valid_r;
  logic        [      IDX_W-1:0] start_idx_r;
  logic signed [      KEY_W-1:0] limit_r;
  logic                          hit_valid_r;
  logic        [      IDX_W-1:0] hit_start_r;
  logic        [NUM_MASTERS-1:0] hit_r;
  logic        [    COUNT_W-1:0] hit_count;
  logic        [      IDX_W-1:0] hit_last;
  logic        [    COUNT_W-1:0] best_count_r;
  logic        [      IDX_W-1:0] best_first_r;
  logic        [      IDX_W-1:0] best_last_r;
  logic        [NUM_MASTERS-1:0] best_hit_r;
  logic        [      KEY_W-1:0] acc_key;

  assign acc_key = {16'd0, i_sync_cfg.acc_window, 16'd0};

  always_comb begin
    hit_count = '0;
    hit_last  = '0;
    for (int j = 0; j < NUM_MASTERS; j++) begin
      if (hit_r[j]) begin
        hit_count = hit_count + 1'b1;
        hit_last  = IDX_W'(j);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_valid_r <= 1'b0;
      hit_valid_r   <= 1'b0;
    end else begin
      start_valid_r <= busy_r && (scan_r >= 5'd1) && (scan_r <= 5'(NUM_MASTERS));
      hit_valid_r   <= start_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    start_idx_r <= IDX_W'(scan_r - 5'd1);
    limit_r     <= entry_r[IDX_W'(scan_r-5'd1)].step + $signed(acc_key);

    hit_start_r <= start_idx_r;
    for (int j = 0; j < NUM_MASTERS; j++) begin
      hit_r[j] <= cand_r[start_idx_r] && cand_r[j] && (IDX_W'(j) >= start_idx_r)
                  && (entry_r[j].step <= limit_r);
    end

    if (busy_r && scan_r == '0) begin
      best_count_r <= '0;
      best_first_r <= '0;
      best_last_r  <= '0;
      best_hit_r   <= '0;
    end else if (hit_valid_r && hit_count > best_count_r) begin
      best_count_r <= hit_count;
      best_first_r <= hit_start_r;
      best_last_r  <= hit_last;
      best_hit_r   <= hit_r;
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  logic signed [KEY_W:0] group_sum_r;
  logic [NUM_MASTERS-1:0] group_mask;

  always_comb begin
    group_mask = '0;
    for (int j = 0; j < NUM_MASTERS; j++) begin
      if (best_hit_r[j]) group_mask[entry_r[j].master] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r && scan_r == 5'(SCAN_END)) begin
      group_sum_r <= {entry_r[best_first_r].step[KEY_W-1], entry_r[best_first_r].step}
                   + {entry_r[best_last_r].step[KEY_W-1], entry_r[best_last_r].step};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_result_valid <= 1'b0;
    end else begin
      o_result_valid <= clear && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      o_result.in_count         <= in_count_r;
      o_result.in_mask          <= in_mask_r;
      o_result.mid_valid        <= mid_valid_r;
      o_result.mid_step         <= mid_valid_r ? mid_sum_r[KEY_W:1] : '0;
      o_result.group_count      <= best_count_r;
      o_result.group_mask       <= group_mask;
      o_result.group_step       <= group_sum_r[KEY_W:1];
      o_result.group_cycle      <= entry_r[best_first_r].cycle;
      o_result.group_expect     <= entry_r[best_first_r].expect_ns;
      o_result.first_valid      <= valid_r[0];
      o_result.first_inside     <= entry_r[0].in_set;
      o_result.first_membership <= entry_r[0].membership;
      o_result.first_step       <= entry_r[0].step;
    end
  end

  // CS frames, and the port and VL of frames once their events are out,
  // are not kept
  logic unused_mid;
  assign unused_mid = ^{cmp_r.port, cmp_r.vl, cmp_r.in_window, mid_sum_r[0], group_sum_r[0],
                        fifo_count};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Reference midpoint
  // --------------------------------------------------------------------------

  // The frames taken into the collection are kept in arrival order. At the
  // close the (k+1)-th smallest and largest steps are found by counting, not
  // sorting: a value is the (k+1)-th smallest when at most k values lie
  // below it and more than k lie at or below it.
  localparam int RANK_W = MASTER_W + 1;

  logic        [NUM_MASTERS-1:0]            ref_inside_r;
  logic signed [NUM_MASTERS-1:0][KEY_W-1:0] ref_step_r;
  logic        [     RANK_W-1:0]            ref_taken_r;
  logic        [     RANK_W-1:0]            ref_count;
  logic signed [      KEY_W-1:0]            ref_lo;
  logic signed [      KEY_W-1:0]            ref_hi;
  logic                                     ref_valid;
  logic signed [      KEY_W-1:0]            ref_mid;
  logic                                     ref_valid_r;
  logic signed [      KEY_W-1:0]            ref_mid_r;
  logic        [     RANK_W-1:0]            ref_count_r;
  logic signed [        KEY_W:0]            ref_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_taken_r  <= '0;
      ref_inside_r <= '0;
    end else if (clear || i_flush) begin
      ref_taken_r  <= '0;
      ref_inside_r <= '0;
    end else if (insert) begin
      ref_taken_r                          <= ref_taken_r + 1'b1;
      ref_inside_r[ref_taken_r[IDX_W-1:0]] <= cmp_inside_r;
      ref_step_r[ref_taken_r[IDX_W-1:0]]   <= cmp_r.step;
    end
  end

  // One comparator per ordered pair serves all four counts
  logic [NUM_MASTERS-1:0][NUM_MASTERS-1:0] ref_less;

  always_comb begin
    for (int i = 0; i < NUM_MASTERS; i++) begin
      for (int j = 0; j < NUM_MASTERS; j++) begin
        ref_less[i][j] = $signed(ref_step_r[i]) < $signed(ref_step_r[j]);
      end
    end
  end

  always_comb begin
    logic [RANK_W-1:0] below;
    logic [RANK_W-1:0] at_or_below;
    logic [RANK_W-1:0] above;
    logic [RANK_W-1:0] at_or_above;
    ref_count = '0;
    ref_lo    = '0;
    ref_hi    = '0;
    for (int i = 0; i < NUM_MASTERS; i++) begin
      ref_count = ref_count + RANK_W'(ref_inside_r[i]);
    end
    for (int i = 0; i < NUM_MASTERS; i++) begin
      below       = '0;
      at_or_below = '0;
      above       = '0;
      at_or_above = '0;
      for (int j = 0; j < NUM_MASTERS; j++) begin
        if (ref_inside_r[j]) begin
          below       = below + RANK_W'(ref_less[j][i]);
          at_or_below = at_or_below + RANK_W'(!ref_less[i][j]);
          above       = above + RANK_W'(ref_less[i][j]);
          at_or_above = at_or_above + RANK_W'(!ref_less[j][i]);
        end
      end
      if (ref_inside_r[i] && (below <= RANK_W'(i_sync_cfg.k))
          && (at_or_below > RANK_W'(i_sync_cfg.k))) begin
        ref_lo = ref_step_r[i];
      end
      if (ref_inside_r[i] && (above <= RANK_W'(i_sync_cfg.k))
          && (at_or_above > RANK_W'(i_sync_cfg.k))) begin
        ref_hi = ref_step_r[i];
      end
    end
  end

  // The mean keeps the unit's 2^-16 ns resolution and rounds down
  logic unused_ref_half;

  assign ref_sum         = (KEY_W + 1)'(ref_lo) + (KEY_W + 1)'(ref_hi);
  assign unused_ref_half = ref_sum[0];
  assign ref_valid       = (ref_count >= (RANK_W'(i_sync_cfg.k) << 1) + 1'b1);
  assign ref_mid         = ref_valid ? ref_sum[KEY_W:1] : '0;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      ref_valid_r <= ref_valid;
      ref_mid_r   <= ref_mid;
      ref_count_r <= ref_count;
    end
  end

  // A flush leaves no result behind it
  logic flush_d1_r;

  always_ff @(posedge i_clk) begin
    flush_d1_r <= i_rst_n && i_flush;
  end

  a_flush_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(flush_d1_r && o_result_valid))
  else $error("nk_sync_mid: result of a flushed collection");

  a_mid_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_result_valid || (o_result.mid_valid == ref_valid_r))
  else $error("nk_sync_mid: midpoint formed with %0d values", ref_count_r);

  a_mid_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_result_valid || (o_result.mid_step == ref_mid_r))
  else $error("nk_sync_mid: midpoint %0d, expected %0d", o_result.mid_step, ref_mid_r);

  a_in_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_result_valid || (32'(o_result.in_count) == 32'(ref_count_r)))
  else $error("nk_sync_mid: %0d frames inside, expected %0d", o_result.in_count, ref_count_r);

  // --------------------------------------------------------------------------
  // Collection
  // --------------------------------------------------------------------------

  a_fifo_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid || fifo_wr_ready);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !insert || !valid_r[NUM_MASTERS-1]);

  for (genvar i = 1; i < NUM_MASTERS; i++) begin : g_sorted
    a_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !valid_r[i] || (entry_r[i-1].step <= entry_r[i].step));
  end

  a_valid_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((valid_r + 1'b1) & valid_r) == '0);
`endif

endmodule
