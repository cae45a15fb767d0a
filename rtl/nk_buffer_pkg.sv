// ============================================================================
// nk_buffer_pkg.sv : shared buffer internal types
// ============================================================================

package nk_buffer_pkg;

  import nk_pkg::*;

  // ==========================================================================
  // Cell data protection
  // ==========================================================================

  localparam int ECC_DATA_W = 64;
  localparam int ECC_CHECK_W = 8;
  localparam int ECC_CODE_W = ECC_DATA_W + ECC_CHECK_W;
  localparam int ECC_LANES = WORD_W / ECC_DATA_W;
  localparam int ROW_W = ECC_LANES * ECC_CODE_W;
  localparam int ECC_SYN_W = ECC_CHECK_W - 1;

  // Data bit j sits at the j-th Hamming position that is not a power of two
  function automatic logic [ECC_SYN_W-1:0] ecc_position(int data_bit);
    int position;
    int j;
    position = 1;
    j        = -1;
    while (j < data_bit) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        j++;
      end
    end
    return ECC_SYN_W'(position);
  endfunction

  // Data bits covered by one check bit
  function automatic logic [ECC_DATA_W-1:0] ecc_mask(logic [2:0] check_bit);
    logic [ECC_DATA_W-1:0] mask;
    logic [ ECC_SYN_W-1:0] position;
    for (int j = 0; j < ECC_DATA_W; j++) begin
      position = ecc_position(j);
      mask[j]  = position[check_bit];
    end
    return mask;
  endfunction

  // ==========================================================================
  // Internal queue depths
  // ==========================================================================

  localparam int PREFETCH_DEPTH = 4;
  localparam int FREE_DEPTH = 8;

  // ==========================================================================
  // Records
  // ==========================================================================

  // A chain of cells to return to the free list
  typedef struct packed {
    logic [CELL_IDX_W-1:0] head;
    logic [CELL_IDX_W-1:0] tail;
    logic [CELLS_W-1:0]    cells;
    nk_qclass_e            qclass;
  } nk_buf_chain_t;

  // Fields a release needs, kept apart from the descriptor
  typedef struct packed {
    logic [CELL_IDX_W-1:0] tail;
    logic [CELLS_W-1:0]    cells;
    nk_qclass_e            qclass;
  } nk_buf_relinfo_t;

  // End of a frame on the write side
  typedef struct packed {
    logic           commit;
    nk_buf_chain_t  chain;
    nk_frame_info_t info;
  } nk_buf_end_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic nk_qclass_e qclass_of(nk_class_e cls);
    case (cls)
      CLASS_RC: return QCLASS_RC;
      CLASS_BE: return QCLASS_BE;
      default:  return QCLASS_TT;
    endcase
  endfunction

  // Round robin: the first requester after the last one served
  function automatic logic [PORT_W-1:0] rr_pick(logic [NUM_PORTS-1:0] request,
                                                logic [PORT_W-1:0] last);
    logic [PORT_W-1:0] pick;
    int                index;
    pick = last;
    for (int k = NUM_PORTS; k >= 1; k--) begin
      index = int'(last) + k;
      if (index >= NUM_PORTS) begin
        index -= NUM_PORTS;
      end
      if (request[index]) begin
        pick = PORT_W'(index);
      end
    end
    return pick;
  endfunction

endpackage
