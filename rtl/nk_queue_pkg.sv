// ============================================================================
// nk_queue_pkg.sv : types between the queues and the egress
// ============================================================================

package nk_queue_pkg;

  import nk_pkg::*;

  // Frame count of one queue, at most one frame per cell
  localparam int QCOUNT_W = CELL_IDX_W + 1;

  // Network-port TT queue count, bounded by the 4-bit VL limit
  localparam int TT_LIMIT_W = 4;

  // Openings of the TT queues told apart by a queue entry
  localparam int TT_EPOCH_W = 2;

  typedef struct packed {
    logic [CELL_IDX_W-1:0] head;
    logic [LEN_W-1:0]      len;
  } nk_qhead_t;

  // ==========================================================================
  // TT queue table requests
  // ==========================================================================

  typedef enum logic {
    TT_PEEK = 1'b0,
    TT_POP  = 1'b1
  } nk_tt_op_e;

  // A pop names the head it removes, learnt from an earlier peek
  typedef struct packed {
    nk_tt_op_e             op;
    logic [VL_W-1:0]       vl;
    logic [CELL_IDX_W-1:0] head;
  } nk_tt_req_t;

  // Queue state after the request. The first old frames of the queue were
  // committed before the port's TT queues last opened.
  typedef struct packed {
    nk_tt_op_e           op;
    logic [VL_W-1:0]     vl;
    logic [QCOUNT_W-1:0] count;
    logic [QCOUNT_W-1:0] old;
    nk_qhead_t           head;
  } nk_tt_rsp_t;

  // ==========================================================================
  // Refused enqueues
  // ==========================================================================

  typedef struct packed {
    logic [CELL_IDX_W-1:0] head;
    logic [VL_W-1:0]       vl;
  } nk_refuse_t;

endpackage
