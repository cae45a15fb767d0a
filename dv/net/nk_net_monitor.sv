// ============================================================================
// nk_net_monitor.sv : frames sent on one switch port
// ============================================================================

`timescale 1ns / 1fs

module nk_net_monitor
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_net_pkg::*;
#(
  parameter int SWITCH = 0,
  parameter int PORT   = 0
) (
  input logic        i_tx_clk,
  input logic [63:0] i_txd,
  input logic [7:0]  i_txc
);

  localparam logic [7:0] XG_IDLE  = 8'h07;
  localparam logic [7:0] XG_START = 8'hFB;
  localparam logic [7:0] XG_TERM  = 8'hFD;

  nk_bytes_t bytes;
  bit        active;
  int        preamble;
  bit        error;
  realtime   last_rise;
  realtime   t_sfd;

  initial begin
    active    = 0;
    last_rise = 0;
  end

  always @(posedge i_tx_clk) last_rise = $realtime;

  // Columns are read at the falling edge, half a cycle after they were put on
  // the pins; the SFD instant counts from that rising edge
  always @(negedge i_tx_clk) begin
    // Idle columns between frames are passed over
    if (active || i_txc != 8'hFF || i_txd != {8{XG_IDLE}}) read_column();
  end

  function automatic void read_column();
    for (int lane = 0; lane < 8; lane++) begin
      automatic logic [7:0] value = i_txd[8*lane+:8];
      automatic logic       ctrl = i_txc[lane];
      if (!active) begin
        if (ctrl && value == XG_START) begin
          active   = 1;
          preamble = 0;
          error    = 0;
          bytes.delete();
          t_sfd    = last_rise + 0.8ns * (lane + 7);
        end
      end else if (preamble < 7) begin
        preamble++;
      end else if (ctrl) begin
        active = 0;
        if (value != XG_TERM) error = 1;
        net_frame_out(SWITCH, PORT, bytes, t_sfd, error);
      end else begin
        bytes.push_back(value);
        if (bytes.size() > MAX_FRAME_BYTES + 64) begin
          active = 0;
          net_frame_out(SWITCH, PORT, bytes, t_sfd, 1'b1);
        end
      end
    end
  endfunction

endmodule
