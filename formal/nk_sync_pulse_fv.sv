// ============================================================================
// nk_sync_pulse_fv.sv : toggle pulse synchronizer proof harness
// ============================================================================

module nk_sync_pulse_fv #(
    // 0: the source sees the destination reset through a reset synchronizer
    // of its own clock, as a port sees the core reset. 1: as a free signal of
    // its own clock, which covers the core's view of a transmit reset at the
    // launch crossing.
    parameter bit VIEW_FLOP = 1'b0
) (
    input logic i_src_clk,
    input logic i_dst_clk,
    input logic i_src_rst_req,
    input logic i_dst_rst_req,
    input logic i_alive_req,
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
  logic dst_alive;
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

  if (VIEW_FLOP) begin : g_view_flop
    // The view may fall or rise at any source edge, late, early or not at
    // all for a destination reset
    logic view_r;

    initial view_r = 1'b0;

    always_ff @(posedge i_src_clk) begin
      view_r <= i_alive_req;
    end

    assign dst_alive = view_r;
  end else begin : g_view_sync
    nk_reset_sync u_dst_alive_sync (
        .i_clk  (i_src_clk),
        .i_rst_n(i_dst_rst_n),
        .o_rst_n(dst_alive)
    );
  end

  nk_sync_pulse u_sync (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(i_src_rst_n),
      .i_dst_alive(dst_alive),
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

  assign toggle = u_sync.toggle_r;
  assign meta   = u_sync.u_sync.meta_r;
  assign synced = u_sync.u_sync.sync_r;
  assign last   = u_sync.last_r;

  // The toggle, its two synchronizer flops and the last value seen form one
  // pipeline. While the destination settles, a flip that the model dropped
  // must leave it before the destination runs, and one still on the wire
  // must not have reached the synchronized value.
  always_comb begin
    a_release_step : assert (!u_sync.u_rst_sync.sync_r || u_sync.u_rst_sync.meta_r);
    if (u_sync.dst_active) begin
      a_settle_step : assert (!u_sync.settle_r[1] || u_sync.settle_r[0]);
      a_one_pulse : assert (!(u_sync.pend_r && u_sync.on_wire));
      a_wait_step : assert ((u_sync.on_wire || u_sync.wait_r == '0) && u_sync.wait_r != '1);
      if (!u_sync.settle_r[0]) begin
        a_settle_first_step :
        assert (u_sync.on_wire ? (meta != toggle) && (u_sync.wait_r == '0) : (meta == toggle));
      end else if (!u_sync.settle_r[1]) begin
        a_settle_last_step :
        assert (u_sync.on_wire ? (synced != toggle) && (32'(u_sync.wait_r) == 32'(meta == toggle))
                               : (meta == toggle) && (synced == toggle));
      end else if (!u_sync.on_wire) begin
        a_idle_step : assert ((meta == toggle) && (synced == toggle) && (last == toggle));
      end else begin
        a_flight_step :
        assert ((last != toggle) && (synced != toggle || meta == toggle)
                && (32'(u_sync.wait_r) == 32'(meta == toggle) + 32'(synced == toggle)));
      end
    end
  end

endmodule
