// ============================================================================
// nk_egress.sv : per-port frame choice, fetch, release and drain
// ============================================================================

module nk_egress
  import nk_pkg::*;
  import nk_queue_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter bit GMII    = 1'b0,
    parameter int NUM_VLS = DEFAULT_NUM_VLS
) (
    input logic     i_clk,
    input logic     i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only this port's BE settings are read, and the time's fraction is not
    input nk_cfg_t  i_cfg,
    input nk_time_t i_now,
    // verilator lint_on UNUSEDSIGNAL
    input logic     i_link_up,
    input logic     i_tt_active,

    input  logic       [NUM_REG_QUEUES-1:0] i_rq_nonempty,
    input  logic       [NUM_REG_QUEUES-1:0] i_rq_ready,
    input  nk_qhead_t  [NUM_REG_QUEUES-1:0] i_rq_head,
    output logic                            o_deq_valid,
    output logic       [   REG_QUEUE_W-1:0] o_deq_qid,
    output logic                            o_tt_req_valid,
    output nk_tt_req_t                      o_tt_req,
    input  logic                            i_tt_req_ready,
    input  logic                            i_tt_rsp_valid,
    input  nk_tt_rsp_t                      i_tt_rsp,
    input  logic                            i_tt_nonempty,
    input  logic                            i_refuse_valid,
    input  nk_refuse_t                      i_refuse,

    output logic        o_rd_req_valid,
    output nk_rd_req_t  o_rd_req,
    input  logic        i_rd_req_ready,
    input  logic        i_rd_rsp_valid,
    input  nk_rd_rsp_t  i_rd_rsp,
    output logic        o_rel_valid,
    output nk_release_t o_rel,
    input  logic        i_rel_ready,

    output logic     o_tx_valid,
    output nk_word_t o_tx_word,
    input  logic     i_tx_ready,
    output logic     o_ttx_valid,
    output nk_word_t o_ttx_word,
    // verilator lint_off UNUSEDSIGNAL
    // The timed stream carries nothing until TT dispatch is built
    input  logic     i_ttx_ready,
    // verilator lint_on UNUSEDSIGNAL
    output logic     o_ttx_launch,

    output nk_cnt_ev_t o_cnt_ev,
    output nk_len_ev_t o_tx_len_ev,
    output logic       o_fault_valid,
    output nk_fault_t  o_fault
);

  localparam bit IS_HOST = (PORT_ID == HOST_PORT);
  localparam int TT_QUEUES = IS_HOST ? 1 : NUM_VLS;
  localparam int REFUSE_DEPTH = 16;
  localparam int WIRE_OVERHEAD = 24;
  localparam int CHOICE_DELAY_NS = 100;
  localparam int DRAIN_PEND_W = 3;

  logic link_up_r;
  logic abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= 1'b0;
    end else begin
      link_up_r <= i_link_up;
    end
  end

  // ==========================================================================
  // Frame choice
  // ==========================================================================

  logic      pick_valid;
  nk_qhead_t pick;
  logic      pick_drain;
  logic      pick_ready;
  logic      fetch_pick_ready;
  logic      rel_take_pick;
  logic      fetch_pick_valid;
  nk_qhead_t fetch_pick;
  logic      tt_fetch_take;
  logic      tt_out_valid_r;
  logic      tt_out_send_r;
  nk_qhead_t tt_out_r;
  logic      tt_out_send;
  logic      tt_out_drain;

  nk_egress_select u_select (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_drain      (!link_up_r),
      .i_be_strict  (i_cfg.port[PORT_ID].be_strict),
      .i_be_quantum (i_cfg.port[PORT_ID].be_quantum),
      .i_rq_nonempty(i_rq_nonempty),
      .i_rq_ready   (i_rq_ready),
      .i_rq_head    (i_rq_head),
      .o_deq_valid  (o_deq_valid),
      .o_deq_qid    (o_deq_qid),
      .o_pick_valid (pick_valid),
      .o_pick       (pick),
      .o_pick_drain (pick_drain),
      .i_pick_ready (pick_ready)
  );

  // A host TT frame goes ahead of the selected frame
  assign fetch_pick_valid = tt_out_send || (pick_valid && !pick_drain);
  assign fetch_pick       = tt_out_send ? tt_out_r : pick;
  assign tt_fetch_take    = tt_out_send && fetch_pick_ready;
  assign pick_ready       = pick_drain ? rel_take_pick : (fetch_pick_ready && !tt_out_send);

  // ==========================================================================
  // Fetch and transmit
  // ==========================================================================

  logic                  fetch_rel_valid;
  logic [CELL_IDX_W-1:0] fetch_rel_head;
  logic                  fetch_rel_drain;
  logic                  rel_take_fetch;
  logic                  sent;
  logic [     LEN_W-1:0] sent_len;
  logic                  ecc_abort;
  logic                  abort_eof;

  nk_egress_fetch u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_up     (i_link_up),
      .o_abort       (abort),
      .i_pick_valid  (fetch_pick_valid),
      .i_pick        (fetch_pick),
      .o_pick_ready  (fetch_pick_ready),
      .o_rd_req_valid(o_rd_req_valid),
      .o_rd_req      (o_rd_req),
      .i_rd_req_ready(i_rd_req_ready),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .i_rd_rsp      (i_rd_rsp),
      .o_rel_valid   (fetch_rel_valid),
      .o_rel_head    (fetch_rel_head),
      .o_rel_drain   (fetch_rel_drain),
      .i_rel_ready   (rel_take_fetch),
      .o_tx_valid    (o_tx_valid),
      .o_tx_word     (o_tx_word),
      .i_tx_ready    (i_tx_ready),
      .o_sent        (sent),
      .o_sent_len    (sent_len),
      .o_ecc_abort   (ecc_abort),
      .o_abort_eof   (abort_eof)
  );

  // TT frames will leave on the timed stream once dispatch from the schedules
  // is built. Until then the stream stays idle.
  assign o_ttx_valid  = 1'b0;
  assign o_ttx_word   = '0;
  assign o_ttx_launch = 1'b0;

  // ==========================================================================
  // Wire-free instant
  // ==========================================================================

  // Kept in the low 32 bits of local time and compared modulo 2^32, which
  // covers every schedule cycle. It feeds the guard band of the TT windows.
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] wire_free_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0] now_plus_r;
  logic        wire_a_valid_r;
  logic [31:0] wire_a_ns_r;
  logic        wire_b_valid_r;
  logic [31:0] wire_b_ns_r;
  logic [31:0] wire_base_r;
  logic [15:0] wire_bytes;
  logic        wire_start;

  assign wire_start = fetch_pick_valid && fetch_pick_ready && link_up_r && !abort;
  assign wire_bytes = 16'(fetch_pick.len) + 16'(WIRE_OVERHEAD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wire_a_valid_r <= 1'b0;
      wire_b_valid_r <= 1'b0;
      wire_free_r    <= '0;
    end else begin
      wire_a_valid_r <= wire_start;
      wire_b_valid_r <= wire_a_valid_r;
      if (wire_b_valid_r) begin
        wire_free_r <= wire_base_r + wire_b_ns_r;
      end
    end
  end

  // 0.8 ns per byte at 10 Gb/s is rounded up so the instant is never early
  always_ff @(posedge i_clk) begin
    now_plus_r <= i_now.ns[31:0] + 32'(CHOICE_DELAY_NS);
    wire_a_ns_r <= GMII ? (32'(wire_bytes) << 3) : ((32'(wire_bytes) * 32'd52429 + 32'hFFFF) >> 16);
    wire_b_ns_r <= wire_a_ns_r;
    wire_base_r <= ($signed(wire_free_r - now_plus_r) > 0) ? wire_free_r : now_plus_r;
  end

  // ==========================================================================
  // TT queues
  // ==========================================================================

  // The host port has no schedule, so its single TT queue is served first
  // while its link is up. Network ports drain their TT queues while dispatch
  // is inactive.

  typedef enum logic [2:0] {
    TD_IDLE,
    TD_PEEK,
    TD_PEEK_WAIT,
    TD_POP,
    TD_POP_WAIT
  } td_state_e;

  localparam int TT_INDEX_W = (TT_QUEUES > 1) ? $clog2(TT_QUEUES) : 1;

  td_state_e                  td_state_r;
  logic      [TT_INDEX_W-1:0] td_index_r;
  logic      [CELL_IDX_W-1:0] td_head_r;
  logic      [     LEN_W-1:0] td_len_r;
  logic                       tt_take;
  logic                       tt_sweep;
  logic                       rel_take_tt;
  logic                       drain_tt;
  logic      [TT_INDEX_W-1:0] td_index_next;

  assign drain_tt      = !link_up_r || !i_tt_active;
  assign tt_sweep      = i_tt_nonempty && (IS_HOST || drain_tt);
  assign tt_take       = rel_take_tt || tt_fetch_take;
  assign tt_out_send   = tt_out_valid_r && tt_out_send_r;
  assign tt_out_drain  = tt_out_valid_r && !tt_out_send_r;
  assign td_index_next = (td_index_r == TT_INDEX_W'(TT_QUEUES - 1)) ? '0 : td_index_r + 1'b1;

  always_comb begin
    o_tt_req_valid = 1'b0;
    o_tt_req       = '{op: TT_PEEK, vl: VL_W'(td_index_r), head: td_head_r};
    if (td_state_r == TD_PEEK) begin
      o_tt_req_valid = 1'b1;
    end else if (td_state_r == TD_POP) begin
      o_tt_req_valid = !tt_out_valid_r;
      o_tt_req.op    = TT_POP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_state_r     <= TD_IDLE;
      td_index_r     <= '0;
      tt_out_valid_r <= 1'b0;
    end else begin
      if (tt_take) begin
        tt_out_valid_r <= 1'b0;
      end
      case (td_state_r)
        TD_IDLE: begin
          if (tt_sweep) begin
            td_state_r <= TD_PEEK;
          end
        end
        TD_PEEK: begin
          if (i_tt_req_ready) begin
            td_state_r <= TD_PEEK_WAIT;
          end
        end
        TD_PEEK_WAIT: begin
          if (i_tt_rsp_valid) begin
            if (i_tt_rsp.count == '0) begin
              td_index_r <= td_index_next;
              td_state_r <= tt_sweep ? TD_PEEK : TD_IDLE;
            end else begin
              td_state_r <= TD_POP;
            end
          end
        end
        TD_POP: begin
          if (o_tt_req_valid && i_tt_req_ready) begin
            td_state_r <= TD_POP_WAIT;
          end
        end
        TD_POP_WAIT: begin
          if (i_tt_rsp_valid) begin
            tt_out_valid_r <= 1'b1;
            if (i_tt_rsp.count == '0) begin
              td_index_r <= td_index_next;
              td_state_r <= TD_IDLE;
            end else begin
              td_state_r <= TD_POP;
            end
          end
        end
        default: begin
          td_state_r <= TD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tt_rsp_valid) begin
      td_head_r <= i_tt_rsp.head.head;
      td_len_r  <= i_tt_rsp.head.len;
    end
    if ((td_state_r == TD_POP) && o_tt_req_valid && i_tt_req_ready) begin
      tt_out_r      <= '{head: td_head_r, len: td_len_r};
      tt_out_send_r <= IS_HOST && link_up_r;
    end
  end

  // ==========================================================================
  // Release merge
  // ==========================================================================

  logic                  refuse_valid;
  logic [CELL_IDX_W-1:0] refuse_head;
  logic                  refuse_room;
  logic                  rel_take_refuse;
  logic                  rel_load;
  logic                  rel_drain;

  nk_fifo #(
      .WIDTH(CELL_IDX_W),
      .DEPTH(REFUSE_DEPTH)
  ) u_refuse_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_refuse_valid),
      .i_wr_data (i_refuse.head),
      .o_wr_ready(refuse_room),
      .o_rd_valid(refuse_valid),
      .o_rd_data (refuse_head),
      .i_rd_ready(rel_take_refuse),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Refusals cannot wait, so they go first
  assign rel_load = !o_rel_valid || i_rel_ready;
  assign rel_take_refuse = rel_load && refuse_valid;
  assign rel_take_fetch = rel_load && !refuse_valid && fetch_rel_valid;
  assign rel_take_tt = rel_load && !refuse_valid && !fetch_rel_valid && tt_out_drain;
  assign rel_take_pick   = rel_load && !refuse_valid && !fetch_rel_valid && !tt_out_drain
                         && pick_valid && pick_drain;
  assign rel_drain = (rel_take_fetch && fetch_rel_drain) || rel_take_tt || rel_take_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rel_valid <= 1'b0;
    end else if (rel_load) begin
      o_rel_valid <= refuse_valid || fetch_rel_valid || tt_out_drain || (pick_valid && pick_drain);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rel_load) begin
      if (refuse_valid) begin
        o_rel.head <= refuse_head;
      end else if (fetch_rel_valid) begin
        o_rel.head <= fetch_rel_head;
      end else if (tt_out_drain) begin
        o_rel.head <= tt_out_r.head;
      end else begin
        o_rel.head <= pick.head;
      end
    end
  end

  // ==========================================================================
  // Counters and faults
  // ==========================================================================

  logic [DRAIN_PEND_W-1:0] drain_pend_r;
  logic [       LEN_W-1:0] sent_len_r;

  // A drained release and an aborted frame end can meet in one cycle, so
  // drain events are queued and counted one per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_pend_r <= '0;
    end else begin
      drain_pend_r <= drain_pend_r + DRAIN_PEND_W'(rel_drain) + DRAIN_PEND_W'(abort_eof)
                    - DRAIN_PEND_W'(drain_pend_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fault_valid <= 1'b0;
      o_cnt_ev      <= '0;
    end else begin
      o_fault_valid               <= i_refuse_valid;
      o_cnt_ev                    <= '0;
      o_cnt_ev[CNT_DROP_TT_LIMIT] <= i_refuse_valid;
      o_cnt_ev[CNT_TX_FRAMES]     <= sent;
      o_cnt_ev[CNT_TX_ECC_ABORT]  <= ecc_abort;
      o_cnt_ev[CNT_DROP_DRAIN]    <= (drain_pend_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    o_fault <= '{code: FAULT_TT_LIMIT, port: PORT_W'(PORT_ID), vl: i_refuse.vl};
  end

  always_ff @(posedge i_clk) begin
    sent_len_r <= sent_len;
  end

  assign o_tx_len_ev.valid = o_cnt_ev[CNT_TX_FRAMES];
  assign o_tx_len_ev.len   = sent_len_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_refuse_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_refuse_valid || refuse_room)
  else $error("nk_egress: refusal FIFO overflow, a reference would leak");

  a_rel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ))
  else $error("nk_egress: release withdrawn");

  a_tt_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tt_req_valid && !i_tt_req_ready |=> o_tt_req_valid && $stable(
      o_tt_req
  ))
  else $error("nk_egress: TT request withdrawn");

  a_tt_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_tt_rsp_valid || (td_state_r == TD_PEEK_WAIT)
                   || (td_state_r == TD_POP_WAIT))
  else $error("nk_egress: TT response with no request");

  a_tt_rsp_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_tt_rsp_valid || ((i_tt_rsp.op == TT_POP) == (td_state_r == TD_POP_WAIT))
                   && (TT_INDEX_W'(i_tt_rsp.vl) == td_index_r))
  else $error("nk_egress: TT response does not match the request");

  a_drain_pend_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_pend_r != '1)
  else $error("nk_egress: drain count backlog overflow");

  a_deq_one_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(o_deq_valid && o_tt_req_valid && i_tt_req_ready))
  else $error("nk_egress: register and TT dequeue in one cycle");
`endif

endmodule
