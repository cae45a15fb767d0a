// ============================================================================
// nk_mac_rx_pack.sv : receive FCS check, strip and word packing
// ============================================================================

module nk_mac_rx_pack
  import nk_pkg::*;
  import nk_mac_pkg::*;
#(
    parameter int FIFO_AW = RX_FIFO_AW
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_chunk_valid,
    input nk_chunk_t i_chunk,
    input logic      i_sfd,
    input logic      i_sfd_lane4,

    output logic o_sfd_lane0,
    output logic o_sfd_lane4,
    output logic o_refused,

    output logic                 o_wr_valid,
    output nk_word_t             o_wr_word,
    input  logic                 i_wr_ready,
    input  logic     [FIFO_AW:0] i_wr_count
);

  localparam int FIFO_DEPTH = 1 << FIFO_AW;
  localparam int START_ROOM = FIFO_DEPTH - 4;

  // ==========================================================================
  // Frame acceptance
  // ==========================================================================

  // A frame is taken only with room for its first word and the last words of
  // the frame before it, so every SFD event sent to the core is followed by a
  // sof word unless a receive reset cuts the frame. The crossing may still be
  // closed after a reset, and it opens before the first word is packed.
  logic accept_r;
  logic accept_now;
  logic cut_now;
  logic pending_eof_r;
  logic chunk_take;

  assign accept_now = i_sfd && i_rst_n && !pending_eof_r
                   && (i_wr_count <= (FIFO_AW + 1)'(START_ROOM));

  // An SFD met by the reset goes on as taken, so the core counts the frame
  // that the reset cuts
  assign cut_now = i_sfd && !i_rst_n;

  assign o_sfd_lane0 = (accept_now || cut_now) && !i_sfd_lane4;
  assign o_sfd_lane4 = (accept_now || cut_now) && i_sfd_lane4;
  assign o_refused = i_sfd && i_rst_n && !accept_now;

  assign chunk_take = i_chunk_valid && accept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r <= 1'b0;
    end else if (i_sfd) begin
      accept_r <= accept_now;
    end else if (chunk_take && i_chunk.last) begin
      accept_r <= 1'b0;
    end
  end

  // ==========================================================================
  // FCS check and length
  // ==========================================================================

  logic [         31:0] crc_r;
  logic [         31:0] crc_nxt;
  logic [RAW_LEN_W-1:0] raw_len_r;
  logic [RAW_LEN_W-1:0] raw_len_nxt;
  logic                 code_err_r;
  logic                 fcs_bad_r;
  logic                 len_bad_r;
  logic                 code_bad_r;

  assign crc_nxt     = crc_bytes(i_chunk.first ? CRC_INIT : crc_r, i_chunk.data, i_chunk.nbytes);
  assign raw_len_nxt = (i_chunk.first ? '0 : raw_len_r) + RAW_LEN_W'(i_chunk.nbytes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r      <= CRC_INIT;
      raw_len_r  <= '0;
      code_err_r <= 1'b0;
      fcs_bad_r  <= 1'b0;
      len_bad_r  <= 1'b0;
      code_bad_r <= 1'b0;
    end else if (chunk_take) begin
      crc_r      <= crc_nxt;
      code_err_r <= (code_err_r && !i_chunk.first) || i_chunk.code_err;
      if (raw_len_nxt > RAW_LEN_W'(MAX_FRAME_BYTES)) begin
        raw_len_r <= RAW_LEN_W'(MAX_FRAME_BYTES + 1);
      end else begin
        raw_len_r <= raw_len_nxt;
      end
      if (i_chunk.last) begin
        fcs_bad_r <= (crc_nxt != CRC_RESIDUE);
        len_bad_r  <= (raw_len_nxt < RAW_LEN_W'(MIN_FRAME_BYTES))
                   || (raw_len_nxt > RAW_LEN_W'(MAX_FRAME_BYTES));
        code_bad_r <= (code_err_r && !i_chunk.first) || i_chunk.code_err;
      end
    end
  end

  // ==========================================================================
  // FCS strip
  // ==========================================================================

  // One chunk is held back so the last four bytes can be dropped. A final
  // chunk of more than four bytes leaves a short tail for the next cycle.
  logic                  hold_valid_r;
  logic                  hold_tail_r;
  logic [          63:0] hold_data_r;
  logic [CHUNK_NB_W-1:0] hold_nbytes_r;
  logic                  strip_valid_r;
  logic [          63:0] strip_data_r;
  logic [CHUNK_NB_W-1:0] strip_nbytes_r;
  logic                  strip_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r  <= 1'b0;
      hold_tail_r   <= 1'b0;
      strip_valid_r <= 1'b0;
    end else begin
      strip_valid_r <= 1'b0;

      if (hold_tail_r) begin
        strip_valid_r  <= 1'b1;
        strip_data_r   <= hold_data_r;
        strip_nbytes_r <= hold_nbytes_r;
        strip_last_r   <= 1'b1;
        hold_tail_r    <= 1'b0;
        hold_valid_r   <= 1'b0;
      end

      if (chunk_take) begin
        if (!i_chunk.last) begin
          if (hold_valid_r && !i_chunk.first) begin
            strip_valid_r  <= 1'b1;
            strip_data_r   <= hold_data_r;
            strip_nbytes_r <= CHUNK_NB_W'(8);
            strip_last_r   <= 1'b0;
          end
          hold_valid_r  <= 1'b1;
          hold_data_r   <= i_chunk.data;
          hold_nbytes_r <= CHUNK_NB_W'(8);
        end else if (!hold_valid_r || i_chunk.first) begin
          // Nothing left once the FCS is removed
          strip_valid_r  <= 1'b1;
          strip_nbytes_r <= '0;
          strip_last_r   <= 1'b1;
          hold_valid_r   <= 1'b0;
        end else if (i_chunk.nbytes > CHUNK_NB_W'(4)) begin
          strip_valid_r  <= 1'b1;
          strip_data_r   <= hold_data_r;
          strip_nbytes_r <= CHUNK_NB_W'(8);
          strip_last_r   <= 1'b0;
          hold_data_r    <= i_chunk.data;
          hold_nbytes_r  <= i_chunk.nbytes - CHUNK_NB_W'(4);
          hold_tail_r    <= 1'b1;
        end else begin
          strip_valid_r  <= 1'b1;
          strip_data_r   <= hold_data_r;
          strip_nbytes_r <= i_chunk.nbytes + CHUNK_NB_W'(4);
          strip_last_r   <= 1'b1;
          hold_valid_r   <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Word packing
  // ==========================================================================

  logic       [   WORD_W-1:0] word_r;
  logic       [          1:0] slot_r;
  logic       [    LEN_W-1:0] stored_r;
  logic                       trunc_r;
  logic                       ovf_r;
  logic                       first_word_r;
  logic                       sof_written_r;
  logic                       wr_valid_r;
  nk_word_t                   wr_word_r;
  logic                       lost;
  logic                       emit_ok;
  logic                       chunk_fits;
  logic       [   WORD_W-1:0] word_nxt;
  logic       [WORD_NB_W-1:0] word_bytes;
  logic                       word_has_data;
  nk_rx_err_e                 end_code;
  logic                       end_err;

  assign lost = wr_valid_r && !i_wr_ready;
  assign emit_ok = !ovf_r && !lost;

  assign chunk_fits = !trunc_r && ((stored_r + LEN_W'(strip_nbytes_r)) <= LEN_W'(MAX_STORED_BYTES));

  always_comb begin
    word_nxt = word_r;
    word_nxt[64*slot_r+:64] = strip_data_r;
  end

  assign word_bytes = WORD_NB_W'({slot_r, 3'b000}) + (chunk_fits ? WORD_NB_W'(strip_nbytes_r) : '0);
  assign word_has_data = word_bytes != '0;

  // Error codes in order of precedence
  always_comb begin
    end_err  = 1'b1;
    end_code = RXERR_FCS;
    if (code_bad_r) begin
      end_code = RXERR_CODE;
    end else if (len_bad_r || trunc_r || !chunk_fits) begin
      end_code = RXERR_LENGTH;
    end else if (fcs_bad_r) begin
      end_code = RXERR_FCS;
    end else begin
      end_err = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r        <= '0;
      stored_r      <= '0;
      trunc_r       <= 1'b0;
      ovf_r         <= 1'b0;
      first_word_r  <= 1'b1;
      sof_written_r <= 1'b0;
      pending_eof_r <= 1'b0;
      wr_valid_r    <= 1'b0;
    end else begin
      wr_valid_r <= 1'b0;

      // Crossing full: stop the frame here and close it with a marker word
      if (lost) begin
        if (wr_word_r.eof) begin
          pending_eof_r <= 1'b1;
        end else begin
          ovf_r <= 1'b1;
        end
      end

      if (wr_valid_r && i_wr_ready) begin
        sof_written_r <= !wr_word_r.eof && (sof_written_r || wr_word_r.sof);
      end

      if (pending_eof_r && !wr_valid_r && i_wr_ready) begin
        pending_eof_r <= 1'b0;
        ovf_r         <= 1'b0;
        sof_written_r <= 1'b0;
      end

      if (strip_valid_r) begin
        if (chunk_fits) begin
          word_r   <= word_nxt;
          stored_r <= stored_r + LEN_W'(strip_nbytes_r);
        end else begin
          trunc_r <= 1'b1;
        end

        if (strip_last_r) begin
          slot_r       <= '0;
          stored_r     <= '0;
          trunc_r      <= 1'b0;
          first_word_r <= 1'b1;
          if (!emit_ok) begin
            pending_eof_r <= 1'b1;
          end else begin
            wr_valid_r         <= 1'b1;
            wr_word_r.data     <= word_has_data ? word_nxt : '0;
            wr_word_r.nbytes   <= word_has_data ? word_bytes : WORD_NB_W'(1);
            wr_word_r.sof      <= first_word_r;
            wr_word_r.eof      <= 1'b1;
            wr_word_r.err      <= end_err || !word_has_data;
            wr_word_r.err_code <= word_has_data ? end_code : RXERR_LENGTH;
          end
        end else if (chunk_fits) begin
          slot_r <= slot_r + 1'b1;
          if (slot_r == 2'd3 && emit_ok) begin
            wr_valid_r         <= 1'b1;
            wr_word_r.data     <= word_nxt;
            wr_word_r.nbytes   <= WORD_NB_W'(WORD_BYTES);
            wr_word_r.sof      <= first_word_r;
            wr_word_r.eof      <= 1'b0;
            wr_word_r.err      <= 1'b0;
            wr_word_r.err_code <= RXERR_FCS;
            first_word_r       <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Crossing write
  // ==========================================================================

  nk_word_t marker;

  always_comb begin
    marker          = '0;
    marker.nbytes   = WORD_NB_W'(1);
    marker.sof      = !sof_written_r;
    marker.eof      = 1'b1;
    marker.err      = 1'b1;
    marker.err_code = RXERR_OVERFLOW;
  end

  assign o_wr_valid = (wr_valid_r || pending_eof_r) && i_wr_ready;
  assign o_wr_word  = wr_valid_r ? wr_word_r : marker;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_write_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> i_wr_ready);

  a_word_nbytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wr_valid |-> o_wr_word.nbytes != '0
                   && o_wr_word.nbytes <= WORD_NB_W'(WORD_BYTES));

  a_partial_only_at_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wr_valid && !o_wr_word.eof |-> o_wr_word.nbytes == WORD_NB_W'(WORD_BYTES));

  a_no_chunk_during_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   hold_tail_r |-> !(chunk_take && !i_chunk.first));

  // The last chunk of the frame before may meet the SFD
  a_sfd_before_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_sfd && i_chunk_valid && !i_chunk.last));
`endif

endmodule
