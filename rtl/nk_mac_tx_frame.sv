// ============================================================================
// nk_mac_tx_frame.sv : transmit framing, FCS, launch and idle control
// ============================================================================

module nk_mac_tx_frame
  import nk_pkg::*;
  import nk_mac_pkg::*;
#(
    parameter bit GMII = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_adv,
    input logic i_link,
    input logic i_launch,

    // Untimed crossing read side
    input  logic     i_untimed_valid,
    input  nk_word_t i_untimed_word,
    output logic     o_untimed_ready,

    // Timed crossing read side
    input  logic     i_timed_valid,
    input  nk_word_t i_timed_word,
    output logic     o_timed_ready,

    // Columns in frame order
    output logic [63:0] o_col_data,
    output logic [ 7:0] o_col_ctrl,
    output logic        o_col_shift,
    output logic        o_col_start,
    output logic        o_col_timed
);

  typedef enum logic [1:0] {
    COL_IDLE = 2'd0,
    COL_DATA = 2'd1,
    COL_TAIL = 2'd2
  } col_state_e;

  localparam int REM_W = 6;
  localparam logic signed [REM_W-1:0] REM_FLOOR = -6'sd8;
  localparam int PF_COUNT_W = $clog2(TX_PREFETCH + 1);
  localparam int LAUNCH_W = 3;

  localparam logic [63:0] PREAMBLE_DATA = {SFD_BYTE, {6{PREAMBLE_BYTE}}, XGMII_START};
  localparam logic [7:0] PREAMBLE_CTRL = 8'h01;

  // ==========================================================================
  // Untimed prefetch
  // ==========================================================================

  // Words are pulled into a four-word queue so that the start rule (four
  // words or a whole frame) can see an end of frame that has arrived.
  logic                      pf_wr_ready;
  logic                      pf_valid;
  nk_word_t                  pf_word;
  logic                      pf_pop;
  logic     [PF_COUNT_W-1:0] pf_count;
  logic     [PF_COUNT_W-1:0] pf_eofs_r;
  logic                      pf_push;
  logic                      untimed_startable;

  assign pf_push         = i_untimed_valid && pf_wr_ready;
  assign o_untimed_ready = pf_wr_ready;

  nk_fifo #(
      .WIDTH($bits(nk_word_t)),
      .DEPTH(TX_PREFETCH)
  ) u_prefetch (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(pf_push),
      .i_wr_data (i_untimed_word),
      .o_wr_ready(pf_wr_ready),
      .o_rd_valid(pf_valid),
      .o_rd_data (pf_word),
      .i_rd_ready(pf_pop),
      .o_count   (pf_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_eofs_r <= '0;
    end else begin
      pf_eofs_r <= pf_eofs_r + PF_COUNT_W'(pf_push && i_untimed_word.eof)
                 - PF_COUNT_W'(pf_pop && pf_word.eof);
    end
  end

  assign untimed_startable = pf_valid && pf_word.sof
                          && ((pf_count == PF_COUNT_W'(TX_PREFETCH)) || (pf_eofs_r != '0));

  // ==========================================================================
  // Start decision
  // ==========================================================================

  col_state_e                 state_r;
  logic signed [   REM_W-1:0] rem_r;
  logic        [         1:0] dic_r;
  logic                       shift_r;
  logic        [LAUNCH_W-1:0] launch_count_r;
  logic                       launch_pend;
  logic                       can_lane0;
  logic                       can_lane4;
  logic                       go_timed;
  logic                       go_untimed;
  logic                       go;
  logic                       go_shift;
  logic                       take_next;

  // GMII has no lanes, and its serializer keeps the gap
  assign can_lane0 = GMII || (rem_r <= 0);
  assign can_lane4 = !GMII && (rem_r <= 4);

  assign launch_pend = (launch_count_r != '0);
  assign go_timed   = (state_r == COL_IDLE) && i_link && launch_pend && i_timed_valid
                   && i_timed_word.sof && can_lane0;
  assign go_untimed = (state_r == COL_IDLE) && i_link && !launch_pend && untimed_startable
                   && (can_lane0 || can_lane4);
  assign go = i_adv && (go_timed || go_untimed);
  assign go_shift = go_untimed && !can_lane0;

  // ==========================================================================
  // Chunk fetch and CRC
  // ==========================================================================

  logic                      fetch_active_r;
  logic                      fetch_timed_r;
  logic     [           1:0] fetch_index_r;
  logic                      take;
  logic                      cur_timed;
  logic     [           1:0] cur_index;
  logic                      head_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Receive error codes have no meaning on transmit
  nk_word_t                  head_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      head_bad;
  logic     [   WORD_NB_W:0] head_left;
  logic                      word_last;
  logic                      word_done;
  logic     [CHUNK_NB_W-1:0] chunk_nbytes;
  logic     [          63:0] chunk_data;
  logic     [          63:0] chunk_r;
  logic     [CHUNK_NB_W-1:0] chunk_nbytes_r;
  logic                      chunk_last_r;
  logic                      chunk_err_r;
  logic     [          31:0] crc_r;
  logic                      pop_fetch;

  assign take         = go || (i_adv && take_next);
  assign cur_timed    = go ? go_timed : fetch_timed_r;
  assign cur_index    = go ? 2'd0 : fetch_index_r;

  assign head_valid   = cur_timed ? i_timed_valid : pf_valid;
  assign head_word    = cur_timed ? i_timed_word : pf_word;
  assign head_bad     = !head_valid || !i_link || (!go && cur_index == 2'd0 && head_word.sof);

  assign head_left    = {1'b0, head_word.nbytes} - (WORD_NB_W + 1)'({cur_index, 3'b000});
  assign word_last    = head_word.eof && (head_left <= (WORD_NB_W + 1)'(8));
  assign word_done    = (cur_index == 2'd3) || word_last;
  assign chunk_nbytes = word_last ? CHUNK_NB_W'(head_left) : CHUNK_NB_W'(8);
  assign chunk_data   = head_word.data[64*cur_index+:64];
  assign pop_fetch    = take && !head_bad && word_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_active_r <= 1'b0;
      fetch_timed_r  <= 1'b0;
      fetch_index_r  <= '0;
      chunk_last_r   <= 1'b0;
      chunk_err_r    <= 1'b0;
      chunk_nbytes_r <= '0;
      crc_r          <= CRC_INIT;
    end else if (take) begin
      fetch_timed_r <= cur_timed;
      if (head_bad) begin
        // Underrun, link loss or a new frame in the middle of this one
        fetch_active_r <= 1'b0;
        fetch_index_r  <= '0;
        chunk_nbytes_r <= '0;
        chunk_last_r   <= 1'b1;
        chunk_err_r    <= 1'b1;
      end else begin
        fetch_active_r <= !word_last;
        fetch_index_r  <= word_done ? 2'd0 : cur_index + 1'b1;
        chunk_nbytes_r <= chunk_nbytes;
        chunk_last_r   <= word_last;
        chunk_err_r    <= word_last && head_word.err;
        crc_r          <= crc_bytes(go ? CRC_INIT : crc_r, chunk_data, chunk_nbytes);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      chunk_r <= chunk_data;
    end
  end

  // ==========================================================================
  // Discard
  // ==========================================================================

  // Heads that cannot start a frame are dropped, and everything is dropped
  // while the link is down.
  logic untimed_busy;
  logic timed_busy;

  assign untimed_busy = fetch_active_r && !fetch_timed_r;
  assign timed_busy = fetch_active_r && fetch_timed_r;

  assign pf_pop = (pop_fetch && !cur_timed)
               || (pf_valid && !(take && !cur_timed)
                   && (!i_link || (!untimed_busy && !pf_word.sof)));

  assign o_timed_ready = (pop_fetch && cur_timed)
                      || (i_timed_valid && !(take && cur_timed)
                          && (!i_link || (!timed_busy && !i_timed_word.sof)));

  // ==========================================================================
  // Frame end columns
  // ==========================================================================

  logic [31:0]      fcs;
  logic [15:0][7:0] end_data;
  logic [15:0]      end_ctrl;
  logic [ 2:0]      term_lane;
  logic             need_tail;

  assign fcs = ~crc_r;

  always_comb begin
    for (int pos = 0; pos < 16; pos++) begin
      if (pos < 8 && pos < int'(chunk_nbytes_r)) begin
        end_data[pos] = chunk_r[8*pos+:8];
        end_ctrl[pos] = 1'b0;
      end else if (pos < int'(chunk_nbytes_r) + 4) begin
        end_data[pos] = chunk_err_r ? XGMII_ERROR : fcs[8*(pos-int'(chunk_nbytes_r))+:8];
        end_ctrl[pos] = chunk_err_r;
      end else if (pos == int'(chunk_nbytes_r) + 4) begin
        end_data[pos] = XGMII_TERM;
        end_ctrl[pos] = 1'b1;
      end else begin
        end_data[pos] = XGMII_IDLE;
        end_ctrl[pos] = 1'b1;
      end
    end
  end

  assign need_tail = chunk_nbytes_r >= CHUNK_NB_W'(4);
  assign term_lane = 3'(need_tail ? chunk_nbytes_r - CHUNK_NB_W'(4) : chunk_nbytes_r + CHUNK_NB_W'(4));

  // ==========================================================================
  // Gap after the terminate
  // ==========================================================================

  // Deficit idle count: the gap is cut by up to three bytes to reach a
  // lane-0 or lane-4 start and paid back later, which averages 12 bytes.
  logic        [      2:0] term_pos;
  logic        [      1:0] term_mod;
  logic        [      2:0] dic_sum;
  logic signed [REM_W-1:0] rem_after;
  logic        [      1:0] dic_after;
  logic        [      2:0] tail_lane_r;

  always_comb begin
    term_pos  = (state_r == COL_TAIL) ? tail_lane_r : term_lane;
    term_mod  = term_pos[1:0];
    dic_sum   = {1'b0, dic_r} + {1'b0, term_mod};
    rem_after = REM_W'(term_pos) + (shift_r ? REM_W'(8) : REM_W'(4));
    dic_after = dic_r;
    if (term_mod != 2'd0) begin
      if (dic_sum <= 3'd3) begin
        rem_after = rem_after - REM_W'(term_mod);
        dic_after = dic_sum[1:0];
      end else begin
        rem_after = rem_after + REM_W'(3'd4 - {1'b0, term_mod});
        dic_after = dic_sum[1:0];
      end
    end
  end

  // ==========================================================================
  // Column sequencer
  // ==========================================================================

  logic [63:0] tail_data_r;
  logic [ 7:0] tail_ctrl_r;
  logic [ 7:0] end_ctrl_low;
  logic [63:0] end_data_low;

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      end_data_low[8*lane+:8] = end_data[lane];
      end_ctrl_low[lane]      = end_ctrl[lane];
    end
  end

  assign take_next = (state_r == COL_DATA) && !chunk_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= COL_IDLE;
      rem_r          <= '0;
      dic_r          <= '0;
      shift_r        <= 1'b0;
      launch_count_r <= '0;
      o_col_data     <= XGMII_IDLE_COL;
      o_col_ctrl     <= 8'hFF;
      o_col_shift    <= 1'b0;
      o_col_start    <= 1'b0;
      o_col_timed    <= 1'b0;
    end else begin
      // Each launch starts one staged frame, late if its words are not here
      // yet, and link down forgets every launch with the flushed frames
      if (!i_link) begin
        launch_count_r <= '0;
      end else if (i_launch && !(i_adv && go_timed)) begin
        launch_count_r <= launch_count_r + 1'b1;
      end else if (!i_launch && i_adv && go_timed) begin
        launch_count_r <= launch_count_r - 1'b1;
      end

      if (i_adv) begin
        o_col_start <= 1'b0;
        case (state_r)
          COL_IDLE: begin
            if (go) begin
              state_r     <= COL_DATA;
              shift_r     <= go_shift;
              o_col_data  <= PREAMBLE_DATA;
              o_col_ctrl  <= PREAMBLE_CTRL;
              o_col_shift <= go_shift;
              o_col_start <= 1'b1;
              o_col_timed <= go_timed;
              if (go_shift ? (rem_r != 4) : (rem_r != 0)) begin
                dic_r <= '0;
              end
            end else begin
              o_col_data  <= XGMII_IDLE_COL;
              o_col_ctrl  <= 8'hFF;
              o_col_shift <= shift_r;
              if (rem_r > REM_FLOOR) begin
                rem_r <= rem_r - REM_W'(8);
              end
            end
          end

          COL_DATA: begin
            o_col_shift <= shift_r;
            if (!chunk_last_r) begin
              o_col_data <= chunk_r;
              o_col_ctrl <= 8'h00;
            end else begin
              o_col_data <= end_data_low;
              o_col_ctrl <= end_ctrl_low;
              if (need_tail) begin
                state_r <= COL_TAIL;
                for (int lane = 0; lane < 8; lane++) begin
                  tail_data_r[8*lane+:8] <= end_data[8+lane];
                  tail_ctrl_r[lane]      <= end_ctrl[8+lane];
                end
                tail_lane_r <= term_lane;
              end else begin
                state_r <= COL_IDLE;
                rem_r   <= rem_after;
                dic_r   <= dic_after;
              end
            end
          end

          default: begin
            o_col_shift <= shift_r;
            o_col_data  <= tail_data_r;
            o_col_ctrl  <= tail_ctrl_r;
            state_r     <= COL_IDLE;
            rem_r       <= rem_after;
            dic_r       <= dic_after;
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_take_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_adv && state_r == COL_DATA && !chunk_last_r |-> take);

  a_no_fetch_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take && !go |-> fetch_active_r || head_bad);

  a_prefetch_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_push |-> pf_wr_ready);

  a_lane4_only_untimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_timed |-> !go_shift);

  a_launch_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_launch && launch_count_r == '1));

  a_gap_respected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   go && !GMII |-> (go_shift ? rem_r <= 4 : rem_r <= 0));
`endif

endmodule
