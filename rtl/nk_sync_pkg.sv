// ============================================================================
// nk_sync_pkg.sv : synchronization unit types and constants
// ============================================================================

package nk_sync_pkg;

  import nk_pkg::*;

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int NUM_MASTERS = 8;
  localparam int MASTER_W = 3;
  localparam int COUNT_W = 4;

  // Implied steps and permanence points are kept at 2^-16 ns
  localparam int KEY_W = 64;

  localparam int CLOSE_MARGIN_NS = 1000;
  localparam int MIN_PERIOD_NS = 1000;

  localparam logic [31:0] RESET_PERIOD = 32'd20000;
  localparam logic [11:0] RESET_THRESH = 12'h222;
  localparam logic [31:0] RESET_TIMERS = 32'h0202_0302;

  typedef enum logic [1:0] {
    ST_INTEGRATE = 2'd0,
    ST_COLDSTART = 2'd1,
    ST_TENTATIVE = 2'd2,
    ST_SYNC      = 2'd3
  } nk_sync_state_e;

  // ==========================================================================
  // Settings from the register block
  // ==========================================================================

  typedef struct packed {
    logic               enable;
    logic               cm;
    logic               rate_en;
    logic [31:0]        period;
    logic [1:0]         k;
    logic [COUNT_W-1:0] int_thresh;
    logic [COUNT_W-1:0] cs_thresh;
    logic [COUNT_W-1:0] sync_thresh;
    logic [31:0]        max_tx_delay;
    logic [31:0]        acc_window;
    logic [31:0]        comp_delay;
    logic [7:0]         listen_timeout;
    logic [7:0]         cs_window;
    logic [7:0]         tentative_timeout;
    logic [7:0]         clique_cycles;
    logic [7:0]         ports;
    logic [VL_W-1:0]    cp_vl;
    logic [47:0]        src_mac;
  } nk_sync_cfg_t;

  // ==========================================================================
  // Frames and collections
  // ==========================================================================

  // A taken frame with the step it implies: the expected instant of its
  // cycle minus its permanence point
  typedef struct packed {
    logic                    is_cs;
    logic [MASTER_W-1:0]     master;
    logic [PORT_W-1:0]       port;
    logic [VL_W-1:0]         vl;
    logic [15:0]             cycle;
    logic [7:0]              membership;
    logic                    in_window;
    logic signed [KEY_W-1:0] step;
    logic [TIME_NS_W-1:0]    expect_ns;
  } nk_sync_frame_t;

  // One entry of the sorted collection
  typedef struct packed {
    logic                    in_set;
    logic [MASTER_W-1:0]     master;
    logic [15:0]             cycle;
    logic [7:0]              membership;
    logic signed [KEY_W-1:0] step;
    logic [TIME_NS_W-1:0]    expect_ns;
  } nk_sync_entry_t;

  // Outcome of one collection
  typedef struct packed {
    logic [COUNT_W-1:0]      in_count;
    logic [NUM_MASTERS-1:0]  in_mask;
    logic                    mid_valid;
    logic signed [KEY_W-1:0] mid_step;
    logic [COUNT_W-1:0]      group_count;
    logic [NUM_MASTERS-1:0]  group_mask;
    logic signed [KEY_W-1:0] group_step;
    logic [15:0]             group_cycle;
    logic [TIME_NS_W-1:0]    group_expect;
    logic                    first_valid;
    logic                    first_inside;
    logic [7:0]              first_membership;
    logic signed [KEY_W-1:0] first_step;
  } nk_sync_result_t;

endpackage
