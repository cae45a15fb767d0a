// ============================================================================
// nk_sync_regs.sv : synchronization registers and counters
// ============================================================================

module nk_sync_regs
  import nk_pkg::*;
  import nk_sync_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register port
    input  logic        i_req_valid,
    input  nk_csr_req_t i_req,
    output logic        o_req_ready,
    output logic        o_rsp_valid,
    output nk_csr_rsp_t o_rsp,

    // Status
    input nk_sync_state_e                   i_state,
    input logic                             i_synced,
    input logic           [    COUNT_W-1:0] i_members,
    input logic           [NUM_MASTERS-1:0] i_membership,
    input logic           [           15:0] i_integ_cycle,
    input logic           [           31:0] i_last_correction,
    input logic                             i_outside,
    input logic                             i_reintegration,
    input logic           [           31:0] i_bias,

    output nk_sync_cfg_t o_cfg,
    output logic         o_period_written,
    output logic         o_ctrl_changed
);

  // ==========================================================================
  // Offsets
  // ==========================================================================

  localparam logic [7:0] OFF_CTRL = 8'h00;
  localparam logic [7:0] OFF_STATUS = 8'h04;
  localparam logic [7:0] OFF_PERIOD = 8'h08;
  localparam logic [7:0] OFF_K = 8'h0C;
  localparam logic [7:0] OFF_THRESH = 8'h10;
  localparam logic [7:0] OFF_MAX_TX_DELAY = 8'h14;
  localparam logic [7:0] OFF_ACC_WINDOW = 8'h18;
  localparam logic [7:0] OFF_COMP_DELAY = 8'h1C;
  localparam logic [7:0] OFF_TIMERS = 8'h20;
  localparam logic [7:0] OFF_PORTS = 8'h24;
  localparam logic [7:0] OFF_CP_VL = 8'h28;
  localparam logic [7:0] OFF_SRC_MAC_LO = 8'h2C;
  localparam logic [7:0] OFF_SRC_MAC_HI = 8'h30;
  localparam logic [7:0] OFF_INTEG_CYCLE = 8'h34;
  localparam logic [7:0] OFF_LAST_CORRECTION = 8'h38;
  localparam logic [7:0] OFF_OUTSIDE = 8'h3C;
  localparam logic [7:0] OFF_REINTEGRATIONS = 8'h40;
  localparam logic [7:0] OFF_BIAS = 8'h44;

  // ==========================================================================
  // Write checks
  // ==========================================================================

  logic [ 2:0] ctrl_r;
  logic [31:0] period_r;
  logic [ 1:0] k_r;
  logic [11:0] thresh_r;
  logic [31:0] max_tx_delay_r;
  logic [31:0] acc_window_r;
  logic [31:0] comp_delay_r;
  logic [31:0] timers_r;
  logic [ 7:0] ports_r;
  logic [11:0] cp_vl_r;
  logic [31:0] src_mac_lo_r;
  logic [15:0] src_mac_hi_r;

  logic        accept;
  logic [ 7:0] offset;
  logic [31:0] wdata;
  logic        refuse;
  logic        write_ok;

  assign o_req_ready = i_rst_n && !o_rsp_valid;
  assign accept      = i_req_valid && o_req_ready;
  assign offset      = i_req.addr[7:0];
  assign wdata       = i_req.wdata;

  always_comb begin
    refuse = 1'b0;
    if (i_req.write) begin
      case (offset)
        OFF_PERIOD: refuse = wdata < MIN_PERIOD_NS;
        OFF_K:      refuse = (wdata[1:0] == 2'd3) || (thresh_r[11:8] < {1'b0, wdata[1:0], 1'b1});
        OFF_THRESH: begin
          refuse = (wdata[3:0] < 4'd2) || (wdata[7:4] < 4'd2) || (wdata[11:8] < {1'b0, k_r, 1'b1});
        end
        OFF_TIMERS: refuse = {1'b0, wdata[15:8]} < {1'b0, wdata[7:0]} + 9'd1;
        default:    refuse = 1'b0;
      endcase
    end
  end

  assign write_ok = accept && i_req.write && !refuse;

  // ==========================================================================
  // Settings
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r           <= '0;
      period_r         <= RESET_PERIOD;
      k_r              <= '0;
      thresh_r         <= RESET_THRESH;
      max_tx_delay_r   <= '0;
      acc_window_r     <= '0;
      comp_delay_r     <= '0;
      timers_r         <= RESET_TIMERS;
      ports_r          <= '0;
      cp_vl_r          <= '0;
      src_mac_lo_r     <= '0;
      src_mac_hi_r     <= '0;
      o_period_written <= 1'b0;
      o_ctrl_changed   <= 1'b0;
    end else begin
      o_period_written <= write_ok && (offset == OFF_PERIOD);
      o_ctrl_changed   <= write_ok && (offset == OFF_CTRL) && (wdata[1:0] != ctrl_r[1:0]);
      if (write_ok) begin
        case (offset)
          OFF_CTRL:         ctrl_r <= wdata[2:0];
          OFF_PERIOD:       period_r <= wdata;
          OFF_K:            k_r <= wdata[1:0];
          OFF_THRESH:       thresh_r <= wdata[11:0];
          OFF_MAX_TX_DELAY: max_tx_delay_r <= wdata;
          OFF_ACC_WINDOW:   acc_window_r <= wdata;
          OFF_COMP_DELAY:   comp_delay_r <= wdata;
          OFF_TIMERS:       timers_r <= wdata;
          OFF_PORTS:        ports_r <= wdata[7:0];
          OFF_CP_VL:        cp_vl_r <= wdata[11:0];
          OFF_SRC_MAC_LO:   src_mac_lo_r <= wdata;
          OFF_SRC_MAC_HI:   src_mac_hi_r <= wdata[15:0];
          default:          ;
        endcase
      end
    end
  end

  always_comb begin
    o_cfg.enable            = ctrl_r[0];
    o_cfg.cm                = ctrl_r[1];
    o_cfg.rate_en           = ctrl_r[2];
    o_cfg.period            = period_r;
    o_cfg.k                 = k_r;
    o_cfg.int_thresh        = thresh_r[3:0];
    o_cfg.cs_thresh         = thresh_r[7:4];
    o_cfg.sync_thresh       = thresh_r[11:8];
    o_cfg.max_tx_delay      = max_tx_delay_r;
    o_cfg.acc_window        = acc_window_r;
    o_cfg.comp_delay        = comp_delay_r;
    o_cfg.listen_timeout    = timers_r[7:0];
    o_cfg.cs_window         = timers_r[15:8];
    o_cfg.tentative_timeout = timers_r[23:16];
    o_cfg.clique_cycles     = timers_r[31:24];
    o_cfg.ports             = ports_r;
    o_cfg.cp_vl             = cp_vl_r;
    o_cfg.src_mac           = {src_mac_hi_r, src_mac_lo_r};
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [31:0] outside_r;
  logic [31:0] reintegrations_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outside_r        <= '0;
      reintegrations_r <= '0;
    end else begin
      outside_r        <= outside_r + 32'(i_outside);
      reintegrations_r <= reintegrations_r + 32'(i_reintegration);
    end
  end

  // ==========================================================================
  // Read data and response
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_valid <= 1'b0;
      o_rsp       <= '0;
    end else begin
      o_rsp_valid <= accept;
      if (accept) begin
        o_rsp.err   <= refuse;
        o_rsp.rdata <= '0;
        case (offset)
          OFF_CTRL:            o_rsp.rdata <= {29'd0, ctrl_r};
          OFF_STATUS: begin
            o_rsp.rdata <= {8'd0, i_membership, 4'd0, i_members, 5'd0, i_synced, i_state};
          end
          OFF_PERIOD:          o_rsp.rdata <= period_r;
          OFF_K:               o_rsp.rdata <= {30'd0, k_r};
          OFF_THRESH:          o_rsp.rdata <= {20'd0, thresh_r};
          OFF_MAX_TX_DELAY:    o_rsp.rdata <= max_tx_delay_r;
          OFF_ACC_WINDOW:      o_rsp.rdata <= acc_window_r;
          OFF_COMP_DELAY:      o_rsp.rdata <= comp_delay_r;
          OFF_TIMERS:          o_rsp.rdata <= timers_r;
          OFF_PORTS:           o_rsp.rdata <= {24'd0, ports_r};
          OFF_CP_VL:           o_rsp.rdata <= {20'd0, cp_vl_r};
          OFF_SRC_MAC_LO:      o_rsp.rdata <= src_mac_lo_r;
          OFF_SRC_MAC_HI:      o_rsp.rdata <= {16'd0, src_mac_hi_r};
          OFF_INTEG_CYCLE:     o_rsp.rdata <= {16'd0, i_integ_cycle};
          OFF_LAST_CORRECTION: o_rsp.rdata <= i_last_correction;
          OFF_OUTSIDE:         o_rsp.rdata <= outside_r;
          OFF_REINTEGRATIONS:  o_rsp.rdata <= reintegrations_r;
          OFF_BIAS:            o_rsp.rdata <= i_bias;
          default:             o_rsp.err <= 1'b1;
        endcase
        if (i_req.write) begin
          o_rsp.rdata <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> !accept);

  a_settings_keep_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   period_r >= MIN_PERIOD_NS && k_r != 2'd3 && thresh_r[3:0] >= 4'd2
                   && thresh_r[7:4] >= 4'd2 && thresh_r[11:8] >= {1'b0, k_r, 1'b1}
                   && {1'b0, timers_r[15:8]} > {1'b0, timers_r[7:0]});
`endif

endmodule
