// ============================================================================
// nk_mac_rx_core.sv : receive timestamps, delivery and counters
// ============================================================================

module nk_mac_rx_core
  import nk_pkg::*;
  import nk_mac_pkg::*;
#(
    parameter bit GMII = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_alive,

    input logic                        i_sfd_lane0,
    input logic                        i_sfd_lane4,
    input nk_time_t                    i_now,
    input nk_time_t                    i_now_mono,
    // The low bits of the deviations are below the resolution needed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic signed [INC_DEV_W-1:0] i_now_dev,
    input logic signed [INC_DEV_W-1:0] i_mono_dev,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        i_step_valid,
    input logic signed [TIME_NS_W-1:0] i_step_delta,

    input  logic     i_fifo_valid,
    input  nk_word_t i_fifo_word,
    output logic     o_fifo_ready,

    output logic        o_rx_valid,
    output nk_word_t    o_rx_word,
    output nk_rx_meta_t o_rx_meta,
    input  logic        i_rx_ready,

    output nk_cnt_ev_t o_cnt_ev,
    output nk_len_ev_t o_rx_len_ev
);

  // ==========================================================================
  // Timestamp compensation
  // ==========================================================================

  // The pulse reaches the capture register 2 to 3 core cycles after the port
  // clock toggles it, and the register takes local time as the time base
  // showed it one cycle before, so 1.5 core cycles are taken off to centre
  // the error. Port cycles count from the pin register of the SFD column or
  // byte to the toggle. The SFD instant is the start of the SFD byte on the
  // pins.
  localparam real CORE_NS = 1.0e9 / 600.0e6;
  localparam real PORT_NS = GMII ? 8.0 : 6.4;
  localparam real PORT_CYCLES = GMII ? 1.0 : 2.0;
  localparam real SFD_LANE0_NS = GMII ? 0.0 : 5.6;
  localparam real SFD_LANE4_NS = GMII ? 0.0 : 8.8;
  localparam real COMP0_NS = 1.5 * CORE_NS + PORT_CYCLES * PORT_NS - SFD_LANE0_NS;
  localparam real COMP4_NS = 1.5 * CORE_NS + PORT_CYCLES * PORT_NS - SFD_LANE4_NS;
  localparam real TS_UNIT = 65536.0;

  localparam int COMP_W = 32;
  localparam int SCALE_W = 9;
  localparam int DEV_SHIFT = 8;
  localparam int DEV_W = INC_DEV_W - DEV_SHIFT;
  localparam int PROD_W = DEV_W + SCALE_W;
  localparam int PROD_SHIFT = 12;

  localparam logic [COMP_W-1:0] COMP0 = COMP_W'(longint'(COMP0_NS * TS_UNIT + 0.5));
  localparam logic [COMP_W-1:0] COMP4 = COMP_W'(longint'(COMP4_NS * TS_UNIT + 0.5));

  // Compensation in sixteenths of a core cycle
  localparam logic signed [SCALE_W-1:0] SCALE0 = SCALE_W'(longint'(COMP0_NS / CORE_NS * 16.0 + 0.5));
  localparam logic signed [SCALE_W-1:0] SCALE4 = SCALE_W'(longint'(COMP4_NS / CORE_NS * 16.0 + 0.5));

  // Core edges from the SFD instant to the sampled local time
  localparam int STEP_WIN0 = $rtoi(COMP0_NS / CORE_NS) + 1;
  localparam int STEP_WIN4 = $rtoi(COMP4_NS / CORE_NS) + 1;
  localparam int STEP_WIN_MAX = STEP_WIN0 > STEP_WIN4 ? STEP_WIN0 : STEP_WIN4;

  // ==========================================================================
  // Compensation at the current rate
  // ==========================================================================

  // Local time and the monotonic count advance faster or slower than nominal
  // by their increment deviation, and the compensation follows in proportion.
  // The deviation changes rarely, so the product is formed all the time.
  // Deviations are taken in 2^-24 ns, which puts the product 12 bits above
  // 2^-16 ns.
  logic signed [ DEV_W-1:0] now_dev_r;
  logic signed [ DEV_W-1:0] mono_dev_r;
  logic signed [PROD_W-1:0] now_prod0_r;
  logic signed [PROD_W-1:0] now_prod4_r;
  logic signed [PROD_W-1:0] mono_prod0_r;
  logic signed [PROD_W-1:0] mono_prod4_r;
  logic        [COMP_W-1:0] now_comp0_r;
  logic        [COMP_W-1:0] now_comp4_r;
  logic        [COMP_W-1:0] mono_comp0_r;
  logic        [COMP_W-1:0] mono_comp4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_dev_r    <= '0;
      mono_dev_r   <= '0;
      now_prod0_r  <= '0;
      now_prod4_r  <= '0;
      mono_prod0_r <= '0;
      mono_prod4_r <= '0;
      now_comp0_r  <= COMP0;
      now_comp4_r  <= COMP4;
      mono_comp0_r <= COMP0;
      mono_comp4_r <= COMP4;
    end else begin
      now_dev_r    <= i_now_dev[INC_DEV_W-1:DEV_SHIFT];
      mono_dev_r   <= i_mono_dev[INC_DEV_W-1:DEV_SHIFT];

      now_prod0_r  <= now_dev_r * SCALE0;
      now_prod4_r  <= now_dev_r * SCALE4;
      mono_prod0_r <= mono_dev_r * SCALE0;
      mono_prod4_r <= mono_dev_r * SCALE4;

      now_comp0_r  <= COMP0 + COMP_W'(now_prod0_r >>> PROD_SHIFT);
      now_comp4_r  <= COMP4 + COMP_W'(now_prod4_r >>> PROD_SHIFT);
      mono_comp0_r <= COMP0 + COMP_W'(mono_prod0_r >>> PROD_SHIFT);
      mono_comp4_r <= COMP4 + COMP_W'(mono_prod4_r >>> PROD_SHIFT);
    end
  end

  // ==========================================================================
  // Steps after the SFD
  // ==========================================================================

  // Local time is sampled about COMP0_NS after the SFD instant, so a step
  // applied in between has already moved it. D is taken off when the step
  // fell on one of the last STEP_WIN edges up to the sampled value, which puts
  // the cut within half a core cycle of the SFD instant. The window flags are
  // formed a cycle ahead, so the strobe from nk_time enters them unregistered.
  logic                           step_valid_r;
  logic signed [   TIME_NS_W-1:0] step_delta_r;
  logic        [STEP_WIN_MAX-3:0] step_hist_r;
  logic                           step_win0_r;
  logic                           step_win4_r;
  logic        [            15:0] step_low0_r;
  logic        [            15:0] step_low4_r;
  logic                           step_win0;
  logic                           step_win4;
  logic signed [   TIME_NS_W-1:0] step_delta;

  assign step_win0  = i_step_valid || step_valid_r || (|step_hist_r[STEP_WIN0-3:0]);
  assign step_win4  = i_step_valid || step_valid_r || (|step_hist_r[STEP_WIN4-3:0]);
  assign step_delta = i_step_valid ? i_step_delta : step_delta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
      step_hist_r  <= '0;
      step_win0_r  <= 1'b0;
      step_win4_r  <= 1'b0;
    end else begin
      step_valid_r <= i_step_valid;
      step_hist_r  <= {step_hist_r[STEP_WIN_MAX-4:0], step_valid_r};
      step_win0_r  <= step_win0;
      step_win4_r  <= step_win4;
    end
  end

  // The low ns bits meet the compensation in the first subtract, so they are
  // chosen per lane a cycle ahead to keep the lane select off that path
  always_ff @(posedge i_clk) begin
    step_delta_r <= step_delta;
    step_low0_r  <= step_win0 ? step_delta[15:0] : '0;
    step_low4_r  <= step_win4 ? step_delta[15:0] : '0;
  end

  // ==========================================================================
  // Capture
  // ==========================================================================

  // The capture and the timestamp queue are flushed while the receive domain
  // is held, because the crossing FIFO is emptied then and the stamps would
  // pair with later frames
  logic   meta_rst_n;
  logic   cap_valid_r;
  logic   cap_lane4_r;
  nk_ts_t cap_ts_r;
  nk_ts_t cap_mono_r;

  assign meta_rst_n = i_rst_n && i_port_alive;

  always_ff @(posedge i_clk) begin
    if (!meta_rst_n) begin
      cap_valid_r <= 1'b0;
      cap_lane4_r <= 1'b0;
    end else begin
      cap_valid_r <= i_sfd_lane0 || i_sfd_lane4;
      cap_lane4_r <= i_sfd_lane4;
    end
  end

  always_ff @(posedge i_clk) begin
    cap_ts_r   <= {i_now.ns, i_now.frac[TIME_FRAC_W-1-:TS_FRAC_W]};
    cap_mono_r <= {i_now_mono.ns, i_now_mono.frac[TIME_FRAC_W-1-:TS_FRAC_W]};
  end

  // ==========================================================================
  // Compensation subtract, 32 bits per stage
  // ==========================================================================

  // The step is taken off in the same stages as the compensation. Its low 16
  // ns bits meet the compensation in the low word, so up to two borrows pass
  // to the next word, held as a carry of -2 to 0.
  logic                     sub1_valid_r;
  logic                     sub2_valid_r;
  logic                     sub3_valid_r;
  logic        [  TS_W-1:0] ts1_r;
  logic        [  TS_W-1:0] mono1_r;
  logic        [  TS_W-1:0] ts2_r;
  logic        [  TS_W-1:0] mono2_r;
  logic        [  TS_W-1:0] ts3_r;
  logic        [  TS_W-1:0] mono3_r;
  logic signed [       1:0] ts_carry1_r;
  logic                     mono_borrow1_r;
  logic signed [       1:0] ts_carry2_r;
  logic                     mono_borrow2_r;
  logic        [      33:0] ts_low;
  logic        [      32:0] mono_low;
  logic        [      33:0] ts_mid;
  logic        [      32:0] mono_mid;
  logic        [COMP_W-1:0] ts_comp;
  logic        [COMP_W-1:0] mono_comp;
  logic                     step_taken;
  logic        [      15:0] step_low;
  logic        [      47:0] step_off;
  logic        [      47:0] step_off1_r;
  logic        [      15:0] step_off2_r;

  assign step_taken = cap_lane4_r ? step_win4_r : step_win0_r;
  assign step_off   = step_taken ? step_delta_r[TIME_NS_W-1:16] : '0;
  assign step_low   = cap_lane4_r ? step_low4_r : step_low0_r;

  assign ts_comp    = cap_lane4_r ? now_comp4_r : now_comp0_r;
  assign mono_comp  = cap_lane4_r ? mono_comp4_r : mono_comp0_r;
  assign ts_low     = {2'b0, cap_ts_r[31:0]} - {2'b0, ts_comp} - {2'b0, step_low, 16'd0};
  assign mono_low   = {1'b0, cap_mono_r[31:0]} - {1'b0, mono_comp};
  assign ts_mid     = {2'b0, ts1_r[63:32]} - {2'b0, step_off1_r[31:0]} + 34'(ts_carry1_r);
  assign mono_mid   = {1'b0, mono1_r[63:32]} - 33'(mono_borrow1_r);

  always_ff @(posedge i_clk) begin
    if (!meta_rst_n) begin
      sub1_valid_r <= 1'b0;
      sub2_valid_r <= 1'b0;
      sub3_valid_r <= 1'b0;
    end else begin
      sub1_valid_r <= cap_valid_r;
      sub2_valid_r <= sub1_valid_r;
      sub3_valid_r <= sub2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ts1_r          <= {cap_ts_r[TS_W-1:32], ts_low[31:0]};
    mono1_r        <= {cap_mono_r[TS_W-1:32], mono_low[31:0]};
    ts_carry1_r    <= ts_low[33:32];
    mono_borrow1_r <= mono_low[32];
    step_off1_r    <= step_off;

    ts2_r          <= {ts1_r[TS_W-1:64], ts_mid[31:0], ts1_r[31:0]};
    mono2_r        <= {mono1_r[TS_W-1:64], mono_mid[31:0], mono1_r[31:0]};
    ts_carry2_r    <= ts_mid[33:32];
    mono_borrow2_r <= mono_mid[32];
    step_off2_r    <= step_off1_r[47:32];

    ts3_r          <= {ts2_r[TS_W-1:64] - step_off2_r + (TS_W - 64)'(ts_carry2_r), ts2_r[63:0]};
    mono3_r        <= {mono2_r[TS_W-1:64] - (TS_W - 64)'(mono_borrow2_r), mono2_r[63:0]};
  end

  // ==========================================================================
  // Timestamp queue
  // ==========================================================================

  logic              meta_wr_ready;
  logic              meta_valid;
  nk_rx_meta_t       meta_head;
  logic              meta_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the queue never holds more than the crossing
  logic        [2:0] meta_count;
  /* verilator lint_on UNUSEDSIGNAL */

  nk_fifo #(
      .WIDTH($bits(nk_rx_meta_t)),
      .DEPTH(4)
  ) u_meta_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (meta_rst_n),
      .i_wr_valid(sub3_valid_r),
      .i_wr_data ({ts3_r, mono3_r}),
      .o_wr_ready(meta_wr_ready),
      .o_rd_valid(meta_valid),
      .o_rd_data (meta_head),
      .i_rd_ready(meta_pop),
      .o_count   (meta_count)
  );

  // ==========================================================================
  // Delivery
  // ==========================================================================

  logic     in_frame_r;
  logic     load;
  logic     close_frame;
  logic     take_word;
  logic     drop_word;
  nk_word_t close_word;

  // The crossing drops its alive flag a cycle before its valid, and no word
  // is taken from then on
  assign load = !o_rx_valid || i_rx_ready;
  assign close_frame = in_frame_r && (!i_port_alive || (i_fifo_valid && i_fifo_word.sof));
  assign take_word    = load && !close_frame && i_port_alive && i_fifo_valid
                     && (in_frame_r || i_fifo_word.sof);
  assign drop_word = !in_frame_r && i_port_alive && i_fifo_valid && !i_fifo_word.sof;

  assign o_fifo_ready = take_word || drop_word;
  assign meta_pop = take_word && i_fifo_word.sof && meta_valid;

  // A frame cut off by a receive reset ends here as a code error
  always_comb begin
    close_word          = '0;
    close_word.nbytes   = WORD_NB_W'(1);
    close_word.eof      = 1'b1;
    close_word.err      = 1'b1;
    close_word.err_code = RXERR_CODE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rx_valid <= 1'b0;
      in_frame_r <= 1'b0;
    end else if (load) begin
      o_rx_valid <= close_frame || take_word;
      if (close_frame) begin
        in_frame_r <= 1'b0;
      end else if (take_word) begin
        in_frame_r <= !i_fifo_word.eof;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      if (close_frame) begin
        o_rx_word <= close_word;
      end else begin
        o_rx_word <= i_fifo_word;
      end
      if (take_word && i_fifo_word.sof) begin
        o_rx_meta <= meta_valid ? meta_head : '0;
      end
    end
  end

  // ==========================================================================
  // Frames cut before their first word
  // ==========================================================================

  // A frame is open from its SFD event until its first word is taken. The
  // crossing is emptied while the port is held, so every open frame and every
  // SFD event that arrives then belongs to a frame that the reset cut. Each
  // is counted as a code error in a cycle of its own, after any code error of
  // the word path in that cycle.
  localparam int OPEN_W = RX_FIFO_AW + 2;

  logic              accept;
  logic              sfd_seen;
  logic              sof_taken;
  logic              word_code_err;
  logic              cut_count;
  logic [OPEN_W-1:0] open_r;
  logic [OPEN_W-1:0] cut_r;

  assign accept = o_rx_valid && i_rx_ready;
  assign sfd_seen = i_sfd_lane0 || i_sfd_lane4;
  assign sof_taken = take_word && i_fifo_word.sof;
  assign word_code_err = accept && o_rx_word.eof && o_rx_word.err
                      && (o_rx_word.err_code == RXERR_CODE);
  assign cut_count = (cut_r != '0) && !word_code_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      cut_r  <= '0;
    end else if (!i_port_alive) begin
      open_r <= '0;
      cut_r  <= cut_r + open_r + OPEN_W'(sfd_seen) - OPEN_W'(cut_count);
    end else begin
      open_r <= open_r + OPEN_W'(sfd_seen) - OPEN_W'(sof_taken);
      cut_r  <= cut_r - OPEN_W'(cut_count);
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [LEN_W-1:0] bytes_r;
  logic [LEN_W-1:0] bytes_nxt;

  assign bytes_nxt = (o_rx_word.sof ? LEN_W'(FCS_BYTES) : bytes_r) + LEN_W'(o_rx_word.nbytes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bytes_r     <= '0;
      o_cnt_ev    <= '0;
      o_rx_len_ev <= '0;
    end else begin
      o_cnt_ev          <= '0;
      o_rx_len_ev.valid <= 1'b0;
      if (accept) begin
        bytes_r <= bytes_nxt;
      end
      if (accept && o_rx_word.eof) begin
        if (!o_rx_word.err) begin
          o_cnt_ev[CNT_RX_FRAMES] <= 1'b1;
          o_rx_len_ev.valid       <= 1'b1;
          o_rx_len_ev.len         <= bytes_nxt;
        end else begin
          case (o_rx_word.err_code)
            RXERR_FCS:    o_cnt_ev[CNT_RX_FCS_ERR] <= 1'b1;
            RXERR_LENGTH: o_cnt_ev[CNT_RX_LEN_ERR] <= 1'b1;
            RXERR_CODE:   o_cnt_ev[CNT_RX_CODE_ERR] <= 1'b1;
            default:      o_cnt_ev[CNT_RX_OVERFLOW] <= 1'b1;
          endcase
        end
      end
      if (cut_count) begin
        o_cnt_ev[CNT_RX_CODE_ERR] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rx_valid && !i_rx_ready |=> o_rx_valid && $stable(
      o_rx_word
  ));

  a_one_step_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r |-> !(|step_hist_r));

  a_meta_no_overflow :
  assert property (@(posedge i_clk) disable iff (!meta_rst_n) sub3_valid_r |-> meta_wr_ready);

  a_pop_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fifo_ready |-> i_fifo_valid);

  a_eof_err_code_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rx_valid && o_rx_word.err |-> o_rx_word.eof);

  // A frame cut by a receive reset ends in an error word, and nothing is
  // taken from the crossing while the port is held
  a_cut_frame_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_frame_r && !i_port_alive && load |=> o_rx_valid && o_rx_word.eof
                   && o_rx_word.err && (o_rx_word.err_code == RXERR_CODE))
  else $error("nk_mac_rx_core: frame cut by a receive reset not ended in error");

  a_no_take_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_port_alive |-> !o_fifo_ready)
  else $error("nk_mac_rx_core: word taken while the port is held");

  // Every first word has its SFD event, and the counts stay in range
  a_sof_was_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sof_taken |-> open_r != '0)
  else $error("nk_mac_rx_core: first word taken without an SFD event");

  a_open_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (32'(open_r) < (1 << RX_FIFO_AW)) && (32'(cut_r) < (2 << RX_FIFO_AW)))
  else $error("nk_mac_rx_core: %0d open and %0d cut frames", open_r, cut_r);

  a_nbytes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rx_valid |-> o_rx_word.nbytes != '0
                   && o_rx_word.nbytes <= WORD_NB_W'(WORD_BYTES));
`endif

endmodule
