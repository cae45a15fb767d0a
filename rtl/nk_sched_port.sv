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

    // Registered local time and step
    input nk_time_t i_now,
    input logic     i_step_valid,
    input logic     i_tt_enable,

    // Register access, one strobe per access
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
    output logic          [31:0] o_max_gap,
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
    TRACK_WAIT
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
  logic         [           31:0]                  order_errors_r;
  logic         [           31:0]                  cycle_start_hi_latch_r;
  logic         [  TIME_NS_W-1:0]                  cur_start_r;
  logic         [           31:0]                  cur_len_r;
  logic                                            prev_valid_r;
  logic         [  TIME_NS_W-1:0]                  prev_start_r;
  logic                                            prev_bank_r;
  logic                                            cyc_known_r;
  track_state_e                                    state_r;
  logic                                            swap_pend_r;

  logic                                            write_ctrl;
  logic                                            write_swap;
  logic                                            bank_writable;
  logic                                            reg_bank;
  logic                                            len_ok;
  logic                                            count_ok;

  // Bank of a CYCLE_LEN or ENTRIES access
  assign reg_bank = (i_reg_word == SREG_CYCLE_LEN1) || (i_reg_word == SREG_ENTRIES1);
  assign bank_writable = !enable_r || ((reg_bank != active_bank_r) && !swap_pend_r);
  assign len_ok = (i_reg_wdata >= CYCLE_LEN_MIN) && (i_reg_wdata <= CYCLE_LEN_MAX);
  assign count_ok = i_reg_wdata <= 32'(SCHED_DEPTH);

  // Refusals and unmapped words
  always_comb begin
    o_reg_err = 1'b0;
    if (i_reg_word > SREG_ORDER_ERRORS) begin
      o_reg_err = 1'b1;
    end else if (i_reg_write) begin
      case (i_reg_word)
        SREG_START_LO, SREG_START_HI:     o_reg_err = enable_r;
        SREG_CYCLE_LEN0, SREG_CYCLE_LEN1: o_reg_err = !bank_writable || !len_ok;
        SREG_ENTRIES0, SREG_ENTRIES1:     o_reg_err = !bank_writable || !count_ok;
        default:                          o_reg_err = 1'b0;
      endcase
    end
  end

  always_comb begin
    o_reg_rdata = '0;
    case (i_reg_word)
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
      SREG_ORDER_ERRORS: o_reg_rdata = order_errors_r;
      default: o_reg_rdata = '0;
    endcase
  end

  assign write_ctrl = i_reg_write && !o_reg_err && (i_reg_word == SREG_CTRL);
  assign write_swap = i_reg_write && (i_reg_word == SREG_SWAP) && i_reg_wdata[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r                <= '0;
      cycle_len_r            <= {SCHED_BANKS{CYCLE_LEN_RESET}};
      entries_r              <= '0;
      cycle_start_hi_latch_r <= '0;
    end else begin
      if (i_reg_write && !o_reg_err) begin
        case (i_reg_word)
          SREG_START_LO:   start_r[31:0] <= i_reg_wdata;
          SREG_START_HI:   start_r[63:32] <= i_reg_wdata;
          SREG_CYCLE_LEN0: cycle_len_r[0] <= i_reg_wdata;
          SREG_CYCLE_LEN1: cycle_len_r[1] <= i_reg_wdata;
          SREG_ENTRIES0:   entries_r[0] <= i_reg_wdata[SCHED_CNT_W-1:0];
          SREG_ENTRIES1:   entries_r[1] <= i_reg_wdata[SCHED_CNT_W-1:0];
          default:         ;
        endcase
      end
      if (i_reg_read && i_reg_word == SREG_CYCLE_START_LO) begin
        cycle_start_hi_latch_r <= cur_start_r[63:32];
      end
    end
  end

  assign o_active_bank  = active_bank_r;
  assign o_swap_pending = swap_pend_r;
  assign o_running      = enable_r;
  assign o_tt_active    = enable_r && i_tt_enable;

  // ==========================================================================
  // Boundary and swap compares
  // ==========================================================================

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
  // whole ns, added over three cycles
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

  // A catch-up walks whole cycles forward on shadow copies of the cycle start
  // and count. The remaining distance and the start are each kept as two
  // halves whose borrow or carry reaches the upper half one cycle later. A
  // backward step leaves the cycle where it is, because a window that has
  // fired must not fire again.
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

  logic        rem_hi_zero;
  logic        rem_hi_pos;
  logic        catch_go;
  logic [32:0] rem_lo_sub;
  logic [32:0] shadow_lo_add;
  logic        diff_neg;
  logic        diff_ge_len;
  logic        diff_done;

  logic        start_run;
  logic        stop_run;
  logic        step_in;
  logic        advance;
  logic        commit_catch;
  logic        swap_now;

  assign start_run = write_ctrl && i_reg_wdata[0] && !enable_r;
  assign stop_run = write_ctrl && !i_reg_wdata[0] && enable_r;
  assign step_in = i_step_valid && enable_r && (state_r != TRACK_STOP) && !stop_run;

  // The true upper half is rem_hi_r minus the pending borrow
  assign rem_hi_zero = (rem_hi_r == '0 && !rem_pend_r) || (rem_hi_r == 32'd1 && rem_pend_r);
  assign rem_hi_pos = !rem_hi_r[31] && ((rem_hi_r[30:1] != '0) || (rem_hi_r[0] && !rem_pend_r));

  assign catch_go = rem_hi_pos || (rem_hi_zero && rem_lo_r >= cur_len_r);

  assign rem_lo_sub = {1'b0, rem_lo_r} - {1'b0, cur_len_r};
  assign shadow_lo_add = {1'b0, shadow_lo_r} + {1'b0, cur_len_r};

  assign diff_neg = rem_hi_r[31];
  assign diff_ge_len = (rem_hi_r != '0) || (rem_lo_r >= cur_len_r);
  assign diff_done = (state_r == TRACK_DIFF) && (diff_step_r == 2'd2) && !step_in;

  assign commit_catch = diff_done && !(from_enable_r && diff_neg) && (diff_neg || !diff_ge_len);
  assign advance       = reached && (state_r == TRACK_RUN || state_r == TRACK_WAIT) && !step_in
                      && !stop_run;
  assign swap_now = write_swap && !enable_r;
  assign swap_retime = commit_catch && swap_pend_r;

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
              state_r       <= TRACK_CATCH;
            end else begin
              // A start ahead of local time is reached only by a backward
              // step during a catch-up, and it is kept
              from_enable_r <= 1'b0;
              cur_start_r   <= {shadow_hi_r, shadow_lo_r};
              cycle_count_r <= shadow_count_r;
              prev_valid_r  <= 1'b0;
              cyc_known_r   <= 1'b1;
              next_step_r   <= 1'b0;
              state_r       <= TRACK_NEXT;
            end
          end
        end

        TRACK_CATCH: begin
          if (catch_go) begin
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
        cyc_known_r  <= 1'b0;
        prev_valid_r <= 1'b0;
        diff_step_r  <= '0;
        state_r      <= TRACK_DIFF;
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
        enable_r <= i_reg_wdata[0];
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

  // Arithmetic stages without reset
  always_ff @(posedge i_clk) begin
    if (state_r == TRACK_DIFF && diff_step_r == 2'd0) begin
      diff_lo_r    <= {1'b0, i_now.ns[31:0]} - {1'b0, shadow_lo_r};
      diff_hi_r    <= i_now.ns[63:32] - shadow_hi_r;
      diff_hi_m1_r <= i_now.ns[63:32] - shadow_hi_r - 32'd1;
    end

    if (state_r == TRACK_NEXT && !next_step_r) begin
      next_lo_r     <= {1'b0, cur_start_r[31:0]} + {1'b0, cur_len_r};
      next_hi_r     <= cur_start_r[63:32];
      next_hi_inc_r <= cur_start_r[63:32] + 32'd1;
    end

    case (swap_calc_r)
      2'd1: begin
        swap_frac_sum_r <= {1'b0, i_now.frac} + {1'b0, SWAP_MARGIN_FRAC};
        swap_ns_r       <= i_now.ns;
      end
      2'd2: swap_lo_sum_r <= {1'b0, swap_ns_r[31:0]} + {1'b0, swap_add};
      2'd3:
      swap_min_r <= {
        swap_lo_sum_r[32] ? swap_ns_r[63:32] + 32'd1 : swap_ns_r[63:32], swap_lo_sum_r[31:0]
      };
      default: ;
    endcase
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
  // Entry RAM
  // ==========================================================================

  logic                      ram_re;
  logic            [IDX_W:0] ram_raddr;
  nk_sched_entry_t           ram_rdata;
  logic                      gen_issue;
  logic            [IDX_W:0] gen_addr;

  // Host reads go first, and the walk waits a cycle
  assign ram_re    = i_tbl_re || gen_issue;
  assign ram_raddr = i_tbl_re ? {i_tbl_rbank, i_tbl_ridx} : gen_addr;

  nk_ram_1r1w #(
      .DEPTH(SCHED_BANKS * SCHED_DEPTH),
      .WIDTH($bits(nk_sched_entry_t))
  ) u_entries (
      .i_clk  (i_clk),
      .i_we   (i_tbl_we),
      .i_waddr({i_tbl_wbank, i_tbl_widx}),
      .i_wdata(i_tbl_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  assign o_tbl_rdata = ram_rdata;

  // ==========================================================================
  // Window walk
  // ==========================================================================

  // The walk reads the entries of one cycle in order, at most one cycle
  // ahead of the current one. One entry is read at a time, and the output
  // register and one stage behind it hold the next two windows.
  logic                              gen_on;
  logic                              gen_active_r;
  logic                              gen_ahead_r;
  logic                              gen_bank_r;
  logic            [  TIME_NS_W-1:0] gen_base_r;
  logic            [           31:0] gen_len_r;
  logic            [SCHED_CNT_W-1:0] gen_count_r;
  logic            [SCHED_CNT_W-1:0] gen_idx_r;
  logic                              gen_first_r;
  logic            [           31:0] gen_last_off_r;
  logic                              gen_issued;
  logic                              gen_idle;
  logic                              gen_flush;
  logic                              gen_restart_cur;
  logic                              gen_restart_next;
  logic                              gen_keep;

  logic                              rd_pend_r;
  logic                              d_valid_r;
  nk_sched_entry_t                   d_entry_r;
  logic                              d_in_order;
  logic                              a_valid_r;
  logic            [           32:0] a_lo_r;
  logic            [           31:0] a_hi_r;
  logic            [           31:0] a_hi_inc_r;
  logic            [           31:0] a_cycle_len_r;
  logic            [           31:0] a_len_r;
  logic            [       VL_W-1:0] a_vl_r;
  logic                              a_sync_r;
  logic                              out_free;

  logic                              order_logged_r;
  logic                              fault_pend_r;
  nk_fault_t                         fault_r;

  assign gen_on     = (state_r == TRACK_NEXT || state_r == TRACK_RUN || state_r == TRACK_WAIT);
  assign gen_issued = (gen_idx_r == gen_count_r);
  assign gen_idle   = !gen_active_r || (gen_issued && !rd_pend_r && !d_valid_r);
  assign out_free   = !o_win_valid || i_win_take;

  // The walk keeps a look-ahead cycle across the boundary when it was read
  // from the bank that the boundary selected
  assign gen_keep   = gen_active_r && gen_ahead_r && (gen_bank_r == next_bank);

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
    end else if (decision_ok && gen_active_r && gen_ahead_r && gen_bank_r != next_bank) begin
      gen_flush        = 1'b1;
      gen_restart_next = 1'b1;
    end else if (decision_ok && gen_idle && !gen_ahead_r) begin
      gen_restart_next = 1'b1;
    end
  end

  // The first walk after a catch-up starts on the current cycle
  logic commit_walk_r;

  assign gen_issue = gen_active_r && !gen_issued && !rd_pend_r && !d_valid_r && !a_valid_r
                  && !i_tbl_re && !gen_flush && !commit_walk_r;
  assign gen_addr = {gen_bank_r, gen_idx_r[IDX_W-1:0]};

  assign d_in_order = (gen_first_r || d_entry_r.offset > gen_last_off_r)
                   && (d_entry_r.offset < gen_len_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r   <= 1'b0;
      gen_ahead_r    <= 1'b0;
      gen_idx_r      <= '0;
      gen_count_r    <= '0;
      gen_first_r    <= 1'b1;
      rd_pend_r      <= 1'b0;
      d_valid_r      <= 1'b0;
      a_valid_r      <= 1'b0;
      o_win_valid    <= 1'b0;
      commit_walk_r  <= 1'b0;
      order_errors_r <= '0;
      order_logged_r <= 1'b0;
      fault_pend_r   <= 1'b0;
    end else begin
      commit_walk_r <= diff_done && commit_catch;
      rd_pend_r     <= gen_issue;
      d_valid_r     <= rd_pend_r && !gen_flush;

      if (gen_issue) begin
        gen_idx_r <= gen_idx_r + 1'b1;
      end

      // Order check and window start, low half
      if (d_valid_r && !gen_flush) begin
        if (d_in_order) begin
          gen_first_r    <= 1'b0;
          gen_last_off_r <= d_entry_r.offset;
          a_valid_r      <= 1'b1;
        end else begin
          order_errors_r <= order_errors_r + 1'b1;
          if (!order_logged_r) begin
            order_logged_r <= 1'b1;
            fault_pend_r   <= 1'b1;
          end
        end
      end

      // Output register
      if (i_win_take) begin
        o_win_valid <= 1'b0;
      end
      if (a_valid_r && out_free) begin
        a_valid_r   <= 1'b0;
        o_win_valid <= 1'b1;
      end

      if (gen_flush) begin
        gen_active_r <= 1'b0;
        gen_ahead_r  <= 1'b0;
        a_valid_r    <= 1'b0;
        o_win_valid  <= 1'b0;
      end
      if (commit_walk_r && !gen_flush) begin
        gen_active_r <= 1'b1;
        gen_ahead_r  <= 1'b0;
        gen_idx_r    <= '0;
        gen_count_r  <= entries_r[active_bank_r];
        gen_first_r  <= 1'b1;
      end
      if (gen_restart_cur) begin
        gen_active_r <= 1'b1;
        gen_ahead_r  <= 1'b0;
        gen_idx_r    <= '0;
        gen_count_r  <= entries_r[next_bank];
        gen_first_r  <= 1'b1;
      end else if (gen_restart_next) begin
        gen_active_r <= 1'b1;
        gen_ahead_r  <= 1'b1;
        gen_idx_r    <= '0;
        gen_count_r  <= entries_r[next_bank];
        gen_first_r  <= 1'b1;
      end else if (advance && gen_keep) begin
        gen_ahead_r <= 1'b0;
      end

      // One order fault per start or swap
      if (start_run || o_swap) begin
        order_logged_r <= 1'b0;
      end
      if (i_fault_ack) begin
        fault_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pend_r) begin
      d_entry_r <= ram_rdata;
    end

    if (commit_walk_r && !gen_flush) begin
      gen_bank_r <= active_bank_r;
      gen_base_r <= cur_start_r;
      gen_len_r  <= cur_len_r;
    end
    if (gen_restart_cur || gen_restart_next) begin
      gen_bank_r <= next_bank;
      gen_base_r <= next_start_r;
      gen_len_r  <= cycle_len_r[next_bank];
    end

    if (d_valid_r && d_in_order && !gen_flush) begin
      a_lo_r        <= {1'b0, gen_base_r[31:0]} + {1'b0, d_entry_r.offset};
      a_hi_r        <= gen_base_r[63:32];
      a_hi_inc_r    <= gen_base_r[63:32] + 32'd1;
      a_cycle_len_r <= gen_len_r;
      a_len_r       <= d_entry_r.len;
      a_vl_r        <= d_entry_r.vl;
      a_sync_r      <= d_entry_r.sync;
    end

    if (a_valid_r && out_free) begin
      o_win.start     <= {a_lo_r[32] ? a_hi_inc_r : a_hi_r, a_lo_r[31:0]};
      o_win.cycle_len <= a_cycle_len_r;
      o_win.len       <= a_len_r;
      o_win.vl        <= a_vl_r;
      o_win.sync      <= a_sync_r;
    end

    if (d_valid_r && !d_in_order && !order_logged_r && !gen_flush) begin
      fault_r <= '{code: FAULT_SCHED_ORDER, port: PORT_W'(PORT_ID), vl: d_entry_r.vl};
    end
  end

  assign o_fault_req = fault_pend_r;
  assign o_fault     = fault_r;

  // ==========================================================================
  // Longest gap
  // ==========================================================================

  // A walk of a whole cycle from its first entry, without a flush, measures
  // the gaps between consecutive windows and the gap across the boundary
  logic                         gap_on_r;
  logic [           32:0]       gap_prev_end_r;
  logic [           32:0]       gap_wrap_base_r;
  logic                         gap_fold_r;
  logic [           33:0]       gap_diff_r;
  logic [           31:0]       gap_max_r;
  logic [            1:0]       gap_final_r;
  logic [           33:0]       gap_wrap_r;
  logic                         gap_any_r;
  logic [SCHED_BANKS-1:0]       gap_known_r;
  logic [SCHED_BANKS-1:0][31:0] gap_val_r;
  logic [           31:0]       gap_diff_sat;
  logic [           31:0]       gap_wrap_sat;
  logic                         gap_start;
  logic                         gap_close;
  logic [SCHED_BANKS-1:0]       gap_clear;
  logic                         gap_fin_bank_r;
  logic                         gap_fin_any_r;
  logic [           31:0]       gap_fin_max_r;

  function automatic logic [31:0] saturate_gap(input logic [33:0] value);
    if (value[33]) begin
      return '0;
    end else if (value[32]) begin
      return '1;
    end
    return value[31:0];
  endfunction

  assign gap_start = (commit_walk_r && !gen_flush) || gen_restart_cur || gen_restart_next;
  assign gap_close    = gap_on_r && gen_active_r && gen_issued && !rd_pend_r && !d_valid_r
                     && !gap_fold_r && !gen_flush;
  assign gap_diff_sat = saturate_gap(gap_diff_r);
  assign gap_wrap_sat = saturate_gap(gap_wrap_r);

  // A write to a bank forgets its gap
  always_comb begin
    gap_clear = '0;
    if (i_tbl_we) begin
      gap_clear[i_tbl_wbank] = 1'b1;
    end
    if (i_reg_write && !o_reg_err) begin
      case (i_reg_word)
        SREG_CYCLE_LEN0, SREG_ENTRIES0: gap_clear[0] = 1'b1;
        SREG_CYCLE_LEN1, SREG_ENTRIES1: gap_clear[1] = 1'b1;
        default:                        ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_on_r    <= 1'b0;
      gap_fold_r  <= 1'b0;
      gap_final_r <= '0;
      gap_known_r <= '0;
      gap_val_r   <= '0;
      gap_max_r   <= '0;
      gap_any_r   <= 1'b0;
    end else begin
      gap_fold_r <= 1'b0;
      if (gap_fold_r && gap_diff_sat > gap_max_r) begin
        gap_max_r <= gap_diff_sat;
      end

      if (d_valid_r && d_in_order && !gen_flush && gap_on_r) begin
        gap_fold_r <= !gen_first_r;
        gap_any_r  <= 1'b1;
      end

      // Closing gap across the boundary, then the bank's result. The walk
      // may already have moved on, so the pass is kept aside.
      if (gap_close) begin
        gap_final_r    <= 2'd1;
        gap_on_r       <= 1'b0;
        gap_fin_bank_r <= gen_bank_r;
        gap_fin_any_r  <= gap_any_r;
        gap_fin_max_r  <= gap_max_r;
      end
      if (gap_final_r == 2'd1) begin
        gap_final_r <= 2'd2;
      end
      if (gap_final_r == 2'd2) begin
        gap_final_r <= '0;
        gap_val_r[gap_fin_bank_r] <= !gap_fin_any_r ? '0
                                   : (gap_wrap_sat > gap_fin_max_r) ? gap_wrap_sat : gap_fin_max_r;
      end

      if (gen_flush) begin
        gap_on_r <= 1'b0;
      end
      if (gap_start) begin
        gap_on_r  <= 1'b1;
        gap_max_r <= '0;
        gap_any_r <= 1'b0;
      end

      gap_known_r <= gap_known_r & ~gap_clear;
      if (gap_final_r == 2'd2 && !gap_clear[gap_fin_bank_r]) begin
        gap_known_r[gap_fin_bank_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_valid_r && d_in_order && !gen_flush) begin
      gap_prev_end_r <= {1'b0, d_entry_r.offset} + {1'b0, d_entry_r.len};
      gap_diff_r     <= {2'b0, d_entry_r.offset} - {1'b0, gap_prev_end_r};
      if (gen_first_r) begin
        gap_wrap_base_r <= {1'b0, gen_len_r} + {1'b0, d_entry_r.offset};
      end
    end
    if (gap_final_r == 2'd1) begin
      gap_wrap_r <= {1'b0, gap_wrap_base_r} - {1'b0, gap_prev_end_r};
    end
  end

  assign o_max_gap = gap_known_r[active_bank_r] ? gap_val_r[active_bank_r] : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_win_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_win_valid && !i_win_take && !gen_flush |=> o_win_valid && $stable(
      o_win
  ));

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_take |-> o_win_valid);

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_tbl_re && gen_issue));

  a_idx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gen_issue |-> 32'(gen_idx_r) < SCHED_DEPTH);

  a_entries_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    entries_r[0] <= DEPTH_LIMIT && entries_r[1] <= DEPTH_LIMIT);

  a_len_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_len_r >= CYCLE_LEN_MIN && cur_len_r <= CYCLE_LEN_MAX);

  a_no_write_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tbl_we && enable_r |-> i_tbl_wbank != active_bank_r);

  a_stopped_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == TRACK_STOP |-> !o_win_valid && !cyc_known_r && !swap_pend_r);

  a_ahead_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    a_valid_r && o_win_valid |-> {a_lo_r[32] ? a_hi_inc_r : a_hi_r, a_lo_r[31:0]} > o_win.start);
`endif

endmodule
