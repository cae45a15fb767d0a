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

    input logic i_link_up,
    input logic i_tt_active,
    input logic i_tt_nonempty,
    input logic i_busy,
    input logic i_ring_ok,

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
  logic                       sweep;
  logic                       drain;
  logic      [TT_INDEX_W-1:0] td_index_next;
  logic                       rsp_valid;

  assign drain         = !i_link_up || !i_tt_active;
  assign sweep         = i_tt_nonempty && (IS_HOST || drain) && !i_busy;
  assign td_index_next = (td_index_r == TT_INDEX_W'(TT_QUEUES - 1)) ? '0 : td_index_r + 1'b1;
  assign o_idle        = (td_state_r == TD_IDLE);
  assign rsp_valid     = i_rsp_valid && !o_idle;

  always_comb begin
    o_req_valid = 1'b0;
    o_req       = '{op: TT_PEEK, vl: VL_W'(td_index_r), head: td_head_r};
    if (td_state_r == TD_PEEK) begin
      o_req_valid = 1'b1;
    end else if (td_state_r == TD_POP) begin
      o_req_valid = !o_out_valid;
      o_req.op    = TT_POP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      td_state_r  <= TD_IDLE;
      td_index_r  <= '0;
      o_out_valid <= 1'b0;
    end else begin
      if (i_out_take) begin
        o_out_valid <= 1'b0;
      end
      case (td_state_r)
        TD_IDLE: begin
          if (sweep) begin
            td_state_r <= TD_PEEK;
          end
        end
        TD_PEEK: begin
          if (i_req_ready) begin
            td_state_r <= TD_PEEK_WAIT;
          end
        end
        TD_PEEK_WAIT: begin
          if (rsp_valid) begin
            if (i_rsp.count == '0) begin
              td_index_r <= td_index_next;
              td_state_r <= sweep ? TD_PEEK : TD_IDLE;
            end else begin
              td_state_r <= TD_POP;
            end
          end
        end
        TD_POP: begin
          if (o_req_valid && i_req_ready) begin
            td_state_r <= TD_POP_WAIT;
          end
        end
        TD_POP_WAIT: begin
          if (rsp_valid) begin
            o_out_valid <= 1'b1;
            if (i_rsp.count == '0) begin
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
    if (rsp_valid) begin
      td_head_r <= i_rsp.head.head;
      td_len_r  <= i_rsp.head.len;
    end
    if ((td_state_r == TD_POP) && o_req_valid && i_req_ready) begin
      o_out      <= '{head: td_head_r, len: td_len_r};
      o_out_send <= IS_HOST && i_link_up && i_ring_ok;
      o_out_ring <= IS_HOST && i_link_up && !i_ring_ok;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !rsp_valid || (td_state_r == TD_PEEK_WAIT) || (td_state_r == TD_POP_WAIT))
  else $error("nk_egress_sweep: TT response with no request");

  a_rsp_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !rsp_valid || ((i_rsp.op == TT_POP) == (td_state_r == TD_POP_WAIT))
                   && (TT_INDEX_W'(i_rsp.vl) == td_index_r))
  else $error("nk_egress_sweep: TT response does not match the request");

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ))
  else $error("nk_egress_sweep: TT request withdrawn");
`endif

endmodule
