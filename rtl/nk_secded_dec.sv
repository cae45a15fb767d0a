// ============================================================================
// nk_secded_dec.sv : (72,64) SECDED decoder, one register stage
// ============================================================================

module nk_secded_dec
  import nk_buffer_pkg::*;
(
    input  logic                  i_clk,
    input  logic [ECC_CODE_W-1:0] i_code,
    output logic [ECC_DATA_W-1:0] o_data,
    output logic                  o_single,
    output logic                  o_double
);

  // ==========================================================================
  // Syndrome stage
  // ==========================================================================

  logic [ ECC_SYN_W-1:0] syndrome;
  logic [ ECC_SYN_W-1:0] syndrome_r;
  logic                  parity_r;
  logic [ECC_DATA_W-1:0] data_r;

  for (genvar i = 0; i < ECC_SYN_W; i++) begin : g_syndrome
    localparam logic [ECC_DATA_W-1:0] MASK = ecc_mask(3'(i));
    assign syndrome[i] = i_code[ECC_DATA_W+i] ^ (^(i_code[ECC_DATA_W-1:0] & MASK));
  end

  always_ff @(posedge i_clk) begin
    syndrome_r <= syndrome;
    parity_r   <= ^i_code;
    data_r     <= i_code[ECC_DATA_W-1:0];
  end

  // ==========================================================================
  // Correction stage
  // ==========================================================================

  for (genvar j = 0; j < ECC_DATA_W; j++) begin : g_correct
    localparam logic [ECC_SYN_W-1:0] POSITION = ecc_position(j);
    assign o_data[j] = data_r[j] ^ (parity_r && (syndrome_r == POSITION));
  end

  // An odd parity with a zero syndrome is an error in the overall parity bit
  assign o_single = parity_r;
  assign o_double = !parity_r && (syndrome_r != '0);

endmodule
