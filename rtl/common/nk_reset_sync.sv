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
  logic power_up;
  logic clear_n;

`ifdef VERILATOR
  // The simulator starts every flop at a random value and triggers no edge
  // on a clear that is already low at time zero, so a flop whose clock has
  // not started would keep that value, where the silicon clears it. The
  // clear is therefore released for the first picosecond, and its fall then
  // clears this synchronizer and every flop that it clears.
  initial begin
    power_up = 1'b1;
    #1ps;
    power_up = 1'b0;
  end
`else
  assign power_up = 1'b0;
`endif

  assign clear_n = i_rst_n || power_up;

  // Assertion is asynchronous so that a reset from a domain with a faster or
  // stopped clock is never missed. Release follows two local clock edges.
  always_ff @(posedge i_clk or negedge clear_n) begin
    if (!clear_n) begin
      meta_r <= 1'b0;
      sync_r <= 1'b0;
    end else begin
      meta_r <= 1'b1;
      sync_r <= meta_r;
    end
  end

  assign o_rst_n = sync_r || power_up;

endmodule
