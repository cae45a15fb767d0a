// ============================================================================
// nk_be_hash.sv : BE table set index from VID and MAC
// ============================================================================

module nk_be_hash
  import nk_pkg::*;
#(
    parameter int SET_W = 11
) (
    input  logic [VID_W-1:0] i_vid,
    input  logic [     47:0] i_mac,
    output logic [SET_W-1:0] o_set
);

  localparam int KEY_W = VID_W + 48;
  localparam int NUM_SLICES = (KEY_W + SET_W - 1) / SET_W;
  localparam int PAD_W = NUM_SLICES * SET_W;

  logic [PAD_W-1:0] key;

  // XOR of the key slices, last slice zero-padded
  always_comb begin
    key            = '0;
    key[KEY_W-1:0] = {i_vid, i_mac};
    o_set          = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      o_set = o_set ^ key[slice*SET_W+:SET_W];
    end
  end

endmodule
