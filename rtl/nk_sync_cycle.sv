// ============================================================================
// nk_sync_cycle.sv : integration cycle tracking and collection close
// ============================================================================

module nk_sync_cycle
  import nk_pkg::*;
  import nk_sync_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input nk_sync_cfg_t                 i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [TIME_NS_W-1:0] i_now_ns,
    input logic                         i_restart,

    // Collecting cycle, number and expected instant taken in the same cycle
    output logic [         15:0] o_col_num,
    output logic [TIME_NS_W-1:0] o_col_expect,
    output logic                 o_settling,

    output logic                 o_close,
    output logic [         15:0] o_close_num,
    output logic [TIME_NS_W-1:0] o_close_expect
);

  localparam int DIV_STEPS = TIME_NS_W;
  localparam int FRESH_CYCLES = 4;

  typedef enum logic [1:0] {
    TRK_RUN,
    TRK_START,
    TRK_DIVIDE,
    TRK_BACKOFF
  } nk_sync_trk_e;

  // ==========================================================================
  // Offsets of the expected instant and the close
  // ==========================================================================

  logic [33:0] cp_offset_r;
  logic [34:0] expect_offset_r;
  logic [32:0] close_offset_r;

  always_ff @(posedge i_clk) begin
    cp_offset_r     <= {i_cfg.max_tx_delay, 1'b0} + 34'(i_cfg.comp_delay);
    expect_offset_r <= i_cfg.cm ? 35'(i_cfg.max_tx_delay) : 35'(cp_offset_r);
    close_offset_r  <= 33'(i_cfg.acc_window) + 33'(CLOSE_MARGIN_NS);
  end

  // ==========================================================================
  // Cycle start by division after a restart
  // ==========================================================================

  // The start is the local time rounded down to a multiple of the period,
  // found by a restoring division, then moved two cycles back so that a
  // collection that closes after the start of its successor is not missed.
  nk_sync_trk_e                 trk_r;
  logic         [          6:0] iter_r;
  logic         [TIME_NS_W-1:0] snap_r;
  logic         [TIME_NS_W-1:0] num_r;
  logic         [         32:0] rem_r;
  logic         [         15:0] quot_r;
  logic         [         32:0] rem_shift;
  logic                         rem_ge;
  logic         [TIME_NS_W-1:0] col_start_r;
  logic         [         15:0] col_num_r;
  logic         [          1:0] backoff_r;
  logic                         settling_r;
  logic         [          2:0] fresh_r;
  logic                         passed;
  logic                         advance;
  logic                         closed_before;
  logic         [TIME_NS_W-1:0] next_start;
  logic         [TIME_NS_W-1:0] resume_start_r;
  logic         [         15:0] resume_num_r;

  assign rem_shift  = {rem_r[31:0], num_r[TIME_NS_W-1]};
  assign rem_ge     = rem_shift >= {1'b0, i_cfg.period};
  assign advance    = (trk_r == TRK_RUN) && (fresh_r == '0) && passed;
  assign next_start = col_start_r + TIME_NS_W'(i_cfg.period);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_r       <= TRK_RUN;
      iter_r      <= '0;
      col_start_r <= '0;
      col_num_r   <= '0;
      backoff_r   <= '0;
      settling_r  <= 1'b1;
      fresh_r     <= 3'(FRESH_CYCLES);
      rem_r       <= '0;
      quot_r      <= '0;
    end else if (i_restart) begin
      trk_r      <= TRK_START;
      settling_r <= 1'b1;
    end else begin
      case (trk_r)
        TRK_START: begin
          trk_r  <= TRK_DIVIDE;
          iter_r <= 7'(DIV_STEPS);
          rem_r  <= '0;
          quot_r <= '0;
        end

        TRK_DIVIDE: begin
          rem_r  <= rem_ge ? rem_shift - {1'b0, i_cfg.period} : rem_shift;
          quot_r <= {quot_r[14:0], rem_ge};
          iter_r <= iter_r - 1'b1;
          if (iter_r == 7'd1) begin
            trk_r     <= TRK_BACKOFF;
            backoff_r <= 2'd3;
          end
        end

        TRK_BACKOFF: begin
          backoff_r <= backoff_r - 1'b1;
          if (backoff_r == 2'd3) begin
            col_start_r <= snap_r - TIME_NS_W'(rem_r);
            col_num_r   <= quot_r;
          end else if (col_start_r >= TIME_NS_W'(i_cfg.period)) begin
            col_start_r <= col_start_r - TIME_NS_W'(i_cfg.period);
            col_num_r   <= col_num_r - 1'b1;
          end
          if (backoff_r == 2'd1) begin
            trk_r   <= TRK_RUN;
            fresh_r <= 3'(FRESH_CYCLES);
          end
        end

        default: begin
          if (fresh_r != '0) begin
            fresh_r <= fresh_r - 1'b1;
          end else if (closed_before) begin
            col_start_r <= resume_start_r;
            col_num_r   <= resume_num_r;
            fresh_r     <= 3'(FRESH_CYCLES);
          end else if (passed) begin
            col_start_r <= next_start;
            col_num_r   <= col_num_r + 1'b1;
            fresh_r     <= 3'(FRESH_CYCLES);
          end else begin
            settling_r <= 1'b0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (trk_r == TRK_START) begin
      snap_r <= i_now_ns;
      num_r  <= i_now_ns;
    end else if (trk_r == TRK_DIVIDE) begin
      num_r <= {num_r[TIME_NS_W-2:0], 1'b0};
    end
  end

  // ==========================================================================
  // Expected instant and close
  // ==========================================================================

  logic [TIME_NS_W-1:0] expect_r;
  logic [         15:0] expect_num_r;
  logic [TIME_NS_W-1:0] close_at_r;
  logic [         31:0] period_r;
  logic                 period_changed;
  logic                 resume_valid_r;
  logic                 high_below_r;
  logic                 high_equal_r;
  logic                 low_below_r;

  // A collection that starts before the one after the last close has been
  // closed, and the tracker moves straight on to that one. Starts are 64-bit
  // local time, which never wraps, unlike the 16-bit number. A change of
  // SYNC_PERIOD clears the record, even on a return to an earlier value,
  // because the cycles are then numbered afresh.
  assign period_changed = i_cfg.period != period_r;
  assign closed_before  = resume_valid_r && (high_below_r || (high_equal_r && low_below_r));

  // The tracker waits FRESH_CYCLES after every move, so the compare is
  // registered in halves to keep the 64-bit carry out of the cycle.
  always_ff @(posedge i_clk) begin
    high_below_r <= col_start_r[TIME_NS_W-1:32] < resume_start_r[TIME_NS_W-1:32];
    high_equal_r <= col_start_r[TIME_NS_W-1:32] == resume_start_r[TIME_NS_W-1:32];
    low_below_r  <= col_start_r[31:0] < resume_start_r[31:0];
  end

  always_ff @(posedge i_clk) begin
    expect_r     <= col_start_r + TIME_NS_W'(expect_offset_r);
    expect_num_r <= col_num_r;
    close_at_r   <= expect_r + TIME_NS_W'(close_offset_r);
  end

  // Local time reaches the unit late in the cycle, so it is registered before
  // the compare, and the close instant is delayed with it. The outcome is the
  // compare of the previous cycle, exactly as if the result were registered.
  logic [TIME_NS_W-1:0] now_r;
  logic [TIME_NS_W-1:0] close_at_last_r;
  logic                 compare_en_r;

  always_ff @(posedge i_clk) begin
    now_r           <= i_now_ns;
    close_at_last_r <= close_at_r;
  end

  assign passed = compare_en_r && (now_r >= close_at_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_en_r   <= 1'b0;
      resume_start_r <= '0;
      resume_num_r   <= '0;
      resume_valid_r <= 1'b0;
      period_r       <= RESET_PERIOD;
      o_close        <= 1'b0;
      o_close_num    <= '0;
      o_close_expect <= '0;
    end else begin
      compare_en_r <= 1'b1;
      period_r     <= i_cfg.period;
      o_close      <= advance && !settling_r && !closed_before;
      if (period_changed) begin
        resume_valid_r <= 1'b0;
      end else if (advance && !settling_r && !closed_before) begin
        resume_start_r <= next_start;
        resume_num_r   <= col_num_r + 1'b1;
        resume_valid_r <= 1'b1;
      end
      if (advance) begin
        o_close_num    <= expect_num_r;
        o_close_expect <= expect_r;
      end
    end
  end

  assign o_col_num    = expect_num_r;
  assign o_col_expect = expect_r;
  assign o_settling   = settling_r || (trk_r != TRK_RUN);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_close_only_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close |-> !$past(settling_r));

  a_period_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) period_changed |-> i_restart);

  // The registered guard matches a full compare whenever the tracker acts
  a_guard_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   trk_r == TRK_RUN && fresh_r == '0 |->
                   closed_before == (resume_valid_r && col_start_r < resume_start_r));

  a_period_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg.period >= MIN_PERIOD_NS);
`endif

endmodule
