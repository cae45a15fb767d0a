// ============================================================================
// nk_mac_tx_xgmii.sv : XGMII transmit lane placement
// ============================================================================

module nk_mac_tx_xgmii
  import nk_mac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [63:0] i_col_data,
    input logic [ 7:0] i_col_ctrl,
    input logic        i_col_shift,
    input logic        i_col_timed,
    input logic        i_send_rf,
    input logic        i_send_idle,

    output logic [63:0] o_txd,
    output logic [ 7:0] o_txc,

    // Frame ends on the pins
    output logic o_end,
    output logic o_end_good,
    output logic o_end_timed
);

  // ==========================================================================
  // Lane-4 placement
  // ==========================================================================

  // A shifted frame puts column lanes 0 to 3 in lanes 4 to 7 and carries
  // lanes 4 to 7 into the next column. Going from unshifted to shifted
  // inserts four idles, and the sequencer only returns to unshifted after a
  // column whose upper half is idle.
  logic [31:0] carry_data_r;
  logic [ 3:0] carry_ctrl_r;
  logic        carry_valid_r;
  logic [31:0] low_data;
  logic [ 3:0] low_ctrl;

  assign low_data = carry_valid_r ? carry_data_r : {4{XGMII_IDLE}};
  assign low_ctrl = carry_valid_r ? carry_ctrl_r : 4'hF;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_valid_r <= 1'b0;
      carry_data_r  <= {4{XGMII_IDLE}};
      carry_ctrl_r  <= 4'hF;
    end else begin
      carry_valid_r <= i_col_shift;
      carry_data_r  <= i_col_data[63:32];
      carry_ctrl_r  <= i_col_ctrl[7:4];
    end
  end

  // ==========================================================================
  // Frame tracking
  // ==========================================================================

  logic [63:0] col_data;
  logic [ 7:0] col_ctrl;
  logic [ 7:0] col_start;
  logic [ 7:0] col_term;
  logic [ 7:0] col_error;
  logic        fault;
  logic        cut;
  logic        in_frame_r;
  logic        frame_bad_r;
  logic        frame_timed_r;

  assign col_data = i_col_shift ? {i_col_data[31:0], low_data} : i_col_data;
  assign col_ctrl = i_col_shift ? {i_col_ctrl[3:0], low_ctrl} : i_col_ctrl;

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      col_start[lane] = col_ctrl[lane] && (col_data[8*lane+:8] == XGMII_START);
      col_term[lane]  = col_ctrl[lane] && (col_data[8*lane+:8] == XGMII_TERM);
      col_error[lane] = col_ctrl[lane] && (col_data[8*lane+:8] == XGMII_ERROR);
    end
  end

  // A frame that a fault meets on the wire ends in a column of /E/
  assign fault = i_send_rf || i_send_idle;
  assign cut   = fault && in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r    <= 1'b0;
      frame_bad_r   <= 1'b0;
      frame_timed_r <= 1'b0;
    end else begin
      if (fault) begin
        in_frame_r <= 1'b0;
      end else if (col_start != '0) begin
        in_frame_r    <= 1'b1;
        frame_bad_r   <= 1'b0;
        frame_timed_r <= i_col_timed;
      end else if (col_term != '0) begin
        in_frame_r <= 1'b0;
      end else if (in_frame_r && col_error != '0) begin
        frame_bad_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pins and frame ends
  // ==========================================================================

  logic frame_end;
  logic end_bad;

  // A start in lane 4 follows the terminate of the frame before it
  assign frame_end = !fault && in_frame_r && (col_term != '0);
  assign end_bad   = frame_bad_r || ((col_error & ~col_start) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_txd       <= XGMII_IDLE_COL;
      o_txc       <= 8'hFF;
      o_end       <= 1'b0;
      o_end_good  <= 1'b0;
      o_end_timed <= 1'b0;
    end else begin
      o_end       <= cut || frame_end;
      o_end_good  <= frame_end && !end_bad;
      o_end_timed <= frame_timed_r;
      if (cut) begin
        o_txd <= {8{XGMII_ERROR}};
        o_txc <= 8'hFF;
      end else if (i_send_rf) begin
        o_txd <= XGMII_RF_DATA;
        o_txc <= XGMII_RF_CTRL;
      end else if (i_send_idle) begin
        o_txd <= XGMII_IDLE_COL;
        o_txc <= 8'hFF;
      end else begin
        o_txd <= col_data;
        o_txc <= col_ctrl;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_nothing_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   carry_valid_r && !i_col_shift && !i_send_rf && !i_send_idle
                   |-> carry_ctrl_r == 4'hF
                   && carry_data_r == {4{XGMII_IDLE}});

  a_start_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_txc[0] && o_txd[7:0] == XGMII_START |-> o_txc[7:1] == 7'd0);
`endif

endmodule
