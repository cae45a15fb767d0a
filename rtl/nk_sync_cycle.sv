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
  logic                         catch_up;

  assign rem_shift = {rem_r[31:0], num_r[TIME_NS_W-1]};
  assign rem_ge    = rem_shift >= {1'b0, i_cfg.period};
  assign advance   = (trk_r == TRK_RUN) && (fresh_r == '0) && passed;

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
          end else if (passed || catch_up) begin
            col_start_r <= col_start_r + TIME_NS_W'(i_cfg.period);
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
  logic [         15:0] closed_num_r;
  logic                 closed_valid_r;
  logic [         31:0] period_r;
  logic                 period_changed;
  logic [         15:0] since_closed;
  logic                 repeat_close;

  // A step back would otherwise close the last cycles a second time. The
  // tracker moves on over a collection already closed, so that the one open
  // after the step is the next cycle's. A change of SYNC_PERIOD forgets the
  // last close, even on a return to an earlier value, because the cycles are
  // then numbered afresh.
  assign period_changed = i_cfg.period != period_r;
  assign since_closed   = expect_num_r - closed_num_r;
  assign repeat_close   = closed_valid_r && (since_closed == '0 || since_closed >= 16'hFFF8);
  assign catch_up       = repeat_close;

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
      closed_num_r   <= '0;
      closed_valid_r <= 1'b0;
      period_r       <= RESET_PERIOD;
      o_close        <= 1'b0;
      o_close_num    <= '0;
      o_close_expect <= '0;
    end else begin
      compare_en_r <= 1'b1;
      period_r     <= i_cfg.period;
      o_close      <= advance && !settling_r && !repeat_close;
      if (period_changed) begin
        closed_valid_r <= 1'b0;
      end else if (advance && !settling_r && !repeat_close) begin
        closed_num_r   <= expect_num_r;
        closed_valid_r <= 1'b1;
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

  a_period_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg.period >= MIN_PERIOD_NS);
`endif

endmodule
