// ============================================================================
// nk_tt_no_dest.sv : TT frames refused by every queue
// ============================================================================

module nk_tt_no_dest
  import nk_pkg::*;
  import nk_queue_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the mask, head and ingress port are kept
    input logic    i_enq_valid,
    input nk_enq_t i_enq,
    // verilator lint_on UNUSEDSIGNAL

    // Refusals of every queue, in step with each other
    input logic       [NUM_PORTS-1:0] i_refuse_valid,
    // verilator lint_off UNUSEDSIGNAL
    input nk_refuse_t [NUM_PORTS-1:0] i_refuse,
    // verilator lint_on UNUSEDSIGNAL

    // NO_DEST events of the other sources, which a merged count must not meet
    input  logic [NUM_PORTS-1:0] i_other,
    output logic [NUM_PORTS-1:0] o_no_dest
);

  // Enqueue to refusal in nk_queue: capture, read issue, table read, verdict
  localparam int REFUSE_LATENCY = 4;

  typedef struct packed {
    logic [NUM_PORTS-1:0]  mask;
    logic [CELL_IDX_W-1:0] head;
    logic [PORT_W-1:0]     in_port;
  } enq_info_t;

  // ==========================================================================
  // Enqueues delayed to their refusals
  // ==========================================================================

  logic      [REFUSE_LATENCY-1:0] valid_r;
  enq_info_t [REFUSE_LATENCY-1:0] info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[REFUSE_LATENCY-2:0], i_enq_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    info_r <= {
      info_r[REFUSE_LATENCY-2:0],
      enq_info_t'{mask: i_enq.mask, head: i_enq.head, in_port: i_enq.in_port}
    };
  end

  // ==========================================================================
  // Count at the ingress port
  // ==========================================================================

  // A frame that every port of its mask refused was freed by those releases
  // alone. Its event waits while another source counts NO_DEST at that port.
  logic                 all_refused;
  logic [NUM_PORTS-1:0] pend_r;
  logic [NUM_PORTS-1:0] arrive;

  assign all_refused = valid_r[REFUSE_LATENCY-1] && (info_r[REFUSE_LATENCY-1].mask != '0)
                    && (i_refuse_valid == info_r[REFUSE_LATENCY-1].mask);
  assign arrive = all_refused ? (NUM_PORTS'(1) << info_r[REFUSE_LATENCY-1].in_port) : '0;
  assign o_no_dest = pend_r & ~i_other;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= (pend_r & i_other) | arrive;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    a_refuse_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_refuse_valid[p] |-> valid_r[REFUSE_LATENCY-1] && info_r[REFUSE_LATENCY-1].mask[p]
                            && (i_refuse[p].head == info_r[REFUSE_LATENCY-1].head))
    else $error("nk_tt_no_dest: refusal at port %0d does not match its enqueue", p);
  end

  a_no_pend_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (arrive & pend_r & i_other) == '0)
  else $error("nk_tt_no_dest: second NO_DEST event while one waits");
`endif

endmodule
