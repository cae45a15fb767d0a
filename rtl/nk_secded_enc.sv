// ============================================================================
// nk_secded_enc.sv : (72,64) SECDED encoder
// ============================================================================

module nk_secded_enc
  import nk_buffer_pkg::*;
(
    input  logic [ECC_DATA_W-1:0] i_data,
    output logic [ECC_CODE_W-1:0] o_code
);

  // Data bit j sits at the j-th Hamming position that is not a power of two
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

  logic [ECC_CHECK_W-2:0] check;

  for (genvar i = 0; i < ECC_CHECK_W - 1; i++) begin : g_check
    localparam logic [ECC_DATA_W-1:0] MASK = check_mask(3'(i));
    assign check[i] = ^(i_data & MASK);
  end

  assign o_code = {^{check, i_data}, check, i_data};

endmodule
