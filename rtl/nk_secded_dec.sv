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

  localparam int SYN_W = ECC_CHECK_W - 1;

  function automatic logic [ECC_DATA_W-1:0] check_mask(logic [2:0] bit_index);
    logic [ECC_DATA_W-1:0] mask;
    int                    position;
    int                    j;
    mask     = '0;
    position = 1;
    j        = 0;
    while (j < ECC_DATA_W) begin
      if ((position & (position - 1)) != 0) begin
        mask[j] = ((position >> bit_index) & 1) == 1;
        j++;
      end
      position++;
    end
    return mask;
  endfunction

  function automatic logic [SYN_W-1:0] data_position(int data_bit);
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
    return SYN_W'(position);
  endfunction

  // ==========================================================================
  // Syndrome stage
  // ==========================================================================

  logic [     SYN_W-1:0] syndrome;
  logic [     SYN_W-1:0] syndrome_r;
  logic                  parity_r;
  logic [ECC_DATA_W-1:0] data_r;

  for (genvar i = 0; i < SYN_W; i++) begin : g_syndrome
    localparam logic [ECC_DATA_W-1:0] MASK = check_mask(3'(i));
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
    localparam logic [SYN_W-1:0] POSITION = data_position(j);
    assign o_data[j] = data_r[j] ^ (parity_r && (syndrome_r == POSITION));
  end

  // An odd parity with a zero syndrome is an error in the overall parity bit
  assign o_single = parity_r;
  assign o_double = !parity_r && (syndrome_r != '0);

endmodule
