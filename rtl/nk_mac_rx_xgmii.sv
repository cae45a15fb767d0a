// ============================================================================
// nk_mac_rx_xgmii.sv : XGMII receive alignment and framing
// ============================================================================

module nk_mac_rx_xgmii
  import nk_mac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [63:0] i_rxd,
    input logic [ 7:0] i_rxc,

    output logic      o_chunk_valid,
    output nk_chunk_t o_chunk,
    output logic      o_sfd,
    output logic      o_sfd_lane4,
    output logic      o_local_fault
);

  localparam int FAULT_HOLD_W = 7;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  logic [63:0] rxd_r;
  logic [ 7:0] rxc_r;
  logic [63:0] rxd_prev_r;
  logic [ 7:0] rxc_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxd_r      <= {8{XGMII_IDLE}};
      rxc_r      <= 8'hFF;
      rxd_prev_r <= {8{XGMII_IDLE}};
      rxc_prev_r <= 8'hFF;
    end else begin
      rxd_r      <= i_rxd;
      rxc_r      <= i_rxc;
      rxd_prev_r <= rxd_r;
      rxc_prev_r <= rxc_r;
    end
  end

  // ==========================================================================
  // Lane views
  // ==========================================================================

  // The shifted view moves a lane-4 start to lane 0. Both views see a start
  // column in the same cycle.
  logic [63:0] view0_d;
  logic [ 7:0] view0_c;
  logic [63:0] view4_d;
  logic [ 7:0] view4_c;
  logic        start0;
  logic        start4;
  logic        preamble0_ok;
  logic        preamble4_ok;

  assign view0_d = rxd_prev_r;
  assign view0_c = rxc_prev_r;
  assign view4_d = {rxd_r[31:0], rxd_prev_r[63:32]};
  assign view4_c = {rxc_r[3:0], rxc_prev_r[7:4]};

  assign start0 = view0_c[0] && (view0_d[7:0] == XGMII_START);
  assign start4 = view4_c[0] && (view4_d[7:0] == XGMII_START);

  assign preamble0_ok = (view0_c == 8'h01) && (view0_d[55:8] == {6{PREAMBLE_BYTE}})
                     && (view0_d[63:56] == SFD_BYTE);
  assign preamble4_ok = (view4_c == 8'h01) && (view4_d[55:8] == {6{PREAMBLE_BYTE}})
                     && (view4_d[63:56] == SFD_BYTE);

  // ==========================================================================
  // Framing
  // ==========================================================================

  logic                  in_frame_r;
  logic                  shift_r;
  logic                  first_r;
  logic [          63:0] frame_d;
  logic [           7:0] frame_c;
  logic [CHUNK_NB_W-1:0] ctrl_lane;
  logic                  ctrl_seen;
  logic                  ctrl_is_term;

  assign frame_d = shift_r ? view4_d : view0_d;
  assign frame_c = shift_r ? view4_c : view0_c;

  // First control lane of the column ends the frame
  always_comb begin
    ctrl_lane    = CHUNK_NB_W'(8);
    ctrl_seen    = 1'b0;
    ctrl_is_term = 1'b0;
    for (int lane = 7; lane >= 0; lane--) begin
      if (frame_c[lane]) begin
        ctrl_lane    = CHUNK_NB_W'(lane);
        ctrl_seen    = 1'b1;
        ctrl_is_term = (frame_d[8*lane+:8] == XGMII_TERM);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r    <= 1'b0;
      shift_r       <= 1'b0;
      first_r       <= 1'b0;
      o_chunk_valid <= 1'b0;
      o_sfd         <= 1'b0;
      o_sfd_lane4   <= 1'b0;
    end else begin
      o_chunk_valid <= 1'b0;
      o_sfd         <= 1'b0;

      if (in_frame_r) begin
        o_chunk_valid <= 1'b1;
        first_r       <= 1'b0;
        if (ctrl_seen) begin
          in_frame_r <= 1'b0;
        end
      end else if (start0 && preamble0_ok) begin
        in_frame_r  <= 1'b1;
        shift_r     <= 1'b0;
        first_r     <= 1'b1;
        o_sfd       <= 1'b1;
        o_sfd_lane4 <= 1'b0;
      end else if (start4 && preamble4_ok) begin
        in_frame_r  <= 1'b1;
        shift_r     <= 1'b1;
        first_r     <= 1'b1;
        o_sfd       <= 1'b1;
        o_sfd_lane4 <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_chunk.data     <= frame_d;
    o_chunk.nbytes   <= ctrl_lane;
    o_chunk.first    <= first_r;
    o_chunk.last     <= ctrl_seen;
    o_chunk.code_err <= ctrl_seen && !ctrl_is_term;
  end

  // ==========================================================================
  // Fault sequences
  // ==========================================================================

  // A fault holds for 128 columns after its last ordered set. Remote fault
  // ordered sets are not acted on.
  logic                    local_seen;
  logic [FAULT_HOLD_W-1:0] local_hold_r;

  function automatic logic seq_match(input logic [31:0] data, input logic [3:0] ctrl,
                                     input logic [7:0] code);
    return (ctrl == 4'b0001) && (data[7:0] == XGMII_SEQ) && (data[23:8] == 16'd0)
        && (data[31:24] == code);
  endfunction

  assign local_seen = seq_match(
      rxd_r[31:0], rxc_r[3:0], SEQ_LOCAL
  ) || seq_match(
      rxd_r[63:32], rxc_r[7:4], SEQ_LOCAL
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_hold_r  <= '0;
      o_local_fault <= 1'b0;
    end else begin
      if (local_seen) begin
        local_hold_r <= '1;
      end else if (local_hold_r != '0) begin
        local_hold_r <= local_hold_r - 1'b1;
      end
      o_local_fault <= local_seen || (local_hold_r != '0);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_sfd_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_sfd && o_chunk_valid));

  a_last_chunk_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_chunk_valid && o_chunk.last |-> o_chunk.nbytes < CHUNK_NB_W'(8));

  a_full_chunk_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_chunk_valid && !o_chunk.last |-> o_chunk.nbytes == CHUNK_NB_W'(8));
`endif

endmodule
