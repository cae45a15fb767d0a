// ============================================================================
// nk_mac_rx_gmii.sv : GMII receive framing into eight-byte chunks
// ============================================================================

module nk_mac_rx_gmii
  import nk_mac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [7:0] i_rxd,
    input logic       i_rx_dv,
    input logic       i_rx_er,

    output logic      o_chunk_valid,
    output nk_chunk_t o_chunk,
    output logic      o_sfd
);

  typedef enum logic [1:0] {
    RX_IDLE     = 2'd0,
    RX_PREAMBLE = 2'd1,
    RX_DATA     = 2'd2,
    RX_DROP     = 2'd3
  } rx_state_e;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  logic [7:0] rxd_r;
  logic       dv_r;
  logic       er_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxd_r <= '0;
      er_r  <= 1'b0;
    end else begin
      rxd_r <= i_rxd;
      er_r  <= i_rx_er;
    end
  end

  // The valid is sampled in reset too. Framing leaves reset dropping, so a
  // frame whose preamble began inside the reset is ignored to its end.
  always_ff @(posedge i_clk) begin
    dv_r <= i_rx_dv;
  end

  // ==========================================================================
  // Framing
  // ==========================================================================

  rx_state_e        state_r;
  logic      [ 2:0] index_r;
  logic      [55:0] bytes_r;
  logic             error_r;
  logic             first_r;

  // The SFD event leaves straight from the input registers, so an SFD byte
  // that they hold is sent on even when a receive reset clears them at the
  // next edge
  assign o_sfd = ((state_r == RX_IDLE) || (state_r == RX_PREAMBLE)) && dv_r && !er_r
              && (rxd_r == SFD_BYTE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= RX_DROP;
      index_r       <= '0;
      error_r       <= 1'b0;
      first_r       <= 1'b0;
      o_chunk_valid <= 1'b0;
    end else begin
      o_chunk_valid <= 1'b0;

      case (state_r)
        RX_IDLE, RX_PREAMBLE: begin
          if (!dv_r) begin
            state_r <= RX_IDLE;
          end else if (er_r) begin
            state_r <= RX_DROP;
          end else if (rxd_r == SFD_BYTE) begin
            state_r <= RX_DATA;
            index_r <= '0;
            error_r <= 1'b0;
            first_r <= 1'b1;
          end else if (rxd_r == PREAMBLE_BYTE) begin
            state_r <= RX_PREAMBLE;
          end else begin
            state_r <= RX_DROP;
          end
        end

        RX_DATA: begin
          if (dv_r) begin
            bytes_r[8*index_r+:8] <= rxd_r;
            index_r               <= index_r + 1'b1;
            if (index_r == 3'd7) begin
              o_chunk_valid <= 1'b1;
              first_r       <= 1'b0;
              error_r       <= 1'b0;
            end else begin
              error_r <= error_r || er_r;
            end
          end else begin
            o_chunk_valid <= 1'b1;
            first_r       <= 1'b0;
            state_r       <= RX_IDLE;
          end
        end

        default: begin
          if (!dv_r) begin
            state_r <= RX_IDLE;
          end
        end
      endcase
    end
  end

  // Data is captured without reset
  always_ff @(posedge i_clk) begin
    o_chunk.data     <= {rxd_r, bytes_r};
    o_chunk.nbytes   <= dv_r ? CHUNK_NB_W'(8) : CHUNK_NB_W'(index_r);
    o_chunk.first    <= first_r;
    o_chunk.last     <= !dv_r;
    o_chunk.code_err <= error_r || (dv_r && er_r);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_sfd_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(o_sfd && o_chunk_valid && !o_chunk.last));

  a_last_chunk_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_chunk_valid && o_chunk.last |-> o_chunk.nbytes < CHUNK_NB_W'(8));
`endif

endmodule
