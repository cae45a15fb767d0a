// ============================================================================
// nk_egress_margin.sv : wire time and rate margin of a frame
// ============================================================================

module nk_egress_margin
  import nk_pkg::*;
#(
    parameter bit GMII = 1'b0,
    parameter int WM_W = 18
) (
    input logic i_clk,

    input  logic [LEN_W-1:0] i_len,
    output logic [ WM_W-1:0] o_wm
);

  localparam int GAP_BYTES = GMII ? 12 : 15;
  localparam int OVERHEAD_BYTES = FCS_BYTES + 8 + GAP_BYTES;

  // Whole ns of wire time plus the rate margin, rounded up, four cycles after
  // the length. On XGMII ceil(0.8 b) is b - floor(b / 5), and the reciprocal
  // is exact below 2^16.
  logic [    15:0] bytes_r;
  logic [    15:0] bytes_q_r;
  logic [    15:0] fifth_r;
  logic [WM_W-1:0] wire_r;
  logic [    33:0] product;

  assign product = 34'(bytes_r) * 34'h0CCCD;

  always_ff @(posedge i_clk) begin
    bytes_r   <= 16'(i_len) + 16'(OVERHEAD_BYTES);
    bytes_q_r <= bytes_r;
    fifth_r   <= GMII ? '0 : 16'(product >> 18);
    wire_r    <= GMII ? (WM_W'(bytes_q_r) << 3) : (WM_W'(bytes_q_r) - WM_W'(fifth_r));
    o_wm      <= wire_r + (wire_r >> 10);
  end

endmodule
