// ============================================================================
// nk_classify_pkg.sv : ingress and lookup internal types
// ============================================================================

package nk_classify_pkg;

  import nk_pkg::*;

  // ==========================================================================
  // BE learning table
  // ==========================================================================

  localparam int BE_SET_MAX_W = 16;
  localparam int BE_WAY_W = 2;
  localparam int BE_AGE_W = 2;
  localparam int NUM_VIDS = 4096;

  typedef struct packed {
    logic                valid;
    logic                is_static;
    logic [BE_AGE_W-1:0] age;
    logic [PORT_W-1:0]   port;
    logic [VID_W-1:0]    vid;
    logic [47:0]         mac;
  } nk_be_entry_t;

  typedef nk_be_entry_t [BE_WAYS-1:0] nk_be_row_t;

  typedef enum logic [2:0] {
    BE_OP_READ   = 3'd0,
    BE_OP_INSERT = 3'd1,
    BE_OP_DELETE = 3'd2,
    BE_OP_LEARN  = 3'd3,
    BE_OP_AGE    = 3'd4
  } nk_be_op_e;

  // Key operations hash {vid, mac}, while reads and aging name the set
  typedef struct packed {
    nk_be_op_e               op;
    logic [47:0]             mac;
    logic [VID_W-1:0]        vid;
    logic [PORT_W-1:0]       port;
    logic [BE_SET_MAX_W-1:0] set;
    logic [BE_WAY_W-1:0]     way;
  } nk_be_op_t;

  // ==========================================================================
  // Lookup register block offsets
  // ==========================================================================

  localparam logic [7:0] LREG_BE_CMD = 8'h00;
  localparam logic [7:0] LREG_BE_MAC_LO = 8'h04;
  localparam logic [7:0] LREG_BE_MAC_HI = 8'h08;
  localparam logic [7:0] LREG_BE_PORT = 8'h0C;
  localparam logic [7:0] LREG_BE_STATUS = 8'h10;
  localparam logic [7:0] LREG_LEARN_FAIL = 8'h14;
  localparam logic [7:0] LREG_LEARN_CTRL = 8'h18;
  localparam logic [7:0] LREG_LEARN_LOST = 8'h1C;

  localparam logic [1:0] BE_CMD_INSERT = 2'd1;
  localparam logic [1:0] BE_CMD_DELETE = 2'd2;

  // ==========================================================================
  // Ingress verdicts and retirement
  // ==========================================================================

  // Verdict of one frame as held by its port until the words are streamed
  typedef struct packed {
    logic                 forward;
    nk_class_e            cls;
    logic [NUM_PORTS-1:0] mask;
    logic [QUEUE_W-1:0]   queue;
    logic [VL_W-1:0]      vl;
    logic [3:0]           tt_limit;
    logic                 police;
    logic [TIME_NS_W-1:0] police_next;
    logic                 learn;
    logic                 sync_rec;
  } nk_verdict_t;

  // Header fields of the frame between its request and its verdict
  typedef struct packed {
    logic [TIME_NS_W-1:0] arrival;
    logic [TIME_NS_W-1:0] ts_ns;
    logic [7:0]           sync_type;
    logic [7:0]           sync_master;
    logic                 sync_format;
  } nk_flight_t;

  // Work left for a frame after its good end
  typedef struct packed {
    logic                 police;
    logic [VL_W-1:0]      vl;
    logic [TIME_NS_W-1:0] police_next;
    logic                 learn;
    nk_learn_t            learn_req;
    logic                 sync;
    nk_sync_rec_t         sync_rec;
  } nk_retire_t;

endpackage
