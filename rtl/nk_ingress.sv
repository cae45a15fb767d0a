// ============================================================================
// nk_ingress.sv : frame parsing, classification, policing and cell write
// ============================================================================

module nk_ingress
  import nk_pkg::*;
  import nk_classify_pkg::*;
#(
    parameter int NUM_VLS        = DEFAULT_NUM_VLS,
    parameter bit EN_RC_POLICING = 1'b1,
    parameter bit EN_STATISTICS  = 1'b1
) (
    input logic     i_clk,
    input logic     i_rst_n,
    // Quotas, backlog limits and egress settings belong to other units
    // verilator lint_off UNUSEDSIGNAL
    input nk_cfg_t  i_cfg,
    // Every frame carries its own timestamps, the host port's included
    input nk_time_t i_now,
    // verilator lint_on UNUSEDSIGNAL
    input logic     i_init_done,

    // Schedule cycles of the network ports, for the acceptance windows
    input nk_sched_cyc_t [NUM_NET_PORTS-1:0] i_sched_cyc,

    // Received sync frames
    output logic         o_sync_rec_valid,
    output nk_sync_rec_t o_sync_rec,

    // Receive streams
    input  logic        [NUM_PORTS-1:0] i_rx_valid,
    input  nk_word_t    [NUM_PORTS-1:0] i_rx_word,
    input  nk_rx_meta_t [NUM_PORTS-1:0] i_rx_meta,
    output logic        [NUM_PORTS-1:0] o_rx_ready,

    // Lookup
    output logic         o_lk_req_valid,
    output nk_lkup_req_t o_lk_req,
    input  logic         i_lk_req_ready,
    input  logic         i_lk_rsp_valid,
    input  nk_lkup_rsp_t i_lk_rsp,
    output logic         o_learn_valid,
    output nk_learn_t    o_learn,

    // Cells to the buffer
    output logic           [NUM_PORTS-1:0] o_cell_valid,
    output nk_cell_t       [NUM_PORTS-1:0] o_cell,
    output nk_frame_info_t [NUM_PORTS-1:0] o_cell_info,
    input  logic           [NUM_PORTS-1:0] i_cell_ready,

    // Register access
    input  logic        i_req_valid,
    input  nk_csr_req_t i_req,
    output logic        o_req_ready,
    output logic        o_rsp_valid,
    output nk_csr_rsp_t o_rsp,

    // Statistics and faults
    output nk_cnt_ev_t [NUM_PORTS-1:0] o_cnt_ev,
    output logic                       o_fault_valid,
    output nk_fault_t                  o_fault
);

  localparam int VL_IDX_W = $clog2(NUM_VLS);
  localparam int WORD_DEPTH = 32;

  localparam int POLICE_TBL_BYTES = NUM_VLS * 8;
  localparam int STATS_TBL_BYTES = NUM_VLS * 16;

  // ==========================================================================
  // Ports
  // ==========================================================================

  logic                         police_init_done;
  logic                         stats_init_done;
  logic                         ready_r;
  logic         [NUM_PORTS-1:0] port_ready_r;
  logic         [NUM_PORTS-1:0] drop_not_ready_r;

  logic         [NUM_PORTS-1:0] req_valid;
  nk_lkup_req_t [NUM_PORTS-1:0] req;
  logic         [NUM_PORTS-1:0] req_grant;
  nk_flight_t   [NUM_PORTS-1:0] flight;
  logic         [NUM_PORTS-1:0] verdict_valid;
  nk_verdict_t                  verdict;
  logic         [NUM_PORTS-1:0] retire_valid;
  nk_retire_t   [NUM_PORTS-1:0] retire;
  logic         [NUM_PORTS-1:0] retire_ready;
  logic         [NUM_PORTS-1:0] drop_not_ready;
  nk_cnt_ev_t   [NUM_PORTS-1:0] pipe_cnt_ev;

  // A port's ready and its drop event are registered here, so that neither
  // runs from a pin of this unit to a pin of a port parser
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r          <= 1'b0;
      port_ready_r     <= '0;
      drop_not_ready_r <= '0;
    end else begin
      ready_r <= i_init_done && police_init_done && stats_init_done;
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_ready_r[port] <= i_init_done && police_init_done && stats_init_done
                           && i_cfg.port[port].enable;
      end
      drop_not_ready_r <= drop_not_ready;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    nk_ingress_port #(
        .PORT_ID   (p),
        .WORD_DEPTH(WORD_DEPTH)
    ) u_port (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_port_cfg      (i_cfg.port[p]),
        .i_ct_marker     (i_cfg.ct_marker),
        .i_ready         (port_ready_r[p]),
        .i_rx_valid      (i_rx_valid[p]),
        .i_rx_word       (i_rx_word[p]),
        .i_rx_meta       (i_rx_meta[p]),
        .o_rx_ready      (o_rx_ready[p]),
        .o_req_valid     (req_valid[p]),
        .o_req           (req[p]),
        .i_req_grant     (req_grant[p]),
        .o_flight        (flight[p]),
        .i_verdict_valid (verdict_valid[p]),
        .i_verdict       (verdict),
        .o_retire_valid  (retire_valid[p]),
        .o_retire        (retire[p]),
        .i_retire_ready  (retire_ready[p]),
        .o_cell_valid    (o_cell_valid[p]),
        .o_cell          (o_cell[p]),
        .o_cell_info     (o_cell_info[p]),
        .i_cell_ready    (i_cell_ready[p]),
        .o_drop_not_ready(drop_not_ready[p])
    );

    always_comb begin
      o_cnt_ev[p]                     = pipe_cnt_ev[p];
      o_cnt_ev[p][CNT_DROP_NOT_READY] = drop_not_ready_r[p];
    end
  end

  // ==========================================================================
  // Shared pipeline
  // ==========================================================================

  logic                 police_read_valid;
  logic [ VL_IDX_W-1:0] police_read_vl;
  logic                 police_data_valid;
  logic [TIME_NS_W-1:0] police_next;
  logic                 police_write_valid;
  logic [ VL_IDX_W-1:0] police_write_vl;
  logic [TIME_NS_W-1:0] police_write_next;
  logic                 stats_valid;
  logic [ VL_IDX_W-1:0] stats_vl;
  logic [          1:0] stats_kind;

  nk_ingress_pipe #(
      .NUM_VLS       (NUM_VLS),
      .EN_RC_POLICING(EN_RC_POLICING)
  ) u_pipe (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_req_valid         (req_valid),
      .i_req               (req),
      .o_req_grant         (req_grant),
      .i_flight            (flight),
      .i_sched_cyc         (i_sched_cyc),
      .o_lk_req_valid      (o_lk_req_valid),
      .o_lk_req            (o_lk_req),
      .i_lk_req_ready      (i_lk_req_ready),
      .i_lk_rsp_valid      (i_lk_rsp_valid),
      .i_lk_rsp            (i_lk_rsp),
      .o_verdict_valid     (verdict_valid),
      .o_verdict           (verdict),
      .i_retire_valid      (retire_valid),
      .i_retire            (retire),
      .o_retire_ready      (retire_ready),
      .o_learn_valid       (o_learn_valid),
      .o_learn             (o_learn),
      .o_sync_rec_valid    (o_sync_rec_valid),
      .o_sync_rec          (o_sync_rec),
      .o_police_read_valid (police_read_valid),
      .o_police_read_vl    (police_read_vl),
      .i_police_data_valid (police_data_valid),
      .i_police_next       (police_next),
      .o_police_write_valid(police_write_valid),
      .o_police_write_vl   (police_write_vl),
      .o_police_write_next (police_write_next),
      .o_stats_valid       (stats_valid),
      .o_stats_vl          (stats_vl),
      .o_stats_kind        (stats_kind),
      .o_cnt_ev            (pipe_cnt_ev),
      .o_fault_valid       (o_fault_valid),
      .o_fault             (o_fault)
  );

  // ==========================================================================
  // Policing state and statistics
  // ==========================================================================

  logic                       police_host_valid;
  logic                       police_host_ready;
  logic                       police_host_data_valid;
  logic [TIME_NS_W-1:0]       police_host_next;
  logic                       stats_host_valid;
  logic                       stats_host_ready;
  logic                       stats_host_data_valid;
  logic [          2:0][31:0] stats_host_counts;
  logic [ VL_IDX_W-1:0]       host_vl;

  nk_police #(
      .NUM_VLS       (NUM_VLS),
      .EN_RC_POLICING(EN_RC_POLICING)
  ) u_police (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_read_valid     (police_read_valid),
      .i_read_vl        (police_read_vl),
      .o_read_data_valid(police_data_valid),
      .o_read_next      (police_next),
      .i_host_valid     (police_host_valid),
      .i_host_vl        (host_vl),
      .o_host_ready     (police_host_ready),
      .o_host_data_valid(police_host_data_valid),
      .o_host_next      (police_host_next),
      .i_write_valid    (police_write_valid),
      .i_write_vl       (police_write_vl),
      .i_write_next     (police_write_next),
      .o_init_done      (police_init_done)
  );

  nk_vl_stats #(
      .NUM_VLS      (NUM_VLS),
      .EN_STATISTICS(EN_STATISTICS)
  ) u_stats (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_event_valid    (stats_valid),
      .i_event_vl       (stats_vl),
      .i_event_kind     (stats_kind),
      .i_host_valid     (stats_host_valid),
      .i_host_vl        (host_vl),
      .o_host_ready     (stats_host_ready),
      .o_host_data_valid(stats_host_data_valid),
      .o_host_counts    (stats_host_counts),
      .o_init_done      (stats_init_done)
  );

  // ==========================================================================
  // Register access
  // ==========================================================================

  typedef enum logic [2:0] {
    CSR_IDLE,
    CSR_DECODE,
    CSR_POLICE_READ,
    CSR_STATS_READ,
    CSR_WAIT,
    CSR_RESPOND
  } csr_state_e;

  csr_state_e                   csr_state_r;
  // Both tables are read only, so write data is ignored
  // verilator lint_off UNUSEDSIGNAL
  nk_csr_req_t                  csr_req_r;
  // verilator lint_on UNUSEDSIGNAL
  logic        [          31:0] csr_rdata_r;
  logic                         csr_err_r;
  logic        [CSR_ADDR_W-1:0] police_offset;
  logic        [CSR_ADDR_W-1:0] stats_offset;
  logic                         in_police;
  logic                         in_stats;

  assign police_offset = csr_req_r.addr - TBL_POLICE;
  assign stats_offset = csr_req_r.addr - TBL_VL_STATS;
  assign in_police = csr_req_r.addr >= TBL_POLICE && 32'(police_offset) < POLICE_TBL_BYTES;
  assign in_stats = csr_req_r.addr >= TBL_VL_STATS && 32'(stats_offset) < STATS_TBL_BYTES;
  assign host_vl       = (csr_state_r == CSR_POLICE_READ) ? police_offset[VL_IDX_W+2:3]
                                                          : stats_offset[VL_IDX_W+3:4];

  assign o_req_ready = (csr_state_r == CSR_IDLE) && ready_r;
  assign police_host_valid = (csr_state_r == CSR_POLICE_READ);
  assign stats_host_valid = (csr_state_r == CSR_STATS_READ);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csr_state_r <= CSR_IDLE;
      o_rsp_valid <= 1'b0;
      csr_rdata_r <= '0;
      csr_err_r   <= 1'b0;
    end else begin
      o_rsp_valid <= 1'b0;
      case (csr_state_r)
        CSR_IDLE: begin
          if (i_req_valid && o_req_ready) begin
            csr_state_r <= CSR_DECODE;
          end
        end

        CSR_DECODE: begin
          csr_rdata_r <= '0;
          csr_err_r   <= 1'b0;
          if (!csr_req_r.write && in_police) begin
            csr_state_r <= CSR_POLICE_READ;
          end else if (!csr_req_r.write && in_stats) begin
            csr_state_r <= CSR_STATS_READ;
          end else begin
            csr_err_r   <= 1'b1;
            csr_state_r <= CSR_RESPOND;
          end
        end

        CSR_POLICE_READ: begin
          if (police_host_ready) begin
            csr_state_r <= CSR_WAIT;
          end
        end

        CSR_STATS_READ: begin
          if (stats_host_ready) begin
            csr_state_r <= CSR_WAIT;
          end
        end

        CSR_WAIT: begin
          if (police_host_data_valid) begin
            csr_rdata_r <= police_offset[2] ? police_host_next[63:32] : police_host_next[31:0];
            csr_state_r <= CSR_RESPOND;
          end else if (stats_host_data_valid) begin
            csr_rdata_r <= (stats_offset[3:2] == 2'd3) ? '0 : stats_host_counts[stats_offset[3:2]];
            csr_state_r <= CSR_RESPOND;
          end
        end

        CSR_RESPOND: begin
          o_rsp_valid <= 1'b1;
          csr_state_r <= CSR_IDLE;
        end

        default: csr_state_r <= CSR_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid && o_req_ready) begin
      csr_req_r <= i_req;
    end
  end

  assign o_rsp = '{rdata: csr_rdata_r, err: csr_err_r};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_csr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));

  a_single_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fault_valid && $past(
      o_fault_valid
  )));

  // A port drops its request and its retirement in the cycle after the
  // registered grant or ready, so neither is taken twice
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_handshake
    a_grant_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_grant[p] |=> !req_valid[p]);

    a_retire_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_ready[p] |=> !retire_valid[p]);
  end

  // One verdict gives one drop reason at most
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_drop_reason
    a_one_drop_reason :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {
          o_cnt_ev[p][CNT_DROP_VL],
          o_cnt_ev[p][CNT_DROP_VLAN],
          o_cnt_ev[p][CNT_DROP_WINDOW],
          o_cnt_ev[p][CNT_DROP_POLICE],
          o_cnt_ev[p][CNT_DROP_NO_DEST]
        }
    ));
  end
`endif

endmodule
