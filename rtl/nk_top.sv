// ============================================================================
// nk_top.sv : Nickeline-TTE switch and end-system top level
// ============================================================================

module nk_top
  import nk_pkg::*;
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
) (
    // Core clock and reset
    input logic i_core_clk,
    input logic i_core_rst_n,

    // Port clocks and resets
    input logic [NUM_NET_PORTS-1:0] i_rx_clk,
    input logic [NUM_NET_PORTS-1:0] i_rx_rst_n,
    input logic [NUM_NET_PORTS-1:0] i_tx_clk,
    input logic [NUM_NET_PORTS-1:0] i_tx_rst_n,

    // XGMII
    input  logic [NUM_NET_PORTS-1:0][63:0] i_xgmii_rxd,
    input  logic [NUM_NET_PORTS-1:0][ 7:0] i_xgmii_rxc,
    output logic [NUM_NET_PORTS-1:0][63:0] o_xgmii_txd,
    output logic [NUM_NET_PORTS-1:0][ 7:0] o_xgmii_txc,

    // GMII
    input  logic [NUM_NET_PORTS-1:0][7:0] i_gmii_rxd,
    input  logic [NUM_NET_PORTS-1:0]      i_gmii_rx_dv,
    input  logic [NUM_NET_PORTS-1:0]      i_gmii_rx_er,
    output logic [NUM_NET_PORTS-1:0][7:0] o_gmii_txd,
    output logic [NUM_NET_PORTS-1:0]      o_gmii_tx_en,
    output logic [NUM_NET_PORTS-1:0]      o_gmii_tx_er,

    // PHY link status
    input logic [NUM_NET_PORTS-1:0] i_phy_link_up,

    // AXI4-Lite register slave
    input  logic                  i_axil_awvalid,
    output logic                  o_axil_awready,
    input  logic [CSR_ADDR_W-1:0] i_axil_awaddr,
    input  logic [           2:0] i_axil_awprot,
    input  logic                  i_axil_wvalid,
    output logic                  o_axil_wready,
    input  logic [          31:0] i_axil_wdata,
    input  logic [           3:0] i_axil_wstrb,
    output logic                  o_axil_bvalid,
    input  logic                  i_axil_bready,
    output logic [           1:0] o_axil_bresp,
    input  logic                  i_axil_arvalid,
    output logic                  o_axil_arready,
    input  logic [CSR_ADDR_W-1:0] i_axil_araddr,
    input  logic [           2:0] i_axil_arprot,
    output logic                  o_axil_rvalid,
    input  logic                  i_axil_rready,
    output logic [          31:0] o_axil_rdata,
    output logic [           1:0] o_axil_rresp,

    // AXI4 DMA master
    output logic [    AXI_ID_W-1:0] o_axi_awid,
    output logic [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [             7:0] o_axi_awlen,
    output logic [             2:0] o_axi_awsize,
    output logic [             1:0] o_axi_awburst,
    output logic                    o_axi_awvalid,
    input  logic                    i_axi_awready,
    output logic [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic                    o_axi_wlast,
    output logic                    o_axi_wvalid,
    input  logic                    i_axi_wready,
    input  logic [    AXI_ID_W-1:0] i_axi_bid,
    input  logic [             1:0] i_axi_bresp,
    input  logic                    i_axi_bvalid,
    output logic                    o_axi_bready,
    output logic [    AXI_ID_W-1:0] o_axi_arid,
    output logic [  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [             7:0] o_axi_arlen,
    output logic [             2:0] o_axi_arsize,
    output logic [             1:0] o_axi_arburst,
    output logic                    o_axi_arvalid,
    input  logic                    i_axi_arready,
    input  logic [    AXI_ID_W-1:0] i_axi_rid,
    input  logic [  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [             1:0] i_axi_rresp,
    input  logic                    i_axi_rlast,
    input  logic                    i_axi_rvalid,
    output logic                    o_axi_rready,

    // Interrupt
    output logic o_irq
);

  // ==========================================================================
  // Core-side signals
  // ==========================================================================

  nk_cfg_t                                             cfg;
  nk_time_t                                            now;
  nk_time_t                                            now_mono;
  logic signed    [     INC_DEV_W-1:0]                 now_dev;
  logic signed    [     INC_DEV_W-1:0]                 mono_dev;
  nk_time_cmd_t                                        time_cmd;
  logic                                                csr_axil_awready;
  logic                                                csr_axil_wready;
  logic                                                csr_axil_bvalid;
  logic                                                csr_axil_arready;
  logic                                                csr_axil_rvalid;
  logic                                                csr_irq;
  logic                                                host_axi_awvalid;
  logic                                                host_axi_wvalid;
  logic                                                host_axi_arvalid;
  logic                                                time_step_valid;
  logic                                                time_step_next;
  logic signed    [     TIME_NS_W-1:0]                 time_step_delta;

  // Receive streams, ports 0 to 7 from the MACs, port 8 from the host port
  logic           [     NUM_PORTS-1:0]                 rx_valid;
  nk_word_t       [     NUM_PORTS-1:0]                 rx_word;
  nk_rx_meta_t    [     NUM_PORTS-1:0]                 rx_meta;
  logic           [     NUM_PORTS-1:0]                 rx_ready;

  // Transmit streams, untimed and timed
  logic           [     NUM_PORTS-1:0]                 tx_valid;
  nk_word_t       [     NUM_PORTS-1:0]                 tx_word;
  logic           [     NUM_PORTS-1:0]                 tx_ready;
  logic           [     NUM_PORTS-1:0]                 ttx_valid;
  nk_word_t       [     NUM_PORTS-1:0]                 ttx_word;
  logic           [     NUM_PORTS-1:0]                 ttx_ready;
  logic           [     NUM_PORTS-1:0]                 ttx_launch;

  // Schedules, synchronization and host port
  logic           [ NUM_NET_PORTS-1:0]                 win_valid;
  nk_win_t        [ NUM_NET_PORTS-1:0]                 win;
  logic           [ NUM_NET_PORTS-1:0]                 win_take;
  logic           [ NUM_NET_PORTS-1:0][          31:0] max_gap;
  logic           [ NUM_NET_PORTS-1:0]                 win_known;
  logic           [ NUM_NET_PORTS-1:0]                 sched_running;
  logic           [ NUM_NET_PORTS-1:0]                 sched_tt_active;
  nk_sched_cyc_t  [ NUM_NET_PORTS-1:0]                 sched_cyc;
  logic                                                sched_irq;
  logic                                                sync_rec_valid;
  nk_sync_rec_t                                        sync_rec;
  logic           [ NUM_NET_PORTS-1:0]                 gen_valid;
  nk_sync_gen_t                                        gen;
  logic           [ NUM_NET_PORTS-1:0]                 gen_ready;
  logic           [               1:0]                 sync_state;
  logic                                                synced;
  logic           [     NUM_PORTS-1:0]                 staged;
  logic                                                step_hold;
  logic           [     NUM_PORTS-1:0]                 step_clear;
  logic                                                step_pend;
  logic signed    [     TIME_NS_W-1:0]                 step_pend_ns;
  nk_host_meta_t  [     NUM_PORTS-1:0]                 tx_meta;
  logic           [NUM_HOST_RINGS-1:0]                 ring_ok;
  logic                                                host_irq;
  nk_len_ev_t                                          host_tx_len_ev;
  nk_len_ev_t     [ NUM_NET_PORTS-1:0]                 mac_tx_len_ev;

  logic           [ NUM_NET_PORTS-1:0]                 mac_link_up;
  logic           [     NUM_PORTS-1:0]                 link_up;
  logic           [     NUM_PORTS-1:0]                 tt_active;

  // Classification
  logic                                                lk_req_valid;
  nk_lkup_req_t                                        lk_req;
  logic                                                lk_req_ready;
  logic                                                lk_rsp_valid;
  nk_lkup_rsp_t                                        lk_rsp;
  logic                                                learn_valid;
  nk_learn_t                                           learn;

  // Buffer write
  logic           [     NUM_PORTS-1:0]                 cell_valid;
  nk_cell_t       [     NUM_PORTS-1:0]                 wr_cell;
  nk_frame_info_t [     NUM_PORTS-1:0]                 cell_info;
  logic           [     NUM_PORTS-1:0]                 cell_ready;

  // Commit broadcast
  logic                                                enq_valid;
  nk_enq_t                                             enq;

  // Buffer read and release
  logic           [     NUM_PORTS-1:0]                 rd_req_valid;
  nk_rd_req_t     [     NUM_PORTS-1:0]                 rd_req;
  logic           [     NUM_PORTS-1:0]                 rd_req_ready;
  logic           [     NUM_PORTS-1:0]                 rd_rsp_valid;
  nk_rd_rsp_t                                          rd_rsp;
  logic           [     NUM_PORTS-1:0]                 rel_valid;
  nk_release_t    [     NUM_PORTS-1:0]                 rel;
  logic           [     NUM_PORTS-1:0]                 rel_ready;

  // Register access into the units
  logic                                                unit_req_valid   [NUM_UNITS];
  nk_csr_req_t                                         unit_req;
  logic                                                unit_req_ready   [NUM_UNITS];
  logic                                                unit_rsp_valid   [NUM_UNITS];
  nk_csr_rsp_t                                         unit_rsp         [NUM_UNITS];

  // Statistics and faults
  nk_cnt_ev_t     [     NUM_PORTS-1:0]                 cnt_ev_mac;
  nk_cnt_ev_t     [     NUM_PORTS-1:0]                 cnt_ev_ingress;
  nk_cnt_ev_t     [     NUM_PORTS-1:0]                 cnt_ev_buffer;
  nk_cnt_ev_t     [     NUM_PORTS-1:0]                 cnt_ev_egress;
  nk_cnt_ev_t     [     NUM_PORTS-1:0]                 cnt_ev;
  nk_len_ev_t     [     NUM_PORTS-1:0]                 rx_len_ev;
  nk_len_ev_t     [     NUM_PORTS-1:0]                 tx_len_ev;
  logic           [      NUM_FSRC-1:0]                 fault_valid;
  nk_fault_t      [      NUM_FSRC-1:0]                 fault;
  logic                                                ecc_corrected;
  logic                                                ecc_double;
  logic           [    CELL_CNT_W-1:0]                 free_cells;
  logic           [  NUM_QCLASSES-1:0][CELL_CNT_W-1:0] used_cells;
  logic                                                lookup_init_done;
  logic                                                buffer_init_done;
  logic           [     NUM_PORTS-1:0]                 queue_init_done;
  logic                                                init_done;

  // ==========================================================================
  // Core reset stages
  // ==========================================================================

  // Every unit takes its reset from a flop of its own, so that the paths from
  // the pin to the flops and from each flop into its unit fit one core cycle
  logic                                                time_rst_n;
  logic                                                ingress_rst_n;
  logic                                                lookup_rst_n;
  logic                                                buffer_rst_n;
  logic                                                sched_rst_n;
  logic                                                sync_rst_n;
  logic                                                no_dest_rst_n;
  logic                                                csr_rst_n;
  logic                                                pins_rst_n;

  nk_reset_stage u_reset_time (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(time_rst_n)
  );

  nk_reset_stage u_reset_ingress (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(ingress_rst_n)
  );

  nk_reset_stage u_reset_lookup (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(lookup_rst_n)
  );

  nk_reset_stage u_reset_buffer (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(buffer_rst_n)
  );

  nk_reset_stage u_reset_sched (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(sched_rst_n)
  );

  nk_reset_stage u_reset_sync (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(sync_rst_n)
  );

  nk_reset_stage u_reset_no_dest (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(no_dest_rst_n)
  );

  nk_reset_stage u_reset_csr (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(csr_rst_n)
  );

  // The handshake pins of both AXI interfaces and the interrupt
  nk_reset_stage u_reset_pins (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(pins_rst_n)
  );

  // ==========================================================================
  // Network port MACs
  // ==========================================================================

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_mac
    logic mac_rst_n;

    nk_reset_stage u_reset_mac (
        .i_clk  (i_core_clk),
        .i_rst_n(i_core_rst_n),
        .o_rst_n(mac_rst_n)
    );

    nk_mac #(
        .GMII(PORT_GMII[p])
    ) u_mac (
        .i_clk        (i_core_clk),
        .i_rst_n      (mac_rst_n),
        .i_rx_clk     (i_rx_clk[p]),
        .i_rx_rst_n   (i_rx_rst_n[p]),
        .i_tx_clk     (i_tx_clk[p]),
        .i_tx_rst_n   (i_tx_rst_n[p]),
        .i_xgmii_rxd  (i_xgmii_rxd[p]),
        .i_xgmii_rxc  (i_xgmii_rxc[p]),
        .o_xgmii_txd  (o_xgmii_txd[p]),
        .o_xgmii_txc  (o_xgmii_txc[p]),
        .i_gmii_rxd   (i_gmii_rxd[p]),
        .i_gmii_rx_dv (i_gmii_rx_dv[p]),
        .i_gmii_rx_er (i_gmii_rx_er[p]),
        .o_gmii_txd   (o_gmii_txd[p]),
        .o_gmii_tx_en (o_gmii_tx_en[p]),
        .o_gmii_tx_er (o_gmii_tx_er[p]),
        .i_phy_link_up(i_phy_link_up[p]),
        .i_now        (now),
        .i_now_mono   (now_mono),
        .i_now_dev    (now_dev),
        .i_mono_dev   (mono_dev),
        .i_step_valid (time_step_valid),
        .i_step_delta (time_step_delta),
        .o_rx_valid   (rx_valid[p]),
        .o_rx_word    (rx_word[p]),
        .o_rx_meta    (rx_meta[p]),
        .i_rx_ready   (rx_ready[p]),
        .i_tx_valid   (tx_valid[p]),
        .i_tx_word    (tx_word[p]),
        .o_tx_ready   (tx_ready[p]),
        .i_ttx_valid  (ttx_valid[p]),
        .i_ttx_word   (ttx_word[p]),
        .o_ttx_ready  (ttx_ready[p]),
        .i_ttx_launch (ttx_launch[p]),
        .o_link_up    (mac_link_up[p]),
        .o_cnt_ev     (cnt_ev_mac[p]),
        .o_rx_len_ev  (rx_len_ev[p]),
        .o_tx_len_ev  (mac_tx_len_ev[p])
    );

    // A disabled port is link down to the core
    assign link_up[p] = mac_link_up[p] && cfg.port[p].enable;
  end

  // ==========================================================================
  // Host port
  // ==========================================================================

  if (EN_HOSTPORT) begin : g_host
    logic host_rst_n;

    nk_reset_stage u_reset_host (
        .i_clk  (i_core_clk),
        .i_rst_n(i_core_rst_n),
        .o_rst_n(host_rst_n)
    );

    nk_hostport u_hostport (
        .i_clk        (i_core_clk),
        .i_rst_n      (host_rst_n),
        .i_now        (now),
        .i_now_mono   (now_mono),
        .i_req_valid  (unit_req_valid[UNIT_HOST]),
        .i_req        (unit_req),
        .o_req_ready  (unit_req_ready[UNIT_HOST]),
        .o_rsp_valid  (unit_rsp_valid[UNIT_HOST]),
        .o_rsp        (unit_rsp[UNIT_HOST]),
        .o_rx_valid   (rx_valid[HOST_PORT]),
        .o_rx_word    (rx_word[HOST_PORT]),
        .o_rx_meta    (rx_meta[HOST_PORT]),
        .i_rx_ready   (rx_ready[HOST_PORT]),
        .i_tx_valid   (tx_valid[HOST_PORT]),
        .i_tx_word    (tx_word[HOST_PORT]),
        .i_tx_meta    (tx_meta[HOST_PORT]),
        .o_tx_ready   (tx_ready[HOST_PORT]),
        .o_ring_ok    (ring_ok),
        .o_link_up    (link_up[HOST_PORT]),
        .o_cnt_ev     (cnt_ev_mac[HOST_PORT]),
        .o_rx_len_ev  (rx_len_ev[HOST_PORT]),
        .o_tx_len_ev  (host_tx_len_ev),
        .o_irq        (host_irq),
        .o_fault_valid(fault_valid[FSRC_HOST]),
        .o_fault      (fault[FSRC_HOST]),
        .o_axi_awid   (o_axi_awid),
        .o_axi_awaddr (o_axi_awaddr),
        .o_axi_awlen  (o_axi_awlen),
        .o_axi_awsize (o_axi_awsize),
        .o_axi_awburst(o_axi_awburst),
        .o_axi_awvalid(host_axi_awvalid),
        .i_axi_awready(i_axi_awready),
        .o_axi_wdata  (o_axi_wdata),
        .o_axi_wstrb  (o_axi_wstrb),
        .o_axi_wlast  (o_axi_wlast),
        .o_axi_wvalid (host_axi_wvalid),
        .i_axi_wready (i_axi_wready),
        .i_axi_bid    (i_axi_bid),
        .i_axi_bresp  (i_axi_bresp),
        .i_axi_bvalid (i_axi_bvalid),
        .o_axi_bready (o_axi_bready),
        .o_axi_arid   (o_axi_arid),
        .o_axi_araddr (o_axi_araddr),
        .o_axi_arlen  (o_axi_arlen),
        .o_axi_arsize (o_axi_arsize),
        .o_axi_arburst(o_axi_arburst),
        .o_axi_arvalid(host_axi_arvalid),
        .i_axi_arready(i_axi_arready),
        .i_axi_rid    (i_axi_rid),
        .i_axi_rdata  (i_axi_rdata),
        .i_axi_rresp  (i_axi_rresp),
        .i_axi_rlast  (i_axi_rlast),
        .i_axi_rvalid (i_axi_rvalid),
        .o_axi_rready (o_axi_rready)
    );
  end else begin : g_no_host
    // Port 8 is permanently down and its register window reads as zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_host;
    assign unused_host = ^{i_axi_awready, i_axi_wready, i_axi_bid, i_axi_bresp, i_axi_bvalid,
                           i_axi_arready, i_axi_rid, i_axi_rdata, i_axi_rresp, i_axi_rlast,
                           i_axi_rvalid, rx_ready[HOST_PORT], tx_valid[HOST_PORT],
                           tx_word[HOST_PORT], tx_meta[HOST_PORT]};
    /* verilator lint_on UNUSEDSIGNAL */

    assign rx_valid[HOST_PORT] = 1'b0;
    assign rx_word[HOST_PORT] = '0;
    assign rx_meta[HOST_PORT] = '0;
    assign tx_ready[HOST_PORT] = 1'b1;
    assign ring_ok = '0;
    assign link_up[HOST_PORT] = 1'b0;
    assign cnt_ev_mac[HOST_PORT] = '0;
    assign rx_len_ev[HOST_PORT] = '0;
    assign host_tx_len_ev = '0;
    assign host_irq = 1'b0;
    assign fault_valid[FSRC_HOST] = 1'b0;
    assign fault[FSRC_HOST] = '0;
    assign unit_req_ready[UNIT_HOST] = 1'b1;
    assign unit_rsp_valid[UNIT_HOST] = 1'b0;
    assign unit_rsp[UNIT_HOST] = '0;

    assign o_axi_awid = '0;
    assign o_axi_awaddr = '0;
    assign o_axi_awlen = '0;
    assign o_axi_awsize = '0;
    assign o_axi_awburst = '0;
    assign host_axi_awvalid = 1'b0;
    assign o_axi_wdata = '0;
    assign o_axi_wstrb = '0;
    assign o_axi_wlast = 1'b0;
    assign host_axi_wvalid = 1'b0;
    assign o_axi_bready = 1'b1;
    assign o_axi_arid = '0;
    assign o_axi_araddr = '0;
    assign o_axi_arlen = '0;
    assign o_axi_arsize = '0;
    assign o_axi_arburst = '0;
    assign host_axi_arvalid = 1'b0;
    assign o_axi_rready = 1'b1;
  end

  // The host port has no timed stream, and the port 8 egress does not count
  // its sent frames, because the host port counts them at write-back
  assign ttx_ready[HOST_PORT] = 1'b1;

  // ==========================================================================
  // Time base
  // ==========================================================================

  assign step_hold = (|staged) || !(&step_clear);

  nk_time u_time (
      .i_clk         (i_core_clk),
      .i_rst_n       (time_rst_n),
      .i_req_valid   (unit_req_valid[UNIT_TIME]),
      .i_req         (unit_req),
      .o_req_ready   (unit_req_ready[UNIT_TIME]),
      .o_rsp_valid   (unit_rsp_valid[UNIT_TIME]),
      .o_rsp         (unit_rsp[UNIT_TIME]),
      .i_cmd         (time_cmd),
      .i_step_hold   (step_hold),
      .o_now         (now),
      .o_now_mono    (now_mono),
      .o_now_dev     (now_dev),
      .o_mono_dev    (mono_dev),
      .o_step_valid  (time_step_valid),
      .o_step_next   (time_step_next),
      .o_step_delta  (time_step_delta),
      .o_step_pend   (step_pend),
      .o_step_pend_ns(step_pend_ns)
  );

  // ==========================================================================
  // Classification
  // ==========================================================================

  nk_ingress #(
      .NUM_VLS       (NUM_VLS),
      .EN_RC_POLICING(EN_RC_POLICING),
      .EN_STATISTICS (EN_STATISTICS)
  ) u_ingress (
      .i_clk           (i_core_clk),
      .i_rst_n         (ingress_rst_n),
      .i_cfg           (cfg),
      .i_now           (now),
      .i_init_done     (init_done),
      .i_sched_cyc     (sched_cyc),
      .o_sync_rec_valid(sync_rec_valid),
      .o_sync_rec      (sync_rec),
      .i_rx_valid      (rx_valid),
      .i_rx_word       (rx_word),
      .i_rx_meta       (rx_meta),
      .o_rx_ready      (rx_ready),
      .o_lk_req_valid  (lk_req_valid),
      .o_lk_req        (lk_req),
      .i_lk_req_ready  (lk_req_ready),
      .i_lk_rsp_valid  (lk_rsp_valid),
      .i_lk_rsp        (lk_rsp),
      .o_learn_valid   (learn_valid),
      .o_learn         (learn),
      .o_cell_valid    (cell_valid),
      .o_cell          (wr_cell),
      .o_cell_info     (cell_info),
      .i_cell_ready    (cell_ready),
      .i_req_valid     (unit_req_valid[UNIT_INGRESS]),
      .i_req           (unit_req),
      .o_req_ready     (unit_req_ready[UNIT_INGRESS]),
      .o_rsp_valid     (unit_rsp_valid[UNIT_INGRESS]),
      .o_rsp           (unit_rsp[UNIT_INGRESS]),
      .o_cnt_ev        (cnt_ev_ingress),
      .o_fault_valid   (fault_valid[FSRC_INGRESS]),
      .o_fault         (fault[FSRC_INGRESS])
  );

  nk_lookup #(
      .NUM_VLS      (NUM_VLS),
      .BE_TABLE_SETS(BE_TABLE_SETS),
      .EN_LEARNING  (EN_LEARNING)
  ) u_lookup (
      .i_clk          (i_core_clk),
      .i_rst_n        (lookup_rst_n),
      .i_cfg          (cfg),
      .i_req_valid    (lk_req_valid),
      .i_req          (lk_req),
      .o_req_ready    (lk_req_ready),
      .o_rsp_valid    (lk_rsp_valid),
      .o_rsp          (lk_rsp),
      .i_learn_valid  (learn_valid),
      .i_learn        (learn),
      .i_csr_valid    (unit_req_valid[UNIT_LOOKUP]),
      .i_csr          (unit_req),
      .o_csr_ready    (unit_req_ready[UNIT_LOOKUP]),
      .o_csr_rsp_valid(unit_rsp_valid[UNIT_LOOKUP]),
      .o_csr_rsp      (unit_rsp[UNIT_LOOKUP]),
      .o_init_done    (lookup_init_done)
  );

  // ==========================================================================
  // Shared buffer
  // ==========================================================================

  nk_buffer #(
      .NUM_CELLS(NUM_CELLS)
  ) u_buffer (
      .i_clk          (i_core_clk),
      .i_rst_n        (buffer_rst_n),
      .i_cfg          (cfg),
      .i_cell_valid   (cell_valid),
      .i_cell         (wr_cell),
      .i_cell_info    (cell_info),
      .o_cell_ready   (cell_ready),
      .i_link_up      (link_up),
      .i_tt_active    (tt_active),
      .o_enq_valid    (enq_valid),
      .o_enq          (enq),
      .i_rd_req_valid (rd_req_valid),
      .i_rd_req       (rd_req),
      .o_rd_req_ready (rd_req_ready),
      .o_rd_rsp_valid (rd_rsp_valid),
      .o_rd_rsp       (rd_rsp),
      .i_rel_valid    (rel_valid),
      .i_rel          (rel),
      .o_rel_ready    (rel_ready),
      .o_cnt_ev       (cnt_ev_buffer),
      .o_fault_valid  (fault_valid[FSRC_BUFFER]),
      .o_fault        (fault[FSRC_BUFFER]),
      .o_ecc_corrected(ecc_corrected),
      .o_ecc_double   (ecc_double),
      .o_free_cells   (free_cells),
      .o_used_cells   (used_cells),
      .o_init_done    (buffer_init_done)
  );

  // ==========================================================================
  // Schedules
  // ==========================================================================

  nk_sched #(
      .PORT_GMII  (PORT_GMII),
      .SCHED_DEPTH(SCHED_DEPTH)
  ) u_sched (
      .i_clk        (i_core_clk),
      .i_rst_n      (sched_rst_n),
      .i_cfg        (cfg),
      .i_now        (now),
      .i_step_valid (time_step_valid),
      .i_step_next  (time_step_next),
      .i_step_delta (time_step_delta),
      .i_synced     (synced),
      .i_req_valid  (unit_req_valid[UNIT_SCHED]),
      .i_req        (unit_req),
      .o_req_ready  (unit_req_ready[UNIT_SCHED]),
      .o_rsp_valid  (unit_rsp_valid[UNIT_SCHED]),
      .o_rsp        (unit_rsp[UNIT_SCHED]),
      .o_win_valid  (win_valid),
      .o_win        (win),
      .i_win_take   (win_take),
      .o_win_known  (win_known),
      .o_max_gap    (max_gap),
      .o_running    (sched_running),
      .o_tt_active  (sched_tt_active),
      .o_cyc        (sched_cyc),
      .o_swap_irq   (sched_irq),
      .o_fault_valid(fault_valid[FSRC_SCHED]),
      .o_fault      (fault[FSRC_SCHED])
  );

  // Port 8 has no schedule, so its TT queue is always served
  assign tt_active = {1'b1, sched_tt_active};

  // ==========================================================================
  // Synchronization
  // ==========================================================================

  nk_sync u_sync (
      .i_clk        (i_core_clk),
      .i_rst_n      (sync_rst_n),
      .i_cfg        (cfg),
      .i_now        (now),
      .i_now_mono   (now_mono),
      .i_step_valid (time_step_valid),
      .i_step_delta (time_step_delta),
      .i_req_valid  (unit_req_valid[UNIT_SYNC]),
      .i_req        (unit_req),
      .o_req_ready  (unit_req_ready[UNIT_SYNC]),
      .o_rsp_valid  (unit_rsp_valid[UNIT_SYNC]),
      .o_rsp        (unit_rsp[UNIT_SYNC]),
      .i_rec_valid  (sync_rec_valid),
      .i_rec        (sync_rec),
      .o_gen_valid  (gen_valid),
      .o_gen        (gen),
      .i_gen_ready  (gen_ready),
      .o_time_cmd   (time_cmd),
      .o_state      (sync_state),
      .o_synced     (synced),
      .o_fault_valid(fault_valid[FSRC_SYNC]),
      .o_fault      (fault[FSRC_SYNC])
  );

  // ==========================================================================
  // Queues and egress
  // ==========================================================================

  // Refusals of every port's TT queues, for the frames that no port takes
  logic                     [NUM_PORTS-1:0] tt_refuse_valid;
  nk_queue_pkg::nk_refuse_t [NUM_PORTS-1:0] tt_refuse;
  logic                     [NUM_PORTS-1:0] no_dest_other;
  logic                     [NUM_PORTS-1:0] no_dest_refused;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic                     [NUM_REG_QUEUES-1:0] rq_nonempty;
    logic                     [NUM_REG_QUEUES-1:0] rq_ready;
    nk_queue_pkg::nk_qhead_t  [NUM_REG_QUEUES-1:0] rq_head;
    logic                     [NUM_REG_QUEUES-1:0] rq_old;
    logic                                          rq_open;
    logic                                          tt_open;
    logic                                          deq_valid;
    logic                     [   REG_QUEUE_W-1:0] deq_qid;
    logic                                          tt_req_valid;
    nk_queue_pkg::nk_tt_req_t                      tt_req;
    logic                                          tt_req_ready;
    logic                                          tt_rsp_valid;
    nk_queue_pkg::nk_tt_rsp_t                      tt_rsp;
    logic                                          tt_nonempty;
    logic                                          refuse_valid;
    nk_queue_pkg::nk_refuse_t                      refuse;

    logic                                          queue_rst_n;
    logic                                          egress_rst_n;

    nk_reset_stage u_reset_queue (
        .i_clk  (i_core_clk),
        .i_rst_n(i_core_rst_n),
        .o_rst_n(queue_rst_n)
    );

    nk_reset_stage u_reset_egress (
        .i_clk  (i_core_clk),
        .i_rst_n(i_core_rst_n),
        .o_rst_n(egress_rst_n)
    );

    nk_queue #(
        .PORT_ID  (p),
        .NUM_VLS  (NUM_VLS),
        .NUM_CELLS(NUM_CELLS)
    ) u_queue (
        .i_clk         (i_core_clk),
        .i_rst_n       (queue_rst_n),
        .i_enq_valid   (enq_valid),
        .i_enq         (enq),
        .i_rq_open     (rq_open),
        .i_tt_open     (tt_open),
        .o_rq_nonempty (rq_nonempty),
        .o_rq_ready    (rq_ready),
        .o_rq_head     (rq_head),
        .o_rq_old      (rq_old),
        .i_deq_valid   (deq_valid),
        .i_deq_qid     (deq_qid),
        .i_tt_req_valid(tt_req_valid),
        .i_tt_req      (tt_req),
        .o_tt_req_ready(tt_req_ready),
        .o_tt_rsp_valid(tt_rsp_valid),
        .o_tt_rsp      (tt_rsp),
        .o_tt_nonempty (tt_nonempty),
        .o_refuse_valid(refuse_valid),
        .o_refuse      (refuse),
        .o_init_done   (queue_init_done[p])
    );

    assign tt_refuse_valid[p] = refuse_valid;
    assign tt_refuse[p]       = refuse;

    // Port 8 has no schedule, no timed stream and no generated frames
    logic           port_win_valid;
    nk_win_t        port_win;
    logic    [31:0] port_max_gap;
    logic           port_win_known;
    logic           port_running;
    logic           port_gen_valid;
    logic           port_win_take;
    logic           port_gen_ready;

    if (p < NUM_NET_PORTS) begin : g_net
      assign port_win_valid             = win_valid[p%NUM_NET_PORTS];
      assign port_win                   = win[p%NUM_NET_PORTS];
      assign port_max_gap               = max_gap[p%NUM_NET_PORTS];
      assign port_win_known             = win_known[p%NUM_NET_PORTS];
      assign port_running               = sched_running[p%NUM_NET_PORTS];
      assign port_gen_valid             = gen_valid[p%NUM_NET_PORTS];
      assign win_take[p%NUM_NET_PORTS]  = port_win_take;
      assign gen_ready[p%NUM_NET_PORTS] = port_gen_ready;
      assign tx_len_ev[p]               = mac_tx_len_ev[p%NUM_NET_PORTS];
    end else begin : g_host_port
      assign port_win_valid = 1'b0;
      assign port_win       = '0;
      assign port_max_gap   = '0;
      assign port_win_known = 1'b1;
      assign port_running   = 1'b0;
      assign port_gen_valid = 1'b0;
      assign tx_len_ev[p]   = host_tx_len_ev;

      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_port;
      assign unused_port = ^{
          port_win_take, port_gen_ready, ttx_valid[p], ttx_word[p], ttx_launch[p]
      };
      /* verilator lint_on UNUSEDSIGNAL */
    end

    nk_egress #(
        .PORT_ID     (p),
        .GMII        ((p < NUM_NET_PORTS) ? PORT_GMII[p%NUM_NET_PORTS] : 1'b0),
        .NUM_VLS     (NUM_VLS),
        .EN_RESIDENCE(EN_RESIDENCE)
    ) u_egress (
        .i_clk          (i_core_clk),
        .i_rst_n        (egress_rst_n),
        .i_cfg          (cfg),
        .i_now          (now),
        .i_link_up      (link_up[p]),
        .i_tt_active    (tt_active[p]),
        .i_now_mono     (now_mono),
        .i_step_valid   (time_step_valid),
        .i_step_delta   (time_step_delta),
        .i_step_pend    (step_pend),
        .i_step_pend_ns (step_pend_ns),
        .o_step_clear   (step_clear[p]),
        .i_synced       (synced),
        .i_sched_running(port_running),
        .i_win_valid    (port_win_valid),
        .i_win          (port_win),
        .i_win_known    (port_win_known),
        .i_max_gap      (port_max_gap),
        .i_gen_valid    (port_gen_valid),
        .i_gen          (gen),
        .i_ring_ok      (ring_ok),
        .o_win_take     (port_win_take),
        .o_gen_ready    (port_gen_ready),
        .o_staged       (staged[p]),
        .o_tx_meta      (tx_meta[p]),
        .i_rq_nonempty  (rq_nonempty),
        .i_rq_ready     (rq_ready),
        .i_rq_head      (rq_head),
        .i_rq_old       (rq_old),
        .o_rq_open      (rq_open),
        .o_tt_open      (tt_open),
        .o_deq_valid    (deq_valid),
        .o_deq_qid      (deq_qid),
        .o_tt_req_valid (tt_req_valid),
        .o_tt_req       (tt_req),
        .i_tt_req_ready (tt_req_ready),
        .i_tt_rsp_valid (tt_rsp_valid),
        .i_tt_rsp       (tt_rsp),
        .i_tt_nonempty  (tt_nonempty),
        .i_refuse_valid (refuse_valid),
        .i_refuse       (refuse),
        .o_rd_req_valid (rd_req_valid[p]),
        .o_rd_req       (rd_req[p]),
        .i_rd_req_ready (rd_req_ready[p]),
        .i_rd_rsp_valid (rd_rsp_valid[p]),
        .i_rd_rsp       (rd_rsp),
        .o_rel_valid    (rel_valid[p]),
        .o_rel          (rel[p]),
        .i_rel_ready    (rel_ready[p]),
        .o_tx_valid     (tx_valid[p]),
        .o_tx_word      (tx_word[p]),
        .i_tx_ready     (tx_ready[p]),
        .o_ttx_valid    (ttx_valid[p]),
        .o_ttx_word     (ttx_word[p]),
        .i_ttx_ready    (ttx_ready[p]),
        .o_ttx_launch   (ttx_launch[p]),
        .o_cnt_ev       (cnt_ev_egress[p]),
        .o_fault_valid  (fault_valid[FSRC_EGRESS0+p]),
        .o_fault        (fault[FSRC_EGRESS0+p])
    );
  end

  // ==========================================================================
  // Registers, statistics and faults
  // ==========================================================================

  assign init_done = lookup_init_done && buffer_init_done && (&queue_init_done);

  // TT frames refused by every port of their mask count at their ingress port
  nk_tt_no_dest u_tt_no_dest (
      .i_clk         (i_core_clk),
      .i_rst_n       (no_dest_rst_n),
      .i_enq_valid   (enq_valid),
      .i_enq         (enq),
      .i_refuse_valid(tt_refuse_valid),
      .i_refuse      (tt_refuse),
      .i_other       (no_dest_other),
      .o_no_dest     (no_dest_refused)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cnt_ev
    nk_cnt_ev_t refused_ev;

    assign no_dest_other[p] = cnt_ev_ingress[p][CNT_DROP_NO_DEST]
                            | cnt_ev_buffer[p][CNT_DROP_NO_DEST];
    assign refused_ev = no_dest_refused[p] ? (NUM_CNT'(1) << CNT_DROP_NO_DEST) : '0;
    assign cnt_ev[p] = cnt_ev_ingress[p] | cnt_ev_buffer[p] | cnt_ev_egress[p] | refused_ev;
  end

  nk_csr #(
      .PORT_GMII     (PORT_GMII),
      .NUM_CELLS     (NUM_CELLS),
      .EN_LEARNING   (EN_LEARNING),
      .EN_HOSTPORT   (EN_HOSTPORT),
      .EN_RC_POLICING(EN_RC_POLICING),
      .EN_RESIDENCE  (EN_RESIDENCE),
      .EN_STATISTICS (EN_STATISTICS)
  ) u_csr (
      .i_clk           (i_core_clk),
      .i_rst_n         (csr_rst_n),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (csr_axil_awready),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_awprot   (i_axil_awprot),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (csr_axil_wready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .o_axil_bvalid   (csr_axil_bvalid),
      .i_axil_bready   (i_axil_bready),
      .o_axil_bresp    (o_axil_bresp),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (csr_axil_arready),
      .i_axil_araddr   (i_axil_araddr),
      .i_axil_arprot   (i_axil_arprot),
      .o_axil_rvalid   (csr_axil_rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_axil_rdata    (o_axil_rdata),
      .o_axil_rresp    (o_axil_rresp),
      .o_cfg           (cfg),
      .o_unit_req_valid(unit_req_valid),
      .o_unit_req      (unit_req),
      .i_unit_req_ready(unit_req_ready),
      .i_unit_rsp_valid(unit_rsp_valid),
      .i_unit_rsp      (unit_rsp),
      .i_now           (now),
      .i_link_up       (link_up),
      .i_init_done     (init_done),
      .i_cnt_ev        (cnt_ev),
      .i_port_cnt_ev   (cnt_ev_mac),
      .i_rx_len_ev     (rx_len_ev),
      .i_tx_len_ev     (tx_len_ev),
      .i_fault_valid   (fault_valid),
      .i_fault         (fault),
      .i_ecc_corrected (ecc_corrected),
      .i_ecc_double    (ecc_double),
      .i_free_cells    (free_cells),
      .i_used_cells    (used_cells),
      .i_sync_state    (sync_state),
      .i_sched_irq     (sched_irq),
      .i_host_irq      (host_irq),
      .o_irq           (csr_irq)
  );

  // ==========================================================================
  // Handshake pins in reset
  // ==========================================================================

  // A unit's flops take its reset only at a core edge, so the handshake pins
  // of both AXI interfaces and the interrupt are also held low by a stage of
  // their own, which the pin clears at once
  assign o_axil_awready = pins_rst_n && csr_axil_awready;
  assign o_axil_wready  = pins_rst_n && csr_axil_wready;
  assign o_axil_bvalid  = pins_rst_n && csr_axil_bvalid;
  assign o_axil_arready = pins_rst_n && csr_axil_arready;
  assign o_axil_rvalid  = pins_rst_n && csr_axil_rvalid;
  assign o_irq          = pins_rst_n && csr_irq;
  assign o_axi_awvalid  = pins_rst_n && host_axi_awvalid;
  assign o_axi_wvalid   = pins_rst_n && host_axi_wvalid;
  assign o_axi_arvalid  = pins_rst_n && host_axi_arvalid;

endmodule
