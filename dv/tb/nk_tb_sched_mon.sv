// ============================================================================
// nk_tb_sched_mon.sv : local time tracker and TT window wire monitor
// ============================================================================

module nk_tb_sched_mon
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_tb_pkg::*;
  import nk_sched_model_pkg::*;
#(
  parameter logic [NUM_NET_PORTS-1:0] PORT_GMII = DEFAULT_PORT_GMII
) (
  input logic                           i_core_clk,
  input nk_time_t                       i_now,
  input logic [NUM_NET_PORTS-1:0]       i_rx_clk,
  input logic [NUM_NET_PORTS-1:0][63:0] i_xgmii_rxd,
  input logic [NUM_NET_PORTS-1:0][7:0]  i_xgmii_rxc,
  input logic [NUM_NET_PORTS-1:0][7:0]  i_gmii_rxd,
  input logic [NUM_NET_PORTS-1:0]       i_gmii_rx_dv,
  input logic [NUM_NET_PORTS-1:0]       i_tx_clk,
  input logic [NUM_NET_PORTS-1:0][63:0] i_xgmii_txd,
  input logic [NUM_NET_PORTS-1:0][7:0]  i_xgmii_txc,
  input logic [NUM_NET_PORTS-1:0][7:0]  i_gmii_txd,
  input logic [NUM_NET_PORTS-1:0]       i_gmii_tx_en
);

  localparam logic [7:0] XG_START = 8'hFB;
  localparam logic [7:0] XG_TERM  = 8'hFD;
  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam logic [7:0] SFD      = 8'hD5;

  // ==========================================================================
  // Local time
  // ==========================================================================

  // The time base is registered at the rising edge, and the value read at the
  // falling edge is taken as local time at that rising edge.
  realtime core_rise;

  always @(posedge i_core_clk) core_rise = $realtime;

  always @(negedge i_core_clk) begin
    if (sched_model != null) begin
      sched_model.tick(core_rise, real'(i_now.ns) + real'(i_now.frac) / 4294967296.0);
    end
  end

  // ==========================================================================
  // Per port
  // ==========================================================================

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_port

    // ------------------------------------------------------------------------
    // Receive SFD instants
    // ------------------------------------------------------------------------

    bit rx_in_frame;
    bit rx_lane4;

    always @(posedge i_rx_clk[p]) begin
      if (sched_model != null) begin
        if (PORT_GMII[p]) begin
          if (!i_gmii_rx_dv[p]) begin
            rx_in_frame = 0;
          end else if (!rx_in_frame && i_gmii_rxd[p] == SFD) begin
            rx_in_frame = 1;
            sched_model.sfd_seen(p, $realtime);
          end
        end else begin
          if (rx_lane4) begin
            rx_lane4 = 0;
            sched_model.sfd_seen(p, $realtime + 2.4ns);
          end
          if (i_xgmii_rxc[p][0] && i_xgmii_rxd[p][7:0] == XG_START) begin
            sched_model.sfd_seen(p, $realtime + 5.6ns);
          end else if (i_xgmii_rxc[p][4] && i_xgmii_rxd[p][39:32] == XG_START) begin
            rx_lane4 = 1;
          end
        end
      end
    end

    // ------------------------------------------------------------------------
    // Transmitted frames
    // ------------------------------------------------------------------------

    realtime     tx_rise;
    bit          window_open;
    bit          foreign_busy;
    bit          tx_active;
    int          tx_count;
    logic [47:0] tx_da;
    realtime     tx_first;
    int          tx_vl;
    bit          tx_tt;

    initial begin
      busy_failures = 0;
      window_open  = 1'b0;
      foreign_busy = 1'b0;
      tx_active    = 1'b0;
      rx_in_frame  = 1'b0;
      rx_lane4     = 1'b0;
    end

    always @(posedge i_tx_clk[p]) tx_rise = $realtime;

    function automatic void frame_start();
      tx_active = 1;
      tx_count  = 0;
      tx_da     = '0;
      tx_first  = tx_rise;
      tx_vl     = -1;
      tx_tt     = 0;
    endfunction

    // Bytes after the SFD; the sixth names the VL of a critical frame
    function automatic void frame_byte(logic [7:0] value);
      tx_count++;
      if (tx_count <= 8) return;
      if (tx_count <= 14) tx_da = {tx_da[39:0], value};
      if (tx_count == 14 && tx_da[47:16] == sched_model.model.ct_marker) begin
        tx_vl = int'(tx_da[11:0]);
        tx_tt = sched_model.model.vl_table.exists(tx_vl) &&
                sched_model.model.vl_table[tx_vl].cls == CLASS_TT;
        if (tx_tt) sched_model.tt_launch(p, tx_vl, tx_first);
      end
    endfunction

    function automatic void frame_end();
      tx_active = 0;
      sched_model.wire_frame(p, tx_vl, tx_tt, tx_first, tx_rise, tx_count <= 14);
    endfunction

    always @(negedge i_tx_clk[p]) begin
      if (sched_model != null) begin
        if (PORT_GMII[p]) begin
          if (i_gmii_tx_en[p]) begin
            if (!tx_active) frame_start();
            frame_byte(i_gmii_txd[p]);
          end else if (tx_active) begin
            frame_end();
          end
        end else begin
          for (int lane = 0; lane < 8; lane++) begin
            automatic logic [7:0] value = i_xgmii_txd[p][8*lane+:8];
            automatic logic       ctrl = i_xgmii_txc[p][lane];
            if (!tx_active) begin
              if (ctrl && value == XG_START) begin
                frame_start();
                tx_count = 1;
              end
            end else if (ctrl) begin
              if (value == XG_TERM || tx_count > 8) frame_end();
            end else begin
              frame_byte(value);
            end
          end
        end

        // Frame on the wire inside the window of another VL
        window_open  = sched_model.open_window(p, tx_rise) >= 0;
        foreign_busy = tx_active && tx_count > 14 &&
                          (!tx_tt || tx_vl != sched_model.open_window(p, tx_rise));
      end else begin
        window_open  = 1'b0;
        foreign_busy = 1'b0;
      end
    end

    // Sampled half a port cycle after the checks above settle. Only the first
    // few failures of a port are printed, and every one is counted.
    int unsigned busy_failures;

    a_window_free : assert property (@(posedge i_tx_clk[p]) !(window_open && foreign_busy))
    else begin
      busy_failures++;
      if (busy_failures <= 5) begin
        check(0, $sformatf("port %0d: another frame on the wire inside a TT window", p));
      end else begin
        checks_failed++;
      end
    end
  end

endmodule
