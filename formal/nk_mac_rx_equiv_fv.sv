// ============================================================================
// nk_mac_rx_equiv_fv.sv : XGMII receive front end against a mutant copy
// ============================================================================

module nk_mac_rx_equiv_fv
  import nk_pkg::*;
  import nk_mac_pkg::*;
#(
    parameter int FIFO_AW = RX_FIFO_AW
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_core_alive,
    input logic [     63:0] i_rxd,
    input logic [      7:0] i_rxc,
    input logic             i_wr_ready,
    input logic [FIFO_AW:0] i_wr_count
);

  // The packer is reset with the front end and also while the core is in
  // reset, as in nk_mac
  logic pack_rst_n;

  assign pack_rst_n = i_rst_n && i_core_alive;

  // ==========================================================================
  // Product
  // ==========================================================================

  logic      gold_chunk_valid;
  nk_chunk_t gold_chunk;
  logic      gold_sfd;
  logic      gold_sfd_lane4;
  logic      gold_link_fault;
  logic      gold_local_fault;
  logic      gold_remote_fault;
  logic      gold_local_start;
  logic      gold_remote_start;
  logic      gold_sfd_lane0_out;
  logic      gold_sfd_lane4_out;
  logic      gold_refused;
  logic      gold_wr_valid;
  nk_word_t  gold_wr_word;

  nk_mac_rx_xgmii u_gold_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rxd         (i_rxd),
      .i_rxc         (i_rxc),
      .o_chunk_valid (gold_chunk_valid),
      .o_chunk       (gold_chunk),
      .o_sfd         (gold_sfd),
      .o_sfd_lane4   (gold_sfd_lane4),
      .o_link_fault  (gold_link_fault),
      .o_local_fault (gold_local_fault),
      .o_remote_fault(gold_remote_fault),
      .o_local_start (gold_local_start),
      .o_remote_start(gold_remote_start)
  );

  nk_mac_rx_pack #(
      .FIFO_AW(FIFO_AW)
  ) u_gold_pack (
      .i_clk        (i_clk),
      .i_rst_n      (pack_rst_n),
      .i_chunk_valid(gold_chunk_valid),
      .i_chunk      (gold_chunk),
      .i_sfd        (gold_sfd),
      .i_sfd_lane4  (gold_sfd_lane4),
      .o_sfd_lane0  (gold_sfd_lane0_out),
      .o_sfd_lane4  (gold_sfd_lane4_out),
      .o_refused    (gold_refused),
      .o_wr_valid   (gold_wr_valid),
      .o_wr_word    (gold_wr_word),
      .i_wr_ready   (i_wr_ready),
      .i_wr_count   (i_wr_count)
  );

  // ==========================================================================
  // Mutant
  // ==========================================================================

  logic      mutant_chunk_valid;
  nk_chunk_t mutant_chunk;
  logic      mutant_sfd;
  logic      mutant_sfd_lane4;
  logic      mutant_link_fault;
  logic      mutant_local_fault;
  logic      mutant_remote_fault;
  logic      mutant_local_start;
  logic      mutant_remote_start;
  logic      mutant_sfd_lane0_out;
  logic      mutant_sfd_lane4_out;
  logic      mutant_refused;
  logic      mutant_wr_valid;
  nk_word_t  mutant_wr_word;

  nk_mac_rx_xgmii_mutant u_mutant_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rxd         (i_rxd),
      .i_rxc         (i_rxc),
      .o_chunk_valid (mutant_chunk_valid),
      .o_chunk       (mutant_chunk),
      .o_sfd         (mutant_sfd),
      .o_sfd_lane4   (mutant_sfd_lane4),
      .o_link_fault  (mutant_link_fault),
      .o_local_fault (mutant_local_fault),
      .o_remote_fault(mutant_remote_fault),
      .o_local_start (mutant_local_start),
      .o_remote_start(mutant_remote_start)
  );

  nk_mac_rx_pack #(
      .FIFO_AW(FIFO_AW)
  ) u_mutant_pack (
      .i_clk        (i_clk),
      .i_rst_n      (pack_rst_n),
      .i_chunk_valid(mutant_chunk_valid),
      .i_chunk      (mutant_chunk),
      .i_sfd        (mutant_sfd),
      .i_sfd_lane4  (mutant_sfd_lane4),
      .o_sfd_lane0  (mutant_sfd_lane0_out),
      .o_sfd_lane4  (mutant_sfd_lane4_out),
      .o_refused    (mutant_refused),
      .o_wr_valid   (mutant_wr_valid),
      .o_wr_word    (mutant_wr_word),
      .i_wr_ready   (i_wr_ready),
      .i_wr_count   (i_wr_count)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic start_r;

  initial start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  // Reset in the first step. Registers without a reset start from the same
  // unknown value in both copies, as they would in one chip.
  always_comb begin
    if (start_r) begin
      assume (!i_rst_n);
      assume (u_gold_front.o_chunk == u_mutant_front.o_chunk);
      assume (u_gold_pack.hold_data_r == u_mutant_pack.hold_data_r);
      assume (u_gold_pack.hold_nbytes_r == u_mutant_pack.hold_nbytes_r);
      assume (u_gold_pack.strip_data_r == u_mutant_pack.strip_data_r);
      assume (u_gold_pack.strip_nbytes_r == u_mutant_pack.strip_nbytes_r);
      assume (u_gold_pack.strip_last_r == u_mutant_pack.strip_last_r);
      assume (u_gold_pack.word_r == u_mutant_pack.word_r);
      assume (u_gold_pack.wr_word_r == u_mutant_pack.wr_word_r);
    end
  end

  // ==========================================================================
  // Outputs of the receive domain
  // ==========================================================================

  always_comb begin
    if (!start_r) begin
      a_sfd_lane0 : assert (gold_sfd_lane0_out == mutant_sfd_lane0_out);
      a_sfd_lane4 : assert (gold_sfd_lane4_out == mutant_sfd_lane4_out);
      a_refused : assert (gold_refused == mutant_refused);
      a_wr_valid : assert (gold_wr_valid == mutant_wr_valid);
      a_wr_word : assert (gold_wr_word == mutant_wr_word);
      a_link_fault : assert (gold_link_fault == mutant_link_fault);
      a_local_fault : assert (gold_local_fault == mutant_local_fault);
      a_remote_fault : assert (gold_remote_fault == mutant_remote_fault);
      a_local_start : assert (gold_local_start == mutant_local_start);
      a_remote_start : assert (gold_remote_start == mutant_remote_start);
    end
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

  // Every register agrees, except the lane view, which agrees inside a frame,
  // and the chunk, which agrees while it is valid
  always_comb begin
    if (!start_r) begin
      a_front_inputs :
      assert ((u_gold_front.rxd_r == u_mutant_front.rxd_r)
              && (u_gold_front.rxc_r == u_mutant_front.rxc_r)
              && (u_gold_front.rxd_prev_r == u_mutant_front.rxd_prev_r)
              && (u_gold_front.rxc_prev_r == u_mutant_front.rxc_prev_r));
      a_front_frame :
      assert ((u_gold_front.in_frame_r == u_mutant_front.in_frame_r)
              && (u_gold_front.first_r == u_mutant_front.first_r)
              && (gold_chunk_valid == mutant_chunk_valid) && (gold_sfd == mutant_sfd)
              && (gold_sfd_lane4 == mutant_sfd_lane4));
      a_front_faults :
      assert ((u_gold_front.track_remote_r == u_mutant_front.track_remote_r)
              && (u_gold_front.run_count_r == u_mutant_front.run_count_r)
              && (u_gold_front.quiet_r == u_mutant_front.quiet_r));
      if (u_gold_front.in_frame_r) begin
        a_front_shift : assert (u_gold_front.shift_r == u_mutant_front.shift_r);
      end
      if (gold_chunk_valid) begin
        a_front_chunk : assert (gold_chunk == mutant_chunk);
      end
      a_pack_control :
      assert ((u_gold_pack.accept_r == u_mutant_pack.accept_r)
              && (u_gold_pack.crc_r == u_mutant_pack.crc_r)
              && (u_gold_pack.raw_len_r == u_mutant_pack.raw_len_r)
              && (u_gold_pack.code_err_r == u_mutant_pack.code_err_r)
              && (u_gold_pack.fcs_bad_r == u_mutant_pack.fcs_bad_r)
              && (u_gold_pack.len_bad_r == u_mutant_pack.len_bad_r)
              && (u_gold_pack.code_bad_r == u_mutant_pack.code_bad_r)
              && (u_gold_pack.hold_valid_r == u_mutant_pack.hold_valid_r)
              && (u_gold_pack.hold_tail_r == u_mutant_pack.hold_tail_r)
              && (u_gold_pack.strip_valid_r == u_mutant_pack.strip_valid_r)
              && (u_gold_pack.slot_r == u_mutant_pack.slot_r)
              && (u_gold_pack.stored_r == u_mutant_pack.stored_r)
              && (u_gold_pack.trunc_r == u_mutant_pack.trunc_r)
              && (u_gold_pack.ovf_r == u_mutant_pack.ovf_r)
              && (u_gold_pack.first_word_r == u_mutant_pack.first_word_r)
              && (u_gold_pack.sof_written_r == u_mutant_pack.sof_written_r)
              && (u_gold_pack.pending_eof_r == u_mutant_pack.pending_eof_r)
              && (u_gold_pack.wr_valid_r == u_mutant_pack.wr_valid_r));
      a_pack_data :
      assert ((u_gold_pack.hold_data_r == u_mutant_pack.hold_data_r)
              && (u_gold_pack.hold_nbytes_r == u_mutant_pack.hold_nbytes_r)
              && (u_gold_pack.strip_data_r == u_mutant_pack.strip_data_r)
              && (u_gold_pack.strip_nbytes_r == u_mutant_pack.strip_nbytes_r)
              && (u_gold_pack.strip_last_r == u_mutant_pack.strip_last_r)
              && (u_gold_pack.word_r == u_mutant_pack.word_r)
              && (u_gold_pack.wr_word_r == u_mutant_pack.wr_word_r));
    end
  end

endmodule
