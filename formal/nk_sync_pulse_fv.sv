// ============================================================================
// nk_sync_pulse_fv.sv : toggle pulse synchronizer proof harness
// ============================================================================

module nk_sync_pulse_fv (
    input logic i_src_clk,
    input logic i_dst_clk,
    input logic i_src_rst_n,
    input logic i_dst_rst_n,
    input logic i_pulse
);

  logic pulse;

  nk_sync_pulse u_sync (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(i_src_rst_n),
      .i_pulse    (i_pulse),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(i_dst_rst_n),
      .o_pulse    (pulse)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic both_rst_n;
  logic start_r;

  assign both_rst_n = i_src_rst_n && i_dst_rst_n;

  initial start_r = 1'b1;

  always_ff @(posedge i_src_clk) begin
    start_r <= 1'b0;
  end

  // Both resets low at first, either again at any time. A pulse waits for
  // the delivery of the last one and for the destination to run.
  always_comb begin
    if (start_r) begin
      assume (!both_rst_n);
    end
    if (i_pulse) begin
      assume (!u_sync.in_flight && u_sync.run && u_sync.dst_active);
    end
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

  logic toggle;
  logic meta;
  logic synced;
  logic last;

  assign toggle = u_sync.toggle_r;
  assign meta   = u_sync.u_sync.meta_r;
  assign synced = u_sync.u_sync.sync_r;
  assign last   = u_sync.last_r;

  always_comb begin
    a_release_step : assert (!u_sync.u_rst_sync.sync_r || u_sync.u_rst_sync.meta_r);
    if (u_sync.dst_rst_n) begin
      a_settle_step : assert (!u_sync.settle_r[1] || u_sync.settle_r[0]);
    end
    if (both_rst_n && u_sync.u_rst_sync.meta_r && !u_sync.dst_rst_n) begin
      a_release_meta_step : assert ((meta == toggle) && !u_sync.in_flight);
    end
    if (u_sync.dst_active) begin
      a_wait_step : assert ((u_sync.in_flight || u_sync.wait_r == '0) && u_sync.wait_r != '1);
      if (!u_sync.in_flight) begin
        a_idle_step :
        assert ((meta == toggle) && (synced == toggle)
                              && (!u_sync.settle_r[0] || (last == toggle)));
      end else begin
        a_flight_step :
        assert (u_sync.run && (last != toggle) && (synced != toggle || meta == toggle)
                                && (32'(u_sync.wait_r) == 32'(meta == toggle)
                                    + 32'(synced == toggle)));
      end
    end
  end

endmodule
