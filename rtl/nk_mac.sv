// ============================================================================
// nk_mac.sv : network port MAC, XGMII or GMII
// ============================================================================

module nk_mac
  import nk_pkg::*;
  import nk_mac_pkg::*;
#(
    parameter bit GMII = 1'b0
) (
    // The core and transmit resets also drive the asynchronous assertion of
    // reset synchronizers in the crossings
    /* verilator lint_off SYNCASYNCNET */
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx_clk,
    input logic i_rx_rst_n,
    input logic i_tx_clk,
    input logic i_tx_rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Only the pin group selected by GMII is read
    /* verilator lint_off UNUSEDSIGNAL */
    // XGMII
    input  logic [63:0] i_xgmii_rxd,
    input  logic [ 7:0] i_xgmii_rxc,
    output logic [63:0] o_xgmii_txd,
    output logic [ 7:0] o_xgmii_txc,

    // GMII
    input  logic [7:0] i_gmii_rxd,
    input  logic       i_gmii_rx_dv,
    input  logic       i_gmii_rx_er,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [7:0] o_gmii_txd,
    output logic       o_gmii_tx_en,
    output logic       o_gmii_tx_er,

    input logic i_phy_link_up,

    // Time
    input nk_time_t                    i_now,
    input nk_time_t                    i_now_mono,
    input logic signed [INC_DEV_W-1:0] i_now_dev,
    input logic signed [INC_DEV_W-1:0] i_mono_dev,
    input logic                        i_step_valid,
    input logic signed [TIME_NS_W-1:0] i_step_delta,

    // Receive stream
    output logic        o_rx_valid,
    output nk_word_t    o_rx_word,
    output nk_rx_meta_t o_rx_meta,
    input  logic        i_rx_ready,

    // Transmit streams
    input  logic     i_tx_valid,
    input  nk_word_t i_tx_word,
    output logic     o_tx_ready,
    input  logic     i_ttx_valid,
    input  nk_word_t i_ttx_word,
    output logic     o_ttx_ready,
    input  logic     i_ttx_launch,

    output logic       o_link_up,
    output nk_cnt_ev_t o_cnt_ev,
    output nk_len_ev_t o_rx_len_ev,
    output nk_len_ev_t o_tx_len_ev
);

  localparam int WORD_BITS = $bits(nk_word_t);

  // ==========================================================================
  // Reset views
  // ==========================================================================

  logic rx_alive_core;
  logic tx_alive_core;
  logic core_alive_rx;
  logic rx_alive_tx;
  logic core_alive_tx;
  logic rx_pack_rst_n;
  logic tx_side_rst_n;

  // The core sees each port reset only through the crossings, which hold
  // their core side on it at core edges (rx_alive_core, tx_alive_core)
  nk_reset_sync u_core_alive_rx (
      .i_clk  (i_rx_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(core_alive_rx)
  );

  nk_sync_level #(
      .WIDTH(1)
  ) u_rx_alive_tx (
      .i_clk  (i_tx_clk),
      .i_rst_n(i_tx_rst_n),
      .i_d    (i_rx_rst_n),
      .o_q    (rx_alive_tx)
  );

  nk_reset_sync u_core_alive_tx (
      .i_clk  (i_tx_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(core_alive_tx)
  );

  // A core reset clears the port side of every crossing at once, so the
  // logic that reads it there is held in reset with it. Frames that start
  // while the core is in reset are not taken.
  assign rx_pack_rst_n = i_rx_rst_n && core_alive_rx;
  assign tx_side_rst_n = i_tx_rst_n && core_alive_tx;

  // ==========================================================================
  // Receive front end
  // ==========================================================================

  logic      chunk_valid;
  nk_chunk_t chunk;
  logic      sfd;
  logic      sfd_lane4;
  logic      link_fault;
  logic      local_fault;
  logic      remote_fault;
  logic      local_start;
  logic      remote_start;

  if (GMII) begin : g_rx_gmii
    nk_mac_rx_gmii u_rx_gmii (
        .i_clk        (i_rx_clk),
        .i_rst_n      (i_rx_rst_n),
        .i_rxd        (i_gmii_rxd),
        .i_rx_dv      (i_gmii_rx_dv),
        .i_rx_er      (i_gmii_rx_er),
        .o_chunk_valid(chunk_valid),
        .o_chunk      (chunk),
        .o_sfd        (sfd)
    );

    // GMII carries no fault ordered sets
    assign sfd_lane4    = 1'b0;
    assign link_fault   = 1'b0;
    assign local_fault  = 1'b0;
    assign remote_fault = 1'b0;
    assign local_start  = 1'b0;
    assign remote_start = 1'b0;
  end else begin : g_rx_xgmii
    nk_mac_rx_xgmii u_rx_xgmii (
        .i_clk         (i_rx_clk),
        .i_rst_n       (i_rx_rst_n),
        .i_rxd         (i_xgmii_rxd),
        .i_rxc         (i_xgmii_rxc),
        .o_chunk_valid (chunk_valid),
        .o_chunk       (chunk),
        .o_sfd         (sfd),
        .o_sfd_lane4   (sfd_lane4),
        .o_link_fault  (link_fault),
        .o_local_fault (local_fault),
        .o_remote_fault(remote_fault),
        .o_local_start (local_start),
        .o_remote_start(remote_start)
    );
  end

  // ==========================================================================
  // Receive packing and crossing
  // ==========================================================================

  logic                    rx_wr_valid;
  nk_word_t                rx_wr_word;
  logic                    rx_wr_ready;
  logic     [RX_FIFO_AW:0] rx_wr_count;
  logic                    rx_rd_valid;
  nk_word_t                rx_rd_word;
  logic                    rx_rd_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read-side occupancy and the port side's state are not needed
  logic     [RX_FIFO_AW:0] rx_rd_count;
  logic                    rx_wr_alive;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    sfd_lane0_rx;
  logic                    sfd_lane4_rx;
  logic                    refused_rx;
  logic                    sfd_lane0_core;
  logic                    sfd_lane4_core;

  nk_mac_rx_pack #(
      .FIFO_AW(RX_FIFO_AW)
  ) u_rx_pack (
      .i_clk        (i_rx_clk),
      .i_rst_n      (rx_pack_rst_n),
      .i_chunk_valid(chunk_valid),
      .i_chunk      (chunk),
      .i_sfd        (sfd),
      .i_sfd_lane4  (sfd_lane4),
      .o_sfd_lane0  (sfd_lane0_rx),
      .o_sfd_lane4  (sfd_lane4_rx),
      .o_refused    (refused_rx),
      .o_wr_valid   (rx_wr_valid),
      .o_wr_word    (rx_wr_word),
      .i_wr_ready   (rx_wr_ready),
      .i_wr_count   (rx_wr_count)
  );

  nk_async_fifo #(
      .WIDTH      (WORD_BITS),
      .ADDR_W     (RX_FIFO_AW),
      .WR_CLK_RUNS(1'b0)
  ) u_rx_fifo (
      .i_wr_clk  (i_rx_clk),
      .i_wr_rst_n(i_rx_rst_n),
      .i_wr_valid(rx_wr_valid),
      .i_wr_data (rx_wr_word),
      .o_wr_ready(rx_wr_ready),
      .o_wr_count(rx_wr_count),
      .o_wr_alive(rx_wr_alive),
      .i_rd_clk  (i_clk),
      .i_rd_rst_n(i_rst_n),
      .o_rd_valid(rx_rd_valid),
      .o_rd_data (rx_rd_word),
      .i_rd_ready(rx_rd_ready),
      .o_rd_count(rx_rd_count),
      .o_rd_alive(rx_alive_core)
  );

  // One toggle per SFD lane, so the core knows the lane offset at capture.
  // These crossings and the refusal below take the core reset alone, so an
  // event raised as a receive reset starts still reaches the core, which
  // counts every frame that it saw start.
  nk_sync_pulse u_sfd_lane0_sync (
      .i_src_clk  (i_rx_clk),
      .i_src_rst_n(core_alive_rx),
      .i_dst_alive(core_alive_rx),
      .i_pulse    (sfd_lane0_rx),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(i_rst_n),
      .o_pulse    (sfd_lane0_core)
  );

  nk_sync_pulse u_sfd_lane4_sync (
      .i_src_clk  (i_rx_clk),
      .i_src_rst_n(core_alive_rx),
      .i_dst_alive(core_alive_rx),
      .i_pulse    (sfd_lane4_rx),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(i_rst_n),
      .o_pulse    (sfd_lane4_core)
  );

  // ==========================================================================
  // Receive core side
  // ==========================================================================

  nk_cnt_ev_t rx_cnt_ev;

  nk_mac_rx_core #(
      .GMII(GMII)
  ) u_rx_core (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_port_alive(rx_alive_core),
      .i_sfd_lane0 (sfd_lane0_core),
      .i_sfd_lane4 (sfd_lane4_core),
      .i_now       (i_now),
      .i_now_mono  (i_now_mono),
      .i_now_dev   (i_now_dev),
      .i_mono_dev  (i_mono_dev),
      .i_step_valid(i_step_valid),
      .i_step_delta(i_step_delta),
      .i_fifo_valid(rx_rd_valid),
      .i_fifo_word (rx_rd_word),
      .o_fifo_ready(rx_rd_ready),
      .o_rx_valid  (o_rx_valid),
      .o_rx_word   (o_rx_word),
      .o_rx_meta   (o_rx_meta),
      .i_rx_ready  (i_rx_ready),
      .o_cnt_ev    (rx_cnt_ev),
      .o_rx_len_ev (o_rx_len_ev)
  );

  // ==========================================================================
  // Counts from the receive domain
  // ==========================================================================

  logic local_start_core;
  logic remote_start_core;
  logic refused_core;
  logic refused_pending;
  logic refused_hold_r;
  logic tx_sent;
  logic tx_drain;

  // The core side of every pulse crossing from the port takes the core reset
  // alone. A port reset drops only a pulse that waits at the port.
  nk_sync_pulse u_local_start_sync (
      .i_src_clk  (i_rx_clk),
      .i_src_rst_n(i_rx_rst_n),
      .i_dst_alive(core_alive_rx),
      .i_pulse    (local_start),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(i_rst_n),
      .o_pulse    (local_start_core)
  );

  nk_sync_pulse u_remote_start_sync (
      .i_src_clk  (i_rx_clk),
      .i_src_rst_n(i_rx_rst_n),
      .i_dst_alive(core_alive_rx),
      .i_pulse    (remote_start),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(i_rst_n),
      .o_pulse    (remote_start_core)
  );

  // A frame refused at its SFD never reaches the core, so it counts here
  nk_sync_pulse u_refused_sync (
      .i_src_clk  (i_rx_clk),
      .i_src_rst_n(core_alive_rx),
      .i_dst_alive(core_alive_rx),
      .i_pulse    (refused_rx),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(i_rst_n),
      .o_pulse    (refused_core)
  );

  // A refusal waits a cycle when an overflow of the core side counts
  assign refused_pending = refused_core || refused_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_hold_r <= 1'b0;
    end else begin
      refused_hold_r <= refused_pending && rx_cnt_ev[CNT_RX_OVERFLOW];
    end
  end

  always_comb begin
    o_cnt_ev                   = rx_cnt_ev;
    o_cnt_ev[CNT_RX_OVERFLOW]  = rx_cnt_ev[CNT_RX_OVERFLOW] || refused_pending;
    o_cnt_ev[CNT_LOCAL_FAULT]  = local_start_core;
    o_cnt_ev[CNT_REMOTE_FAULT] = remote_start_core;
    o_cnt_ev[CNT_TX_FRAMES]    = tx_sent;
    o_cnt_ev[CNT_DROP_DRAIN]   = tx_drain;
  end

  // ==========================================================================
  // Link state
  // ==========================================================================

  // Link is formed in the transmit domain and passed on to the core, so the
  // transmit side is already taking words when the core sees the link up. A
  // core reset also counts as link down here, which empties the prefetch
  // queue and cuts the frame on the wire at once.
  logic phy_link_tx;
  logic link_fault_tx;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fault types are used by the XGMII transmitter only
  logic local_fault_tx;
  logic remote_fault_tx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic link_tx_r;
  logic link_core;

  nk_sync_level #(
      .WIDTH(4)
  ) u_link_tx_sync (
      .i_clk  (i_tx_clk),
      .i_rst_n(i_tx_rst_n),
      .i_d    ({i_phy_link_up, link_fault, local_fault, remote_fault}),
      .o_q    ({phy_link_tx, link_fault_tx, local_fault_tx, remote_fault_tx})
  );

  always_ff @(posedge i_tx_clk) begin
    if (!i_tx_rst_n) begin
      link_tx_r <= 1'b0;
    end else begin
      link_tx_r <= phy_link_tx && !link_fault_tx && rx_alive_tx && core_alive_tx;
    end
  end

  nk_sync_level #(
      .WIDTH(1)
  ) u_link_core_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (link_tx_r),
      .o_q    (link_core)
  );

  // ==========================================================================
  // Transmit crossings
  // ==========================================================================

  // While the link is down both streams are accepted and dropped here
  logic                    untimed_wr_ready;
  logic                    timed_wr_ready;
  logic                    untimed_rd_valid;
  nk_word_t                untimed_rd_word;
  logic                    untimed_rd_ready;
  logic                    timed_rd_valid;
  nk_word_t                timed_rd_word;
  logic                    timed_rd_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed on either side of the transmit crossings, and
  // the port side's state of the untimed one is not needed here
  logic     [TX_FIFO_AW:0] untimed_wr_count;
  logic     [TX_FIFO_AW:0] timed_wr_count;
  logic     [TX_FIFO_AW:0] untimed_rd_count;
  logic     [TX_FIFO_AW:0] timed_rd_count;
  logic                    untimed_rd_alive;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    untimed_alive;
  logic                    timed_alive;
  logic                    timed_rd_alive;
  logic                    launch_tx;

  logic                    untimed_room;
  logic                    timed_room;
  logic                    untimed_take;
  logic                    timed_take;

  assign tx_alive_core = untimed_alive && timed_alive;

  assign o_tx_ready = !o_link_up || (untimed_wr_ready && untimed_room);
  assign o_ttx_ready = !o_link_up || (timed_wr_ready && timed_room);
  assign untimed_take = i_tx_valid && o_link_up && untimed_wr_ready && untimed_room;
  assign timed_take = i_ttx_valid && o_link_up && timed_wr_ready && timed_room;

  nk_async_fifo #(
      .WIDTH (WORD_BITS),
      .ADDR_W(TX_FIFO_AW)
  ) u_untimed_fifo (
      .i_wr_clk  (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_wr_valid(untimed_take),
      .i_wr_data (i_tx_word),
      .o_wr_ready(untimed_wr_ready),
      .o_wr_count(untimed_wr_count),
      .o_wr_alive(untimed_alive),
      .i_rd_clk  (i_tx_clk),
      .i_rd_rst_n(i_tx_rst_n),
      .o_rd_valid(untimed_rd_valid),
      .o_rd_data (untimed_rd_word),
      .i_rd_ready(untimed_rd_ready),
      .o_rd_count(untimed_rd_count),
      .o_rd_alive(untimed_rd_alive)
  );

  nk_async_fifo #(
      .WIDTH (WORD_BITS),
      .ADDR_W(TX_FIFO_AW)
  ) u_timed_fifo (
      .i_wr_clk  (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_wr_valid(timed_take),
      .i_wr_data (i_ttx_word),
      .o_wr_ready(timed_wr_ready),
      .o_wr_count(timed_wr_count),
      .o_wr_alive(timed_alive),
      .i_rd_clk  (i_tx_clk),
      .i_rd_rst_n(i_tx_rst_n),
      .o_rd_valid(timed_rd_valid),
      .o_rd_data (timed_rd_word),
      .i_rd_ready(timed_rd_ready),
      .o_rd_count(timed_rd_count),
      .o_rd_alive(timed_rd_alive)
  );

  // The launch crossing is held in reset with the timed crossing, so the
  // core sees a transmit reset only when that crossing's core side holds,
  // and the port side opens again only after that hold has begun
  nk_sync_pulse u_launch_sync (
      .i_src_clk  (i_clk),
      .i_src_rst_n(i_rst_n),
      .i_dst_alive(timed_alive),
      .i_pulse    (i_ttx_launch),
      .i_dst_clk  (i_tx_clk),
      .i_dst_rst_n(timed_rd_alive),
      .o_pulse    (launch_tx)
  );

  // ==========================================================================
  // Transmit framing and pins
  // ==========================================================================

  logic        col_adv;
  logic [63:0] col_data;
  logic [ 7:0] col_ctrl;
  /* verilator lint_off UNUSEDSIGNAL */
  // The start flag is used by the GMII serializer only, the shift by the
  // XGMII lane placement only
  logic        col_shift;
  logic        col_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        col_timed;
  logic        end_tx;
  logic        end_good_tx;
  logic        end_timed_tx;

  nk_mac_tx_frame #(
      .GMII(GMII)
  ) u_tx_frame (
      .i_clk          (i_tx_clk),
      .i_rst_n        (tx_side_rst_n),
      .i_adv          (col_adv),
      .i_link         (link_tx_r),
      .i_launch       (launch_tx),
      .i_untimed_valid(untimed_rd_valid),
      .i_untimed_word (untimed_rd_word),
      .o_untimed_ready(untimed_rd_ready),
      .i_timed_valid  (timed_rd_valid),
      .i_timed_word   (timed_rd_word),
      .o_timed_ready  (timed_rd_ready),
      .o_col_data     (col_data),
      .o_col_ctrl     (col_ctrl),
      .o_col_shift    (col_shift),
      .o_col_start    (col_start),
      .o_col_timed    (col_timed)
  );

  if (GMII) begin : g_tx_gmii
    nk_mac_tx_gmii u_tx_gmii (
        .i_clk      (i_tx_clk),
        .i_rst_n    (tx_side_rst_n),
        .i_col_data (col_data),
        .i_col_ctrl (col_ctrl),
        .i_col_start(col_start),
        .i_col_timed(col_timed),
        .o_adv      (col_adv),
        .o_txd      (o_gmii_txd),
        .o_tx_en    (o_gmii_tx_en),
        .o_tx_er    (o_gmii_tx_er),
        .o_end      (end_tx),
        .o_end_good (end_good_tx),
        .o_end_timed(end_timed_tx)
    );

    assign o_xgmii_txd = XGMII_IDLE_COL;
    assign o_xgmii_txc = 8'hFF;
  end else begin : g_tx_xgmii
    assign col_adv = 1'b1;

    nk_mac_tx_xgmii u_tx_xgmii (
        .i_clk      (i_tx_clk),
        .i_rst_n    (tx_side_rst_n),
        .i_col_data (col_data),
        .i_col_ctrl (col_ctrl),
        .i_col_shift(col_shift),
        .i_col_timed(col_timed),
        .i_send_rf  (local_fault_tx),
        .i_send_idle(remote_fault_tx),
        .o_txd      (o_xgmii_txd),
        .o_txc      (o_xgmii_txc),
        .o_end      (end_tx),
        .o_end_good (end_good_tx),
        .o_end_timed(end_timed_tx)
    );

    assign o_gmii_txd   = '0;
    assign o_gmii_tx_en = 1'b0;
    assign o_gmii_tx_er = 1'b0;
  end

  // ==========================================================================
  // Sent and lost frames
  // ==========================================================================

  logic lost_eof;

  // A good last word that meets the link going down is lost here
  assign lost_eof = !o_link_up && ((i_tx_valid && i_tx_word.eof && !i_tx_word.err)
                                || (i_ttx_valid && i_ttx_word.eof && !i_ttx_word.err));

  nk_mac_tx_count u_tx_count (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tx_clk      (i_tx_clk),
      .i_tx_rst_n    (i_tx_rst_n),
      .i_core_alive  (core_alive_tx),
      .i_end         (end_tx),
      .i_end_good    (end_good_tx),
      .i_end_timed   (end_timed_tx),
      .i_untimed_take(untimed_take),
      .i_timed_take  (timed_take),
      .i_untimed_word(i_tx_word),
      .i_timed_word  (i_ttx_word),
      .i_lost_eof    (lost_eof),
      .i_link        (link_core && rx_alive_core && tx_alive_core),
      .o_link_up     (o_link_up),
      .o_untimed_room(untimed_room),
      .o_timed_room  (timed_room),
      .o_sent        (tx_sent),
      .o_drain       (tx_drain),
      .o_tx_len_ev   (o_tx_len_ev)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rx_handshake_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rx_valid && !i_rx_ready |=> o_rx_valid);

  a_rx_sof_has_meta_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rx_valid && o_rx_word.sof |-> !o_rx_word.err || o_rx_word.eof);

  a_refusal_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(refused_hold_r && refused_core));

  a_link_down_accepts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_link_up |-> o_tx_ready && o_ttx_ready);

  // A port reset takes the link down no later than it closes the crossings
  a_tx_ready_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_link_up && untimed_room && (32'(untimed_wr_count) < (1 << TX_FIFO_AW))
                   |-> o_tx_ready)
  else $error("nk_mac: transmit ready low with the link up and room in the crossing");

  a_ttx_ready_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_link_up && timed_room && (32'(timed_wr_count) < (1 << TX_FIFO_AW))
                   |-> o_ttx_ready)
  else $error("nk_mac: timed transmit ready low with the link up and room in the crossing");
`endif

endmodule
