// ============================================================================
// nk_tb_top.sv : chip testbench with PHY, host and register models
// ============================================================================

`timescale 1ns / 1fs

module nk_tb_top
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_tb_pkg::*;
#(
  parameter logic [NUM_NET_PORTS-1:0] PORT_GMII      = DEFAULT_PORT_GMII,
  parameter int                       NUM_CELLS      = DEFAULT_NUM_CELLS,
  parameter int                       NUM_VLS        = DEFAULT_NUM_VLS,
  parameter int                       BE_TABLE_SETS  = DEFAULT_BE_TABLE_SETS,
  parameter int                       SCHED_DEPTH    = DEFAULT_SCHED_DEPTH,
  parameter bit                       EN_LEARNING    = 1'b1,
  parameter bit                       EN_HOSTPORT    = 1'b1,
  parameter bit                       EN_RC_POLICING = 1'b1,
  parameter bit                       EN_RESIDENCE   = 1'b1,
  parameter bit                       EN_STATISTICS  = 1'b1
);

  localparam real CORE_PERIOD_NS  = 1000.0 / 600.0;
  localparam real XGMII_PERIOD_NS = 6.4;
  localparam real GMII_PERIOD_NS  = 8.0;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================

  logic                     core_clk;
  logic                     core_rst_n;
  logic [NUM_NET_PORTS-1:0] rx_clk;
  logic [NUM_NET_PORTS-1:0] rx_rst_n;
  logic [NUM_NET_PORTS-1:0] tx_clk;
  logic [NUM_NET_PORTS-1:0] tx_rst_n;
  logic [NUM_NET_PORTS-1:0] phy_link_up;

  nk_tb_clock #(
    .PERIOD_NS (CORE_PERIOD_NS)
  ) u_core_clock (
    .o_clk (core_clk)
  );

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_clock
    localparam real PERIOD_NS = PORT_GMII[p] ? GMII_PERIOD_NS : XGMII_PERIOD_NS;

    nk_tb_clock #(
      .PERIOD_NS (PERIOD_NS),
      .PHASE_NS  (0.37 * p)
    ) u_rx_clock (
      .o_clk (rx_clk[p])
    );

    nk_tb_clock #(
      .PERIOD_NS (PERIOD_NS),
      .PHASE_NS  (0.53 * p + 0.11)
    ) u_tx_clock (
      .o_clk (tx_clk[p])
    );

    assign phy_link_up[p] = link_cmd[p];
  end

  // ==========================================================================
  // Chip
  // ==========================================================================

  logic [NUM_NET_PORTS-1:0][63:0] xgmii_rxd;
  logic [NUM_NET_PORTS-1:0][7:0]  xgmii_rxc;
  logic [NUM_NET_PORTS-1:0][63:0] xgmii_txd;
  logic [NUM_NET_PORTS-1:0][7:0]  xgmii_txc;
  logic [NUM_NET_PORTS-1:0][7:0]  gmii_rxd;
  logic [NUM_NET_PORTS-1:0]       gmii_rx_dv;
  logic [NUM_NET_PORTS-1:0]       gmii_rx_er;
  logic [NUM_NET_PORTS-1:0][7:0]  gmii_txd;
  logic [NUM_NET_PORTS-1:0]       gmii_tx_en;
  logic [NUM_NET_PORTS-1:0]       gmii_tx_er;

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

  logic [AXI_ID_W-1:0]     axi_awid;
  logic [AXI_ADDR_W-1:0]   axi_awaddr;
  logic [7:0]              axi_awlen;
  logic [2:0]              axi_awsize;
  logic [1:0]              axi_awburst;
  logic                    axi_awvalid;
  logic                    axi_awready;
  logic [AXI_DATA_W-1:0]   axi_wdata;
  logic [AXI_DATA_W/8-1:0] axi_wstrb;
  logic                    axi_wlast;
  logic                    axi_wvalid;
  logic                    axi_wready;
  logic [AXI_ID_W-1:0]     axi_bid;
  logic [1:0]              axi_bresp;
  logic                    axi_bvalid;
  logic                    axi_bready;
  logic [AXI_ID_W-1:0]     axi_arid;
  logic [AXI_ADDR_W-1:0]   axi_araddr;
  logic [7:0]              axi_arlen;
  logic [2:0]              axi_arsize;
  logic [1:0]              axi_arburst;
  logic                    axi_arvalid;
  logic                    axi_arready;
  logic [AXI_ID_W-1:0]     axi_rid;
  logic [AXI_DATA_W-1:0]   axi_rdata;
  logic [1:0]              axi_rresp;
  logic                    axi_rlast;
  logic                    axi_rvalid;
  logic                    axi_rready;
  logic                    irq;

  nk_top #(
    .PORT_GMII      (PORT_GMII),
    .NUM_CELLS      (NUM_CELLS),
    .NUM_VLS        (NUM_VLS),
    .BE_TABLE_SETS  (BE_TABLE_SETS),
    .SCHED_DEPTH    (SCHED_DEPTH),
    .EN_LEARNING    (EN_LEARNING),
    .EN_HOSTPORT    (EN_HOSTPORT),
    .EN_RC_POLICING (EN_RC_POLICING),
    .EN_RESIDENCE   (EN_RESIDENCE),
    .EN_STATISTICS  (EN_STATISTICS)
  ) u_dut (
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
    .i_gmii_rxd     (gmii_rxd),
    .i_gmii_rx_dv   (gmii_rx_dv),
    .i_gmii_rx_er   (gmii_rx_er),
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
    .o_axi_awid     (axi_awid),
    .o_axi_awaddr   (axi_awaddr),
    .o_axi_awlen    (axi_awlen),
    .o_axi_awsize   (axi_awsize),
    .o_axi_awburst  (axi_awburst),
    .o_axi_awvalid  (axi_awvalid),
    .i_axi_awready  (axi_awready),
    .o_axi_wdata    (axi_wdata),
    .o_axi_wstrb    (axi_wstrb),
    .o_axi_wlast    (axi_wlast),
    .o_axi_wvalid   (axi_wvalid),
    .i_axi_wready   (axi_wready),
    .i_axi_bid      (axi_bid),
    .i_axi_bresp    (axi_bresp),
    .i_axi_bvalid   (axi_bvalid),
    .o_axi_bready   (axi_bready),
    .o_axi_arid     (axi_arid),
    .o_axi_araddr   (axi_araddr),
    .o_axi_arlen    (axi_arlen),
    .o_axi_arsize   (axi_arsize),
    .o_axi_arburst  (axi_arburst),
    .o_axi_arvalid  (axi_arvalid),
    .i_axi_arready  (axi_arready),
    .i_axi_rid      (axi_rid),
    .i_axi_rdata    (axi_rdata),
    .i_axi_rresp    (axi_rresp),
    .i_axi_rlast    (axi_rlast),
    .i_axi_rvalid   (axi_rvalid),
    .o_axi_rready   (axi_rready),
    .o_irq          (irq)
  );

  // ==========================================================================
  // Handshake pins in a core reset
  // ==========================================================================

  // From the fall of the core reset to its end, the first rising core edge
  // at which it is high, the handshake pins of both AXI interfaces and the
  // interrupt are low (section 12.1 of the Interface Specification). The
  // chip starts in reset. The pins change only at a core edge or at the fall
  // of the core reset, which the testbench drives at a falling core edge, so
  // each change is checked 10 ps later, after the zero-delay events of its
  // time step.
  logic [8:0] reset_pins;
  bit         reset_window = 1'b1;

  assign reset_pins = {axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid, irq,
                       axi_awvalid, axi_wvalid, axi_arvalid};

  always @(negedge core_rst_n) reset_window = 1'b1;
  always @(posedge core_clk) if (core_rst_n === 1'b1) reset_window = 1'b0;

  always @(reset_pins or reset_window) begin
    #10ps;
    if (reset_window) begin
      check(reset_pins === '0,
            $sformatf("handshake pins %09b in a core reset (AWREADY, WREADY, BVALID, ARREADY, RVALID, irq, AWVALID, WVALID, ARVALID)",
                      reset_pins));
    end
  end

  // ==========================================================================
  // PHY models
  // ==========================================================================

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_phy
    if (PORT_GMII[p]) begin : g_gmii
      nk_tb_gmii_phy #(
        .PORT (p)
      ) u_phy (
        .i_rx_clk (rx_clk[p]),
        .o_rxd    (gmii_rxd[p]),
        .o_rx_dv  (gmii_rx_dv[p]),
        .o_rx_er  (gmii_rx_er[p]),
        .i_tx_clk (tx_clk[p]),
        .i_txd    (gmii_txd[p]),
        .i_tx_en  (gmii_tx_en[p]),
        .i_tx_er  (gmii_tx_er[p])
      );

      assign xgmii_rxd[p] = {8{8'h07}};
      assign xgmii_rxc[p] = 8'hFF;
    end else begin : g_xgmii
      nk_tb_xgmii_phy #(
        .PORT (p)
      ) u_phy (
        .i_rx_clk (rx_clk[p]),
        .o_rxd    (xgmii_rxd[p]),
        .o_rxc    (xgmii_rxc[p]),
        .i_tx_clk (tx_clk[p]),
        .i_txd    (xgmii_txd[p]),
        .i_txc    (xgmii_txc[p])
      );

      assign gmii_rxd[p]   = '0;
      assign gmii_rx_dv[p] = 1'b0;
      assign gmii_rx_er[p] = 1'b0;
    end
  end

  // ==========================================================================
  // Schedule monitor
  // ==========================================================================

  // Latest local time since core reset
  always @(negedge core_clk) begin
    if (!core_rst_n) local_ns_max = 0;
    else if (64'(u_dut.now.ns) > local_ns_max) local_ns_max = 64'(u_dut.now.ns);
  end

  nk_tb_sched_mon #(
    .PORT_GMII (PORT_GMII)
  ) u_sched_mon (
    .i_core_clk   (core_clk),
    .i_now        (u_dut.now),
    .i_rx_clk     (rx_clk),
    .i_xgmii_rxd  (xgmii_rxd),
    .i_xgmii_rxc  (xgmii_rxc),
    .i_gmii_rxd   (gmii_rxd),
    .i_gmii_rx_dv (gmii_rx_dv),
    .i_tx_clk     (tx_clk),
    .i_xgmii_txd  (xgmii_txd),
    .i_xgmii_txc  (xgmii_txc),
    .i_gmii_txd   (gmii_txd),
    .i_gmii_tx_en (gmii_tx_en)
  );

  // ==========================================================================
  // Host side
  // ==========================================================================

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

  nk_tb_axi_mem u_host_mem (
    .i_clk     (core_clk),
    .i_rst_n   (core_rst_n),
    .i_awid    (axi_awid),
    .i_awaddr  (axi_awaddr),
    .i_awlen   (axi_awlen),
    .i_awsize  (axi_awsize),
    .i_awburst (axi_awburst),
    .i_awvalid (axi_awvalid),
    .o_awready (axi_awready),
    .i_wdata   (axi_wdata),
    .i_wstrb   (axi_wstrb),
    .i_wlast   (axi_wlast),
    .i_wvalid  (axi_wvalid),
    .o_wready  (axi_wready),
    .o_bid     (axi_bid),
    .o_bresp   (axi_bresp),
    .o_bvalid  (axi_bvalid),
    .i_bready  (axi_bready),
    .i_arid    (axi_arid),
    .i_araddr  (axi_araddr),
    .i_arlen   (axi_arlen),
    .i_arsize  (axi_arsize),
    .i_arburst (axi_arburst),
    .i_arvalid (axi_arvalid),
    .o_arready (axi_arready),
    .o_rid     (axi_rid),
    .o_rdata   (axi_rdata),
    .o_rresp   (axi_rresp),
    .o_rlast   (axi_rlast),
    .o_rvalid  (axi_rvalid),
    .i_rready  (axi_rready)
  );

  // ==========================================================================
  // Crossing inputs sampled between edges
  // ==========================================================================

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_edge

    nk_tb_edge_check #(
      .WIDTH (2),
      .PORT  (p),
      .NAME  ("transmit ready at the core")
    ) u_tx_ready (
      .i_clk   (core_clk),
      .i_rst_n (core_rst_n),
      .i_sig   ({u_dut.g_mac[p].u_mac.o_tx_ready, u_dut.g_mac[p].u_mac.o_ttx_ready})
    );

    nk_tb_edge_check #(
      .WIDTH (3),
      .PORT  (p),
      .NAME  ("receive crossing or link at the core")
    ) u_rx_core (
      .i_clk   (core_clk),
      .i_rst_n (core_rst_n),
      .i_sig   ({u_dut.g_mac[p].u_mac.u_rx_core.i_port_alive,
                 u_dut.g_mac[p].u_mac.u_rx_core.i_fifo_valid,
                 u_dut.g_mac[p].u_mac.u_tx_count.i_link})
    );

    // Each pulse crossing into the core is watched at its delivery gate
    // (run) as well as its output, because a gate that falls between edges
    // cuts any event that it delivers in that cycle
    nk_tb_edge_check #(
      .WIDTH (10),
      .PORT  (p),
      .NAME  ("receive pulse crossings at the core")
    ) u_rx_pulse (
      .i_clk   (core_clk),
      .i_rst_n (core_rst_n),
      .i_sig   ({u_dut.g_mac[p].u_mac.u_sfd_lane0_sync.run,
                 u_dut.g_mac[p].u_mac.u_sfd_lane0_sync.o_pulse,
                 u_dut.g_mac[p].u_mac.u_sfd_lane4_sync.run,
                 u_dut.g_mac[p].u_mac.u_sfd_lane4_sync.o_pulse,
                 u_dut.g_mac[p].u_mac.u_refused_sync.run,
                 u_dut.g_mac[p].u_mac.u_refused_sync.o_pulse,
                 u_dut.g_mac[p].u_mac.u_local_start_sync.run,
                 u_dut.g_mac[p].u_mac.u_local_start_sync.o_pulse,
                 u_dut.g_mac[p].u_mac.u_remote_start_sync.run,
                 u_dut.g_mac[p].u_mac.u_remote_start_sync.o_pulse})
    );

    for (genvar stream = 0; stream < 2; stream++) begin : g_stream
      for (genvar result = 0; result < 2; result++) begin : g_result
        nk_tb_edge_check #(
          .WIDTH (2),
          .PORT  (p),
          .NAME  ("frame end crossing at the core")
        ) u_end (
          .i_clk   (core_clk),
          .i_rst_n (core_rst_n),
          .i_sig   ({u_dut.g_mac[p].u_mac.u_tx_count.g_stream_sync[stream].g_result_sync[result].u_end_sync.run,
                     u_dut.g_mac[p].u_mac.u_tx_count.g_stream_sync[stream].g_result_sync[result].u_end_sync.o_pulse})
        );
      end
    end

    // The core side of the launch crossing is its source
    nk_tb_edge_check #(
      .WIDTH (2),
      .PORT  (p),
      .NAME  ("launch crossing at the core")
    ) u_launch (
      .i_clk   (core_clk),
      .i_rst_n (core_rst_n),
      .i_sig   ({u_dut.g_mac[p].u_mac.u_launch_sync.send,
                 u_dut.g_mac[p].u_mac.u_launch_sync.i_dst_alive})
    );

    nk_tb_edge_check #(
      .WIDTH (2),
      .PORT  (p),
      .NAME  ("transmit crossing valid at the port")
    ) u_tx_frame (
      .i_clk   (tx_clk[p]),
      .i_rst_n (u_dut.g_mac[p].u_mac.u_tx_frame.i_rst_n),
      .i_sig   ({u_dut.g_mac[p].u_mac.u_tx_frame.i_untimed_valid,
                 u_dut.g_mac[p].u_mac.u_tx_frame.i_timed_valid})
    );

    nk_tb_edge_check #(
      .WIDTH (1),
      .PORT  (p),
      .NAME  ("receive crossing ready at the port")
    ) u_rx_pack (
      .i_clk   (rx_clk[p]),
      .i_rst_n (u_dut.g_mac[p].u_mac.u_rx_pack.i_rst_n),
      .i_sig   (u_dut.g_mac[p].u_mac.u_rx_pack.i_wr_ready)
    );
  end

  // ==========================================================================
  // Resets
  // ==========================================================================

  // Each reset is released on its own domain's falling edge, so the first
  // rising edge after it is the first cycle out of reset.
  task automatic reset_core(int unsigned cycles);
    @(negedge core_clk);
    core_rst_n = 1'b0;
    repeat (cycles) @(negedge core_clk);
    core_rst_n = 1'b1;
    time_origin = $realtime + CORE_PERIOD_NS * (0.5 + CORE_RESET_CYCLES) * 1ns;
  endtask

  // The vector event wakes on every port's clock, so each wake compares the
  // port's own bit with its value before and goes on until that bit changes
  // to the level asked for
  task automatic wait_rx_edge(int port, bit rising);
    logic previous = rx_clk[port];
    forever begin
      @(rx_clk);
      if (rx_clk[port] !== previous && rx_clk[port] === rising) break;
      previous = rx_clk[port];
    end
  endtask

  task automatic wait_tx_edge(int port, bit rising);
    logic previous = tx_clk[port];
    forever begin
      @(tx_clk);
      if (tx_clk[port] !== previous && tx_clk[port] === rising) break;
      previous = tx_clk[port];
    end
  endtask

  // Waits for a falling edge of a port clock that lies offset_ns before the
  // next core edge. The tolerance widens every 32 port edges, because a
  // GMII clock meets only five phases of an exact core clock.
  realtime core_edge_time = 0.0;

  always @(posedge core_clk) core_edge_time = $realtime;

  task automatic wait_port_phase(int port, bit transmit, real offset_ns, output real seen_ns);
    real tolerance = 0.04;
    for (int edge_count = 1; ; edge_count++) begin
      if (transmit) wait_tx_edge(port, 1'b0);
      else wait_rx_edge(port, 1'b0);
      seen_ns = (core_edge_time - $realtime) / 1ns + CORE_PERIOD_NS;
      if (seen_ns > 0.05 && seen_ns < CORE_PERIOD_NS - 0.05
          && seen_ns > offset_ns - tolerance && seen_ns < offset_ns + tolerance) break;
      if (edge_count % 32 == 0) tolerance *= 2.0;
    end
  endtask

  task automatic reset_tx_phase(int port, int unsigned cycles, real offset_ns, output real seen_ns);
    wait_port_phase(port, 1'b1, offset_ns, seen_ns);
    tx_rst_n[port] = 1'b0;
    repeat (cycles) wait_tx_edge(port, 1'b0);
    tx_rst_n[port] = 1'b1;
  endtask

  task automatic reset_rx(int port, int unsigned cycles);
    wait_rx_edge(port, 1'b0);
    rx_rst_n[port] = 1'b0;
    repeat (cycles) wait_rx_edge(port, 1'b0);
    rx_rst_n[port] = 1'b1;
  endtask

  task automatic reset_tx(int port, int unsigned cycles);
    wait_tx_edge(port, 1'b0);
    tx_rst_n[port] = 1'b0;
    repeat (cycles) wait_tx_edge(port, 1'b0);
    tx_rst_n[port] = 1'b1;
  endtask

  initial begin
    $timeformat(-9, 3, " ns", 14);
    core_rst_n = 1'b0;
    rx_rst_n   = '0;
    tx_rst_n   = '0;
  end

  // ==========================================================================
  // Test program
  // ==========================================================================

  nk_tb_test #(
    .PORT_GMII      (PORT_GMII),
    .NUM_CELLS      (NUM_CELLS),
    .NUM_VLS        (NUM_VLS),
    .BE_TABLE_SETS  (BE_TABLE_SETS),
    .SCHED_DEPTH    (SCHED_DEPTH),
    .EN_LEARNING    (EN_LEARNING),
    .EN_HOSTPORT    (EN_HOSTPORT),
    .EN_RC_POLICING (EN_RC_POLICING),
    .EN_RESIDENCE   (EN_RESIDENCE),
    .EN_STATISTICS  (EN_STATISTICS)
  ) u_test ();

endmodule
