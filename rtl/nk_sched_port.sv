// ============================================================================
// nk_sched_port.sv : schedule banks, cycle tracking and window walk
// ============================================================================

module nk_sched_port
  import nk_pkg::*;
  import nk_sched_pkg::*;
#(
    parameter  int PORT_ID     = 0,
    parameter  bit GMII        = 1'b0,
    parameter  int SCHED_DEPTH = DEFAULT_SCHED_DEPTH,
    localparam int IDX_W       = $clog2(SCHED_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registered local time and step, and the step one cycle ahead of i_now
    input nk_time_t i_now,
    input logic     i_step_valid,
    input logic     i_step_back,
    input logic     i_step_next,
    input logic     i_synced,
    input logic     i_free_run,

    // Register access, answered from the cycle after the strobe
    input  logic                   i_reg_read,
    input  logic                   i_reg_write,
    input  logic [SREG_WORD_W-1:0] i_reg_word,
    input  logic [           31:0] i_reg_wdata,
    output logic                   o_reg_err,
    output logic [           31:0] o_reg_rdata,

    // Table access
    input  logic                        i_tbl_we,
    input  logic                        i_tbl_wbank,
    input  logic            [IDX_W-1:0] i_tbl_widx,
    input  nk_sched_entry_t             i_tbl_wdata,
    input  logic                        i_tbl_re,
    input  logic                        i_tbl_rbank,
    input  logic            [IDX_W-1:0] i_tbl_ridx,
    output nk_sched_entry_t             o_tbl_rdata,
    output logic                        o_active_bank,
    output logic                        o_swap_pending,

    // Windows in start order
    output logic                 o_win_valid,
    output nk_win_t              o_win,
    input  logic                 i_win_take,
    output logic                 o_win_known,
    output logic          [31:0] o_max_gap,
    output logic                 o_gap_busy,
    output logic                 o_running,
    output logic                 o_tt_active,
    output nk_sched_cyc_t        o_cyc,

    output logic      o_swap,
    output logic      o_fault_req,
    output nk_fault_t o_fault,
    input  logic      i_fault_ack
);

  localparam logic [31:0] SWAP_MARGIN_NS = GMII ? SWAP_MARGIN_NS_GMII : SWAP_MARGIN_NS_XGMII;
  localparam logic [31:0] SWAP_MARGIN_FRAC = GMII ? SWAP_MARGIN_FRAC_GMII : SWAP_MARGIN_FRAC_XGMII;
  localparam logic [SCHED_CNT_W-1:0] DEPTH_LIMIT = SCHED_CNT_W'(SCHED_DEPTH);

  typedef enum logic [2:0] {
    TRACK_STOP,
    TRACK_DIFF,
    TRACK_CATCH,
    TRACK_NEXT,
    TRACK_RUN,
    TRACK_WAIT,
    TRACK_DIV
  } track_state_e;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                                            enable_r;
  logic         [  TIME_NS_W-1:0]                  start_r;
  logic         [SCHED_BANKS-1:0][           31:0] cycle_len_r;
  logic         [SCHED_BANKS-1:0][SCHED_CNT_W-1:0] entries_r;
  logic                                            active_bank_r;
  logic         [           31:0]                  cycle_count_r;
  logic         [           31:0]                  order_errors;
  logic         [           31:0]                  cycle_start_hi_latch_r;
  logic         [  TIME_NS_W-1:0]                  cur_start_r;
  logic         [           31:0]                  cur_len_r;
  logic                                            prev_valid_r;
  logic         [  TIME_NS_W-1:0]                  prev_start_r;
  logic                                            prev_bank_r;
  logic                                            cyc_known_r;
  track_state_e                                    state_r;
  logic                                            swap_pend_r;

  logic                                            tt_enable_r;
  logic                                            reg_read_r;
  logic                                            reg_write_r;
  logic         [SREG_WORD_W-1:0]                  reg_word_r;
  logic         [           31:0]                  reg_wdata_r;

  logic                                            write_ctrl;
  logic                                            write_swap;
  logic                                            bank_writable;
  logic                                            reg_bank;
  logic                                            len_ok;
  logic                                            count_ok;

  // Every access acts a cycle after its strobe, from these registers, so no
  // port output depends on a register input. A start or swap strobed while
  // the gap scan runs is dropped here, and the register port strobes it again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tt_enable_r <= 1'b0;
      reg_read_r  <= 1'b0;
      reg_write_r <= 1'b0;
    end else begin
      tt_enable_r <= i_synced || i_free_run;
      reg_read_r <= i_reg_read;
      reg_write_r <= i_reg_write && !(o_gap_busy
                  && ((i_reg_word == SREG_CTRL) || (i_reg_word == SREG_SWAP)));
    end
  end

  always_ff @(posedge i_clk) begin
    reg_word_r  <= i_reg_word;
    reg_wdata_r <= i_reg_wdata;
  end

  // Bank of a CYCLE_LEN or ENTRIES access
  assign reg_bank = (reg_word_r == SREG_CYCLE_LEN1) || (reg_word_r == SREG_ENTRIES1);
  assign bank_writable = !enable_r || ((reg_bank != active_bank_r) && !swap_pend_r);
  assign len_ok = (reg_wdata_r >= CYCLE_LEN_MIN) && (reg_wdata_r <= CYCLE_LEN_MAX);
  assign count_ok = reg_wdata_r <= 32'(SCHED_DEPTH);

  // Refusals and unmapped words
  always_comb begin
    o_reg_err = 1'b0;
    if (reg_word_r > SREG_ORDER_ERRORS) begin
      o_reg_err = 1'b1;
    end else if (reg_write_r) begin
      case (reg_word_r)
        SREG_START_LO, SREG_START_HI:     o_reg_err = enable_r;
        SREG_CYCLE_LEN0, SREG_CYCLE_LEN1: o_reg_err = !bank_writable || !len_ok;
        SREG_ENTRIES0, SREG_ENTRIES1:     o_reg_err = !bank_writable || !count_ok;
        default:                          o_reg_err = 1'b0;
      endcase
    end
  end

  always_comb begin
    o_reg_rdata = '0;
    case (reg_word_r)
      SREG_CTRL: o_reg_rdata = {31'd0, enable_r};
      SREG_STATUS: o_reg_rdata = {28'd0, o_tt_active, o_running, swap_pend_r, active_bank_r};
      SREG_START_LO: o_reg_rdata = start_r[31:0];
      SREG_START_HI: o_reg_rdata = start_r[63:32];
      SREG_CYCLE_LEN0: o_reg_rdata = cycle_len_r[0];
      SREG_CYCLE_LEN1: o_reg_rdata = cycle_len_r[1];
      SREG_ENTRIES0: o_reg_rdata = 32'(entries_r[0]);
      SREG_ENTRIES1: o_reg_rdata = 32'(entries_r[1]);
      SREG_CYCLE_COUNT: o_reg_rdata = cycle_count_r;
      SREG_CYCLE_START_LO: o_reg_rdata = cur_start_r[31:0];
      SREG_CYCLE_START_HI: o_reg_rdata = cycle_start_hi_latch_r;
      SREG_ORDER_ERRORS: o_reg_rdata = order_errors;
      default: o_reg_rdata = '0;
    endcase
  end

  assign write_ctrl = reg_write_r && !o_reg_err && (reg_word_r == SREG_CTRL);
  assign write_swap = reg_write_r && (reg_word_r == SREG_SWAP) && reg_wdata_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r                <= '0;
      cycle_len_r            <= {SCHED_BANKS{CYCLE_LEN_RESET}};
      entries_r              <= '0;
      cycle_start_hi_latch_r <= '0;
    end else begin
      if (reg_write_r && !o_reg_err) begin
        case (reg_word_r)
          SREG_START_LO:   start_r[31:0] <= reg_wdata_r;
          SREG_START_HI:   start_r[63:32] <= reg_wdata_r;
          SREG_CYCLE_LEN0: cycle_len_r[0] <= reg_wdata_r;
          SREG_CYCLE_LEN1: cycle_len_r[1] <= reg_wdata_r;
          SREG_ENTRIES0:   entries_r[0] <= reg_wdata_r[SCHED_CNT_W-1:0];
          SREG_ENTRIES1:   entries_r[1] <= reg_wdata_r[SCHED_CNT_W-1:0];
          default:         ;
        endcase
      end
      if (reg_read_r && reg_word_r == SREG_CYCLE_START_LO) begin
        cycle_start_hi_latch_r <= cur_start_r[63:32];
      end
    end
  end

  assign o_active_bank  = active_bank_r;
  assign o_swap_pending = swap_pend_r;
  assign o_running      = enable_r;
  assign o_tt_active    = enable_r && tt_enable_r;

  // ==========================================================================
  // Boundary and swap compares
  // ==========================================================================

  // Local time a cycle late
  logic [  TIME_NS_W-1:0] now_ns_r;
  logic [TIME_FRAC_W-1:0] now_frac_r;

  always_ff @(posedge i_clk) begin
    now_ns_r   <= i_now.ns;
    now_frac_r <= i_now.frac;
  end

  // Every 64-bit compare is split into registered halves, so each result is
  // one cycle older than its operands. The age counters say when a result
  // belongs to the operands now held.
  logic [TIME_NS_W-1:0] next_start_r;
  logic                 next_age_r;
  logic                 reach_hi_gt_r;
  logic                 reach_hi_eq_r;
  logic                 reach_lo_ge_r;
  logic                 reached;

  logic [TIME_NS_W-1:0] swap_min_r;
  logic                 swap_min_valid_r;
  logic                 swap_min_age_r;
  logic                 due_hi_gt_r;
  logic                 due_hi_eq_r;
  logic                 due_lo_ge_r;
  logic                 swap_due;
  logic                 decision_ok;
  logic                 next_bank;

  always_ff @(posedge i_clk) begin
    reach_hi_gt_r <= i_now.ns[63:32] > next_start_r[63:32];
    reach_hi_eq_r <= i_now.ns[63:32] == next_start_r[63:32];
    reach_lo_ge_r <= i_now.ns[31:0] >= next_start_r[31:0];
    due_hi_gt_r   <= next_start_r[63:32] > swap_min_r[63:32];
    due_hi_eq_r   <= next_start_r[63:32] == swap_min_r[63:32];
    due_lo_ge_r   <= next_start_r[31:0] >= swap_min_r[31:0];
  end

  assign reached = next_age_r && (reach_hi_gt_r || (reach_hi_eq_r && reach_lo_ge_r));
  assign swap_due = swap_pend_r && swap_min_valid_r && swap_min_age_r
                 && (due_hi_gt_r || (due_hi_eq_r && due_lo_ge_r));
  assign next_bank = active_bank_r ^ swap_due;

  // The bank of the next cycle is settled once both compares are current
  assign decision_ok = (state_r == TRACK_RUN || state_r == TRACK_WAIT) && next_age_r
                    && (!swap_pend_r || (swap_min_valid_r && swap_min_age_r));

  // ==========================================================================
  // Swap request time
  // ==========================================================================

  // The earliest boundary is the request time plus the margin, rounded up to
  // whole ns, added over three cycles. The request time is local time in the
  // cycle that applies the write.
  logic [          1:0] swap_calc_r;
  logic [         32:0] swap_frac_sum_r;
  logic [TIME_NS_W-1:0] swap_ns_r;
  logic [         32:0] swap_lo_sum_r;
  logic [         31:0] swap_add;
  logic                 swap_retime;

  assign swap_add = SWAP_MARGIN_NS + 32'(swap_frac_sum_r[32]) + 32'(swap_frac_sum_r[31:0] != '0);

  // ==========================================================================
  // Cycle tracking
  // ==========================================================================

  // A catch-up of two cycles or more divides the distance from a reference
  // cycle start to now by the cycle length and moves shadow copies of the
  // start and count by the quotient, then measures again. A single cycle, or
  // a boundary passed during the division, is walked in one core cycle. The
  // remaining distance and the start are each kept as two halves whose
  // borrow or carry reaches the upper half one cycle later. A backward step
  // measures again too but leaves the cycle where it is, and the current and
  // previous cycles stay known unless a boundary passes meanwhile.
  logic        from_enable_r;
  logic [ 1:0] diff_step_r;
  logic [32:0] diff_lo_r;
  logic [31:0] diff_hi_r;
  logic [31:0] diff_hi_m1_r;
  logic [31:0] rem_lo_r;
  logic [31:0] rem_hi_r;
  logic        rem_pend_r;
  logic [31:0] shadow_lo_r;
  logic [31:0] shadow_hi_r;
  logic        shadow_pend_r;
  logic [31:0] shadow_count_r;
  logic        next_step_r;
  logic [32:0] next_lo_r;
  logic [31:0] next_hi_r;
  logic [31:0] next_hi_inc_r;
  logic [31:0] snap_lo_r;
  logic [31:0] snap_hi_r;
  logic [31:0] snap_hi_m1_r;
  logic        divided_r;

  logic        rem_hi_zero;
  logic        rem_hi_pos;
  logic        catch_go;
  logic [32:0] rem_lo_sub;
  logic [32:0] shadow_lo_add;
  logic        diff_neg;
  logic        diff_ge_len;
  logic        diff_lt_two;
  logic        diff_done;
  logic        div_start;
  logic        div_done;
  logic [31:0] div_remainder;
  logic [32:0] div_start_lo;

  logic        start_run;
  logic        stop_run;
  logic        step_in;
  logic        advance;
  logic        commit_catch;
  logic        swap_now;

  assign start_run = write_ctrl && reg_wdata_r[0] && !enable_r;
  assign stop_run = write_ctrl && !reg_wdata_r[0] && enable_r;
  assign step_in = i_step_valid && enable_r && (state_r != TRACK_STOP) && !stop_run;

  // The true upper half is rem_hi_r minus the pending borrow
  assign rem_hi_zero = (rem_hi_r == '0 && !rem_pend_r) || (rem_hi_r == 32'd1 && rem_pend_r);
  assign rem_hi_pos = !rem_hi_r[31] && ((rem_hi_r[30:1] != '0) || (rem_hi_r[0] && !rem_pend_r));

  assign catch_go = rem_hi_pos || (rem_hi_zero && rem_lo_r >= cur_len_r);

  assign rem_lo_sub = {1'b0, rem_lo_r} - {1'b0, cur_len_r};
  assign shadow_lo_add = {1'b0, shadow_lo_r} + {1'b0, cur_len_r};

  assign diff_neg = rem_hi_r[31];
  assign diff_ge_len = (rem_hi_r != '0) || (rem_lo_r >= cur_len_r);
  assign diff_lt_two = (rem_hi_r == '0) && ({1'b0, rem_lo_r} < {cur_len_r, 1'b0});
  assign diff_done = (state_r == TRACK_DIFF) && (diff_step_r == 2'd2) && !step_in;

  assign commit_catch = diff_done && !(from_enable_r && diff_neg) && (diff_neg || !diff_ge_len);
  assign div_start = diff_done && !diff_neg && diff_ge_len && !divided_r && !diff_lt_two;
  assign advance       = reached && (state_r == TRACK_RUN || state_r == TRACK_WAIT) && !step_in
                      && !stop_run;
  assign swap_now = write_swap && !enable_r;
  // A backward step that leaves the cycle known keeps the request time
  assign swap_retime = commit_catch && swap_pend_r && !cyc_known_r;

  // The count wraps at 32 bits
  // verilator lint_off UNUSEDSIGNAL
  logic [CATCH_QUOT_W-1:0] div_quotient;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= TRACK_STOP;
      enable_r         <= 1'b0;
      active_bank_r    <= 1'b0;
      cycle_count_r    <= '0;
      cur_start_r      <= '0;
      cur_len_r        <= CYCLE_LEN_RESET;
      prev_valid_r     <= 1'b0;
      prev_start_r     <= '0;
      prev_bank_r      <= 1'b0;
      cyc_known_r      <= 1'b0;
      next_start_r     <= '0;
      next_age_r       <= 1'b0;
      from_enable_r    <= 1'b0;
      diff_step_r      <= '0;
      rem_pend_r       <= 1'b0;
      shadow_pend_r    <= 1'b0;
      divided_r        <= 1'b0;
      next_step_r      <= 1'b0;
      swap_pend_r      <= 1'b0;
      swap_min_valid_r <= 1'b0;
      swap_min_age_r   <= 1'b0;
      swap_calc_r      <= '0;
      o_swap           <= 1'b0;
    end else begin
      o_swap <= 1'b0;
      next_age_r <= 1'b1;
      swap_min_age_r <= 1'b1;

      // Swap request time, three stages
      if (swap_calc_r != '0) begin
        swap_calc_r <= swap_calc_r + 1'b1;
      end
      if (swap_calc_r == 2'd3) begin
        swap_min_valid_r <= 1'b1;
        swap_min_age_r   <= 1'b0;
      end

      case (state_r)
        TRACK_STOP: begin
          if (start_run) begin
            from_enable_r  <= 1'b1;
            shadow_lo_r    <= start_r[31:0];
            shadow_hi_r    <= start_r[63:32];
            shadow_pend_r  <= 1'b0;
            shadow_count_r <= '0;
            cur_len_r      <= cycle_len_r[active_bank_r];
            divided_r      <= 1'b0;
            diff_step_r    <= '0;
            state_r        <= TRACK_DIFF;
          end
        end

        // Distance from the reference cycle start to now, then the decision
        TRACK_DIFF: begin
          diff_step_r <= diff_step_r + 1'b1;
          if (diff_step_r == 2'd1) begin
            rem_lo_r <= diff_lo_r[31:0];
            rem_hi_r <= diff_lo_r[32] ? diff_hi_m1_r : diff_hi_r;
          end
          if (diff_step_r == 2'd2) begin
            diff_step_r <= '0;
            if (from_enable_r && diff_neg) begin
              next_start_r <= {shadow_hi_r, shadow_lo_r};
              next_age_r   <= 1'b0;
              state_r      <= TRACK_WAIT;
            end else if (!diff_neg && diff_ge_len) begin
              from_enable_r <= 1'b0;
              rem_pend_r    <= 1'b0;
              cyc_known_r   <= 1'b0;
              prev_valid_r  <= 1'b0;
              state_r       <= (divided_r || diff_lt_two) ? TRACK_CATCH : TRACK_DIV;
            end else begin
              // A start ahead of local time follows a backward step, and it
              // is kept with the windows already spent
              from_enable_r <= 1'b0;
              cur_start_r   <= {shadow_hi_r, shadow_lo_r};
              cycle_count_r <= shadow_count_r;
              prev_valid_r  <= prev_valid_r && cyc_known_r;
              cyc_known_r   <= 1'b1;
              next_step_r   <= 1'b0;
              state_r       <= TRACK_NEXT;
            end
          end
        end

        TRACK_CATCH: begin
          if (catch_go) begin
            cyc_known_r    <= 1'b0;
            prev_valid_r   <= 1'b0;
            rem_lo_r       <= rem_lo_sub[31:0];
            rem_hi_r       <= rem_hi_r - 32'(rem_pend_r);
            rem_pend_r     <= rem_lo_sub[32];
            shadow_lo_r    <= shadow_lo_add[31:0];
            shadow_hi_r    <= shadow_hi_r + 32'(shadow_pend_r);
            shadow_pend_r  <= shadow_lo_add[32];
            shadow_count_r <= shadow_count_r + 1'b1;
          end else begin
            // Settle the upper halves and measure again from the new start
            shadow_hi_r <= shadow_hi_r + 32'(shadow_pend_r);
            shadow_pend_r <= 1'b0;
            rem_pend_r <= 1'b0;
            diff_step_r <= '0;
            state_r <= TRACK_DIFF;
          end
        end

        // Whole cycles by division, then measure again
        TRACK_DIV: begin
          if (div_done) begin
            shadow_lo_r    <= div_start_lo[31:0];
            shadow_hi_r    <= div_start_lo[32] ? snap_hi_m1_r : snap_hi_r;
            shadow_count_r <= shadow_count_r + div_quotient[31:0];
            divided_r      <= 1'b1;
            diff_step_r    <= '0;
            state_r        <= TRACK_DIFF;
          end
        end

        // Start of the next cycle, two stages
        TRACK_NEXT: begin
          next_step_r <= 1'b1;
          if (next_step_r) begin
            next_start_r <= {next_lo_r[32] ? next_hi_inc_r : next_hi_r, next_lo_r[31:0]};
            next_age_r   <= 1'b0;
            state_r      <= TRACK_RUN;
          end
        end

        TRACK_RUN, TRACK_WAIT: begin
          if (advance) begin
            from_enable_r <= 1'b0;
            prev_valid_r  <= cyc_known_r;
            prev_start_r  <= cur_start_r;
            prev_bank_r   <= active_bank_r;
            cur_start_r   <= next_start_r;
            cur_len_r     <= cycle_len_r[next_bank];
            cycle_count_r <= (state_r == TRACK_WAIT) ? '0 : cycle_count_r + 1'b1;
            cyc_known_r   <= 1'b1;
            next_step_r   <= 1'b0;
            state_r       <= TRACK_NEXT;
            if (swap_due) begin
              active_bank_r    <= !active_bank_r;
              swap_pend_r      <= 1'b0;
              swap_min_valid_r <= 1'b0;
              o_swap           <= 1'b1;
            end
          end
        end

        default: state_r <= TRACK_STOP;
      endcase

      // A step measures the distance again from a settled start
      if (step_in) begin
        if (!i_step_back) begin
          cyc_known_r  <= 1'b0;
          prev_valid_r <= 1'b0;
        end
        diff_step_r <= '0;
        divided_r   <= 1'b0;
        state_r     <= TRACK_DIFF;
        case (state_r)
          TRACK_CATCH: begin
            shadow_hi_r <= shadow_hi_r + 32'(shadow_pend_r);
            shadow_pend_r <= 1'b0;
            rem_pend_r <= 1'b0;
          end
          TRACK_WAIT: begin
            shadow_lo_r    <= start_r[31:0];
            shadow_hi_r    <= start_r[63:32];
            shadow_count_r <= '0;
          end
          TRACK_NEXT, TRACK_RUN: begin
            shadow_lo_r    <= cur_start_r[31:0];
            shadow_hi_r    <= cur_start_r[63:32];
            shadow_pend_r  <= 1'b0;
            shadow_count_r <= cycle_count_r;
          end
          default: ;
        endcase
      end

      // Enable and stop, a stop applying a pending swap at once
      if (write_ctrl) begin
        enable_r <= reg_wdata_r[0];
      end
      if (stop_run) begin
        state_r          <= TRACK_STOP;
        cyc_known_r      <= 1'b0;
        prev_valid_r     <= 1'b0;
        from_enable_r    <= 1'b0;
        swap_pend_r      <= 1'b0;
        swap_min_valid_r <= 1'b0;
        swap_calc_r      <= '0;
        if (swap_pend_r) begin
          active_bank_r <= !active_bank_r;
          o_swap        <= 1'b1;
        end
      end

      // Swap requests
      if (swap_now) begin
        active_bank_r <= !active_bank_r;
        o_swap        <= 1'b1;
      end else if (write_swap && !swap_pend_r && !stop_run) begin
        swap_pend_r      <= 1'b1;
        swap_min_valid_r <= 1'b0;
        swap_calc_r      <= 2'd1;
      end
      if (swap_retime) begin
        swap_min_valid_r <= 1'b0;
        swap_calc_r      <= 2'd1;
      end
    end
  end

  // Arithmetic stages without reset. The distance is measured from local time
  // a cycle old, so that its subtracts start at a flop. That time already
  // follows any step that led here.
  always_ff @(posedge i_clk) begin
    if (state_r == TRACK_DIFF && diff_step_r == 2'd0) begin
      diff_lo_r    <= {1'b0, now_ns_r[31:0]} - {1'b0, shadow_lo_r};
      diff_hi_r    <= now_ns_r[63:32] - shadow_hi_r;
      diff_hi_m1_r <= now_ns_r[63:32] - shadow_hi_r - 32'd1;
      snap_lo_r    <= now_ns_r[31:0];
      snap_hi_r    <= now_ns_r[63:32];
    end
    if (state_r == TRACK_DIFF && diff_step_r == 2'd1) begin
      snap_hi_m1_r <= snap_hi_r - 32'd1;
    end

    if (state_r == TRACK_NEXT && !next_step_r) begin
      next_lo_r     <= {1'b0, cur_start_r[31:0]} + {1'b0, cur_len_r};
      next_hi_r     <= cur_start_r[63:32];
      next_hi_inc_r <= cur_start_r[63:32] + 32'd1;
    end

    case (swap_calc_r)
      2'd1: begin
        swap_frac_sum_r <= {1'b0, now_frac_r} + {1'b0, SWAP_MARGIN_FRAC};
        swap_ns_r       <= now_ns_r;
      end
      2'd2: swap_lo_sum_r <= {1'b0, swap_ns_r[31:0]} + {1'b0, swap_add};
      2'd3:
      swap_min_r <= {
        swap_lo_sum_r[32] ? swap_ns_r[63:32] + 32'd1 : swap_ns_r[63:32], swap_lo_sum_r[31:0]
      };
      default: ;
    endcase
  end

  // The reached start is now as measured less the remainder
  nk_sched_div u_div (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (div_start),
      .i_dividend ({rem_hi_r, rem_lo_r}),
      .i_divisor  (cur_len_r),
      // verilator lint_off PINCONNECTEMPTY
      .o_busy     (),
      // verilator lint_on PINCONNECTEMPTY
      .o_done     (div_done),
      .o_quotient (div_quotient),
      .o_remainder(div_remainder)
  );

  assign div_start_lo = {1'b0, snap_lo_r} - {1'b0, div_remainder};

  // ==========================================================================
  // Spent windows
  // ==========================================================================

  // The latest local time reached, up to the local time of the previous
  // cycle. Local time falls only at a backward step, so the mark follows now
  // until then and holds afterwards until now passes it again. That compare
  // is made in halves a cycle earlier, and the one made in the cycle of the
  // step is not used, because it still holds the old mark. In the cycle of a
  // step the mark therefore includes the cycle that announced the step, in
  // which a window may have fired.
  logic [TIME_NS_W-1:0] reached_r;
  logic                 behind_r;
  logic                 behind_age_r;
  logic                 above_hi_gt_r;
  logic                 above_hi_eq_r;
  logic                 above_lo_gt_r;
  logic                 mark_now;
  logic [TIME_NS_W-1:0] mark;
  logic [TIME_NS_W-1:0] floor_r;

  always_ff @(posedge i_clk) begin
    above_hi_gt_r <= i_now.ns[63:32] > reached_r[63:32];
    above_hi_eq_r <= i_now.ns[63:32] == reached_r[63:32];
    above_lo_gt_r <= i_now.ns[31:0] > reached_r[31:0];
  end

  assign mark_now = !behind_r
                 || (behind_age_r && (above_hi_gt_r || (above_hi_eq_r && above_lo_gt_r)));
  assign mark = mark_now ? now_ns_r : reached_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reached_r    <= '0;
      behind_r     <= 1'b0;
      behind_age_r <= 1'b0;
    end else begin
      reached_r    <= mark;
      behind_age_r <= 1'b1;
      if (start_run) begin
        behind_r <= 1'b0;
      end else if (step_in && i_step_back) begin
        behind_r     <= 1'b1;
        behind_age_r <= 1'b0;
      end else if (mark_now) begin
        behind_r <= 1'b0;
      end
    end
  end

  // Every window at or before the floor has fired, been passed or been taken,
  // so a walk reloaded after a step offers none of them. A forward step takes
  // the mark from before it, so the windows that it passes are still offered
  // and skipped by the egress, and the windows taken ahead of it are offered
  // again, because the egress drops them. A backward step raises the floor to
  // the later of the mark and the last window taken, because the egress keeps
  // what it has taken. That compare is made in halves a cycle after the
  // step, and the floor is set a cycle later, well before the reloaded walk
  // checks a window.
  logic [TIME_NS_W-1:0] take_last_r;
  logic [TIME_NS_W-1:0] back_mark_r;
  logic [TIME_NS_W-1:0] back_take_r;
  logic [          1:0] back_calc_r;
  logic                 back_hi_gt_r;
  logic                 back_hi_eq_r;
  logic                 back_lo_gt_r;
  logic                 back_above;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_run || (step_in && !i_step_back)) begin
      take_last_r <= '0;
    end else if (i_win_take) begin
      take_last_r <= o_win.start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_in && i_step_back) begin
      back_mark_r <= mark;
      back_take_r <= take_last_r;
    end

    back_hi_gt_r <= back_mark_r[63:32] > back_take_r[63:32];
    back_hi_eq_r <= back_mark_r[63:32] == back_take_r[63:32];
    back_lo_gt_r <= back_mark_r[31:0] > back_take_r[31:0];
  end

  assign back_above = back_hi_gt_r || (back_hi_eq_r && back_lo_gt_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_r     <= '0;
      back_calc_r <= '0;
    end else begin
      back_calc_r <= {back_calc_r[0], 1'b0};
      if (start_run) begin
        floor_r     <= '0;
        back_calc_r <= '0;
      end else if (step_in && !i_step_back) begin
        floor_r     <= mark;
        back_calc_r <= '0;
      end else if (step_in) begin
        back_calc_r <= 2'b01;
      end else if (back_calc_r[1]) begin
        floor_r <= back_above ? back_mark_r : back_take_r;
      end
    end
  end

  always_comb begin
    o_cyc            = '0;
    o_cyc.running    = cyc_known_r;
    o_cyc.cur_start  = cur_start_r;
    o_cyc.cur_bank   = active_bank_r;
    o_cyc.prev_valid = prev_valid_r;
    o_cyc.prev_start = prev_start_r;
    o_cyc.prev_bank  = prev_bank_r;
  end

  // ==========================================================================
  // Entry RAMs and longest gap
  // ==========================================================================

  logic                                    gen_issue;
  logic                                    gen_rd_bank;
  logic            [      IDX_W-1:0]       gen_rd_idx;
  nk_sched_entry_t                         ram_rdata;
  logic            [SCHED_BANKS-1:0]       reg_changed;
  logic            [SCHED_BANKS-1:0][31:0] gap;
  logic            [SCHED_BANKS-1:0]       sorted;
  logic                                    walk_issue;
  logic                                    walk_rd_bank;
  logic            [      IDX_W-1:0]       walk_rd_idx;
  logic                                    seek_issue;
  logic                                    seek_rd_bank;
  logic            [      IDX_W-1:0]       seek_rd_idx;
  logic                                    scan_valid;
  logic                                    scan_bank;
  logic                                    tbl_refused;
  logic                                    tbl_write;
  logic            [SCHED_BANKS-1:0]       walk_banks;
  logic                                    gen_active;
  logic                                    gen_bank;
  logic                                    seek_busy;

  // While the schedule runs, entry writes to the active bank, and to either
  // bank while a swap is pending, are refused
  assign tbl_refused = enable_r && ((i_tbl_wbank == active_bank_r) || swap_pend_r);
  assign tbl_write   = i_tbl_we && !tbl_refused;

  // Every accepted write of a bank setting scans the bank again
  always_comb begin
    reg_changed = '0;
    if (reg_write_r && !o_reg_err) begin
      case (reg_word_r)
        SREG_CYCLE_LEN0, SREG_ENTRIES0: reg_changed[0] = 1'b1;
        SREG_CYCLE_LEN1, SREG_ENTRIES1: reg_changed[1] = 1'b1;
        default:                        ;
      endcase
    end
  end

  // Banks that the walk or the search may read
  always_comb begin
    walk_banks = '0;
    if (gen_active) begin
      walk_banks[gen_bank] = 1'b1;
    end
    if (seek_busy) begin
      walk_banks[seek_rd_bank] = 1'b1;
    end
  end

  // The search and the walk share the walk's read port and never overlap
  assign gen_issue   = walk_issue || seek_issue;
  assign gen_rd_bank = seek_issue ? seek_rd_bank : walk_rd_bank;
  assign gen_rd_idx  = seek_issue ? seek_rd_idx : walk_rd_idx;

  nk_sched_banks #(
      .SCHED_DEPTH(SCHED_DEPTH)
  ) u_banks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tbl_we    (tbl_write),
      .i_tbl_wbank (i_tbl_wbank),
      .i_tbl_widx  (i_tbl_widx),
      .i_tbl_wdata (i_tbl_wdata),
      .i_tbl_re    (i_tbl_re),
      .i_tbl_rbank (i_tbl_rbank),
      .i_tbl_ridx  (i_tbl_ridx),
      .o_tbl_rdata (o_tbl_rdata),
      .i_walk_re   (gen_issue),
      .i_walk_bank (gen_rd_bank),
      .i_walk_idx  (gen_rd_idx),
      .o_walk_rdata(ram_rdata),
      .i_walk_banks(walk_banks),
      .i_changed   (reg_changed),
      .i_entries   (entries_r),
      .i_cycle_len (cycle_len_r),
      .o_gap       (gap),
      .o_sorted    (sorted),
      .o_gap_busy  (o_gap_busy),
      .o_scan_valid(scan_valid),
      .o_scan_bank (scan_bank)
  );

  assign o_max_gap = gap[active_bank_r];

  // ==========================================================================
  // Window walk
  // ==========================================================================

  // The walk reads the entries of one cycle in order, at most one cycle
  // ahead of the current one
  logic gen_on;
  logic gen_ahead;
  logic gen_idle;
  logic gen_flush;
  logic gen_restart_cur;
  logic gen_restart_next;
  logic gen_keep;
  logic gen_load;
  logic commit_walk_r;
  logic walk_idle;
  logic seek_done;
  logic [SCHED_CNT_W-1:0] seek_first;

  assign gen_on   = (state_r == TRACK_NEXT || state_r == TRACK_RUN || state_r == TRACK_WAIT);

  // The walk keeps a look-ahead cycle across the boundary when it was read
  // from the bank that the boundary selected
  assign gen_keep = gen_active && gen_ahead && (gen_bank == next_bank);

  always_comb begin
    gen_flush        = 1'b0;
    gen_restart_cur  = 1'b0;
    gen_restart_next = 1'b0;
    if (!gen_on || step_in || stop_run) begin
      gen_flush = 1'b1;
    end else if (diff_done && commit_catch) begin
      gen_flush = 1'b1;
    end else if (advance) begin
      if (!gen_keep) begin
        gen_flush       = 1'b1;
        gen_restart_cur = 1'b1;
      end
    end else if (decision_ok && gen_active && gen_ahead && gen_bank != next_bank) begin
      gen_flush        = 1'b1;
      gen_restart_next = 1'b1;
    end else if (decision_ok && gen_idle && !gen_ahead) begin
      gen_restart_next = 1'b1;
    end
  end

  // The first walk after a catch-up starts on the current cycle, from the
  // entry that the search finds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_walk_r <= 1'b0;
    end else begin
      commit_walk_r <= diff_done && commit_catch;
    end
  end

  assign gen_load = (seek_done && !gen_flush) || gen_restart_cur || gen_restart_next;
  assign gen_idle = walk_idle && !seek_busy;

  nk_sched_seek #(
      .SCHED_DEPTH(SCHED_DEPTH)
  ) u_seek (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (commit_walk_r && !gen_flush),
      .i_abort     (gen_flush),
      .i_sorted    (sorted[active_bank_r]),
      .i_bank      (active_bank_r),
      .i_count     (entries_r[active_bank_r]),
      .i_cycle_len (cur_len_r),
      .i_base      (cur_start_r),
      .i_floor     (floor_r),
      .i_now_valid (!rem_hi_r[31]),
      .i_now_offset(rem_lo_r),
      .i_host_read (i_tbl_re),
      .o_busy      (seek_busy),
      .o_done      (seek_done),
      .o_first     (seek_first),
      .o_rd_valid  (seek_issue),
      .o_rd_bank   (seek_rd_bank),
      .o_rd_idx    (seek_rd_idx),
      .i_rd_offset (ram_rdata.offset)
  );

  logic walk_win_valid;
  logic step_show_r;
  logic step_after_r;

  // The stream head is the next window, or the walk has found none through
  // the look-ahead cycle. During a catch-up and at a boundary it is not yet
  // known.
  assign o_win_known = (state_r == TRACK_RUN || state_r == TRACK_WAIT)
                    && (walk_win_valid || (gen_idle && gen_ahead));

  // Windows are withdrawn in the cycle that shows the stepped time and in the
  // next, ahead of the flush that the step starts here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_show_r  <= 1'b0;
      step_after_r <= 1'b0;
    end else begin
      step_show_r  <= i_step_next;
      step_after_r <= step_show_r;
    end
  end

  assign o_win_valid = walk_win_valid && !step_show_r && !step_after_r;

  nk_sched_walk #(
      .PORT_ID    (PORT_ID),
      .SCHED_DEPTH(SCHED_DEPTH)
  ) u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (gen_flush),
      .i_load        (gen_load),
      .i_load_ahead  (gen_restart_next),
      .i_load_bank   (seek_done ? active_bank_r : next_bank),
      .i_load_base   (seek_done ? cur_start_r : next_start_r),
      .i_load_len    (seek_done ? cur_len_r : cycle_len_r[next_bank]),
      .i_load_count  (seek_done ? entries_r[active_bank_r] : entries_r[next_bank]),
      .i_load_first  (seek_done ? seek_first : '0),
      .i_keep        (advance && gen_keep),
      .i_floor       (floor_r),
      .i_host_read   (i_tbl_re),
      .o_active      (gen_active),
      .o_ahead       (gen_ahead),
      .o_bank        (gen_bank),
      .o_idle        (walk_idle),
      .o_rd_valid    (walk_issue),
      .o_rd_bank     (walk_rd_bank),
      .o_rd_idx      (walk_rd_idx),
      .i_rd_data     (ram_rdata),
      .o_win_valid   (walk_win_valid),
      .o_win         (o_win),
      .i_win_take    (i_win_take),
      .i_rearm       (start_run || o_swap),
      .o_order_errors(order_errors),
      .o_fault_req   (o_fault_req),
      .o_fault       (o_fault),
      .i_fault_ack   (i_fault_ack)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_entries_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    entries_r[0] <= DEPTH_LIMIT && entries_r[1] <= DEPTH_LIMIT);

  a_len_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_len_r >= CYCLE_LEN_MIN && cur_len_r <= CYCLE_LEN_MAX);

  a_step_withdrawn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid && $past(
      i_rst_n, 2
  ) |-> !o_win_valid);

  a_no_write_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tbl_write && enable_r |-> i_tbl_wbank != active_bank_r);

  a_stopped_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == TRACK_STOP |-> !walk_win_valid && !cyc_known_r && !swap_pend_r);

  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(walk_issue && seek_issue));

  a_scan_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scan_valid && gen_active |-> scan_bank != gen_bank);

  a_scan_apart_seek :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scan_valid && seek_busy |-> scan_bank != seek_rd_bank);

  a_mark_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_r && $past(
      enable_r
  ) && $past(
      enable_r, 2
  ) |-> reached_r >= $past(
      reached_r
  ));

  a_gap_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_ctrl || write_swap |-> !o_gap_busy);

`endif

endmodule
