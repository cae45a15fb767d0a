// ============================================================================
// nk_sync_fsm.sv : startup states, clique rules, corrections and frames
// ============================================================================

module nk_sync_fsm
  import nk_pkg::*;
  import nk_sync_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input nk_sync_cfg_t                 i_sync_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic                         i_ctrl_changed,
    input logic         [TIME_NS_W-1:0] i_now_ns,
    input logic                         i_step_valid,

    // Collection
    input logic            [         15:0] i_close_num,
    input logic            [TIME_NS_W-1:0] i_close_expect,
    input logic                            i_result_valid,
    input nk_sync_result_t                 i_result,
    input logic                            i_cs_valid,
    input logic            [ MASTER_W-1:0] i_cs_master,

    output logic o_judge,

    // Generated frames
    output logic         [NUM_NET_PORTS-1:0] o_gen_valid,
    output nk_sync_gen_t                     o_gen,
    input  logic         [NUM_NET_PORTS-1:0] i_gen_ready,

    output nk_time_cmd_t o_time_cmd,

    output nk_sync_state_e                   o_state,
    output logic                             o_synced,
    output logic           [    COUNT_W-1:0] o_members,
    output logic           [NUM_MASTERS-1:0] o_membership,
    output logic           [           31:0] o_last_correction,
    output logic                             o_reintegration,
    output logic           [           31:0] o_bias
);

  localparam logic signed [31:0] RATE_MAX = 32'sh0036_9D03;
  localparam logic signed [25:0] RATE_STEP_MAX = 26'sh008_0000;
  localparam int RATE_GAIN_SHIFT = 13;
  localparam int ACT_DELAY = 5;
  localparam int BIAS_DELAY = 8;
  localparam int GEN_LEAD_NS = 200;

  typedef enum logic [1:0] {
    SEND_NONE,
    SEND_NOW,
    SEND_AFTER_STEP
  } nk_sync_send_e;

  typedef enum logic {
    FIX_NONE,
    FIX_FIRST
  } nk_sync_fix_e;

  typedef enum logic [1:0] {
    BIAS_KEEP,
    BIAS_CLEAR,
    BIAS_LOAD,
    BIAS_UPDATE
  } nk_sync_bias_e;

  function automatic logic [COUNT_W-1:0] popcount(input logic [NUM_MASTERS-1:0] bits);
    popcount = '0;
    for (int i = 0; i < NUM_MASTERS; i++) begin
      popcount = popcount + COUNT_W'(bits[i]);
    end
  endfunction

  function automatic logic [31:0] saturate32(input logic signed [TIME_NS_W-1:0] value);
    if (value > 64'sh0000_0000_7FFF_FFFF) begin
      return 32'h7FFF_FFFF;
    end else if (value < -64'sh0000_0000_8000_0000) begin
      return 32'h8000_0000;
    end
    return value[31:0];
  endfunction

  // ==========================================================================
  // Bias estimate
  // ==========================================================================

  // -B follows bias_r within two cycles. The bias changes only well after a
  // decision, and the next close is at least SYNC_PERIOD away.
  logic signed [KEY_W-1:0] bias_r;
  logic        [     32:0] bias_neg_low_r;
  logic        [KEY_W-1:0] bias_neg_r;

  always_ff @(posedge i_clk) begin
    bias_neg_low_r <= 33'd0 - {1'b0, bias_r[31:0]};
    bias_neg_r     <= {32'd0 - bias_r[63:32] - 32'(bias_neg_low_r[32]), bias_neg_low_r[31:0]};
  end

  // ==========================================================================
  // Derived values of the last collection
  // ==========================================================================

  // The result and the close are held until the next close, so these settle
  // in the ACT_DELAY cycles before the actions use them. Every add is split
  // into 32-bit halves with a registered carry to meet the core clock.
  logic        [         32:0] close_low_r;
  logic        [         32:0] group_low_r;
  logic        [         32:0] first_low_r;
  logic        [         32:0] group_round_low_r;
  logic        [TIME_NS_W-1:0] close_launch_r;
  logic        [TIME_NS_W-1:0] group_launch_r;
  logic signed [    KEY_W-1:0] first_round_r;
  logic signed [    KEY_W-1:0] group_round_r;
  logic signed [TIME_NS_W-1:0] group_whole;
  logic signed [TIME_NS_W-1:0] first_whole;

  always_ff @(posedge i_clk) begin
    // Low halves
    close_low_r       <= {1'b0, i_close_expect[31:0]} + {1'b0, i_sync_cfg.comp_delay};
    group_low_r       <= {1'b0, i_result.group_expect[31:0]} + {1'b0, i_sync_cfg.comp_delay};
    first_low_r       <= {1'b0, i_result.first_step[31:0]} + 33'h8000;
    group_round_low_r <= {1'b0, i_result.group_step[31:0]} + 33'h8000;

    // High halves with the low carry or borrow
    close_launch_r    <= {i_close_expect[63:32] + 32'(close_low_r[32]), close_low_r[31:0]};
    group_launch_r    <= {i_result.group_expect[63:32] + 32'(group_low_r[32]), group_low_r[31:0]};
    first_round_r     <= {i_result.first_step[63:32] + 32'(first_low_r[32]), first_low_r[31:0]};
    group_round_r     <= {i_result.group_step[63:32] + 32'(group_round_low_r[32]),
                          group_round_low_r[31:0]};
  end

  assign group_whole = TIME_NS_W'(group_round_r >>> 16);
  assign first_whole = TIME_NS_W'(first_round_r >>> 16);

  // ==========================================================================
  // States
  // ==========================================================================

  nk_sync_state_e                   state_r;
  logic           [            7:0] timer_r;
  logic           [            7:0] fails_r;
  logic           [    COUNT_W-1:0] members_r;
  logic           [NUM_MASTERS-1:0] mask_r;
  logic           [NUM_MASTERS-1:0] cs_seen_r;
  logic           [            7:0] cs_left_r;

  // Decision of one collection
  nk_sync_state_e                   state_nxt;
  logic           [            7:0] timer_nxt;
  logic           [            7:0] fails_nxt;
  logic           [    COUNT_W-1:0] members_nxt;
  logic           [NUM_MASTERS-1:0] mask_nxt;
  logic           [NUM_MASTERS-1:0] cs_seen_nxt;
  logic           [            7:0] cs_left_nxt;
  logic                             reint_nxt;
  logic                             step_nxt;
  logic                             step_group_nxt;
  nk_sync_fix_e                     fix_nxt;
  nk_sync_send_e                    send_nxt;
  nk_sync_type_e                    send_type_nxt;
  logic           [           15:0] send_cycle_nxt;
  logic           [NUM_MASTERS-1:0] send_mask_nxt;
  logic           [            1:0] bias_count_r;
  logic           [            1:0] bias_count_nxt;
  nk_sync_bias_e                    bias_op_nxt;

  logic           [    COUNT_W-1:0] cp_members;
  logic           [            7:0] fails_up;
  logic                             group_ok;
  logic                             group_larger;
  logic           [    COUNT_W-1:0] mid_need;
  logic                             in_full;

  assign cp_members   = popcount(i_result.first_membership);
  assign fails_up     = (fails_r < i_sync_cfg.clique_cycles) ? fails_r + 1'b1 : fails_r;
  assign group_ok     = i_result.group_count >= i_sync_cfg.int_thresh;
  assign group_larger = group_ok && (i_result.group_count > i_result.in_count);

  // A CM count is full only when it can carry a midpoint for k
  assign mid_need = {1'b0, i_sync_cfg.k, 1'b1};
  assign in_full  = i_result.in_count >= i_sync_cfg.sync_thresh && i_result.in_count >= mid_need;

  always_comb begin
    state_nxt      = state_r;
    timer_nxt      = timer_r;
    fails_nxt      = fails_r;
    members_nxt    = members_r;
    mask_nxt       = mask_r;
    cs_seen_nxt    = cs_seen_r;
    cs_left_nxt    = cs_left_r;
    reint_nxt      = 1'b0;
    step_nxt       = 1'b0;
    step_group_nxt = 1'b0;
    fix_nxt        = FIX_NONE;
    send_nxt       = SEND_NONE;
    send_type_nxt  = SYNC_TYPE_CP;
    send_cycle_nxt = i_close_num;
    send_mask_nxt  = i_result.in_mask;

    if (i_sync_cfg.cm) begin

      // Compression master
      case (state_r)
        ST_INTEGRATE, ST_COLDSTART: begin
          if (group_ok) begin
            state_nxt      = ST_SYNC;
            members_nxt    = i_result.group_count;
            mask_nxt       = i_result.group_mask;
            fails_nxt      = '0;
            cs_seen_nxt    = '0;
            cs_left_nxt    = '0;
            step_nxt       = 1'b1;
            step_group_nxt = 1'b1;
            send_nxt       = SEND_AFTER_STEP;
            send_cycle_nxt = i_result.group_cycle;
            send_mask_nxt  = i_result.group_mask;
          end else if (state_r == ST_COLDSTART && popcount(cs_seen_r) >= i_sync_cfg.cs_thresh) begin
            state_nxt     = ST_TENTATIVE;
            timer_nxt     = i_sync_cfg.tentative_timeout;
            cs_seen_nxt   = '0;
            cs_left_nxt   = '0;
            send_nxt      = SEND_NOW;
            send_type_nxt = SYNC_TYPE_CA;
            send_mask_nxt = cs_seen_r;
          end else if (state_r == ST_COLDSTART) begin
            if (cs_left_r != '0) begin
              cs_left_nxt = cs_left_r - 1'b1;
              if (cs_left_r == 8'd1) begin
                cs_seen_nxt = '0;
              end
            end
          end else if (timer_r != '0) begin
            timer_nxt = timer_r - 1'b1;
          end else begin
            state_nxt   = ST_COLDSTART;
            cs_seen_nxt = '0;
            cs_left_nxt = '0;
          end
        end

        ST_TENTATIVE: begin
          members_nxt = i_result.in_count;
          mask_nxt    = i_result.in_mask;
          if (in_full) begin
            state_nxt = ST_SYNC;
            fails_nxt = '0;
            send_nxt  = SEND_NOW;
          end else if (timer_r != '0) begin
            timer_nxt = timer_r - 1'b1;
          end else begin
            state_nxt   = ST_COLDSTART;
            cs_seen_nxt = '0;
            cs_left_nxt = '0;
          end
        end

        default: begin
          if (group_larger) begin
            members_nxt    = i_result.group_count;
            mask_nxt       = i_result.group_mask;
            fails_nxt      = '0;
            step_nxt       = 1'b1;
            step_group_nxt = 1'b1;
            send_nxt       = SEND_AFTER_STEP;
            send_cycle_nxt = i_result.group_cycle;
            send_mask_nxt  = i_result.group_mask;
          end else begin
            members_nxt = i_result.in_count;
            mask_nxt    = i_result.in_mask;
            fails_nxt   = in_full ? '0 : fails_up;
            send_nxt    = SEND_NOW;
          end
          if (!group_larger && fails_nxt >= i_sync_cfg.clique_cycles) begin
            state_nxt = ST_INTEGRATE;
            timer_nxt = i_sync_cfg.listen_timeout;
            reint_nxt = 1'b1;
            send_nxt  = SEND_NONE;
            fix_nxt   = FIX_NONE;
          end
        end
      endcase

    end else begin

      // Client
      case (state_r)
        ST_SYNC: begin
          if (i_result.first_valid && i_result.first_inside) begin
            members_nxt = cp_members;
            mask_nxt    = i_result.first_membership;
            fails_nxt   = (cp_members >= i_sync_cfg.sync_thresh) ? '0 : fails_up;
            fix_nxt     = FIX_FIRST;
          end else if (i_result.first_valid && cp_members > members_r
                       && cp_members >= i_sync_cfg.int_thresh) begin
            members_nxt = cp_members;
            mask_nxt    = i_result.first_membership;
            fails_nxt   = '0;
            step_nxt    = 1'b1;
          end else begin
            members_nxt = '0;
            mask_nxt    = '0;
            fails_nxt   = fails_up;
          end
          if (fails_nxt >= i_sync_cfg.clique_cycles) begin
            state_nxt = ST_INTEGRATE;
            timer_nxt = i_sync_cfg.listen_timeout;
            reint_nxt = 1'b1;
            fix_nxt   = FIX_NONE;
          end
        end

        default: begin
          if (i_result.first_valid && cp_members >= i_sync_cfg.int_thresh) begin
            state_nxt   = ST_SYNC;
            members_nxt = cp_members;
            mask_nxt    = i_result.first_membership;
            fails_nxt   = '0;
            step_nxt    = 1'b1;
          end
        end
      endcase

    end
  end

  // Bias estimate: cleared by a change of state or a clique join, loaded by
  // the second full collection in SYNC and updated by every later one
  always_comb begin
    bias_count_nxt = bias_count_r;
    bias_op_nxt    = BIAS_KEEP;
    if (!i_sync_cfg.cm) begin
      bias_count_nxt = '0;
    end else if (state_nxt != state_r || step_nxt) begin
      bias_count_nxt = '0;
      bias_op_nxt    = BIAS_CLEAR;
    end else if (state_r == ST_SYNC && in_full) begin
      case (bias_count_r)
        2'd0:    bias_count_nxt = 2'd1;
        2'd1: begin
          bias_count_nxt = 2'd2;
          bias_op_nxt    = BIAS_LOAD;
        end
        default: bias_op_nxt = BIAS_UPDATE;
      endcase
    end
  end

  logic restart;

  assign restart = !i_sync_cfg.enable || i_ctrl_changed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_INTEGRATE;
      timer_r   <= '0;
      fails_r   <= '0;
      members_r <= '0;
      mask_r    <= '0;
      cs_seen_r <= '0;
      cs_left_r <= '0;
    end else if (restart) begin
      state_r   <= ST_INTEGRATE;
      timer_r   <= i_sync_cfg.listen_timeout;
      fails_r   <= '0;
      cs_seen_r <= '0;
      cs_left_r <= '0;
    end else if (i_result_valid) begin
      state_r   <= state_nxt;
      timer_r   <= timer_nxt;
      fails_r   <= fails_nxt;
      members_r <= members_nxt;
      mask_r    <= mask_nxt;
      cs_seen_r <= cs_seen_nxt;
      cs_left_r <= cs_left_nxt;
    end else if (i_cs_valid && state_r == ST_COLDSTART) begin
      cs_seen_r[i_cs_master] <= 1'b1;
      if (cs_left_r == '0) begin
        cs_left_r <= i_sync_cfg.cs_window;
      end
    end
  end

  assign o_state      = state_r;
  assign o_synced     = (state_r == ST_SYNC) && (members_r >= i_sync_cfg.sync_thresh)
                      && (!i_sync_cfg.cm || members_r >= mid_need);
  assign o_members    = members_r;
  assign o_membership = mask_r;
  assign o_judge      = state_r == ST_TENTATIVE || state_r == ST_SYNC;

  // ==========================================================================
  // Actions, ACT_DELAY cycles after the decision
  // ==========================================================================

  logic          [ACT_DELAY-1:0] act_r;
  logic                          step_r;
  logic                          step_group_r;
  logic                          rate_ok_r;
  nk_sync_fix_e                  fix_r;
  nk_sync_send_e                 send_r;
  nk_sync_type_e                 send_type_r;
  logic          [         15:0] send_cycle_r;
  logic          [          7:0] send_mask_r;
  nk_sync_bias_e                 bias_op_r;
  logic                          act;

  assign act = act_r[ACT_DELAY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r           <= '0;
      o_reintegration <= 1'b0;
    end else begin
      act_r           <= {act_r[ACT_DELAY-2:0], i_result_valid && !restart};
      o_reintegration <= i_result_valid && !restart && reint_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_result_valid) begin
      step_r       <= step_nxt;
      step_group_r <= step_group_nxt;
      fix_r        <= fix_nxt;
      rate_ok_r    <= state_r == ST_SYNC;
      send_r       <= send_nxt;
      send_type_r  <= send_type_nxt;
      send_cycle_r <= send_cycle_nxt;
      send_mask_r  <= send_mask_nxt;
      bias_op_r    <= bias_op_nxt;
    end
  end

  // ==========================================================================
  // Steps, slews and rate
  // ==========================================================================

  logic                                    rate_start_r;
  logic signed [                KEY_W-1:0] rate_in_r;
  logic        [                      4:0] period_msb_r;
  logic signed [KEY_W+RATE_GAIN_SHIFT-1:0] rate_shift_r;
  logic signed [                     25:0] rate_step_r;
  logic signed [                     32:0] rate_sum_r;
  logic signed [                     31:0] rate_r;
  logic        [                      3:0] rate_stage_r;
  logic signed [            TIME_NS_W-1:0] step_value;

  assign step_value = step_group_r ? group_whole : first_whole;

  always_comb begin
    period_msb_r = '0;
    for (int b = 0; b < 32; b++) begin
      if (i_sync_cfg.period[b]) period_msb_r = 5'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_time_cmd        <= '0;
      o_last_correction <= '0;
      rate_start_r      <= 1'b0;
      rate_in_r         <= '0;
      rate_stage_r      <= '0;
      rate_r            <= '0;
    end else begin
      o_time_cmd.step_valid   <= 1'b0;
      o_time_cmd.offset_valid <= 1'b0;
      o_time_cmd.rate_valid   <= 1'b0;
      rate_start_r            <= 1'b0;

      // Step and client slew
      if (act && step_r) begin
        o_time_cmd.step_valid <= 1'b1;
        o_time_cmd.step_ns    <= step_value;
        o_last_correction     <= saturate32(step_value);
      end
      if (act && fix_r == FIX_FIRST) begin
        o_time_cmd.offset_valid <= 1'b1;
        o_time_cmd.offset       <= 48'(first_round_r >>> 16);
        o_last_correction       <= saturate32(TIME_NS_W'(first_round_r >>> 16));
        rate_start_r            <= i_sync_cfg.rate_en && rate_ok_r;
        rate_in_r               <= i_result.first_step;
      end

      // Rate: shift, limit the change, add, saturate
      rate_stage_r <= {rate_stage_r[2:0], rate_start_r};
      if (rate_stage_r[2]) begin
        rate_r <= (rate_sum_r > 33'(RATE_MAX)) ? RATE_MAX
                : (rate_sum_r < -33'(RATE_MAX)) ? -RATE_MAX : rate_sum_r[31:0];
      end
      // The CM's oscillator is the network's rate reference
      if (rate_stage_r[3] && !i_sync_cfg.cm) begin
        o_time_cmd.rate_valid <= 1'b1;
        o_time_cmd.rate       <= rate_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rate_shift_r <= $signed({rate_in_r, RATE_GAIN_SHIFT'(0)}) >>> period_msb_r;
    if (rate_shift_r > (KEY_W + RATE_GAIN_SHIFT)'(RATE_STEP_MAX)) begin
      rate_step_r <= RATE_STEP_MAX;
    end else if (rate_shift_r < -(KEY_W + RATE_GAIN_SHIFT)'(RATE_STEP_MAX)) begin
      rate_step_r <= -RATE_STEP_MAX;
    end else begin
      rate_step_r <= rate_shift_r[25:0];
    end
    rate_sum_r <= 33'(rate_r) + 33'(rate_step_r);
  end

  // ==========================================================================
  // Bias update
  // ==========================================================================

  // Every stage works on the held result and the present B, and the update
  // is taken BIAS_DELAY cycles after the decision
  logic        [          32:0] diff_low_r;
  logic        [          32:0] mid_pos_low_r;
  logic signed [     KEY_W-1:0] diff_r;
  logic signed [     KEY_W-1:0] mid_pos_r;
  logic signed [     KEY_W-1:0] diff_shift;
  logic        [          32:0] bias_sum_low_r;
  logic signed [     KEY_W-1:0] bias_cand_r;
  logic        [     KEY_W-1:0] limit;
  logic        [          32:0] limit_neg_low_r;
  logic        [     KEY_W-1:0] limit_neg_r;
  logic                         over_borrow_r;
  logic                         under_carry_r;
  logic        [          31:0] over_high;
  logic        [          31:0] under_high;
  logic                         over_r;
  logic                         under_r;
  logic        [BIAS_DELAY-1:0] bias_stage_r;

  assign limit      = {16'd0, i_sync_cfg.acc_window, 16'd0};
  assign diff_shift = diff_r >>> 6;
  assign over_high  = limit[63:32] - bias_cand_r[63:32] - 32'(over_borrow_r);
  assign under_high = bias_cand_r[63:32] + limit[63:32] + 32'(under_carry_r);

  always_ff @(posedge i_clk) begin
    // Midpoint less B, and the midpoint
    diff_low_r      <= {1'b0, bias_neg_r[31:0]} - {1'b0, i_result.mid_step[31:0]};
    mid_pos_low_r   <= 33'd0 - {1'b0, i_result.mid_step[31:0]};
    diff_r          <= {bias_neg_r[63:32] - i_result.mid_step[63:32] - 32'(diff_low_r[32]),
                        diff_low_r[31:0]};
    mid_pos_r       <= {32'd0 - i_result.mid_step[63:32] - 32'(mid_pos_low_r[32]),
                        mid_pos_low_r[31:0]};

    // New B before the limit
    bias_sum_low_r  <= {1'b0, bias_r[31:0]} + {1'b0, diff_shift[31:0]};
    bias_cand_r     <= (bias_op_r == BIAS_LOAD) ? mid_pos_r
                     : {bias_r[63:32] + diff_shift[63:32] + 32'(bias_sum_low_r[32]),
                        bias_sum_low_r[31:0]};

    // Limit of +/-ACC_WINDOW
    limit_neg_low_r <= 33'd0 - {1'b0, limit[31:0]};
    limit_neg_r     <= {32'd0 - limit[63:32] - 32'(limit_neg_low_r[32]), limit_neg_low_r[31:0]};
    over_borrow_r   <= limit[31:0] < bias_cand_r[31:0];
    under_carry_r   <= bias_cand_r[31:0] > ~limit[31:0];
    over_r          <= over_high[31];
    under_r         <= under_high[31];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bias_r       <= '0;
      bias_count_r <= '0;
      bias_stage_r <= '0;
    end else if (restart || i_step_valid) begin
      // Any step, and a pending update with it, starts the estimate again
      bias_r       <= '0;
      bias_count_r <= '0;
      bias_stage_r <= '0;
    end else begin
      bias_stage_r <= {bias_stage_r[BIAS_DELAY-2:0], i_result_valid};
      if (i_result_valid) begin
        bias_count_r <= bias_count_nxt;
      end
      if (bias_stage_r[BIAS_DELAY-1]) begin
        case (bias_op_r)
          BIAS_CLEAR:              bias_r <= '0;
          BIAS_LOAD, BIAS_UPDATE: begin
            bias_r <= over_r ? $signed(limit) : under_r ? $signed(limit_neg_r) : bias_cand_r;
          end
          default:                 ;
        endcase
      end
    end
  end

  // Only the signs of the limit checks are used
  logic unused_limit;
  assign unused_limit = ^{over_high[30:0], under_high[30:0]};

  // SYNC_BIAS, saturated to 32 bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bias <= '0;
    end else if (&bias_r[63:31] || !(|bias_r[63:31])) begin
      o_bias <= bias_r[31:0];
    end else begin
      o_bias <= bias_r[63] ? 32'h8000_0000 : 32'h7FFF_FFFF;
    end
  end

  // ==========================================================================
  // Generated frames
  // ==========================================================================

  logic                     wait_step_r;
  logic [              1:0] stepped_r;
  logic [NUM_NET_PORTS-1:0] gen_pend_r;
  logic                     offer;
  logic [    TIME_NS_W-1:0] offer_launch;

  logic [             31:0] now_low_r;
  logic [             31:0] lead;
  logic                     late_r;

  assign offer        = ((act && send_r == SEND_NOW) || (wait_step_r && stepped_r[1])) && !late_r;
  assign offer_launch = wait_step_r ? group_launch_r : close_launch_r;

  // A frame too close to its launch for the egress to stage it is not sent.
  // The launch lies within COMP_DELAY and a cycle of now, far less than 2^31
  // ns, so the low 32 bits of the difference decide and the check fits one
  // core cycle.
  assign lead = offer_launch[31:0] - now_low_r;

  // Only the low half of now is needed for the lead, and a full collection
  // always forms a midpoint
  logic unused_inputs;
  assign unused_inputs = ^{i_now_ns[TIME_NS_W-1:32], i_result.mid_valid};

  always_ff @(posedge i_clk) begin
    now_low_r <= i_now_ns[31:0];
    late_r    <= $signed(lead) < GEN_LEAD_NS;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_step_r <= 1'b0;
      stepped_r   <= '0;
      gen_pend_r  <= '0;
      o_gen       <= '0;
    end else begin
      // The lead is judged in the new time, two cycles after the step
      stepped_r <= {stepped_r[0], wait_step_r && i_step_valid};
      if (act && send_r == SEND_AFTER_STEP) begin
        wait_step_r <= 1'b1;
      end else if ((wait_step_r && stepped_r[1]) || restart) begin
        wait_step_r <= 1'b0;
      end

      gen_pend_r <= gen_pend_r & ~i_gen_ready;
      if (offer && gen_pend_r == '0) begin
        gen_pend_r       <= i_sync_cfg.ports;
        o_gen.launch     <= offer_launch;
        o_gen.ftype      <= send_type_r;
        o_gen.cycle      <= send_cycle_r;
        o_gen.membership <= send_mask_r;
        o_gen.vl         <= i_sync_cfg.cp_vl;
        o_gen.sa         <= i_sync_cfg.src_mac;
      end
    end
  end

  assign o_gen_valid = gen_pend_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Synchronized only with the configured number of agreeing masters
  a_synced_needs_members :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_synced |-> state_r == ST_SYNC && members_r >= i_sync_cfg.sync_thresh
                   && (!i_sync_cfg.cm || members_r >= mid_need) && $countones(
      mask_r
  ) >= 32'(i_sync_cfg.sync_thresh));

  a_client_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_sync_cfg.cm && !i_ctrl_changed |-> state_r == ST_INTEGRATE || state_r == ST_SYNC);

  // An offer is held, unchanged, on every port until that port takes it
  a_gen_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_gen_valid & ~i_gen_ready) != '0 |=> $stable(
      o_gen
  ) && (o_gen_valid & $past(
      o_gen_valid & ~i_gen_ready
  )) == $past(
      o_gen_valid & ~i_gen_ready
  ));

  a_cm_no_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_time_cmd.rate_valid |-> !$past(
      i_sync_cfg.cm
  ));

  a_rate_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rate_r <= RATE_MAX && rate_r >= -RATE_MAX);

  a_members_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) members_r <= COUNT_W'(NUM_MASTERS));

  // Bias update against full-width arithmetic
  logic signed [KEY_W-1:0] ref_mid;
  logic signed [KEY_W-1:0] ref_cand;
  logic signed [KEY_W-1:0] ref_bias;

  always_comb begin
    ref_mid  = -i_result.mid_step;
    ref_cand = (bias_op_r == BIAS_LOAD) ? ref_mid : bias_r + ((ref_mid - bias_r) >>> 6);
    if (ref_cand > $signed(limit)) begin
      ref_bias = $signed(limit);
    end else if (ref_cand < -$signed(limit)) begin
      ref_bias = -$signed(limit);
    end else begin
      ref_bias = ref_cand;
    end
  end

  // The CM's clock is the network's reference, so it never slews
  a_cm_no_slew :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_time_cmd.offset_valid |-> !$past(
      i_sync_cfg.cm
  ));

  a_bias_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bias_stage_r[BIAS_DELAY-1] && !restart && !i_step_valid
                   && (bias_op_r == BIAS_LOAD || bias_op_r == BIAS_UPDATE)
                   |=> bias_r == $past(ref_bias))
  else $error("nk_sync_fsm: bias %0d, expected %0d", bias_r, $past(ref_bias));

  a_client_no_bias :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_sync_cfg.cm && !i_ctrl_changed |-> bias_r == '0);
`endif

endmodule
