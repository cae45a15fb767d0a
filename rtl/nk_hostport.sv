// ============================================================================
// nk_hostport.sv : host descriptor rings over the AXI4 master
// ============================================================================

module nk_hostport
  import nk_pkg::*;
  import nk_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input nk_time_t i_now,
    input nk_time_t i_now_mono,

    // Register port
    input  logic        i_req_valid,
    input  nk_csr_req_t i_req,
    output logic        o_req_ready,
    output logic        o_rsp_valid,
    output nk_csr_rsp_t o_rsp,

    // Frames into the ingress as port 8
    output logic        o_rx_valid,
    output nk_word_t    o_rx_word,
    output nk_rx_meta_t o_rx_meta,
    input  logic        i_rx_ready,

    // Frames from the port 8 egress
    input  logic                               i_tx_valid,
    input  nk_word_t                           i_tx_word,
    input  nk_host_meta_t                      i_tx_meta,
    output logic                               o_tx_ready,
    output logic          [NUM_HOST_RINGS-1:0] o_ring_ok,

    output logic       o_link_up,
    output nk_cnt_ev_t o_cnt_ev,
    output nk_len_ev_t o_rx_len_ev,
    output nk_len_ev_t o_tx_len_ev,
    output logic       o_irq,
    output logic       o_fault_valid,
    output nk_fault_t  o_fault,

    // AXI4 master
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
    // Every write carries ID 0
    // verilator lint_off UNUSEDSIGNAL
    input  logic [    AXI_ID_W-1:0] i_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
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
    output logic                    o_axi_rready
);

  logic                                               host_enable;
  nk_ring_cfg_t  [     NUM_RINGS-1:0]                 ring_cfg;
  logic          [     NUM_RINGS-1:0]                 cons_inc;
  logic          [     NUM_RINGS-1:0]                 stop;
  logic          [     NUM_RINGS-1:0]                 desc_stop;
  logic          [        HIRQ_W-1:0]                 irq_set;

  logic          [     NUM_RINGS-1:0]                 head_valid;
  nk_host_desc_t [     NUM_RINGS-1:0]                 head;
  logic                                               tx_start_ready;
  logic          [NUM_HOST_RINGS-1:0]                 rx_pop;
  logic          [     NUM_RINGS-1:0]                 done;
  // Counts matter to the receive rings only
  // verilator lint_off UNUSEDSIGNAL
  logic          [     NUM_RINGS-1:0][DESC_CNT_W-1:0] head_count;
  // verilator lint_on UNUSEDSIGNAL
  logic          [     NUM_RINGS-1:0]                 drain;

  logic                                               desc_ar_valid;
  nk_axi_req_t                                        desc_ar;
  logic                                               desc_ar_ready;
  logic                                               desc_fetch_valid;
  logic                                               tx_ar_valid;
  nk_axi_req_t                                        tx_ar;
  logic                                               tx_ar_ready;

  logic          [NUM_HOST_RINGS-1:0]                 tx_done;
  logic          [NUM_HOST_RINGS-1:0]                 tx_cons_inc;
  logic          [NUM_HOST_RINGS-1:0]                 tx_stop;
  logic          [NUM_HOST_RINGS-1:0]                 tx_desc_stop;
  logic                                               tx_axi_error;
  logic                                               tx_len_error;
  logic                                               tx_code_error;
  logic          [NUM_HOST_RINGS-1:0]                 rx_done;
  logic          [NUM_HOST_RINGS-1:0]                 rx_cons_inc;
  logic          [NUM_HOST_RINGS-1:0]                 rx_stop;
  logic          [NUM_HOST_RINGS-1:0]                 rx_desc_stop;
  logic                                               rx_axi_error;
  logic                                               rx_drop;
  logic                                               rx_drain_drop;

  logic                                               aw_valid;
  nk_axi_req_t                                        aw;

  // ==========================================================================
  // Registers
  // ==========================================================================

  nk_host_regs u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_req_valid),
      .i_req        (i_req),
      .o_req_ready  (o_req_ready),
      .o_rsp_valid  (o_rsp_valid),
      .o_rsp        (o_rsp),
      .o_host_enable(host_enable),
      .o_ring_cfg   (ring_cfg),
      .i_cons_inc   (cons_inc),
      .i_stop       (stop),
      .i_irq_set    (irq_set),
      .o_irq        (o_irq)
  );

  assign o_link_up = host_enable;
  assign cons_inc  = {rx_cons_inc, tx_cons_inc};
  assign stop      = desc_stop | {rx_stop, tx_stop};
  assign done      = {rx_done, tx_done};

  always_comb begin
    irq_set                           = '0;
    irq_set[HIRQ_TX0+:NUM_HOST_RINGS] = tx_cons_inc;
    irq_set[HIRQ_RX0+:NUM_HOST_RINGS] = rx_cons_inc;
    irq_set[HIRQ_AXI]                 = (desc_stop != '0) || tx_axi_error || rx_axi_error;
    irq_set[HIRQ_LEN]                 = tx_len_error;
  end

  // ==========================================================================
  // Descriptor prefetch
  // ==========================================================================

  nk_host_desc u_desc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_host_enable(host_enable),
      .i_ring_cfg   (ring_cfg),
      .o_ar_valid   (desc_ar_valid),
      .o_ar         (desc_ar),
      .i_ar_ready   (desc_ar_ready),
      .o_fetch_valid(desc_fetch_valid),
      .i_r_valid    (i_axi_rvalid),
      .i_r_id       (i_axi_rid),
      .i_r_data     (i_axi_rdata),
      .i_r_resp     (i_axi_rresp),
      .i_r_last     (i_axi_rlast),
      .o_head_valid (head_valid),
      .o_head       (head),
      .o_head_count (head_count),
      .i_tx_ready   (tx_start_ready),
      .i_rx_pop     (rx_pop),
      .i_done       (done),
      .i_tx_stop    (tx_desc_stop),
      .i_rx_stop    (rx_desc_stop),
      .o_stop       (desc_stop),
      .o_drain      (drain)
  );

  // ==========================================================================
  // Transmit rings into the ingress
  // ==========================================================================

  nk_host_tx u_tx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now        (i_now),
      .i_now_mono   (i_now_mono),
      .i_head_valid (head_valid[NUM_HOST_RINGS-1:0]),
      .i_head       (head[NUM_HOST_RINGS-1:0]),
      .o_start_ready(tx_start_ready),
      .i_drain      (drain[NUM_HOST_RINGS-1:0]),
      .o_ar_valid   (tx_ar_valid),
      .o_ar         (tx_ar),
      .i_ar_ready   (tx_ar_ready),
      .i_fetch_valid(desc_fetch_valid),
      .i_r_valid    (i_axi_rvalid),
      .i_r_id       (i_axi_rid),
      .i_r_data     (i_axi_rdata),
      .i_r_resp     (i_axi_rresp),
      .i_r_last     (i_axi_rlast),
      .o_rx_valid   (o_rx_valid),
      .o_rx_word    (o_rx_word),
      .o_rx_meta    (o_rx_meta),
      .i_rx_ready   (i_rx_ready),
      .o_done       (tx_done),
      .o_cons_inc   (tx_cons_inc),
      .o_stop       (tx_stop),
      .o_desc_stop  (tx_desc_stop),
      .o_axi_error  (tx_axi_error),
      .o_len_error  (tx_len_error),
      .o_code_error (tx_code_error),
      .o_rx_len_ev  (o_rx_len_ev)
  );

  // ==========================================================================
  // Receive rings from the egress
  // ==========================================================================

  nk_host_rx u_rx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tx_valid   (i_tx_valid),
      .i_tx_word    (i_tx_word),
      .i_tx_meta    (i_tx_meta),
      .o_tx_ready   (o_tx_ready),
      .i_head_valid (head_valid[NUM_RINGS-1:RX_RING0]),
      .i_head       (head[NUM_RINGS-1:RX_RING0]),
      .i_head_count (head_count[NUM_RINGS-1:RX_RING0]),
      .o_pop        (rx_pop),
      .i_drain      (drain[NUM_RINGS-1:RX_RING0]),
      .i_desc_stop  (desc_stop[NUM_RINGS-1:RX_RING0]),
      .o_ring_ok    (o_ring_ok),
      .i_host_enable(host_enable),
      .i_ring_cfg   (ring_cfg[NUM_RINGS-1:RX_RING0]),
      .o_aw_valid   (aw_valid),
      .o_aw         (aw),
      .i_aw_ready   (i_axi_awready),
      .o_w_valid    (o_axi_wvalid),
      .o_w_data     (o_axi_wdata),
      .o_w_strb     (o_axi_wstrb),
      .o_w_last     (o_axi_wlast),
      .i_w_ready    (i_axi_wready),
      .i_b_valid    (i_axi_bvalid),
      .i_b_resp     (i_axi_bresp),
      .o_b_ready    (o_axi_bready),
      .o_done       (rx_done),
      .o_cons_inc   (rx_cons_inc),
      .o_stop       (rx_stop),
      .o_desc_stop  (rx_desc_stop),
      .o_axi_error  (rx_axi_error),
      .o_drop       (rx_drop),
      .o_drain_drop (rx_drain_drop),
      .o_tx_len_ev  (o_tx_len_ev)
  );

  assign o_axi_awvalid = aw_valid;
  assign o_axi_awid    = aw.id;
  assign o_axi_awaddr  = aw.addr;
  assign o_axi_awlen   = aw.len;
  assign o_axi_awsize  = AXI_SIZE_BEAT;
  assign o_axi_awburst = AXI_INCR;

  // ==========================================================================
  // Read address channel
  // ==========================================================================

  // Descriptor fetches go first, they are few and short. The transmit unit
  // takes the fetch request from a copy of its flop and yields to it there,
  // so that no logic here lies between the two units.
  logic ar_free;

  assign ar_free       = !o_axi_arvalid || i_axi_arready;
  assign desc_ar_ready = ar_free;
  assign tx_ar_ready   = ar_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_axi_arvalid <= 1'b0;
      o_axi_arid    <= '0;
      o_axi_araddr  <= '0;
      o_axi_arlen   <= '0;
    end else if (ar_free) begin
      o_axi_arvalid <= desc_ar_valid || tx_ar_valid;
      if (desc_ar_valid) begin
        o_axi_arid   <= desc_ar.id;
        o_axi_araddr <= desc_ar.addr;
        o_axi_arlen  <= desc_ar.len;
      end else if (tx_ar_valid) begin
        o_axi_arid   <= tx_ar.id;
        o_axi_araddr <= tx_ar.addr;
        o_axi_arlen  <= tx_ar.len;
      end
    end
  end

  assign o_axi_arsize  = AXI_SIZE_BEAT;
  assign o_axi_arburst = AXI_INCR;
  assign o_axi_rready  = 1'b1;

  // ==========================================================================
  // Statistics and faults
  // ==========================================================================

  always_comb begin
    o_cnt_ev                     = '0;
    o_cnt_ev[CNT_RX_FRAMES]      = o_rx_len_ev.valid;
    o_cnt_ev[CNT_RX_LEN_ERR]     = tx_len_error;
    o_cnt_ev[CNT_RX_CODE_ERR]    = tx_code_error;
    o_cnt_ev[CNT_TX_FRAMES]      = o_tx_len_ev.valid;
    o_cnt_ev[CNT_DROP_HOST_RING] = rx_drop;
    o_cnt_ev[CNT_DROP_DRAIN]     = rx_drain_drop;
  end

  // Several errors can meet in one cycle, so they queue for the fault log
  logic [2:0] axi_pend_r;
  logic [2:0] len_pend_r;
  logic [2:0] axi_new;
  logic       axi_emit;
  logic       len_emit;

  assign axi_new  = 3'(desc_stop != '0) + 3'(tx_axi_error) + 3'(rx_axi_error);
  assign axi_emit = (axi_pend_r != '0);
  assign len_emit = !axi_emit && (len_pend_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      axi_pend_r    <= '0;
      len_pend_r    <= '0;
      o_fault_valid <= 1'b0;
      o_fault       <= '0;
    end else begin
      axi_pend_r <= axi_pend_r + axi_new - 3'(axi_emit);
      len_pend_r <= len_pend_r + 3'(tx_len_error) - 3'(len_emit);
      o_fault_valid <= axi_emit || len_emit;
      o_fault <= '{
          code: axi_emit ? FAULT_AXI_ERROR : FAULT_HOST_LEN,
          port: PORT_W'(HOST_PORT),
          vl: '0
      };
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen}
  ))
  else $error("nk_hostport: AR changed before it was taken");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {o_axi_awid, o_axi_awaddr, o_axi_awlen}
  ))
  else $error("nk_hostport: AW changed before it was taken");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ))
  else $error("nk_hostport: W changed before it was taken");

  // Nothing started or completed on a ring once its stop is raised
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_check
    a_stop_cons :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stop[r] |=> !cons_inc[r])
    else $error("nk_hostport: CONS of ring %0d advanced after its stop", r);

    if (r < RX_RING0) begin : g_tx
      logic tx_start;

      assign tx_start = u_tx.start && (u_tx.start_ring == 2'(r));

      a_stop_start :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) stop[r] |-> !tx_start)
      else $error("nk_hostport: frame started on ring %0d as it stopped", r);

      // The descriptor unit pops the head that the transmit unit starts
      a_start_pop :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) u_desc.pop[r] == tx_start)
      else $error("nk_hostport: ring %0d popped apart from its frame start", r);
    end else begin : g_rx
      a_stop_start :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) stop[r] |=> !rx_pop[r-RX_RING0])
      else $error("nk_hostport: descriptor of ring %0d taken after its stop", r);
    end
  end

  a_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) axi_pend_r < 3'd6 && len_pend_r < 3'd6)
  else $error("nk_hostport: fault queue overflows");
`endif

endmodule
