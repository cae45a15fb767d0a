// ============================================================================
// nk_sync_pulse_fv.sv : toggle pulse synchronizer proof harness
// ============================================================================

module nk_sync_pulse_fv (
    input logic i_src_clk,
    input logic i_dst_clk,
    input logic i_src_rst_req,
    input logic i_dst_rst_req,
    input logic i_pulse
);

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Each reset is a flop of its own domain, as a synchronous reset is, and
  // both are low at first. Either may be asserted again at any edge. A pulse
  // waits for the delivery of the last one.
  logic src_rst_n_r;
  logic dst_rst_n_r;
  logic i_src_rst_n;
  logic i_dst_rst_n;
  logic both_rst_n;
  logic pulse;

  initial src_rst_n_r = 1'b0;
  initial dst_rst_n_r = 1'b0;

  always_ff @(posedge i_src_clk) begin
    src_rst_n_r <= !i_src_rst_req;
  end

  always_ff @(posedge i_dst_clk) begin
    dst_rst_n_r <= !i_dst_rst_req;
  end

  assign i_src_rst_n = src_rst_n_r;
  assign i_dst_rst_n = dst_rst_n_r;
  assign both_rst_n  = i_src_rst_n && i_dst_rst_n;

  nk_sync_pulse u_sync (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(i_src_rst_n),
      .i_pulse    (i_pulse),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(i_dst_rst_n),
      .o_pulse    (pulse)
  );

  always_comb begin
    if (i_pulse) begin
      assume (!u_sync.in_flight);
    end
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

  logic toggle;
  logic meta;
  logic synced;
  logic last;
  logic alive_meta;
  logic alive;
  logic ready_meta;
  logic ready;

  assign toggle     = u_sync.toggle_r;
  assign meta       = u_sync.u_sync.meta_r;
  assign synced     = u_sync.u_sync.sync_r;
  assign last       = u_sync.last_r;
  assign alive_meta = u_sync.u_dst_alive_sync.meta_r;
  assign alive      = u_sync.u_dst_alive_sync.sync_r;
  assign ready_meta = u_sync.u_ready_sync.meta_r;
  assign ready      = u_sync.u_ready_sync.sync_r;

  always_comb begin
    a_release_step : assert (!u_sync.u_rst_sync.sync_r || u_sync.u_rst_sync.meta_r);
    a_alive_step : assert (!alive || alive_meta);
    if (u_sync.dst_rst_n) begin
      a_settle_step : assert (!u_sync.settle_r[1] || u_sync.settle_r[0]);
    end
    // The source sees the destination running only while it runs
    if (i_src_rst_n && i_dst_rst_n) begin
      a_ready_meta_step : assert (!(alive_meta && ready_meta) || u_sync.run);
      a_ready_step : assert (!(alive && ready) || u_sync.run);
    end
    if (both_rst_n && u_sync.u_rst_sync.meta_r && !u_sync.dst_rst_n) begin
      a_release_meta_step : assert ((meta == toggle) && !u_sync.on_wire);
    end
    if (u_sync.dst_active) begin
      a_one_pulse : assert (!(u_sync.pend_r && u_sync.on_wire));
      a_wait_step : assert ((u_sync.on_wire || u_sync.wait_r == '0) && u_sync.wait_r != '1);
      if (!u_sync.on_wire) begin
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
