// ============================================================================
// nk_egress_gen.sv : words of a generated sync frame
// ============================================================================

module nk_egress_gen
  import nk_pkg::*;
#(
    parameter int GEN_BYTES = 60
) (
    input  logic          [    31:0] i_ct_marker,
    input  logic          [VL_W-1:0] i_vl,
    input  logic          [    47:0] i_sa,
    input  nk_sync_type_e            i_ftype,
    input  logic          [    15:0] i_cycle,
    input  logic          [     7:0] i_membership,
    input  logic                     i_second,
    output nk_word_t                 o_word
);

  logic [GEN_BYTES-1:0][7:0] gen_bytes;
  logic [         47:0]      gen_da;

  assign gen_da = {i_ct_marker, 4'h0, i_vl};

  always_comb begin
    gen_bytes = '0;
    for (int b = 0; b < 6; b++) begin
      gen_bytes[b]   = gen_da[8*(5-b)+:8];
      gen_bytes[6+b] = i_sa[8*(5-b)+:8];
    end
    gen_bytes[12]               = SYNC_ETHERTYPE[15:8];
    gen_bytes[13]               = SYNC_ETHERTYPE[7:0];
    gen_bytes[SYNC_OFF_TYPE]    = i_ftype;
    gen_bytes[SYNC_OFF_CYCLE]   = i_cycle[15:8];
    gen_bytes[SYNC_OFF_CYCLE+1] = i_cycle[7:0];
    gen_bytes[SYNC_OFF_MEMBER]  = i_membership;
  end

  // Two words, the second one short
  always_comb begin
    o_word = '{
        data: WORD_W'(gen_bytes[WORD_BYTES-1:0]),
        nbytes: WORD_NB_W'(WORD_BYTES),
        sof: 1'b1,
        eof: 1'b0,
        err: 1'b0,
        err_code: RXERR_FCS
    };
    if (i_second) begin
      o_word.data   = WORD_W'(gen_bytes[GEN_BYTES-1:WORD_BYTES]);
      o_word.nbytes = WORD_NB_W'(GEN_BYTES - WORD_BYTES);
      o_word.sof    = 1'b0;
      o_word.eof    = 1'b1;
    end
  end

endmodule
