// ============================================================================
// nk_csr_pkg.sv : register block internal types
// ============================================================================

package nk_csr_pkg;

  import nk_pkg::*;

  // ==========================================================================
  // Internal access bus
  // ==========================================================================

  typedef struct packed {
    logic                  write;
    logic [CSR_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
    logic [3:0]            wstrb;
  } nk_csr_access_t;

  typedef struct packed {
    logic        hit;
    logic        err;
    logic [31:0] rdata;
  } nk_csr_access_rsp_t;

  // Cycles from an access on the internal bus to its registered response
  localparam int ACCESS_LATENCY = 3;

  // Core cycles a unit may take to answer, four times the longest table sweep
  localparam int UNIT_TIMEOUT_CYCLES = 65536;
  localparam int UNIT_TIMER_W = $clog2(UNIT_TIMEOUT_CYCLES);

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Unit windows, sized for the largest build
  // ==========================================================================

  // A window whose feature is left out of the build is answered by nk_csr
  typedef enum logic [1:0] {
    FEATURE_ALWAYS,
    FEATURE_HOSTPORT,
    FEATURE_RC_POLICING,
    FEATURE_STATISTICS
  } nk_csr_feature_e;

  typedef struct packed {
    logic [CSR_ADDR_W-1:0] base;
    logic [CSR_ADDR_W:0]   size;
    nk_unit_e              unit;
    nk_csr_feature_e       feature;
  } nk_csr_window_t;

  localparam int NUM_WINDOWS = 11;

  localparam nk_csr_window_t UNIT_WINDOWS[NUM_WINDOWS] = '{
      '{BLK_TIME, 25'(BLK_REGS_SIZE), UNIT_TIME, FEATURE_ALWAYS},
      '{BLK_SYNC, 25'(BLK_REGS_SIZE), UNIT_SYNC, FEATURE_ALWAYS},
      '{BLK_LOOKUP, 25'(BLK_REGS_SIZE), UNIT_LOOKUP, FEATURE_ALWAYS},
      '{BLK_HOST, 25'(BLK_REGS_SIZE), UNIT_HOST, FEATURE_HOSTPORT},
      '{BLK_SCHED, 25'(BLK_SCHED_SIZE), UNIT_SCHED, FEATURE_ALWAYS},
      '{TBL_VL, 25'(DEFAULT_NUM_VLS * TBL_VL_STRIDE), UNIT_LOOKUP, FEATURE_ALWAYS},
      '{TBL_VLAN, 25'(DEFAULT_NUM_VLS * 4), UNIT_LOOKUP, FEATURE_ALWAYS},
      '{TBL_BE, 25'(DEFAULT_BE_TABLE_SETS * BE_WAYS * TBL_BE_STRIDE), UNIT_LOOKUP, FEATURE_ALWAYS},
      '{TBL_POLICE, 25'(DEFAULT_NUM_VLS * 8), UNIT_INGRESS, FEATURE_RC_POLICING},
      '{TBL_VL_STATS, 25'(DEFAULT_NUM_VLS * 16), UNIT_INGRESS, FEATURE_STATISTICS},
      '{TBL_SCHED, 25'('h10_0000), UNIT_SCHED, FEATURE_ALWAYS}
  };

  // ==========================================================================
  // Per-port block layout
  // ==========================================================================

  localparam int PORT_STATS_WORDS = 32;

  // Word index from PORT_STATS_OFFSET
  localparam int STAT_RX_BYTES_LO = 24;
  localparam int STAT_RX_BYTES_HI = 25;
  localparam int STAT_TX_BYTES_LO = 26;
  localparam int STAT_TX_BYTES_HI = 27;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [31:0] byte_mask(input logic [3:0] wstrb);
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{wstrb[b]}};
    end
  endfunction

  function automatic logic [31:0] merge_bytes(input logic [31:0] old_value,
                                              input logic [31:0] wdata, input logic [3:0] wstrb);
    logic [31:0] mask;
    mask        = byte_mask(wstrb);
    merge_bytes = (old_value & ~mask) | (wdata & mask);
  endfunction

endpackage
