// ============================================================================
// nk_mac_pkg.sv : MAC-internal types, codes and CRC-32
// ============================================================================

package nk_mac_pkg;

  // ==========================================================================
  // Line codes
  // ==========================================================================

  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERM = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam logic [7:0] XGMII_SEQ = 8'h9C;
  localparam logic [7:0] SEQ_LOCAL = 8'h01;
  localparam logic [7:0] SEQ_REMOTE = 8'h02;
  localparam logic [7:0] PREAMBLE_BYTE = 8'h55;
  localparam logic [7:0] SFD_BYTE = 8'hD5;

  localparam logic [63:0] XGMII_IDLE_COL = {8{XGMII_IDLE}};

  // Remote fault ordered set in lanes 0 and 4
  localparam logic [63:0] XGMII_RF_DATA = {2{SEQ_REMOTE, 8'h00, 8'h00, XGMII_SEQ}};
  localparam logic [7:0] XGMII_RF_CTRL = 8'h11;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CHUNK_NB_W = 4;
  localparam int RAW_LEN_W = 15;
  localparam int RX_FIFO_AW = 3;
  localparam int TX_FIFO_AW = 3;
  localparam int TX_PREFETCH = 4;

  // ==========================================================================
  // Eight-byte chunk between front end and framer
  // ==========================================================================

  typedef struct packed {
    logic [63:0]           data;
    logic [CHUNK_NB_W-1:0] nbytes;
    logic                  first;
    logic                  last;
    logic                  code_err;
  } nk_chunk_t;

  // ==========================================================================
  // CRC-32 (IEEE 802.3, reflected)
  // ==========================================================================

  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;

  function automatic logic [31:0] crc_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] value;
    value = crc ^ {24'd0, data};
    for (int b = 0; b < 8; b++) begin
      value = value[0] ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
    end
    return value;
  endfunction

  function automatic logic [31:0] crc_chunk(input logic [31:0] crc, input logic [63:0] data);
    logic [31:0] value;
    value = crc;
    for (int i = 0; i < 8; i++) begin
      value = crc_byte(value, data[8*i+:8]);
    end
    return value;
  endfunction

  // Updates over the first nbytes bytes; nbytes 0 returns crc unchanged
  function automatic logic [31:0] crc_bytes(input logic [31:0] crc, input logic [63:0] data,
                                            input logic [CHUNK_NB_W-1:0] nbytes);
    logic [31:0] partial[9];
    partial[0] = crc;
    for (int i = 0; i < 8; i++) begin
      partial[i+1] = crc_byte(partial[i], data[8*i+:8]);
    end
    return partial[nbytes];
  endfunction

endpackage
