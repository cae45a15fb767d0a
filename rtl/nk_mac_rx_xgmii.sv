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
    output logic      o_link_fault,
    output logic      o_local_fault,
    output logic      o_remote_fault,
    output logic      o_local_start,
    output logic      o_remote_start
);

  localparam int QUIET_W = 7;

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

  // The SFD event leaves straight from the lane views, so a frame whose SFD
  // column is in the pin registers is sent on even when a receive reset
  // clears them at the next edge
  logic sfd0;
  logic sfd4;

  assign sfd0        = !in_frame_r && start0 && preamble0_ok;
  assign sfd4        = !in_frame_r && !sfd0 && start4 && preamble4_ok;
  assign o_sfd       = sfd0 || sfd4;
  assign o_sfd_lane4 = sfd4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r    <= 1'b0;
      shift_r       <= 1'b0;
      first_r       <= 1'b0;
      o_chunk_valid <= 1'b0;
    end else begin
      o_chunk_valid <= 1'b0;

      if (in_frame_r) begin
        o_chunk_valid <= 1'b1;
        first_r       <= 1'b0;
        if (ctrl_seen) begin
          in_frame_r <= 1'b0;
        end
      end else if (o_sfd) begin
        in_frame_r <= 1'b1;
        shift_r    <= sfd4;
        first_r    <= 1'b1;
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
  // Link fault
  // ==========================================================================

  // Fault ordered sets are counted per lane, lane 0 before lane 4. The fourth
  // set of one type in a row starts a fault of that type, and 128 columns
  // without any set end it. A set of the other type restarts the count and
  // leaves the current fault in place.
  logic               local0;
  logic               local4;
  logic               remote0;
  logic               remote4;
  logic               set_seen;
  logic               set_remote;
  logic [        2:0] set_count;
  logic               track_remote_r;
  logic [        2:0] run_count_r;
  logic [        2:0] run_count_nxt;
  logic [QUIET_W-1:0] quiet_r;
  logic               link_fault_r;
  logic               local_fault_r;
  logic               remote_fault_r;

  function automatic logic seq_match(input logic [31:0] data, input logic [3:0] ctrl,
                                     input logic [7:0] code);
    return (ctrl == 4'b0001) && (data[7:0] == XGMII_SEQ) && (data[23:8] == 16'd0)
        && (data[31:24] == code);
  endfunction

  assign local0     = seq_match(rxd_r[31:0], rxc_r[3:0], SEQ_LOCAL);
  assign local4     = seq_match(rxd_r[63:32], rxc_r[7:4], SEQ_LOCAL);
  assign remote0    = seq_match(rxd_r[31:0], rxc_r[3:0], SEQ_REMOTE);
  assign remote4    = seq_match(rxd_r[63:32], rxc_r[7:4], SEQ_REMOTE);

  assign set_seen   = local0 || local4 || remote0 || remote4;
  assign set_remote = (local4 || remote4) ? remote4 : remote0;

  // Run length after the column
  always_comb begin
    set_count = 3'd1;
    if ((local0 && local4) || (remote0 && remote4)) begin
      set_count = 3'd2;
    end
    if ((run_count_r != '0) && (track_remote_r == set_remote)
        && !((local0 && remote4) || (remote0 && local4))) begin
      run_count_nxt = run_count_r + set_count;
    end else begin
      run_count_nxt = set_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_remote_r <= 1'b0;
      run_count_r    <= '0;
      quiet_r        <= '0;
      link_fault_r   <= 1'b0;
      local_fault_r  <= 1'b0;
      remote_fault_r <= 1'b0;
      o_local_start  <= 1'b0;
      o_remote_start <= 1'b0;
    end else if (set_seen) begin
      track_remote_r <= set_remote;
      quiet_r        <= '0;
      o_local_start  <= 1'b0;
      o_remote_start <= 1'b0;
      if (run_count_nxt >= 3'd4) begin
        run_count_r    <= 3'd4;
        link_fault_r   <= 1'b1;
        local_fault_r  <= !set_remote;
        remote_fault_r <= set_remote;
        o_local_start  <= !set_remote && !local_fault_r;
        o_remote_start <= set_remote && !remote_fault_r;
      end else begin
        run_count_r <= run_count_nxt;
      end
    end else begin
      o_local_start  <= 1'b0;
      o_remote_start <= 1'b0;
      if (run_count_r != '0) begin
        quiet_r <= quiet_r + 1'b1;
        if (quiet_r == '1) begin
          run_count_r    <= '0;
          link_fault_r   <= 1'b0;
          local_fault_r  <= 1'b0;
          remote_fault_r <= 1'b0;
        end
      end
    end
  end

  // The link crosses on its own bit, which stays set when the fault type
  // changes, so the link never comes up between two faults
  assign o_link_fault   = link_fault_r;
  assign o_local_fault  = local_fault_r;
  assign o_remote_fault = remote_fault_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The last chunk of the frame before may meet the SFD
  a_sfd_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(o_sfd && o_chunk_valid && !o_chunk.last));

  a_last_chunk_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_chunk_valid && o_chunk.last |-> o_chunk.nbytes < CHUNK_NB_W'(8));

  a_local_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_local_start |-> local_fault_r);

  a_remote_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_remote_start |-> remote_fault_r);

  a_one_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(local_fault_r && remote_fault_r));

  a_link_fault_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   link_fault_r == (local_fault_r || remote_fault_r));

  a_fault_needs_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (local_fault_r || remote_fault_r) |-> run_count_r != '0);

  a_full_chunk_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_chunk_valid && !o_chunk.last |-> o_chunk.nbytes == CHUNK_NB_W'(8));
`endif

endmodule
