// ============================================================================
// nk_net_switch.sv : one chip of the test network with its oscillator
// ============================================================================

`timescale 1ns / 1fs

module nk_net_switch
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_net_pkg::*;
#(
  parameter int  SWITCH    = 0,
  parameter real BASE_PPM  = 0.0,
  parameter real DRIFT_PPM = 0.0,
  parameter real DRIFT_US  = 1000.0,
  parameter real DRIFT_RAD = 0.0
) (
  input  logic [USED_PORTS-1:0]       i_rx_clk,
  input  logic [USED_PORTS-1:0][63:0] i_rxd,
  input  logic [USED_PORTS-1:0][7:0]  i_rxc,
  output logic [USED_PORTS-1:0]       o_tx_clk,
  output logic [USED_PORTS-1:0][63:0] o_txd,
  output logic [USED_PORTS-1:0][7:0]  o_txc
);

  localparam real CORE_PERIOD_NS = 1000.0 / 600.0;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================

  // The core and every transmit clock share the chip's oscillator. Unused
  // ports have no clock and stay in reset, which keeps them link down.
  logic                     core_clk;
  logic                     core_rst_n;
  logic [NUM_NET_PORTS-1:0] rx_clk;
  logic [NUM_NET_PORTS-1:0] rx_rst_n;
  logic [NUM_NET_PORTS-1:0] tx_clk;
  logic [NUM_NET_PORTS-1:0] tx_rst_n;
  logic [NUM_NET_PORTS-1:0] phy_link_up;

  nk_net_osc #(
    .PERIOD_NS (CORE_PERIOD_NS),
    .PHASE_NS  (0.13 * SWITCH),
    .BASE_PPM  (BASE_PPM),
    .DRIFT_PPM (DRIFT_PPM),
    .DRIFT_US  (DRIFT_US),
    .DRIFT_RAD (DRIFT_RAD)
  ) u_core_osc (
    .i_run (1'b1),
    .o_clk (core_clk)
  );

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_port
    if (p < USED_PORTS) begin : g_used
      nk_net_osc #(
        .PERIOD_NS (6.4),
        .PHASE_NS  (0.71 * p + 0.29 * SWITCH),
        .BASE_PPM  (BASE_PPM),
        .DRIFT_PPM (DRIFT_PPM),
        .DRIFT_US  (DRIFT_US),
        .DRIFT_RAD (DRIFT_RAD)
      ) u_tx_osc (
        .i_run (1'b1),
        .o_clk (tx_clk[p])
      );

      assign rx_clk[p]      = i_rx_clk[p];
      assign o_tx_clk[p]    = tx_clk[p];
      assign phy_link_up[p] = 1'b1;
    end else begin : g_unused
      assign rx_clk[p]      = 1'b0;
      assign tx_clk[p]      = 1'b0;
      assign phy_link_up[p] = 1'b0;
    end
  end

  // The drift moves the rate by under 0.03 ppm per us, so a sample every
  // 100 ns is as good as one per core cycle for the residence check. Local
  // time is sampled with it for the SFD instants of generated frames.
  initial begin
    forever begin
      switch_ppm[SWITCH]      = u_core_osc.ppm_at($realtime);
      switch_local_ns[SWITCH] = local_now();
      switch_local_at[SWITCH] = $realtime;
      #100ns;
    end
  end

  realtime core_rise;

  always @(posedge core_clk) core_rise = $realtime;

  // Local time between core edges advances at the nominal 1.667 ns per cycle
  function automatic real local_now();
    real elapsed = ($realtime - core_rise) / 1ns / CORE_PERIOD_NS;
    return real'(u_chip.now.ns) + real'(u_chip.now.frac) / 4294967296.0 +
           elapsed * CORE_PERIOD_NS;
  endfunction

  task automatic reset_chip(int unsigned cycles);
    core_rst_n = 1'b0;
    rx_rst_n   = '0;
    tx_rst_n   = '0;
    repeat (cycles) @(negedge core_clk);
    core_rst_n = 1'b1;

    // A receive clock from another switch starts only after its cable delay
    #1200ns;
    for (int p = 0; p < USED_PORTS; p++) begin
      rx_rst_n[p] = 1'b1;
      tx_rst_n[p] = 1'b1;
    end
  endtask

  initial begin
    core_rst_n = 1'b0;
    rx_rst_n   = '0;
    tx_rst_n   = '0;
    core_rise  = 0;
  end

  // ==========================================================================
  // Chip
  // ==========================================================================

  logic [NUM_NET_PORTS-1:0][63:0] xgmii_rxd;
  logic [NUM_NET_PORTS-1:0][7:0]  xgmii_rxc;
  logic [NUM_NET_PORTS-1:0][63:0] xgmii_txd;
  logic [NUM_NET_PORTS-1:0][7:0]  xgmii_txc;
  logic [NUM_NET_PORTS-1:0][7:0]  gmii_txd;
  logic [NUM_NET_PORTS-1:0]       gmii_tx_en;
  logic [NUM_NET_PORTS-1:0]       gmii_tx_er;

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_pins
    if (p < USED_PORTS) begin : g_used
      assign xgmii_rxd[p] = i_rxd[p];
      assign xgmii_rxc[p] = i_rxc[p];
      assign o_txd[p]     = xgmii_txd[p];
      assign o_txc[p]     = xgmii_txc[p];
    end else begin : g_unused
      assign xgmii_rxd[p] = {8{8'h07}};
      assign xgmii_rxc[p] = 8'hFF;
    end
  end

  logic                  axil_awvalid;
  logic                  axil_awready;
  logic [CSR_ADDR_W-1:0] axil_awaddr;
  logic [2:0]            axil_awprot;
  logic                  axil_wvalid;
  logic                  axil_wready;
  logic [31:0]           axil_wdata;
  logic [3:0]            axil_wstrb;
  logic                  axil_bvalid;
  logic                  axil_bready;
  logic [1:0]            axil_bresp;
  logic                  axil_arvalid;
  logic                  axil_arready;
  logic [CSR_ADDR_W-1:0] axil_araddr;
  logic [2:0]            axil_arprot;
  logic                  axil_rvalid;
  logic                  axil_rready;
  logic [31:0]           axil_rdata;
  logic [1:0]            axil_rresp;
  logic                  irq;

  /* verilator lint_off PINCONNECTEMPTY */
  nk_top #(
    .PORT_GMII      (8'h00),
    .NUM_CELLS      (256),
    .NUM_VLS        (64),
    .BE_TABLE_SETS  (16),
    .SCHED_DEPTH    (16),
    .EN_LEARNING    (1'b0),
    .EN_HOSTPORT    (1'b0),
    .EN_RC_POLICING (1'b0),
    .EN_RESIDENCE   (1'b1),
    .EN_STATISTICS  (1'b1)
  ) u_chip (
    .i_core_clk     (core_clk),
    .i_core_rst_n   (core_rst_n),
    .i_rx_clk       (rx_clk),
    .i_rx_rst_n     (rx_rst_n),
    .i_tx_clk       (tx_clk),
    .i_tx_rst_n     (tx_rst_n),
    .i_xgmii_rxd    (xgmii_rxd),
    .i_xgmii_rxc    (xgmii_rxc),
    .o_xgmii_txd    (xgmii_txd),
    .o_xgmii_txc    (xgmii_txc),
    .i_gmii_rxd     ('0),
    .i_gmii_rx_dv   ('0),
    .i_gmii_rx_er   ('0),
    .o_gmii_txd     (gmii_txd),
    .o_gmii_tx_en   (gmii_tx_en),
    .o_gmii_tx_er   (gmii_tx_er),
    .i_phy_link_up  (phy_link_up),
    .i_axil_awvalid (axil_awvalid),
    .o_axil_awready (axil_awready),
    .i_axil_awaddr  (axil_awaddr),
    .i_axil_awprot  (axil_awprot),
    .i_axil_wvalid  (axil_wvalid),
    .o_axil_wready  (axil_wready),
    .i_axil_wdata   (axil_wdata),
    .i_axil_wstrb   (axil_wstrb),
    .o_axil_bvalid  (axil_bvalid),
    .i_axil_bready  (axil_bready),
    .o_axil_bresp   (axil_bresp),
    .i_axil_arvalid (axil_arvalid),
    .o_axil_arready (axil_arready),
    .i_axil_araddr  (axil_araddr),
    .i_axil_arprot  (axil_arprot),
    .o_axil_rvalid  (axil_rvalid),
    .i_axil_rready  (axil_rready),
    .o_axil_rdata   (axil_rdata),
    .o_axil_rresp   (axil_rresp),
    .o_axi_awid     (),
    .o_axi_awaddr   (),
    .o_axi_awlen    (),
    .o_axi_awsize   (),
    .o_axi_awburst  (),
    .o_axi_awvalid  (),
    .i_axi_awready  (1'b0),
    .o_axi_wdata    (),
    .o_axi_wstrb    (),
    .o_axi_wlast    (),
    .o_axi_wvalid   (),
    .i_axi_wready   (1'b0),
    .i_axi_bid      ('0),
    .i_axi_bresp    ('0),
    .i_axi_bvalid   (1'b0),
    .o_axi_bready   (),
    .o_axi_arid     (),
    .o_axi_araddr   (),
    .o_axi_arlen    (),
    .o_axi_arsize   (),
    .o_axi_arburst  (),
    .o_axi_arvalid  (),
    .i_axi_arready  (1'b0),
    .i_axi_rid      ('0),
    .i_axi_rdata    ('0),
    .i_axi_rresp    ('0),
    .i_axi_rlast    (1'b0),
    .i_axi_rvalid   (1'b0),
    .o_axi_rready   (),
    .o_irq          (irq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  nk_tb_axil u_axil (
    .i_clk     (core_clk),
    .o_awvalid (axil_awvalid),
    .i_awready (axil_awready),
    .o_awaddr  (axil_awaddr),
    .o_awprot  (axil_awprot),
    .o_wvalid  (axil_wvalid),
    .i_wready  (axil_wready),
    .o_wdata   (axil_wdata),
    .o_wstrb   (axil_wstrb),
    .i_bvalid  (axil_bvalid),
    .o_bready  (axil_bready),
    .i_bresp   (axil_bresp),
    .o_arvalid (axil_arvalid),
    .i_arready (axil_arready),
    .o_araddr  (axil_araddr),
    .o_arprot  (axil_arprot),
    .i_rvalid  (axil_rvalid),
    .o_rready  (axil_rready),
    .i_rdata   (axil_rdata),
    .i_rresp   (axil_rresp)
  );

  // ==========================================================================
  // Frames sent on the used ports
  // ==========================================================================

  for (genvar p = 0; p < USED_PORTS; p++) begin : g_monitor
    nk_net_monitor #(
      .SWITCH (SWITCH),
      .PORT   (p)
    ) u_monitor (
      .i_tx_clk (tx_clk[p]),
      .i_txd    (xgmii_txd[p]),
      .i_txc    (xgmii_txc[p])
    );
  end

endmodule
