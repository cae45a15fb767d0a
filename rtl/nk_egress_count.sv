// ============================================================================
// nk_egress_count.sv : egress counter events and fault records
// ============================================================================

module nk_egress_count
  import nk_pkg::*;
#(
    parameter int PORT_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic            i_rel_drain,
    input logic            i_rel_guard,
    input logic            i_rel_ring,
    input logic            i_rel_long,
    input logic            i_abort_eof,
    input logic            i_t_abort_eof,
    input logic            i_ecc_abort,
    input logic            i_t_ecc_abort,
    input logic            i_t_stale,
    input logic [VL_W-1:0] i_t_stale_vl,
    input logic            i_refuse_valid,
    input logic [VL_W-1:0] i_refuse_vl,

    output nk_cnt_ev_t o_cnt_ev,
    output logic       o_fault_valid,
    output nk_fault_t  o_fault
);

  localparam int DRAIN_PEND_W = 3;

  logic      [DRAIN_PEND_W-1:0] drain_pend_r;
  logic                         t_ecc_pend_r;
  logic                         t_emit;
  logic                         tt_fault_pend_r;
  nk_fault_t                    tt_fault_r;
  logic                         fault_push;
  nk_fault_t                    fault_in;
  logic                         fault_room;
  logic                         fault_valid;
  nk_fault_t                    fault_head;

  // A drained release and aborted frame ends can meet in one cycle, so
  // drain events are queued and counted one per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_pend_r <= '0;
    end else begin
      drain_pend_r <= drain_pend_r + DRAIN_PEND_W'(i_rel_drain) + DRAIN_PEND_W'(i_abort_eof)
                    + DRAIN_PEND_W'(i_t_abort_eof) - DRAIN_PEND_W'(drain_pend_r != '0);
    end
  end

  // A poisoned timed frame waits a cycle when it meets an untimed one. Sent
  // frames are counted by the MAC as they leave the pins.
  assign t_emit = t_ecc_pend_r && !i_ecc_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_ecc_pend_r <= 1'b0;
    end else if (i_t_ecc_abort) begin
      t_ecc_pend_r <= 1'b1;
    end else if (t_emit) begin
      t_ecc_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_ev <= '0;
    end else begin
      o_cnt_ev                     <= '0;
      o_cnt_ev[CNT_DROP_TT_LIMIT]  <= i_refuse_valid;
      o_cnt_ev[CNT_TX_ECC_ABORT]   <= i_ecc_abort || t_emit;
      o_cnt_ev[CNT_DROP_DRAIN]     <= (drain_pend_r != '0);
      o_cnt_ev[CNT_DROP_GUARD]     <= i_rel_guard;
      o_cnt_ev[CNT_DROP_HOST_RING] <= i_rel_ring;
      o_cnt_ev[CNT_DROP_TT_LATE]   <= i_rel_long || i_t_stale;
    end
  end

  // Refusals go straight in, a TT drop waits for a free cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tt_fault_pend_r <= 1'b0;
    end else if (i_rel_long || i_t_stale) begin
      tt_fault_pend_r <= 1'b1;
    end else if (!i_refuse_valid && fault_room) begin
      tt_fault_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_t_stale) begin
      tt_fault_r <= '{code: FAULT_TT_STALE, port: PORT_W'(PORT_ID), vl: i_t_stale_vl};
    end else if (i_rel_long) begin
      tt_fault_r <= '{code: FAULT_TT_LONG, port: PORT_W'(PORT_ID), vl: i_t_stale_vl};
    end
  end

  assign fault_push = i_refuse_valid || tt_fault_pend_r;
  assign fault_in = i_refuse_valid ?
      '{code: FAULT_TT_LIMIT, port: PORT_W'(PORT_ID), vl: i_refuse_vl}
      : tt_fault_r;

  nk_fifo #(
      .WIDTH($bits(nk_fault_t)),
      .DEPTH(4)
  ) u_fault_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(fault_push),
      .i_wr_data (fault_in),
      .o_wr_ready(fault_room),
      .o_rd_valid(fault_valid),
      .o_rd_data (fault_head),
      .i_rd_ready(1'b1),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fault_valid <= 1'b0;
    end else begin
      o_fault_valid <= fault_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_fault <= fault_head;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_fault_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_push || fault_room)
  else $error("nk_egress_count: fault FIFO overflow");

  a_drain_pend_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_pend_r != '1)
  else $error("nk_egress_count: drain count backlog overflow");
`endif

endmodule
