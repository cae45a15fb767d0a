// ============================================================================
// nk_time.sv : local time base and monotonic count
// ============================================================================

module nk_time
  import nk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register port
    input  logic        i_req_valid,
    input  nk_csr_req_t i_req,
    output logic        o_req_ready,
    output logic        o_rsp_valid,
    output nk_csr_rsp_t o_rsp,

    // Corrections from synchronization
    input nk_time_cmd_t i_cmd,
    input logic         i_step_hold,

    output nk_time_t                    o_now,
    output nk_time_t                    o_now_mono,
    output logic signed [INC_DEV_W-1:0] o_now_dev,
    output logic signed [INC_DEV_W-1:0] o_mono_dev,
    output logic                        o_step_valid,
    output logic                        o_step_next,
    output logic signed [TIME_NS_W-1:0] o_step_delta,
    output logic                        o_step_pend,
    output logic signed [TIME_NS_W-1:0] o_step_pend_ns
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int HALF_W = 48;
  localparam int BASE_W = 35;
  localparam int STEP_AGE_W = 2;
  localparam int STEP_GAP_W = 4;

  localparam logic [BASE_W-1:0] NOMINAL_INC = 35'h1_AAAA_AAAB;
  localparam logic signed [31:0] RATE_MAX = 32'sh0036_9D03;
  localparam logic [23:0] SLEW_MAX = 24'h1A_AAAA;

  localparam logic [7:0] OFF_TIME_NS_LO = 8'h00;
  localparam logic [7:0] OFF_TIME_NS_HI = 8'h04;
  localparam logic [7:0] OFF_TIME_FRAC = 8'h08;
  localparam logic [7:0] OFF_MONO_NS_LO = 8'h0C;
  localparam logic [7:0] OFF_MONO_NS_HI = 8'h10;
  localparam logic [7:0] OFF_RATE = 8'h14;
  localparam logic [7:0] OFF_SLEW_LIMIT = 8'h18;
  localparam logic [7:0] OFF_ADJUST = 8'h1C;
  localparam logic [7:0] OFF_ADJUST_REMAIN = 8'h20;
  localparam logic [7:0] OFF_STEP_LO = 8'h24;
  localparam logic [7:0] OFF_STEP_HI = 8'h28;
  localparam logic [7:0] OFF_TIME_STATUS = 8'h2C;
  localparam logic [7:0] OFF_STEP_COUNT = 8'h30;

  function automatic logic signed [31:0] clamp_rate(input logic signed [31:0] value);
    if (value > RATE_MAX) begin
      return RATE_MAX;
    end else if (value < -RATE_MAX) begin
      return -RATE_MAX;
    end
    return value;
  endfunction

  function automatic logic signed [31:0] clamp_adjust(input logic signed [47:0] value);
    if (value > 48'sh0000_7FFF_FFFF) begin
      return 32'sh7FFF_FFFF;
    end else if (value < -48'sh0000_8000_0000) begin
      return -32'sh8000_0000;
    end
    return value[31:0];
  endfunction

  // ==========================================================================
  // Register port
  // ==========================================================================

  logic                        rsp_pending_r;
  logic                        accept;
  logic        [          7:0] offset;
  logic                        host_write;
  logic signed [         31:0] rate_r;
  logic        [         23:0] slew_limit_r;
  logic        [         31:0] step_lo_r;
  logic        [         31:0] latch_ns_hi_r;
  logic        [         31:0] latch_frac_r;
  logic        [         31:0] latch_mono_hi_r;
  logic        [         31:0] step_count_r;
  logic                        step_pend_r;
  logic signed [TIME_NS_W-1:0] step_req_r;
  logic                        slew_neg_r;
  logic        [         31:0] slew_left_r;
  logic                        slewing;
  logic signed [         31:0] adjust_value;
  logic                        adjust_load;

  assign o_req_ready = !rsp_pending_r;
  assign accept      = i_req_valid && o_req_ready;
  assign offset      = i_req.addr[7:0];
  assign host_write  = accept && i_req.write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_pending_r   <= 1'b0;
      o_rsp_valid     <= 1'b0;
      o_rsp           <= '0;
      latch_ns_hi_r   <= '0;
      latch_frac_r    <= '0;
      latch_mono_hi_r <= '0;
    end else begin
      rsp_pending_r <= accept;
      o_rsp_valid   <= accept;
      if (accept) begin
        o_rsp.err   <= 1'b0;
        o_rsp.rdata <= '0;
        case (offset)
          OFF_TIME_NS_LO: begin
            if (!i_req.write) begin
              o_rsp.rdata   <= o_now.ns[31:0];
              latch_ns_hi_r <= o_now.ns[63:32];
              latch_frac_r  <= o_now.frac;
            end
          end
          OFF_TIME_NS_HI:    o_rsp.rdata <= latch_ns_hi_r;
          OFF_TIME_FRAC:     o_rsp.rdata <= latch_frac_r;
          OFF_MONO_NS_LO: begin
            if (!i_req.write) begin
              o_rsp.rdata     <= o_now_mono.ns[31:0];
              latch_mono_hi_r <= o_now_mono.ns[63:32];
            end
          end
          OFF_MONO_NS_HI:    o_rsp.rdata <= latch_mono_hi_r;
          OFF_RATE:          o_rsp.rdata <= rate_r;
          OFF_SLEW_LIMIT:    o_rsp.rdata <= {8'd0, slew_limit_r};
          OFF_ADJUST:        o_rsp.rdata <= '0;
          OFF_ADJUST_REMAIN: o_rsp.rdata <= slew_neg_r ? -slew_left_r : slew_left_r;
          OFF_STEP_LO:       o_rsp.rdata <= step_lo_r;
          OFF_STEP_HI:       o_rsp.rdata <= step_req_r[63:32];
          OFF_TIME_STATUS:   o_rsp.rdata <= {30'd0, slewing, step_pend_r};
          OFF_STEP_COUNT:    o_rsp.rdata <= step_count_r;
          default:           o_rsp.err <= 1'b1;
        endcase
        // Writes to read-only registers are ignored
        if (i_req.write) begin
          o_rsp.rdata <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Command and step request registers
  // ==========================================================================

  // Commands from synchronization and host step and offset writes are
  // registered before they are decoded, because the clamps and the slew
  // magnitude behind them do not fit in the half cycle left after the input
  // delay. The register port cannot tell, because its next access is
  // accepted two cycles after a write.
  logic                        cmd_rate_valid_r;
  logic signed [         31:0] cmd_rate_r;
  logic                        cmd_offset_valid_r;
  logic signed [         47:0] cmd_offset_r;
  logic                        cmd_step_valid_r;
  logic signed [TIME_NS_W-1:0] cmd_step_ns_r;
  logic                        host_step_r;
  logic signed [TIME_NS_W-1:0] host_step_ns_r;
  logic                        host_adjust_r;
  logic signed [         31:0] host_adjust_ns_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_rate_valid_r   <= 1'b0;
      cmd_offset_valid_r <= 1'b0;
      cmd_step_valid_r   <= 1'b0;
      host_step_r        <= 1'b0;
      host_adjust_r      <= 1'b0;
    end else begin
      cmd_rate_valid_r   <= i_cmd.rate_valid;
      cmd_offset_valid_r <= i_cmd.offset_valid;
      cmd_step_valid_r   <= i_cmd.step_valid;
      host_step_r        <= host_write && offset == OFF_STEP_HI;
      host_adjust_r      <= host_write && offset == OFF_ADJUST;
    end
  end

  always_ff @(posedge i_clk) begin
    cmd_rate_r    <= i_cmd.rate;
    cmd_offset_r  <= i_cmd.offset;
    cmd_step_ns_r <= i_cmd.step_ns;
    if (host_write && offset == OFF_STEP_HI) begin
      host_step_ns_r <= {i_req.wdata, step_lo_r};
    end
    if (host_write && offset == OFF_ADJUST) begin
      host_adjust_ns_r <= i_req.wdata;
    end
  end

  // ==========================================================================
  // Rate, slew limit and step requests
  // ==========================================================================

  logic                         step_apply;
  logic                         step_new;
  logic                         step_settled;
  logic        [STEP_AGE_W-1:0] step_age_r;
  logic        [STEP_GAP_W-1:0] step_gap_r;
  logic                         inject_inc_r;
  logic                         inject_low_r;
  logic signed [ TIME_NS_W-1:0] step_live_r;

  // The egress ports check a forward step against their wire from its
  // registered value, so a new forward request waits until their hold has
  // followed it. A step also waits for the previous one to leave the adder.
  // A request that arrives in the cycle a waiting one would be applied
  // replaces it, so the older one is not applied as well. Steps are kept 16
  // cycles apart because each MAC takes only the last step off a receive
  // stamp taken within 12 cycles of its SFD.
  assign step_new = host_step_r || cmd_step_valid_r;
  assign step_settled = (step_age_r == '1) || (step_req_r <= 0);
  assign step_apply = step_pend_r && step_settled && !step_new && !i_step_hold && !inject_inc_r
                    && !inject_low_r && step_gap_r == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || step_new) begin
      step_age_r <= '0;
    end else if (step_age_r != '1) begin
      step_age_r <= step_age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_gap_r <= '1;
    end else if (step_apply) begin
      step_gap_r <= '0;
    end else if (step_gap_r != '1) begin
      step_gap_r <= step_gap_r + 1'b1;
    end
  end

  assign o_step_pend    = step_pend_r;
  assign o_step_pend_ns = step_req_r;

  // A step shows in o_now and o_step_valid in the cycle after o_step_next
  assign o_step_next    = inject_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_r       <= '0;
      slew_limit_r <= SLEW_MAX;
      step_lo_r    <= '0;
      step_req_r   <= '0;
      step_pend_r  <= 1'b0;
      step_count_r <= '0;
    end else begin
      if (host_write && offset == OFF_RATE) begin
        rate_r <= clamp_rate(i_req.wdata);
      end
      if (cmd_rate_valid_r) begin
        rate_r <= clamp_rate(cmd_rate_r);
      end

      if (host_write && offset == OFF_SLEW_LIMIT) begin
        slew_limit_r <= (i_req.wdata > {8'd0, SLEW_MAX}) ? SLEW_MAX : i_req.wdata[23:0];
      end

      if (host_write && offset == OFF_STEP_LO) begin
        step_lo_r <= i_req.wdata;
      end

      if (step_apply) begin
        step_pend_r <= 1'b0;
      end

      // Counted a cycle after it is applied, to keep the hold input off the
      // count's carry chain
      if (inject_inc_r) begin
        step_count_r <= step_count_r + 1'b1;
      end

      if (host_step_r) begin
        step_req_r  <= host_step_ns_r;
        step_pend_r <= 1'b1;
      end
      if (cmd_step_valid_r) begin
        step_req_r  <= cmd_step_ns_r;
        step_pend_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Slew
  // ==========================================================================

  // The remaining offset is counted in whole ns. A fraction accumulator adds
  // the slew step each cycle, and each carry out of it takes one ns off the
  // remainder, one cycle late. The step stops as the last carry arrives, so
  // less than one step (under 2^-11 ns) is added past the target.
  logic [31:0] slew_frac_r;
  logic        slew_carry_r;
  logic [32:0] slew_frac_sum;

  assign adjust_load   = host_adjust_r || cmd_offset_valid_r;
  assign adjust_value  = cmd_offset_valid_r ? clamp_adjust(cmd_offset_r) : host_adjust_ns_r;

  assign slewing       = (slew_left_r != '0) && !((slew_left_r == 32'd1) && slew_carry_r);
  assign slew_frac_sum = {1'b0, slew_frac_r} + {9'd0, slew_limit_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_neg_r   <= 1'b0;
      slew_left_r  <= '0;
      slew_frac_r  <= '0;
      slew_carry_r <= 1'b0;
    end else if (adjust_load) begin
      slew_neg_r   <= adjust_value[31];
      slew_left_r  <= adjust_value[31] ? -adjust_value : adjust_value;
      slew_frac_r  <= '0;
      slew_carry_r <= 1'b0;
    end else begin
      slew_left_r <= slew_left_r - 32'(slew_carry_r);
      if (slewing) begin
        slew_frac_r  <= slew_frac_sum[31:0];
        slew_carry_r <= slew_frac_sum[32];
      end else begin
        slew_carry_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Increments
  // ==========================================================================

  logic [BASE_W-1:0] rate_inc_r;
  logic [BASE_W-1:0] slew_term;
  logic [BASE_W-1:0] base_inc_r;
  logic [HALF_W-1:0] time_inc_r;
  logic [BASE_W-1:0] mono_base_r;
  logic [BASE_W-1:0] mono_inc_r;
  logic [      16:0] inject_ns_sum;
  logic              inject_carry_r;

  assign slew_term = !slewing ? '0 : slew_neg_r ? -BASE_W'(slew_limit_r) : BASE_W'(slew_limit_r);

  assign inject_ns_sum = 17'(base_inc_r[BASE_W-1:32])
                       + (step_apply ? 17'(step_req_r[15:0]) : 17'd0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_inc_r     <= '0;
      base_inc_r     <= '0;
      mono_base_r    <= '0;
      mono_inc_r     <= '0;
      time_inc_r     <= '0;
      inject_inc_r   <= 1'b0;
      inject_carry_r <= 1'b0;
      step_live_r    <= '0;
    end else begin
      rate_inc_r <= NOMINAL_INC + BASE_W'(rate_r);
      base_inc_r <= rate_inc_r + slew_term;

      // The monotonic increment takes the same path length, so that both
      // counts are equal until the first correction
      mono_base_r <= rate_inc_r;
      mono_inc_r <= mono_base_r;

      // The low 16 ns bits of a step ride in the increment for one cycle.
      // Their carry out of bit 15 is added to the upper part of the step,
      // because the increment has no bit for it.
      time_inc_r[31:0]        <= base_inc_r[31:0];
      time_inc_r[HALF_W-1:32] <= inject_ns_sum[15:0];
      inject_carry_r          <= inject_ns_sum[16];
      inject_inc_r            <= step_apply;
      if (step_apply) begin
        step_live_r <= step_req_r;
      end
    end
  end

  // ==========================================================================
  // Increment deviation from nominal
  // ==========================================================================

  // Receive timestamps scale their crossing compensation by these
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_now_dev  <= '0;
      o_mono_dev <= '0;
    end else begin
      o_now_dev  <= INC_DEV_W'(rate_r) + $signed(slew_term[INC_DEV_W-1:0]);
      o_mono_dev <= INC_DEV_W'(rate_r);
    end
  end

  // ==========================================================================
  // Two-stage accumulators
  // ==========================================================================

  logic [HALF_W-1:0] time_low_r;
  logic              time_carry_r;
  logic [HALF_W-1:0] time_high_r;
  logic [HALF_W-1:0] time_low_out_r;
  logic [  HALF_W:0] time_low_sum;
  logic [HALF_W-1:0] mono_low_r;
  logic              mono_carry_r;
  logic [HALF_W-1:0] mono_high_r;
  logic [HALF_W-1:0] mono_low_out_r;
  logic [  HALF_W:0] mono_low_sum;
  logic [HALF_W-1:0] step_high;
  logic              step_carry_r;

  assign time_low_sum = {1'b0, time_low_r} + {1'b0, time_inc_r};
  assign mono_low_sum = {1'b0, mono_low_r} + {{(HALF_W + 1 - BASE_W) {1'b0}}, mono_inc_r};
  assign step_high    = inject_low_r ? step_live_r[TIME_NS_W-1:16] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_low_r     <= '0;
      time_carry_r   <= 1'b0;
      time_high_r    <= '0;
      time_low_out_r <= '0;
      mono_low_r     <= '0;
      mono_carry_r   <= 1'b0;
      mono_high_r    <= '0;
      mono_low_out_r <= '0;
      inject_low_r   <= 1'b0;
      step_carry_r   <= 1'b0;
      o_step_valid   <= 1'b0;
      o_step_delta   <= '0;
    end else begin
      time_low_r     <= time_low_sum[HALF_W-1:0];
      time_carry_r   <= time_low_sum[HALF_W];
      time_high_r    <= time_high_r + step_high + HALF_W'(time_carry_r) + HALF_W'(step_carry_r);
      time_low_out_r <= time_low_r;

      mono_low_r     <= mono_low_sum[HALF_W-1:0];
      mono_carry_r   <= mono_low_sum[HALF_W];
      mono_high_r    <= mono_high_r + HALF_W'(mono_carry_r);
      mono_low_out_r <= mono_low_r;

      inject_low_r   <= inject_inc_r;
      step_carry_r   <= inject_carry_r;
      o_step_valid   <= inject_low_r;
      if (inject_low_r) begin
        o_step_delta <= step_live_r;
      end
    end
  end

  // Each output is one registered pair, so every reader sees the same value
  assign o_now      = {time_high_r, time_low_out_r};
  assign o_now_mono = {mono_high_r, mono_low_out_r};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> !accept);

  a_rate_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rate_r <= RATE_MAX && rate_r >= -RATE_MAX);

  a_slew_limit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slew_limit_r <= SLEW_MAX);

  a_mono_never_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_now_mono.ns != '1 |=> o_now_mono >= $past(
      o_now_mono
  ));

  a_step_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   step_apply |=> !step_apply [* (2 ** STEP_GAP_W - 1)]);

  a_step_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_apply |-> !i_step_hold);

  a_step_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !step_new |=> $stable(step_req_r));

  a_time_monotonic_without_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !inject_low_r && o_now.ns != '1 |=> o_now >= $past(
      o_now
  ));
`endif

endmodule
