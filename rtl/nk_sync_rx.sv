// ============================================================================
// nk_sync_rx.sv : permanence point and implied step of received frames
// ============================================================================

module nk_sync_rx
  import nk_pkg::*;
  import nk_sync_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Only the cable delays and the timing settings are read
    // verilator lint_off UNUSEDSIGNAL
    input nk_cfg_t                      i_cfg,
    input nk_sync_cfg_t                 i_sync_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [         15:0] i_col_num,
    input logic         [TIME_NS_W-1:0] i_col_expect,
    input logic                         i_settling,

    input logic         i_rec_valid,
    input nk_sync_rec_t i_rec,

    output logic           o_valid,
    output nk_sync_frame_t o_frame
);

  localparam int STAGES = 8;

  // ==========================================================================
  // Types taken by the role
  // ==========================================================================

  logic take;

  always_comb begin
    if (i_sync_cfg.cm) begin
      take = (i_rec.ftype == SYNC_TYPE_IN) || (i_rec.ftype == SYNC_TYPE_CS);
    end else begin
      take = i_rec.ftype == SYNC_TYPE_CP;
    end
    take = take && i_rec_valid && i_sync_cfg.enable && !i_settling && (i_rec.port <= PORT_W'(HOST_PORT));
  end

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], take};
    end
  end

  // ==========================================================================
  // Datapath, one add per stage
  // ==========================================================================

  nk_sync_rec_t                       rec_r          [STAGES];
  logic         [         15:0]       cable_r;
  logic         [         15:0]       delta_r;
  logic         [TIME_NS_W-1:0]       expect_r       [STAGES];
  logic         [    KEY_W-1:0]       tc_cable_r;
  logic                               delta_neg_r    [STAGES];
  logic         [         15:0]       delta_mag_r;
  logic         [    KEY_W-1:0]       arrive_r;
  logic         [          3:0][23:0] partial_r;
  logic         [    KEY_W-1:0]       perm_r         [STAGES];
  logic         [         31:0]       pair_low_r;
  logic         [         31:0]       pair_high_r;
  logic         [         47:0]       offset_r;
  logic         [         48:0]       cycle_low_r;
  logic         [         15:0]       expect_high_r;
  logic signed  [    KEY_W-1:0]       step_r;
  logic         [    KEY_W-1:0]       acc_key;

  assign acc_key = {16'd0, i_sync_cfg.acc_window, 16'd0};

  always_ff @(posedge i_clk) begin
    // Stage 1: capture, cable delay and cycle distance
    rec_r[0]       <= i_rec;
    cable_r        <= i_cfg.port[i_rec.port].cable_delay;
    delta_r        <= i_rec.cycle - i_col_num;
    expect_r[0]    <= i_col_expect;

    // Stage 2: transparent clock with the cable, cycle distance magnitude
    tc_cable_r     <= rec_r[0].tc + {32'd0, cable_r, 16'd0};
    delta_neg_r[1] <= delta_r[15];
    delta_mag_r    <= delta_r[15] ? 16'(-delta_r) : delta_r;

    // Stage 3: arrival less transit, partial products of distance and period
    arrive_r       <= rec_r[1].ts[KEY_W-1:0] - tc_cable_r;
    for (int b = 0; b < 4; b++) begin
      partial_r[b] <= delta_mag_r * i_sync_cfg.period[8*b+:8];
    end

    // Stage 4: permanence point, partial sums
    perm_r[3]   <= arrive_r + {16'd0, i_sync_cfg.max_tx_delay, 16'd0};
    pair_low_r  <= {8'd0, partial_r[0]} + {partial_r[1], 8'd0};
    pair_high_r <= {8'd0, partial_r[2]} + {partial_r[3], 8'd0};

    // Stage 5: distance times period, inverted for a cycle behind
    perm_r[4]      <= perm_r[3];
    offset_r       <= ({16'd0, pair_low_r} + {pair_high_r, 16'd0}) ^ {48{delta_neg_r[3]}};

    // The expected instant of the frame's own cycle is summed in two halves to
    // meet the core clock. The low 48 bits and their carry are summed here (the
    // carry-in completes the subtraction for a cycle behind), and the top 16
    // bits a stage later, because only the frame output reads them.

    // Stage 6: expected instant, low bits
    perm_r[5]      <= perm_r[4];
    cycle_low_r    <= {1'b0, expect_r[4][47:0]} + {1'b0, offset_r} + 49'(delta_neg_r[4]);
    expect_high_r  <= expect_r[4][TIME_NS_W-1:48];

    // Stage 7: implied step, expected instant, high bits
    step_r         <= {cycle_low_r[47:0], 16'd0} - perm_r[5];
    expect_r[6]    <= {expect_high_r + {16{delta_neg_r[5]}} + 16'(cycle_low_r[48]), cycle_low_r[47:0]};

    // Stage 8: window
    o_frame.is_cs      <= rec_r[6].ftype == SYNC_TYPE_CS;
    o_frame.master     <= rec_r[6].master;
    o_frame.port       <= rec_r[6].port;
    o_frame.vl         <= rec_r[6].vl;
    o_frame.cycle      <= rec_r[6].cycle;
    o_frame.membership <= rec_r[6].membership;
    o_frame.in_window  <= (step_r <= $signed(acc_key)) && (step_r >= -$signed(acc_key));
    o_frame.step       <= step_r;
    o_frame.expect_ns  <= expect_r[6];

    for (int s = 1; s < STAGES; s++) begin
      rec_r[s] <= rec_r[s-1];
    end
    for (int s = 1; s < 5; s++) begin
      expect_r[s] <= expect_r[s-1];
    end
    for (int s = 2; s < 6; s++) begin
      delta_neg_r[s] <= delta_neg_r[s-1];
    end
  end

  assign o_valid = valid_r[STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_port_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid |-> i_rec.port <= PORT_W'(HOST_PORT));
`endif

endmodule
