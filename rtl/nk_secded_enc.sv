// ============================================================================
// nk_secded_enc.sv : (72,64) SECDED encoder
// ============================================================================

module nk_secded_enc
  import nk_buffer_pkg::*;
(
    input  logic [ECC_DATA_W-1:0] i_data,
    output logic [ECC_CODE_W-1:0] o_code
);

  logic [ECC_SYN_W-1:0] check;

  for (genvar i = 0; i < ECC_SYN_W; i++) begin : g_check
    localparam logic [ECC_DATA_W-1:0] MASK = ecc_mask(3'(i));
    assign check[i] = ^(i_data & MASK);
  end

  assign o_code = {^{check, i_data}, check, i_data};

endmodule
