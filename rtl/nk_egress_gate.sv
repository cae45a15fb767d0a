// ============================================================================
// nk_egress_gate.sv : stale check and residence patch of timed frames
// ============================================================================

module nk_egress_gate
  import nk_pkg::*;
#(
    parameter bit EN_RESIDENCE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the ingress cable delays are read
    input nk_cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Fetched words, moving when the stream moves
    input logic          i_advance,
    input logic          i_valid,
    input nk_word_t      i_word,
    input logic          i_cut,
    // verilator lint_off UNUSEDSIGNAL
    input nk_host_meta_t i_meta,
    // verilator lint_on UNUSEDSIGNAL

    // Frame being staged
    input logic                 i_check_stale,
    input logic                 i_patch,
    input logic [TIME_NS_W-1:0] i_stale_limit,
    input logic [         63:0] i_sfd_base,

    output logic     o_sof_wait,
    output logic     o_sof,
    output logic     o_stale,
    output logic     o_eof,
    output logic     o_valid,
    output nk_word_t o_word,
    output logic     o_cut
);

  localparam int TS_LOW_W = 64;

  // Three stages: compare and carry-save sum, stale verdict and low half,
  // high half and patch. A stale frame is dropped word by word up to its end.
  typedef struct packed {
    logic     valid;
    nk_word_t word;
    logic     stale;
    logic     patch;
    logic     cut;
  } gate_t;

  // verilator lint_off UNUSEDSIGNAL
  gate_t                 g1_r;
  // verilator lint_on UNUSEDSIGNAL
  gate_t                 g2_r;
  // verilator lint_off UNUSEDSIGNAL
  gate_t                 g3_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                  hi_lt_r;
  logic                  hi_eq_r;
  logic                  lo_lt_r;
  logic  [ TS_LOW_W-1:0] sum_r;
  logic  [ TS_LOW_W-1:0] carry_r;
  logic  [         32:0] low_r;
  logic  [         31:0] sum_high_r;
  logic  [         31:0] carry_high_r;
  logic                  discard_r;
  logic  [ TS_LOW_W-1:0] tc_in;
  logic  [ TS_LOW_W-1:0] tc3;
  logic  [TIME_NS_W-1:0] ts_ns;
  logic  [ TS_LOW_W-1:0] cable_in;
  logic  [ TS_LOW_W-1:0] ts_neg;
  logic  [ TS_LOW_W-1:0] sum_a;
  logic  [ TS_LOW_W-1:0] carry_a;
  logic  [ TS_LOW_W-1:0] sum_b;
  logic  [ TS_LOW_W-1:0] carry_b;

  assign ts_ns = i_meta.ts[TS_W-1:TS_FRAC_W];

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      tc_in[8*(7-b)+:8] = i_word.data[8*(SYNC_OFF_TC+b)+:8];
    end
  end

  // The new transparent clock is tc - ts + base + cable, kept in carry-save
  // form until its two 32-bit halves are added. The +1 of -ts enters as the
  // carry into the low half.
  assign cable_in = {32'd0, i_cfg.port[i_meta.in_port].cable_delay, 16'd0};
  assign ts_neg   = ~i_meta.ts[TS_LOW_W-1:0];
  assign sum_a    = tc_in ^ ts_neg ^ i_sfd_base;
  assign carry_a  = ((tc_in & ts_neg) | (tc_in & i_sfd_base) | (ts_neg & i_sfd_base)) << 1;
  assign sum_b    = sum_a ^ carry_a ^ cable_in;
  assign carry_b  = ((sum_a & carry_a) | (sum_a & cable_in) | (carry_a & cable_in)) << 1;

  // Words keep flowing while the link is down, so that a cut frame still
  // ends, and the MAC discards them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_r.valid <= 1'b0;
      g2_r.valid <= 1'b0;
      g3_r.valid <= 1'b0;
    end else if (i_advance) begin
      g1_r.valid <= i_valid;
      g2_r.valid <= g1_r.valid;
      g3_r.valid <= g2_r.valid && !(g2_r.stale || (discard_r && !g2_r.word.sof));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      g1_r.word    <= i_word;
      g1_r.cut     <= i_cut;
      g1_r.stale   <= 1'b0;
      g1_r.patch   <= i_word.sof && i_patch && EN_RESIDENCE;
      hi_lt_r      <= ts_ns[63:32] < i_stale_limit[63:32];
      hi_eq_r      <= ts_ns[63:32] == i_stale_limit[63:32];
      lo_lt_r      <= ts_ns[31:0] < i_stale_limit[31:0];
      sum_r        <= sum_b;
      carry_r      <= carry_b;

      g2_r.word    <= g1_r.word;
      g2_r.cut     <= g1_r.cut;
      g2_r.patch   <= g1_r.patch;
      g2_r.stale   <= g1_r.word.sof && i_check_stale && (hi_lt_r || (hi_eq_r && lo_lt_r));
      low_r        <= {1'b0, sum_r[31:0]} + {1'b0, carry_r[31:0]} + 33'd1;
      sum_high_r   <= sum_r[63:32];
      carry_high_r <= carry_r[63:32];

      g3_r.word    <= g2_r.word;
      g3_r.cut     <= g2_r.cut;
      g3_r.stale   <= 1'b0;
      g3_r.patch   <= g2_r.patch;
      if (g2_r.patch) begin
        for (int b = 0; b < 8; b++) begin
          g3_r.word.data[8*(SYNC_OFF_TC+b)+:8] <= tc3[8*(7-b)+:8];
        end
      end
    end
  end

  assign tc3 = {sum_high_r + carry_high_r + 32'(low_r[32]), low_r[31:0]};

  // A stale first word drops the rest of its frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= 1'b0;
    end else if (i_advance && g2_r.valid) begin
      if (g2_r.word.sof) begin
        discard_r <= g2_r.stale && !g2_r.word.eof;
      end else if (g2_r.word.eof) begin
        discard_r <= 1'b0;
      end
    end
  end

  assign o_sof_wait = g2_r.valid && g2_r.word.sof;
  assign o_sof      = i_advance && o_sof_wait;
  assign o_stale    = g2_r.stale;
  assign o_eof      = i_advance && g3_r.valid && g3_r.word.eof;
  assign o_valid    = g3_r.valid;
  assign o_word     = g3_r.word;
  assign o_cut      = g3_r.cut;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_stale_first_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) g2_r.valid && g2_r.stale |-> g2_r.word.sof)
  else $error("nk_egress_gate: stale verdict on a word that starts no frame");
`endif

endmodule
