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
    input logic        i_send_rf,
    input logic        i_send_idle,

    output logic [63:0] o_txd,
    output logic [ 7:0] o_txc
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
      o_txd         <= XGMII_IDLE_COL;
      o_txc         <= 8'hFF;
    end else begin
      carry_valid_r <= i_col_shift;
      carry_data_r  <= i_col_data[63:32];
      carry_ctrl_r  <= i_col_ctrl[7:4];

      if (i_send_rf) begin
        o_txd <= XGMII_RF_DATA;
        o_txc <= XGMII_RF_CTRL;
      end else if (i_send_idle) begin
        o_txd <= XGMII_IDLE_COL;
        o_txc <= 8'hFF;
      end else if (i_col_shift) begin
        o_txd <= {i_col_data[31:0], low_data};
        o_txc <= {i_col_ctrl[3:0], low_ctrl};
      end else begin
        o_txd <= i_col_data;
        o_txc <= i_col_ctrl;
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
