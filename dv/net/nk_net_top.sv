// ============================================================================
// nk_net_top.sv : three switches in a line with five sync masters
// ============================================================================

`timescale 1ns / 1fs

module nk_net_top
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_net_pkg::*;
;

  // ==========================================================================
  // Switches
  // ==========================================================================

  logic [USED_PORTS-1:0]       rx_clk   [NUM_SWITCHES];
  logic [USED_PORTS-1:0][63:0] rxd      [NUM_SWITCHES];
  logic [USED_PORTS-1:0][7:0]  rxc      [NUM_SWITCHES];
  logic [USED_PORTS-1:0]       tx_clk   [NUM_SWITCHES];
  logic [USED_PORTS-1:0][63:0] txd      [NUM_SWITCHES];
  logic [USED_PORTS-1:0][7:0]  txc      [NUM_SWITCHES];

  nk_net_switch #(
    .SWITCH    (0),
    .BASE_PPM  (62.0),
    .DRIFT_PPM (3.0),
    .DRIFT_US  (700.0),
    .DRIFT_RAD (0.3)
  ) u_sw0 (
    .i_rx_clk (rx_clk[0]),
    .i_rxd    (rxd[0]),
    .i_rxc    (rxc[0]),
    .o_tx_clk (tx_clk[0]),
    .o_txd    (txd[0]),
    .o_txc    (txc[0])
  );

  nk_net_switch #(
    .SWITCH    (1),
    .BASE_PPM  (-38.0),
    .DRIFT_PPM (2.5),
    .DRIFT_US  (900.0),
    .DRIFT_RAD (1.9)
  ) u_sw1 (
    .i_rx_clk (rx_clk[1]),
    .i_rxd    (rxd[1]),
    .i_rxc    (rxc[1]),
    .o_tx_clk (tx_clk[1]),
    .o_txd    (txd[1]),
    .o_txc    (txc[1])
  );

  nk_net_switch #(
    .SWITCH    (2),
    .BASE_PPM  (91.0),
    .DRIFT_PPM (3.0),
    .DRIFT_US  (1100.0),
    .DRIFT_RAD (4.0)
  ) u_sw2 (
    .i_rx_clk (rx_clk[2]),
    .i_rxd    (rxd[2]),
    .i_rxc    (rxc[2]),
    .o_tx_clk (tx_clk[2]),
    .o_txd    (txd[2]),
    .o_txc    (txc[2])
  );

  // ==========================================================================
  // Cables between the switches
  // ==========================================================================

  nk_net_link #(
    .DELAY_NS (cable_ns(0, 2))
  ) u_link_0_1 (
    .i_tx_clk (tx_clk[0][2]),
    .i_txd    (txd[0][2]),
    .i_txc    (txc[0][2]),
    .o_rx_clk (rx_clk[1][0]),
    .o_rxd    (rxd[1][0]),
    .o_rxc    (rxc[1][0])
  );

  nk_net_link #(
    .DELAY_NS (cable_ns(1, 0))
  ) u_link_1_0 (
    .i_tx_clk (tx_clk[1][0]),
    .i_txd    (txd[1][0]),
    .i_txc    (txc[1][0]),
    .o_rx_clk (rx_clk[0][2]),
    .o_rxd    (rxd[0][2]),
    .o_rxc    (rxc[0][2])
  );

  nk_net_link #(
    .DELAY_NS (cable_ns(1, 2))
  ) u_link_1_2 (
    .i_tx_clk (tx_clk[1][2]),
    .i_txd    (txd[1][2]),
    .i_txc    (txc[1][2]),
    .o_rx_clk (rx_clk[2][0]),
    .o_rxd    (rxd[2][0]),
    .o_rxc    (rxc[2][0])
  );

  nk_net_link #(
    .DELAY_NS (cable_ns(2, 0))
  ) u_link_2_1 (
    .i_tx_clk (tx_clk[2][0]),
    .i_txd    (txd[2][0]),
    .i_txc    (txc[2][0]),
    .o_rx_clk (rx_clk[1][2]),
    .o_rxd    (rxd[1][2]),
    .o_rxc    (rxc[1][2])
  );

  // ==========================================================================
  // End systems
  // ==========================================================================

  nk_net_es #(
    .ES        (0),
    .PHASE_NS  (1.1),
    .BASE_PPM  (-97.0),
    .DRIFT_PPM (3.0),
    .DRIFT_US  (800.0),
    .DRIFT_RAD (2.2)
  ) u_es0 (
    .o_clk (rx_clk[0][0]),
    .o_rxd (rxd[0][0]),
    .o_rxc (rxc[0][0])
  );

  nk_net_es #(
    .ES        (1),
    .PHASE_NS  (2.3),
    .BASE_PPM  (12.0),
    .DRIFT_PPM (2.0),
    .DRIFT_US  (650.0),
    .DRIFT_RAD (0.7)
  ) u_es1 (
    .o_clk (rx_clk[0][1]),
    .o_rxd (rxd[0][1]),
    .o_rxc (rxc[0][1])
  );

  nk_net_es #(
    .ES        (2),
    .PHASE_NS  (3.7),
    .BASE_PPM  (-55.0),
    .DRIFT_PPM (3.0),
    .DRIFT_US  (1000.0),
    .DRIFT_RAD (5.1)
  ) u_es2 (
    .o_clk (rx_clk[1][1]),
    .o_rxd (rxd[1][1]),
    .o_rxc (rxc[1][1])
  );

  nk_net_es #(
    .ES        (3),
    .PHASE_NS  (0.4),
    .BASE_PPM  (99.0),
    .DRIFT_PPM (2.5),
    .DRIFT_US  (1200.0),
    .DRIFT_RAD (3.3)
  ) u_es3 (
    .o_clk (rx_clk[2][1]),
    .o_rxd (rxd[2][1]),
    .o_rxc (rxc[2][1])
  );

  nk_net_es #(
    .ES        (4),
    .PHASE_NS  (5.0),
    .BASE_PPM  (-8.0),
    .DRIFT_PPM (3.0),
    .DRIFT_US  (750.0),
    .DRIFT_RAD (1.2)
  ) u_es4 (
    .o_clk (rx_clk[2][2]),
    .o_rxd (rxd[2][2]),
    .o_rxc (rxc[2][2])
  );

  // ==========================================================================
  // Tests
  // ==========================================================================

  nk_net_test u_test ();

endmodule
