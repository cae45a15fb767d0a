// ============================================================================
// nk_egress_sweep.sv : TT queue drain and host TT service
// ============================================================================

module nk_egress_sweep
  import nk_pkg::*;
  import nk_queue_pkg::*;
#(
    parameter bit IS_HOST   = 1'b0,
    parameter int TT_QUEUES = DEFAULT_NUM_VLS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_open,
    input  logic i_settled,
    output logic o_full,
    input  logic i_tt_nonempty,
    input  logic i_busy,
    input  logic i_ring_ok,

    // TT queue table
    output logic       o_req_valid,
    output nk_tt_req_t o_req,
    input  logic       i_req_ready,
    input  logic       i_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  nk_tt_rsp_t i_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic       o_idle,

    // Frame taken from a TT queue, to send or to release
    output logic      o_out_valid,
    output nk_qhead_t o_out,
    output logic      o_out_send,
    output logic      o_out_ring,
    input  logic      i_out_take
);

  // The host port has no schedule, so its single TT queue is served first
  // while its link is up. Network ports drain their TT queues while they are
  // closed, and after each opening they walk every queue once more to drain
  // the frames committed before it.
  typedef enum logic [2:0] {
    TD_IDLE,
    TD_SCAN,
    TD_SETTLE,
    TD_POP,
    TD_POP_WAIT
  } td_state_e;

  localparam int TT_INDEX_W = (TT_QUEUES > 1) ? $clog2(TT_QUEUES) : 1;

  // Peeks are issued one a cycle and answered in order, so up to this many
  // are in flight. Answers that arrive after a hit or a stop are dropped.
  localparam int PEND_MAX = 6;
  localparam int PEND_W = 3;

  typedef logic [TT_INDEX_W-1:0] index_t;

  function automatic index_t next_index(index_t index);
    return (index == index_t'(TT_QUEUES - 1)) ? '0 : index + 1'b1;
  endfunction

  td_state_e                  td_state_r;
  td_state_e                  td_state_nxt;
  index_t                     td_index_r;
  index_t                     peek_index_r;
  index_t                     expect_index_r;
  index_t                     resume_r;
  logic                       peek_valid_r;
  logic      [    PEND_W-1:0] pend_r;
  logic      [    PEND_W-1:0] pend_nxt;
  logic      [CELL_IDX_W-1:0] td_head_r;
  logic      [     LEN_W-1:0] td_len_r;
  logic                       hit_r;
  logic                       sweep;
  logic                       drain;
  logic                       rsp_valid;
  logic                       rsp_peek;
  logic                       rsp_pop;
  logic                       take_all;
  logic                       more;
  logic                       head_old_r;
  logic                       done_event;
  logic                       open_r;
  logic                       changed;
  logic      [           2:0] quiet_r;
  logic                       quiet;
  logic      [  TT_INDEX_W:0] walk_r;
  logic                       walked;
  logic                       pass_r;
  logic      [           1:0] opens_r;
  logic                       peek_take;
  logic                       pop_take;
  logic                       hit;
  logic                       stop;
  logic                       settled;

  assign drain = !i_open;
  assign take_all = IS_HOST || !i_settled;
  assign sweep = i_tt_nonempty && (IS_HOST || drain || pass_r) && !i_busy;
  assign o_idle = (td_state_r == TD_IDLE);
  assign rsp_valid = i_rsp_valid && !o_idle;
  assign rsp_peek = rsp_valid && (i_rsp.op == TT_PEEK);
  assign rsp_pop = rsp_valid && (i_rsp.op == TT_POP);
  assign peek_take = peek_valid_r && i_req_ready;
  assign pop_take = (td_state_r == TD_POP) && o_req_valid && i_req_ready;
  assign hit = (td_state_r == TD_SCAN) && rsp_peek && ((take_all ? i_rsp.count : i_rsp.old) != '0);
  assign more = (take_all ? i_rsp.count : i_rsp.old) != '0;
  assign stop = (td_state_r == TD_SCAN) && !hit && !sweep;
  assign pend_nxt = pend_r + PEND_W'(peek_take) - PEND_W'(rsp_peek);
  assign settled = (pend_nxt == '0) && !(peek_valid_r && !i_req_ready);

  always_comb begin
    o_req_valid = peek_valid_r;
    o_req       = '{op: TT_PEEK, vl: VL_W'(peek_index_r), head: '0};
    if (td_state_r == TD_POP) begin
      o_req_valid = !o_out_valid;
      o_req       = '{op: TT_POP, vl: VL_W'(td_index_r), head: td_head_r};
    end
  end

  // ==========================================================================
  // Scan and pop
  // ==========================================================================

  always_comb begin
    td_state_nxt = td_state_r;
    case (td_state_r)
      TD_IDLE: begin
        if (sweep) begin
          td_state_nxt = TD_SCAN;
        end
      end
      TD_SCAN: begin
        if (hit || stop) begin
          td_state_nxt = TD_SETTLE;
        end
      end
      TD_SETTLE: begin
        if (settled) begin
          td_state_nxt = hit_r ? TD_POP : TD_IDLE;
        end
      end
      TD_POP: begin
        if (pop_take) begin
          td_state_nxt = TD_POP_WAIT;
        end
      end
      TD_POP_WAIT: begin
        if (rsp_pop) begin
          if (more && !i_busy) begin
            td_state_nxt = TD_POP;
          end else if (more) begin
            td_state_nxt = TD_IDLE;
          end else begin
            td_state_nxt = sweep ? TD_SCAN : TD_IDLE;
          end
        end
      end
      default: begin
        td_state_nxt = TD_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_state_r     <= TD_IDLE;
      peek_valid_r   <= 1'b0;
      pend_r         <= '0;
      peek_index_r   <= '0;
      expect_index_r <= '0;
      resume_r       <= '0;
      hit_r          <= 1'b0;
      o_out_valid    <= 1'b0;
    end else begin
      td_state_r <= td_state_nxt;
      pend_r     <= pend_nxt;

      // A peek not yet taken stays on the port
      if (!peek_valid_r || i_req_ready) begin
        peek_valid_r <= (td_state_nxt == TD_SCAN) && !hit && (pend_nxt < PEND_W'(PEND_MAX));
      end
      if (peek_take) begin
        peek_index_r <= next_index(peek_index_r);
      end
      if ((td_state_r == TD_SCAN) && rsp_peek) begin
        expect_index_r <= next_index(index_t'(i_rsp.vl));
      end

      // A hit or a stop sets where the next scan resumes
      if (hit) begin
        hit_r    <= 1'b1;
        resume_r <= next_index(index_t'(i_rsp.vl));
      end else if (stop) begin
        hit_r    <= 1'b0;
        resume_r <= rsp_peek ? next_index(index_t'(i_rsp.vl)) : expect_index_r;
      end
      if ((td_state_r == TD_SETTLE) && settled) begin
        peek_index_r   <= resume_r;
        expect_index_r <= resume_r;
      end

      // A queue left for the timed path is walked again
      if ((td_state_r == TD_POP_WAIT) && rsp_pop && more && i_busy) begin
        peek_index_r   <= td_index_r;
        expect_index_r <= td_index_r;
      end

      if (i_out_take) begin
        o_out_valid <= 1'b0;
      end
      if ((td_state_r == TD_POP_WAIT) && rsp_pop) begin
        o_out_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hit) begin
      td_index_r <= index_t'(i_rsp.vl);
    end
    if (hit || rsp_pop) begin
      td_head_r <= i_rsp.head.head;
      td_len_r  <= i_rsp.head.len;
    end
    if (!i_settled) begin
      head_old_r <= 1'b1;
    end else if (hit || rsp_pop) begin
      head_old_r <= (i_rsp.old != '0);
    end
    if (pop_take) begin
      o_out      <= '{head: td_head_r, len: td_len_r};
      o_out_send <= IS_HOST && !drain && !head_old_r && i_ring_ok;
      o_out_ring <= IS_HOST && !drain && !head_old_r && !i_ring_ok;
    end else if (drain) begin
      // A frame popped before the queues closed is drained
      o_out_send <= 1'b0;
      o_out_ring <= 1'b0;
    end
  end

  // ==========================================================================
  // Walk after a change
  // ==========================================================================

  // A walk counts the queues left clean in index order, from the eighth
  // cycle after the port opens or closes, when every enqueue committed
  // before the change has reached the table. An empty table ends it at once.
  // A walk completed while open ends the pass, and a walk completed either
  // way leaves every entry in the current opening.
  assign done_event = ((td_state_r == TD_SCAN) && rsp_peek && !hit)
                    || ((td_state_r == TD_POP_WAIT) && rsp_pop && !more);
  assign changed = (i_open != open_r);
  assign quiet = (quiet_r == 3'd7) && !changed;
  assign walked     = quiet && (!i_tt_nonempty
                                || ((walk_r + (TT_INDEX_W + 1)'(done_event))
                                    == (TT_INDEX_W + 1)'(TT_QUEUES)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= 1'b0;
      quiet_r <= '0;
      walk_r  <= '0;
      pass_r  <= 1'b0;
      opens_r <= '0;
    end else begin
      open_r <= i_open;
      if (changed) begin
        quiet_r <= '0;
      end else if (!quiet) begin
        quiet_r <= quiet_r + 1'b1;
      end

      if (!quiet || walked) begin
        walk_r <= '0;
      end else begin
        walk_r <= walk_r + (TT_INDEX_W + 1)'(done_event);
      end

      if (drain) begin
        pass_r <= 1'b1;
      end else if (walked) begin
        pass_r <= 1'b0;
      end

      if (i_open && !open_r) begin
        opens_r <= opens_r + 1'b1;
      end else if (walked) begin
        opens_r <= '0;
      end
    end
  end

  // An entry tells apart four openings. The queues are not opened a fourth
  // time since the last complete walk, because an entry that no walk reached
  // could then take frames of the first opening for fresh ones.
  assign o_full = (opens_r == 2'd3);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !rsp_valid || (rsp_peek && (pend_r != '0)) || (rsp_pop && (td_state_r == TD_POP_WAIT)))
  else $error("nk_egress_sweep: TT response with no request");

  a_rsp_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !((td_state_r == TD_SCAN) && rsp_peek) || (index_t'(i_rsp.vl) == expect_index_r))
  else $error("nk_egress_sweep: TT peek answered out of order");

  a_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r <= PEND_W'(PEND_MAX))
  else $error("nk_egress_sweep: too many peeks in flight");

  a_opens_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_open && !open_r && o_full))
  else $error("nk_egress_sweep: TT queues opened before a walk");

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ))
  else $error("nk_egress_sweep: TT request withdrawn");
`endif

endmodule
