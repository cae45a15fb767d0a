// ============================================================================
// nk_sync_pulse.sv : toggle pulse synchronizer
// ============================================================================

module nk_sync_pulse (
    input  logic i_src_clk,
    input  logic i_src_rst_n,
    // Destination reset as seen at the source clock. A pulse raised while
    // it is low is dropped.
    input  logic i_dst_alive,
    input  logic i_pulse,
    input  logic i_dst_clk,
    input  logic i_dst_rst_n,
    output logic o_pulse
);

  localparam int SETTLE_CYCLES = 2;

  logic                     toggle_r;
  logic                     pend_r;
  logic                     send;
  logic                     ready_rst_n;
  logic                     ready_src;
  logic                     hold_rst_n;
  logic                     dst_rst_n;
  logic                     toggle_sync;
  logic                     last_r;
  logic [SETTLE_CYCLES-1:0] settle_r;
  logic                     run;

  // ==========================================================================
  // Source toggle
  // ==========================================================================

  // The toggle moves only while the destination is seen running. A pulse
  // raised before that waits here, and one raised while the destination is
  // seen in reset is dropped, with the toggle cleared. The source reset drops
  // a waiting pulse only. It neither moves the toggle nor reaches the
  // destination, so a pulse already sent is delivered.
  assign ready_rst_n = i_src_rst_n && i_dst_alive;

  nk_sync_level #(
      .WIDTH(1)
  ) u_ready_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(ready_rst_n),
      .i_d    (run),
      .o_q    (ready_src)
  );

  assign send = ready_src && i_dst_alive && (i_pulse || pend_r);

  always_ff @(posedge i_src_clk) begin
    if (!i_dst_alive) begin
      toggle_r <= 1'b0;
    end else if (send) begin
      toggle_r <= !toggle_r;
    end
  end

  always_ff @(posedge i_src_clk) begin
    if (!ready_rst_n || send) begin
      pend_r <= 1'b0;
    end else if (i_pulse) begin
      pend_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Destination edge detect
  // ==========================================================================

  // The destination is held while its reset or the source's view of it is
  // low, and tracks the toggle meanwhile. Neither the clear of the toggle nor
  // a pulse sent before the source saw the reset may come out of the hold,
  // so the hold is kept for two more cycles to cover metastable settling.
  // The hold also gates the output before the first destination edge.
  assign hold_rst_n = i_dst_alive && i_dst_rst_n;

  nk_reset_sync u_rst_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(hold_rst_n),
      .o_rst_n(dst_rst_n)
  );

  nk_sync_level #(
      .WIDTH(1)
  ) u_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(1'b1),
      .i_d    (toggle_r),
      .o_q    (toggle_sync)
  );

  always_ff @(posedge i_dst_clk) begin
    if (!dst_rst_n) begin
      settle_r <= '0;
    end else begin
      settle_r <= {settle_r[SETTLE_CYCLES-2:0], 1'b1};
    end
  end

  assign run = dst_rst_n && settle_r[SETTLE_CYCLES-1];

  always_ff @(posedge i_dst_clk) begin
    last_r <= toggle_sync;
  end

  assign o_pulse = run && (toggle_sync != last_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Pulses sent and delivered are counted modulo two in their own domains,
  // so a difference means one pulse is on its way. The count delivered is
  // set equal to the count sent in every destination edge of the hold, which
  // drops a pulse caught by a destination reset. A pulse waiting at the
  // source is dropped by the source reset or when the destination is seen in
  // reset.
  localparam int DELIVERY_EDGES = 3;

  logic       dst_active;
  logic       sent_r;
  logic       delivered_r;
  logic       on_wire;
  logic       in_flight;
  logic [1:0] wait_r;

  assign on_wire    = sent_r ^ delivered_r;
  assign in_flight  = on_wire || pend_r;
  assign dst_active = dst_rst_n && hold_rst_n;

  always_ff @(posedge i_src_clk) begin
    if (send) begin
      sent_r <= !sent_r;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (!dst_rst_n) begin
      delivered_r <= sent_r;
      wait_r      <= '0;
    end else begin
      if (o_pulse) begin
        delivered_r <= !delivered_r;
      end
      wait_r <= (on_wire && !o_pulse && (wait_r != '1)) ? wait_r + 1'b1 : '0;
    end
  end

  a_pulse_spaced :
  assert property (@(posedge i_src_clk) disable iff (!dst_active) !i_pulse || !in_flight)
  else $error("nk_sync_pulse: pulse sent before the last one was delivered");

  // Nothing delivered that was not sent, so no pulse is duplicated
  a_pulse_sent :
  assert property (@(posedge i_dst_clk) disable iff (!dst_active) !o_pulse || on_wire)
  else $error("nk_sync_pulse: pulse delivered twice or from nothing");

  // Every pulse is delivered within DELIVERY_EDGES destination edges of
  // leaving the source
  a_pulse_delivered :
  assert property (@(posedge i_dst_clk) disable iff (!dst_active) 32'(wait_r) < DELIVERY_EDGES)
  else $error("nk_sync_pulse: pulse not delivered");

  // Quiet while the destination is held, before its first edge too
  always_comb begin
    a_quiet_in_reset : assert (dst_rst_n || !o_pulse);
  end

`ifndef FORMAL
  a_pulse_single :
  assert property (@(posedge i_dst_clk) disable iff (!run) o_pulse |=> !o_pulse ##1 !o_pulse)
  else $error("nk_sync_pulse: source pulses closer than the destination can separate");
`endif
`endif

endmodule
