// ============================================================================
// nk_sync_pulse.sv : toggle pulse synchronizer
// ============================================================================

module nk_sync_pulse (
    input  logic i_src_clk,
    input  logic i_src_rst_n,
    input  logic i_pulse,
    input  logic i_dst_clk,
    input  logic i_dst_rst_n,
    output logic o_pulse
);

  localparam int SETTLE_CYCLES = 2;

  logic                     toggle_r;
  logic                     both_rst_n;
  logic                     dst_rst_n;
  logic                     toggle_sync;
  logic                     last_r;
  logic [SETTLE_CYCLES-1:0] settle_r;
  logic                     run;

  // ==========================================================================
  // Source toggle
  // ==========================================================================

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      toggle_r <= 1'b0;
    end else if (i_pulse) begin
      toggle_r <= !toggle_r;
    end
  end

  // ==========================================================================
  // Destination edge detect
  // ==========================================================================

  // Either reset holds the destination while it tracks the toggle. The source
  // reset can flip the toggle, and that change must not come out as a pulse,
  // so the hold is kept for two more cycles to cover metastable settling.
  assign both_rst_n = i_src_rst_n && i_dst_rst_n;

  nk_reset_sync u_rst_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(both_rst_n),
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

  assign run = settle_r[SETTLE_CYCLES-1];

  always_ff @(posedge i_dst_clk) begin
    last_r <= toggle_sync;
  end

  assign o_pulse = run && (toggle_sync != last_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Pulses sent and delivered are counted modulo two in their own domains,
  // so a difference means one pulse is in flight. A pulse is spaced from the
  // last one by its delivery, and is sent only while the destination runs,
  // because a toggle that lands in the reset hold is absorbed on purpose.
  localparam int DELIVERY_EDGES = 3;

  logic       dst_active;
  logic       sent_r;
  logic       delivered_r;
  logic       in_flight;
  logic [1:0] wait_r;

  assign in_flight  = sent_r ^ delivered_r;
  assign dst_active = dst_rst_n && both_rst_n;

  // The delivered count is set equal to the sent count in every
  // destination edge of the reset, which drops a pulse caught by the reset
  always_ff @(posedge i_src_clk) begin
    if (i_pulse) begin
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
      wait_r <= (in_flight && !o_pulse && (wait_r != '1)) ? wait_r + 1'b1 : '0;
    end
  end

  a_pulse_spaced :
  assert property (@(posedge i_src_clk) disable iff (!dst_active) !i_pulse || !in_flight)
  else $error("nk_sync_pulse: pulse sent before the last one was delivered");

  a_pulse_running :
  assert property (@(posedge i_src_clk) disable iff (!dst_active) !i_pulse || run)
  else $error("nk_sync_pulse: pulse sent while the destination is held");

  // Nothing delivered that was not sent, so no pulse is duplicated
  a_pulse_sent :
  assert property (@(posedge i_dst_clk) disable iff (!dst_active) !o_pulse || in_flight)
  else $error("nk_sync_pulse: pulse delivered twice or from nothing");

  // Every pulse is delivered within DELIVERY_EDGES destination edges
  a_pulse_delivered :
  assert property (@(posedge i_dst_clk) disable iff (!dst_active) 32'(wait_r) < DELIVERY_EDGES)
  else $error("nk_sync_pulse: pulse not delivered");

`ifndef FORMAL
  a_pulse_single :
  assert property (@(posedge i_dst_clk) disable iff (!run) o_pulse |=> !o_pulse ##1 !o_pulse)
  else $error("nk_sync_pulse: source pulses closer than the destination can separate");
`endif
`endif

endmodule
