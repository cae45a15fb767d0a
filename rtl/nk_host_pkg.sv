// ============================================================================
// nk_host_pkg.sv : host port rings, descriptors and register offsets
// ============================================================================

package nk_host_pkg;

  import nk_pkg::*;

  // ==========================================================================
  // Rings
  // ==========================================================================

  // Rings 0 to 2 send to the switch, rings 3 to 5 receive from it
  localparam int NUM_RINGS = 2 * NUM_HOST_RINGS;
  localparam int RX_RING0 = NUM_HOST_RINGS;
  localparam int RING_W = 3;
  localparam int IDX_W = 12;
  localparam int SIZE_W = IDX_W + 1;
  localparam int INFLIGHT_W = 6;

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BEAT_OFF_W = $clog2(BEAT_BYTES);
  localparam int BEAT_ADDR_W = AXI_ADDR_W - BEAT_OFF_W;
  localparam int DESC_BYTES = 32;
  localparam int DESC_OFF_W = $clog2(DESC_BYTES);
  localparam int DESC_BEATS = DESC_BYTES / BEAT_BYTES;

  // Descriptors fetched ahead per ring
  localparam int DESC_DEPTH = 8;
  localparam int DESC_CNT_W = $clog2(DESC_DEPTH + 1);

  // Frame reads land in slots of the reorder buffer, one burst per slot
  localparam int NUM_SLOTS = 8;
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int SLOT_BEATS = 32;
  localparam int SLOT_BEAT_W = $clog2(SLOT_BEATS);
  localparam int BURST_W = SLOT_BEAT_W + 1;

  // Frame length limits of a host frame, FCS excluded
  localparam int HOST_MIN_LEN = MIN_FRAME_BYTES - FCS_BYTES;
  localparam int HOST_MAX_LEN = MAX_STORED_BYTES;
  localparam int FRAME_BEATS_W = 10;

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'(BEAT_OFF_W);

  // Read IDs: descriptor fetches carry their ring, frame reads their slot
  localparam int ID_DATA_BIT = AXI_ID_W - 1;

  // ==========================================================================
  // Register offsets inside BLK_HOST
  // ==========================================================================

  localparam logic [7:0] HREG_CTRL = 8'h00;
  localparam logic [7:0] HREG_IRQ_CAUSE = 8'h04;
  localparam logic [7:0] HREG_IRQ_MASK = 8'h08;
  localparam logic [7:0] HREG_STATUS = 8'h0C;
  localparam logic [7:0] HREG_RING0 = 8'h40;
  localparam int RING_STRIDE = 'h20;

  localparam logic [4:0] RREG_BASE_LO = 5'h00;
  localparam logic [4:0] RREG_BASE_HI = 5'h04;
  localparam logic [4:0] RREG_SIZE = 5'h08;
  localparam logic [4:0] RREG_PROD = 5'h0C;
  localparam logic [4:0] RREG_CONS = 5'h10;
  localparam logic [4:0] RREG_CTRL = 5'h14;

  // HOST_IRQ_CAUSE bits
  localparam int HIRQ_TX0 = 0;
  localparam int HIRQ_RX0 = 4;
  localparam int HIRQ_AXI = 8;
  localparam int HIRQ_LEN = 9;
  localparam int HIRQ_W = 10;
  localparam logic [HIRQ_W-1:0] HIRQ_MASK = 10'h377;

  // ==========================================================================
  // Types
  // ==========================================================================

  // Ring registers as the engines see them
  typedef struct packed {
    logic [AXI_ADDR_W-1:DESC_OFF_W] base;
    logic [IDX_W-1:0]               mask;
    logic                           sized;
    logic [IDX_W-1:0]               prod;
    logic [IDX_W-1:0]               cons;
    logic                           enable;
    logic                           stopped;
  } nk_ring_cfg_t;

  // Descriptor fields needed after the fetch, with the descriptor's own place
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]          addr;
    logic [LEN_W-1:0]               len;
    logic [IDX_W-1:0]               idx;
    logic [AXI_ADDR_W-1:DESC_OFF_W] slot;
  } nk_host_desc_t;

  // One burst request towards an AXI address channel
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
  } nk_axi_req_t;

  // Receive ring of a frame's class, TT and sync frames share ring 0
  function automatic logic [1:0] rx_ring_of(input nk_class_e cls);
    case (cls)
      CLASS_RC: return 2'd1;
      CLASS_BE: return 2'd2;
      default:  return 2'd0;
    endcase
  endfunction

endpackage
