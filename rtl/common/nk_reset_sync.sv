// ============================================================================
// nk_reset_sync.sv : reset synchronizer, asynchronous assertion
// ============================================================================

module nk_reset_sync (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  (* async_reg = "true" *)logic meta_r;
  (* async_reg = "true" *)logic sync_r;

  // Assertion is asynchronous so that a reset from a domain with a faster or
  // stopped clock is never missed. Release follows two local clock edges.
  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      meta_r <= 1'b0;
      sync_r <= 1'b0;
    end else begin
      meta_r <= 1'b1;
      sync_r <= meta_r;
    end
  end

  assign o_rst_n = sync_r;

endmodule
