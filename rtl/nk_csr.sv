// ============================================================================
// nk_csr.sv : register block, statistics, fault log and interrupt
// ============================================================================

module nk_csr
  import nk_pkg::*;
  import nk_csr_pkg::*;
#(
    parameter logic [NUM_NET_PORTS-1:0] PORT_GMII      = DEFAULT_PORT_GMII,
    parameter int                       NUM_CELLS      = DEFAULT_NUM_CELLS,
    parameter bit                       EN_LEARNING    = 1'b1,
    parameter bit                       EN_HOSTPORT    = 1'b1,
    parameter bit                       EN_RC_POLICING = 1'b1,
    parameter bit                       EN_RESIDENCE   = 1'b1,
    parameter bit                       EN_STATISTICS  = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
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

    // Configuration
    output nk_cfg_t o_cfg,

    // Unit register ports
    output logic        o_unit_req_valid[NUM_UNITS],
    output nk_csr_req_t o_unit_req,
    input  logic        i_unit_req_ready[NUM_UNITS],
    input  logic        i_unit_rsp_valid[NUM_UNITS],
    input  nk_csr_rsp_t i_unit_rsp      [NUM_UNITS],

    // Status
    input nk_time_t                 i_now,
    input logic     [NUM_PORTS-1:0] i_link_up,
    input logic                     i_init_done,

    // Statistics and faults
    input nk_cnt_ev_t [   NUM_PORTS-1:0]                 i_cnt_ev,
    input nk_cnt_ev_t [   NUM_PORTS-1:0]                 i_port_cnt_ev,
    input nk_len_ev_t [   NUM_PORTS-1:0]                 i_rx_len_ev,
    input nk_len_ev_t [   NUM_PORTS-1:0]                 i_tx_len_ev,
    input logic       [    NUM_FSRC-1:0]                 i_fault_valid,
    input nk_fault_t  [    NUM_FSRC-1:0]                 i_fault,
    input logic                                          i_ecc_corrected,
    input logic                                          i_ecc_double,
    input logic       [  CELL_CNT_W-1:0]                 i_free_cells,
    input logic       [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] i_used_cells,
    input logic       [             1:0]                 i_sync_state,
    input logic                                          i_sched_irq,
    input logic                                          i_host_irq,

    output logic o_irq
);

  // ==========================================================================
  // AXI4-Lite front end
  // ==========================================================================

  logic                  access_valid;
  nk_csr_access_t        access;
  logic                  rsp_valid_r;
  logic           [31:0] rsp_rdata_r;
  logic                  rsp_err_r;

  nk_csr_axil u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_access_valid(access_valid),
      .o_access      (access),
      .i_rsp_valid   (rsp_valid_r),
      .i_rsp_rdata   (rsp_rdata_r),
      .i_rsp_err     (rsp_err_r)
  );

  // Protection attributes are accepted and ignored
  logic unused_prot;
  assign unused_prot = ^{i_axil_awprot, i_axil_arprot};

  // ==========================================================================
  // Own registers
  // ==========================================================================

  nk_csr_access_rsp_t regs_rsp;
  nk_csr_access_rsp_t stats_rsp;
  nk_csr_access_rsp_t fault_rsp;
  logic               quota_refused;
  logic               own_fault_valid;
  nk_fault_t          own_fault;
  logic               fault_logged;
  logic               fault_lost;

  nk_csr_regs #(
      .PORT_GMII     (PORT_GMII),
      .NUM_CELLS     (NUM_CELLS),
      .EN_LEARNING   (EN_LEARNING),
      .EN_HOSTPORT   (EN_HOSTPORT),
      .EN_RC_POLICING(EN_RC_POLICING),
      .EN_RESIDENCE  (EN_RESIDENCE),
      .EN_STATISTICS (EN_STATISTICS)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_access_valid (access_valid),
      .i_access       (access),
      .o_access_rsp   (regs_rsp),
      .i_link_up      (i_link_up),
      .i_init_done    (i_init_done),
      .i_ecc_corrected(i_ecc_corrected),
      .i_ecc_double   (i_ecc_double),
      .i_free_cells   (i_free_cells),
      .i_used_cells   (i_used_cells),
      .i_sync_state   (i_sync_state),
      .i_sched_irq    (i_sched_irq),
      .i_host_irq     (i_host_irq),
      .i_fault_logged (fault_logged),
      .i_fault_lost   (fault_lost),
      .o_quota_refused(quota_refused),
      .o_cfg          (o_cfg),
      .o_irq          (o_irq)
  );

  nk_csr_stats #(
      .EN_STATISTICS(EN_STATISTICS)
  ) u_stats (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_access_valid(access_valid),
      .i_access      (access),
      .o_access_rsp  (stats_rsp),
      .i_cnt_ev      (i_cnt_ev),
      .i_port_cnt_ev (i_port_cnt_ev),
      .i_rx_len_ev   (i_rx_len_ev),
      .i_tx_len_ev   (i_tx_len_ev)
  );

  nk_csr_fault u_fault (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_access_valid   (access_valid),
      .i_access         (access),
      .o_access_rsp     (fault_rsp),
      .i_now            (i_now),
      .i_fault_valid    (i_fault_valid),
      .i_fault          (i_fault),
      .i_own_fault_valid(own_fault_valid),
      .i_own_fault      (own_fault),
      .o_fault_logged   (fault_logged),
      .o_fault_lost     (fault_lost)
  );

  // ==========================================================================
  // Unit decode
  // ==========================================================================

  logic     unit_hit;
  logic     absent_hit;
  nk_unit_e unit_sel;

  function automatic logic feature_built(input nk_csr_feature_e feature);
    case (feature)
      FEATURE_HOSTPORT:    feature_built = EN_HOSTPORT;
      FEATURE_RC_POLICING: feature_built = EN_RC_POLICING;
      FEATURE_STATISTICS:  feature_built = EN_STATISTICS;
      default:             feature_built = 1'b1;
    endcase
  endfunction

  // Windows of a feature left out read as zero and ignore writes
  always_comb begin
    unit_hit   = 1'b0;
    absent_hit = 1'b0;
    unit_sel   = UNIT_TIME;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if ({1'b0, access.addr} >= {1'b0, UNIT_WINDOWS[w].base}
          && {1'b0, access.addr} < {1'b0, UNIT_WINDOWS[w].base} + UNIT_WINDOWS[w].size) begin
        if (feature_built(UNIT_WINDOWS[w].feature)) begin
          unit_hit = 1'b1;
          unit_sel = UNIT_WINDOWS[w].unit;
        end else begin
          absent_hit = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Unit request
  // ==========================================================================

  typedef enum logic [1:0] {
    UNIT_IDLE,
    UNIT_REQUEST,
    UNIT_WAIT
  } nk_csr_unit_state_e;

  nk_csr_unit_state_e                    unit_state_r;
  nk_unit_e                              unit_r;
  logic                                  unit_ready;
  logic                                  unit_rsp_valid;
  nk_csr_rsp_t                           unit_rsp;
  logic                                  unit_take;
  logic                                  unit_done;
  logic               [   NUM_UNITS-1:0] orphan_r;
  logic               [UNIT_TIMER_W-1:0] timer_r;
  logic                                  timeout;

  assign unit_ready = i_unit_req_ready[unit_r];
  assign unit_rsp_valid = i_unit_rsp_valid[unit_r];
  assign unit_rsp = i_unit_rsp[unit_r];

  // A unit that still owes the answer to a timed-out access gets no new
  // request until that answer has come and been dropped
  assign unit_take = (unit_state_r == UNIT_REQUEST) && !orphan_r[unit_r] && unit_ready;

  // A unit may answer in the cycle of its handshake
  assign unit_done = (unit_take && unit_rsp_valid)
                  || ((unit_state_r == UNIT_WAIT) && unit_rsp_valid);

  assign timeout = (unit_state_r != UNIT_IDLE) && !unit_done
                && (timer_r == UNIT_TIMER_W'(UNIT_TIMEOUT_CYCLES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_state_r <= UNIT_IDLE;
    end else begin
      case (unit_state_r)
        UNIT_IDLE: begin
          if (access_valid && unit_hit) begin
            unit_state_r <= UNIT_REQUEST;
          end
        end
        UNIT_REQUEST: begin
          if (unit_done || timeout) begin
            unit_state_r <= UNIT_IDLE;
          end else if (unit_take) begin
            unit_state_r <= UNIT_WAIT;
          end
        end
        UNIT_WAIT: begin
          if (unit_done || timeout) begin
            unit_state_r <= UNIT_IDLE;
          end
        end
        default: unit_state_r <= UNIT_IDLE;
      endcase
    end
  end

  // Time-out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r  <= '0;
      orphan_r <= '0;
    end else begin
      timer_r <= (unit_state_r == UNIT_IDLE) ? '0 : timer_r + 1'b1;
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (i_unit_rsp_valid[u] && orphan_r[u]) begin
          orphan_r[u] <= 1'b0;
        end
      end
      if (timeout && (unit_take || unit_state_r == UNIT_WAIT)) begin
        orphan_r[unit_r] <= 1'b1;
      end
    end
  end

  // Time-outs and refused quota writes never fall in one cycle, because
  // only one access is served at a time
  assign own_fault_valid = timeout || quota_refused;
  always_comb begin
    own_fault = '{code: FAULT_QUOTA_CONFIG, port: '0, vl: '0};
    if (timeout) begin
      own_fault = '{code: FAULT_CSR_TIMEOUT, port: PORT_W'(unit_r), vl: '0};
    end
  end

  // The request bus is shared by every unit, so it is reset to keep the units'
  // decoders free of unknowns before the first access.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_r     <= UNIT_TIME;
      o_unit_req <= '0;
    end else if (access_valid) begin
      unit_r     <= unit_sel;
      o_unit_req <= '{write: access.write, addr: access.addr, wdata: access.wdata};
    end
  end

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      o_unit_req_valid[u] = (unit_state_r == UNIT_REQUEST) && (unit_r == nk_unit_e'(u))
                         && !orphan_r[u];
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================

  logic               [ACCESS_LATENCY:1] own_pipe_r;
  logic               [ACCESS_LATENCY:1] absent_pipe_r;
  logic                                  own_done;
  nk_csr_access_rsp_t                    own_rsp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_pipe_r    <= '0;
      absent_pipe_r <= '0;
    end else begin
      own_pipe_r    <= {own_pipe_r[ACCESS_LATENCY-1:1], access_valid && !unit_hit};
      absent_pipe_r <= {absent_pipe_r[ACCESS_LATENCY-1:1], access_valid && absent_hit};
    end
  end

  assign own_done = own_pipe_r[ACCESS_LATENCY];
  assign own_rsp.hit   = regs_rsp.hit || stats_rsp.hit || fault_rsp.hit
                      || absent_pipe_r[ACCESS_LATENCY];
  assign own_rsp.err = regs_rsp.err || stats_rsp.err || fault_rsp.err;
  assign own_rsp.rdata = regs_rsp.rdata | stats_rsp.rdata | fault_rsp.rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= own_done || unit_done || timeout;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unit_done) begin
      rsp_rdata_r <= unit_rsp.rdata;
      rsp_err_r   <= unit_rsp.err;
    end else if (timeout) begin
      rsp_rdata_r <= '0;
      rsp_err_r   <= 1'b1;
    end else begin
      rsp_rdata_r <= own_rsp.rdata;
      rsp_err_r   <= !own_rsp.hit || own_rsp.err;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic        [NUM_UNITS-1:0] unit_valid_vec;
  logic        [NUM_UNITS-1:0] unit_rsp_stray;
  logic                        unit_stall_r;
  nk_csr_req_t                 unit_req_r;
  logic        [          2:0] own_hits;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      unit_valid_vec[u] = o_unit_req_valid[u];
      unit_rsp_stray[u] = i_unit_rsp_valid[u] && !orphan_r[u]
                       && (unit_state_r == UNIT_IDLE || unit_r != nk_unit_e'(u));
    end
  end

  assign own_hits = 3'(regs_rsp.hit) + 3'(stats_rsp.hit) + 3'(fault_rsp.hit)
                  + 3'(absent_pipe_r[ACCESS_LATENCY]);

  always_ff @(posedge i_clk) begin
    unit_stall_r <= i_rst_n && unit_state_r == UNIT_REQUEST && !unit_take && !timeout;
    unit_req_r   <= o_unit_req;
  end

  a_one_unit_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(unit_valid_vec));
  a_unit_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !unit_stall_r || (unit_state_r == UNIT_REQUEST && o_unit_req == unit_req_r));
  a_unit_idle_on_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !access_valid || unit_state_r == UNIT_IDLE);
  a_unit_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unit_rsp_stray == '0);
  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(own_done && (unit_done || timeout)));
  a_own_fault_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(timeout && quota_refused));
  a_own_decode_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !own_done || own_hits <= 3'd1);

  // The read data of the three blocks is ORed, so a block that misses must
  // return zero
  a_regs_rdata_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !own_done || regs_rsp.hit || regs_rsp.rdata == '0);
  a_stats_rdata_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !own_done || stats_rsp.hit || stats_rsp.rdata == '0);
  a_fault_rdata_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !own_done || fault_rsp.hit || fault_rsp.rdata == '0);
`endif

endmodule
