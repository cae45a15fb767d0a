// ============================================================================
// nk_mac_tx_gmii.sv : GMII transmit byte serializer
// ============================================================================

module nk_mac_tx_gmii
  import nk_mac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic [63:0] i_col_data,
    input  logic [ 7:0] i_col_ctrl,
    input  logic        i_col_start,
    input  logic        i_col_timed,
    output logic        o_adv,

    output logic [7:0] o_txd,
    output logic       o_tx_en,
    output logic       o_tx_er,

    // Frame ends on the pins
    output logic o_end,
    output logic o_end_good,
    output logic o_end_timed
);

  // Terminate byte plus eleven idles
  localparam logic [3:0] GAP_AFTER_TERM = 4'd11;

  // ==========================================================================
  // Serializer
  // ==========================================================================

  logic       in_frame_r;
  logic       frame_bad_r;
  logic       frame_timed_r;
  logic [2:0] index_r;
  logic [3:0] gap_r;
  logic [7:0] lane_data;
  logic       lane_ctrl;
  logic       lane_term;

  assign lane_data = i_col_data[8*index_r+:8];
  assign lane_ctrl = i_col_ctrl[index_r];
  assign lane_term = lane_ctrl && (lane_data == XGMII_TERM);

  // Idle columns are taken at once, and a start column waits for the gap
  always_comb begin
    if (in_frame_r) begin
      o_adv = lane_term || (index_r == 3'd7);
    end else begin
      o_adv = !i_col_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r    <= 1'b0;
      index_r       <= '0;
      gap_r         <= '0;
      o_txd         <= '0;
      o_tx_en       <= 1'b0;
      o_tx_er       <= 1'b0;
      frame_bad_r   <= 1'b0;
      frame_timed_r <= 1'b0;
      o_end         <= 1'b0;
      o_end_good    <= 1'b0;
      o_end_timed   <= 1'b0;
    end else begin
      o_txd       <= '0;
      o_tx_en     <= 1'b0;
      o_tx_er     <= 1'b0;
      o_end       <= in_frame_r && lane_term;
      o_end_good  <= in_frame_r && lane_term && !frame_bad_r;
      o_end_timed <= frame_timed_r;
      if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end

      if (in_frame_r) begin
        if (lane_term) begin
          in_frame_r <= 1'b0;
          index_r    <= '0;
          gap_r      <= GAP_AFTER_TERM;
        end else begin
          o_txd   <= lane_data;
          o_tx_en <= 1'b1;
          o_tx_er <= lane_ctrl;
          index_r <= index_r + 1'b1;
          if (lane_ctrl) begin
            frame_bad_r <= 1'b1;
          end
        end
      end else if (i_col_start && gap_r == '0) begin
        in_frame_r    <= 1'b1;
        frame_bad_r   <= 1'b0;
        frame_timed_r <= i_col_timed;
        index_r       <= 3'd1;
        o_txd         <= PREAMBLE_BYTE;
        o_tx_en       <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_error_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_er |-> o_tx_en);

  a_start_waits_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !in_frame_r && gap_r != '0 |-> !o_adv || !i_col_start);
`endif

endmodule
