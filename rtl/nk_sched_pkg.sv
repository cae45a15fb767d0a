// ============================================================================
// nk_sched_pkg.sv : schedule entry, limits and register offsets
// ============================================================================

package nk_sched_pkg;

  import nk_pkg::*;

  // ==========================================================================
  // Entries and limits
  // ==========================================================================

  localparam int SCHED_CNT_W = 13;
  localparam int SCHED_BANKS = 2;

  localparam logic [31:0] CYCLE_LEN_MIN = 32'd10_000;
  localparam logic [31:0] CYCLE_LEN_MAX = 32'd1_000_000_000;
  localparam logic [31:0] CYCLE_LEN_RESET = 32'd10_000;

  // Leading bits of a catch-up distance lie below the shortest cycle
  localparam int CATCH_LEAD_W = $clog2(CYCLE_LEN_MIN + 1) - 1;
  localparam int CATCH_QUOT_W = TIME_NS_W - CATCH_LEAD_W;

  // One schedule window as stored, offset and length in ns
  typedef struct packed {
    logic            sync;
    logic [VL_W-1:0] vl;
    logic [31:0]     len;
    logic [31:0]     offset;
  } nk_sched_entry_t;

  // ==========================================================================
  // Swap margin
  // ==========================================================================

  // T_LOOKAHEAD plus the wire time of a 9,216-byte frame, in ns and 2^-32 ns.
  // The XGMII fraction (0.2 ns) is rounded up so that the boundary test never
  // passes early.
  localparam logic [31:0] SWAP_MARGIN_NS_XGMII = 32'd8_391;
  localparam logic [31:0] SWAP_MARGIN_FRAC_XGMII = 32'h3333_3334;
  localparam logic [31:0] SWAP_MARGIN_NS_GMII = 32'd74_888;
  localparam logic [31:0] SWAP_MARGIN_FRAC_GMII = 32'h0000_0000;

  // ==========================================================================
  // Register block of one port (word offsets)
  // ==========================================================================

  localparam int SCHED_PORT_STRIDE = 'h80;
  localparam int SREG_WORD_W = 5;

  localparam logic [SREG_WORD_W-1:0] SREG_CTRL = 5'd0;
  localparam logic [SREG_WORD_W-1:0] SREG_SWAP = 5'd1;
  localparam logic [SREG_WORD_W-1:0] SREG_STATUS = 5'd2;
  localparam logic [SREG_WORD_W-1:0] SREG_START_LO = 5'd3;
  localparam logic [SREG_WORD_W-1:0] SREG_START_HI = 5'd4;
  localparam logic [SREG_WORD_W-1:0] SREG_CYCLE_LEN0 = 5'd5;
  localparam logic [SREG_WORD_W-1:0] SREG_CYCLE_LEN1 = 5'd6;
  localparam logic [SREG_WORD_W-1:0] SREG_ENTRIES0 = 5'd7;
  localparam logic [SREG_WORD_W-1:0] SREG_ENTRIES1 = 5'd8;
  localparam logic [SREG_WORD_W-1:0] SREG_CYCLE_COUNT = 5'd9;
  localparam logic [SREG_WORD_W-1:0] SREG_CYCLE_START_LO = 5'd10;
  localparam logic [SREG_WORD_W-1:0] SREG_CYCLE_START_HI = 5'd11;
  localparam logic [SREG_WORD_W-1:0] SREG_ORDER_ERRORS = 5'd12;

  // Table words of one entry
  localparam logic [1:0] SWORD_OFFSET = 2'd0;
  localparam logic [1:0] SWORD_LEN = 2'd1;
  localparam logic [1:0] SWORD_VL = 2'd2;
  localparam logic [1:0] SWORD_COMMIT = 2'd3;

  localparam int SWORD_SYNC_BIT = 16;

endpackage
