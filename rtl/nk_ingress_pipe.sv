// ============================================================================
// nk_ingress_pipe.sv : shared classification request and verdict pipeline
// ============================================================================

module nk_ingress_pipe
  import nk_pkg::*;
  import nk_classify_pkg::*;
#(
    parameter  int NUM_VLS        = DEFAULT_NUM_VLS,
    parameter  bit EN_RC_POLICING = 1'b1,
    localparam int VL_IDX_W       = $clog2(NUM_VLS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Port requests and frames in flight
    input  logic         [NUM_PORTS-1:0] i_req_valid,
    input  nk_lkup_req_t [NUM_PORTS-1:0] i_req,
    output logic         [NUM_PORTS-1:0] o_req_grant,
    input  nk_flight_t   [NUM_PORTS-1:0] i_flight,

    // Schedule cycles of the network ports
    input nk_sched_cyc_t [NUM_NET_PORTS-1:0] i_sched_cyc,

    // Lookup
    output logic         o_lk_req_valid,
    output nk_lkup_req_t o_lk_req,
    input  logic         i_lk_req_ready,
    input  logic         i_lk_rsp_valid,
    input  nk_lkup_rsp_t i_lk_rsp,

    // Verdicts to the ports
    output logic        [NUM_PORTS-1:0] o_verdict_valid,
    output nk_verdict_t                 o_verdict,

    // Retirement after a good end
    input  logic         [NUM_PORTS-1:0] i_retire_valid,
    input  nk_retire_t   [NUM_PORTS-1:0] i_retire,
    output logic         [NUM_PORTS-1:0] o_retire_ready,
    output logic                         o_learn_valid,
    output nk_learn_t                    o_learn,
    output logic                         o_sync_rec_valid,
    output nk_sync_rec_t                 o_sync_rec,

    // Policing state
    output logic                 o_police_read_valid,
    output logic [ VL_IDX_W-1:0] o_police_read_vl,
    input  logic                 i_police_data_valid,
    input  logic [TIME_NS_W-1:0] i_police_next,
    output logic                 o_police_write_valid,
    output logic [ VL_IDX_W-1:0] o_police_write_vl,
    output logic [TIME_NS_W-1:0] o_police_write_next,

    // Per-VL statistics
    output logic                o_stats_valid,
    output logic [VL_IDX_W-1:0] o_stats_vl,
    output logic [         1:0] o_stats_kind,

    // Drop counters and faults
    output nk_cnt_ev_t [NUM_PORTS-1:0] o_cnt_ev,
    output logic                       o_fault_valid,
    output nk_fault_t                  o_fault
);

  localparam int STAT_ACCEPTED = 0;
  localparam int STAT_WINDOW = 1;
  localparam int STAT_POLICE = 2;

  // ==========================================================================
  // Request arbiter
  // ==========================================================================

  logic [NUM_PORTS-1:0] rr_mask_r;
  logic [NUM_PORTS-1:0] grant_r;
  logic [NUM_PORTS-1:0] request;
  logic [NUM_PORTS-1:0] masked;
  logic [NUM_PORTS-1:0] pick;
  logic                 out_free;

  // The grant is registered, so a port still shows the request taken in the
  // previous cycle and is left out of this cycle's choice
  assign out_free = !o_lk_req_valid || i_lk_req_ready;
  assign request  = i_req_valid & ~grant_r;
  assign masked   = request & rr_mask_r;

  // Round robin: ports above the last grant first, then from port 0
  always_comb begin
    pick = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (request[port]) begin
        pick = NUM_PORTS'(1) << port;
      end
    end
    if (masked != '0) begin
      pick = '0;
      for (int port = NUM_PORTS - 1; port >= 0; port--) begin
        if (masked[port]) begin
          pick = NUM_PORTS'(1) << port;
        end
      end
    end
  end

  assign o_req_grant = grant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lk_req_valid <= 1'b0;
      grant_r        <= '0;
      rr_mask_r      <= '1;
    end else begin
      grant_r <= out_free ? pick : '0;
      if (out_free) begin
        o_lk_req_valid <= |pick;
        if (|pick) begin
          rr_mask_r <= ~((pick << 1) - 1'b1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (pick[port]) begin
          o_lk_req <= i_req[port];
        end
      end
    end
  end

  // ==========================================================================
  // Response pipeline
  // ==========================================================================

  typedef struct packed {
    nk_lkup_rsp_t         rsp;
    logic                 police;
    logic [TIME_NS_W-1:0] arrival;
    logic [TIME_NS_W-1:0] ts_ns;
    logic                 sync_ok;
  } stage_t;

  logic       [6:1] valid_r;
  stage_t           s1_r;
  stage_t           s2_r;
  stage_t           s3_r;
  stage_t           s4_r;
  stage_t           s5_r;
  // The later stages no longer need the timestamps
  // verilator lint_off UNUSEDSIGNAL
  stage_t           s6_r;
  // verilator lint_on UNUSEDSIGNAL
  stage_t           s1_nxt;
  nk_flight_t       flight;
  logic       [7:0] sync_type;

  assign flight    = i_flight[i_lk_rsp.port];
  assign sync_type = flight.sync_type;

  // The payload of a sync frame must agree with its VL entry
  always_comb begin
    s1_nxt = '0;
    s1_nxt.rsp = i_lk_rsp;
    s1_nxt.police  = EN_RC_POLICING && i_lk_rsp.verdict == VERDICT_FORWARD
                  && i_lk_rsp.cls == CLASS_RC;
    s1_nxt.arrival = flight.arrival;
    s1_nxt.ts_ns = flight.ts_ns;
    s1_nxt.sync_ok = flight.sync_format && sync_type >= SYNC_TYPE_IN && sync_type <= SYNC_TYPE_CP
                  && i_lk_rsp.entry.sync_types[sync_type[1:0]-2'd1]
                  && flight.sync_master == {5'd0, i_lk_rsp.entry.sync_master};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[5:1], i_lk_rsp_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lk_rsp_valid) begin
      s1_r <= s1_nxt;
    end
    if (valid_r[1]) begin
      s2_r <= s1_r;
    end
    if (valid_r[2]) begin
      s3_r <= s2_r;
    end
    if (valid_r[3]) begin
      s4_r <= s3_r;
    end
    if (valid_r[4]) begin
      s5_r <= s4_r;
    end
    if (valid_r[5]) begin
      s6_r <= s5_r;
    end
  end

  // Policing state read, issued with the lookup response so that its data
  // comes with stage 3
  assign o_police_read_valid = i_lk_rsp_valid && s1_nxt.police;
  assign o_police_read_vl    = i_lk_rsp.vl[VL_IDX_W-1:0];

  // ==========================================================================
  // Policing arithmetic
  // ==========================================================================

  // Accept when arrival + jitter >= next, then next = max(arrival, next) + gap.
  // The 64-bit sums are split into 32-bit halves over four stages.
  logic [TIME_NS_W-1:0] prev_nxt;
  logic [TIME_NS_W-1:0] a_prev_r;
  logic [         32:0] a_tj_lo_r;
  logic [         31:0] a_arrival_hi_inc_r;
  logic                 a_hi_gt_r;
  logic                 a_hi_eq_r;
  logic                 a_lo_ge_r;

  logic [TIME_NS_W-1:0] b_prev_r;
  logic [TIME_NS_W-1:0] b_tj_r;
  logic [TIME_NS_W-1:0] b_base_r;

  logic                 c_hi_gt_r;
  logic                 c_hi_eq_r;
  logic                 c_lo_ge_r;
  logic [         32:0] c_next_lo_r;
  logic [         31:0] c_base_hi_r;
  logic [         31:0] c_base_hi_inc_r;

  logic                 police_accept;
  logic [TIME_NS_W-1:0] police_next;

  assign prev_nxt = i_police_next;

  // Stage A
  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      a_prev_r           <= prev_nxt;
      a_tj_lo_r          <= {1'b0, s3_r.arrival[31:0]} + {1'b0, s3_r.rsp.entry.rc_jitter};
      a_arrival_hi_inc_r <= s3_r.arrival[63:32] + 1'b1;
      a_hi_gt_r          <= s3_r.arrival[63:32] > prev_nxt[63:32];
      a_hi_eq_r          <= s3_r.arrival[63:32] == prev_nxt[63:32];
      a_lo_ge_r          <= s3_r.arrival[31:0] >= prev_nxt[31:0];
    end
  end

  // Stage B
  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      b_prev_r <= a_prev_r;
      b_tj_r   <= {a_tj_lo_r[32] ? a_arrival_hi_inc_r : s4_r.arrival[63:32], a_tj_lo_r[31:0]};
      b_base_r <= (a_hi_gt_r || (a_hi_eq_r && a_lo_ge_r)) ? s4_r.arrival : a_prev_r;
    end
  end

  // Stage C
  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      c_hi_gt_r       <= b_tj_r[63:32] > b_prev_r[63:32];
      c_hi_eq_r       <= b_tj_r[63:32] == b_prev_r[63:32];
      c_lo_ge_r       <= b_tj_r[31:0] >= b_prev_r[31:0];
      c_next_lo_r     <= {1'b0, b_base_r[31:0]} + {1'b0, s5_r.rsp.entry.rc_gap};
      c_base_hi_r     <= b_base_r[63:32];
      c_base_hi_inc_r <= b_base_r[63:32] + 1'b1;
    end
  end

  // Stage D
  assign police_accept = c_hi_gt_r || (c_hi_eq_r && c_lo_ge_r);
  assign police_next   = {c_next_lo_r[32] ? c_base_hi_inc_r : c_base_hi_r, c_next_lo_r[31:0]};

  // ==========================================================================
  // Acceptance window
  // ==========================================================================

  // The SFD time t is placed in the current or previous cycle of the ingress
  // port and t - C is compared with the window of that cycle's bank. Whole ns
  // decide, because C and the window edges are whole ns. Every 64-bit compare
  // and difference is split into halves over four stages.
  nk_sched_cyc_t        cyc;
  logic                 w1_sched_r;
  logic                 w1_running_r;
  logic                 w1_prev_valid_r;
  logic                 w1_cur_bank_r;
  logic                 w1_prev_bank_r;
  logic                 w1_cur_hi_gt_r;
  logic                 w1_cur_hi_eq_r;
  logic                 w1_cur_lo_ge_r;
  logic          [32:0] w1_cur_dlo_r;
  logic          [31:0] w1_cur_dhi_r;
  logic                 w1_prev_hi_gt_r;
  logic                 w1_prev_hi_eq_r;
  logic                 w1_prev_lo_ge_r;
  logic          [32:0] w1_prev_dlo_r;
  logic          [31:0] w1_prev_dhi_r;

  logic                 in_cur;
  logic                 in_prev;
  logic          [32:0] sel_dlo;
  logic          [31:0] sel_dhi;
  logic                 sel_bank;
  logic                 sel_near;
  logic                 w2_valid_r;
  logic          [31:0] w2_dist_r;
  logic          [31:0] w2_offset_r;
  logic          [31:0] w2_width_r;

  logic                 w3_valid_r;
  logic          [31:0] w3_dist_r;
  logic                 w3_ge_r;
  logic          [32:0] w3_end_r;
  logic                 w4_inside_r;

  assign cyc = i_sched_cyc[s2_r.rsp.port[$clog2(NUM_NET_PORTS)-1:0]];

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      w1_sched_r      <= 32'(s2_r.rsp.port) < NUM_NET_PORTS;
      w1_running_r    <= cyc.running;
      w1_prev_valid_r <= cyc.prev_valid;
      w1_cur_bank_r   <= cyc.cur_bank;
      w1_prev_bank_r  <= cyc.prev_bank;
      w1_cur_hi_gt_r  <= s2_r.ts_ns[63:32] > cyc.cur_start[63:32];
      w1_cur_hi_eq_r  <= s2_r.ts_ns[63:32] == cyc.cur_start[63:32];
      w1_cur_lo_ge_r  <= s2_r.ts_ns[31:0] >= cyc.cur_start[31:0];
      w1_cur_dlo_r    <= {1'b0, s2_r.ts_ns[31:0]} - {1'b0, cyc.cur_start[31:0]};
      w1_cur_dhi_r    <= s2_r.ts_ns[63:32] - cyc.cur_start[63:32];
      w1_prev_hi_gt_r <= s2_r.ts_ns[63:32] > cyc.prev_start[63:32];
      w1_prev_hi_eq_r <= s2_r.ts_ns[63:32] == cyc.prev_start[63:32];
      w1_prev_lo_ge_r <= s2_r.ts_ns[31:0] >= cyc.prev_start[31:0];
      w1_prev_dlo_r   <= {1'b0, s2_r.ts_ns[31:0]} - {1'b0, cyc.prev_start[31:0]};
      w1_prev_dhi_r   <= s2_r.ts_ns[63:32] - cyc.prev_start[63:32];
    end
  end

  // Cycle that contains t, and t - C when it is below 2^32 ns
  assign in_cur = w1_sched_r && w1_running_r
               && (w1_cur_hi_gt_r || (w1_cur_hi_eq_r && w1_cur_lo_ge_r));
  assign in_prev = w1_sched_r && w1_running_r && w1_prev_valid_r
                && (w1_prev_hi_gt_r || (w1_prev_hi_eq_r && w1_prev_lo_ge_r));
  assign sel_dlo = in_cur ? w1_cur_dlo_r : w1_prev_dlo_r;
  assign sel_dhi = in_cur ? w1_cur_dhi_r : w1_prev_dhi_r;
  assign sel_bank = in_cur ? w1_cur_bank_r : w1_prev_bank_r;
  assign sel_near = (sel_dhi == '0 && !sel_dlo[32]) || (sel_dhi == 32'd1 && sel_dlo[32]);

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      w2_valid_r  <= (in_cur || in_prev) && sel_near;
      w2_dist_r   <= sel_dlo[31:0];
      w2_offset_r <= sel_bank ? s3_r.rsp.entry.win_offset1 : s3_r.rsp.entry.win_offset0;
      w2_width_r  <= sel_bank ? s3_r.rsp.entry.win_width1 : s3_r.rsp.entry.win_width0;
    end
    if (valid_r[4]) begin
      w3_valid_r <= w2_valid_r;
      w3_dist_r  <= w2_dist_r;
      w3_ge_r    <= w2_dist_r >= w2_offset_r;
      w3_end_r   <= {1'b0, w2_offset_r} + {1'b0, w2_width_r};
    end
    if (valid_r[5]) begin
      w4_inside_r <= w3_valid_r && w3_ge_r && ({1'b0, w3_dist_r} < w3_end_r);
    end
  end

  // ==========================================================================
  // Verdict
  // ==========================================================================

  nk_lkup_rsp_t rsp;
  logic         forward_verdict;
  logic         vl_error;
  logic         vlan_drop;
  logic         window_drop;
  logic         police_drop;
  logic         sync_drop;
  logic         no_dest;
  logic         forward;
  logic         critical;
  nk_fault_e    fault_code;
  nk_verdict_t  verdict;

  assign rsp = s6_r.rsp;
  assign forward_verdict = rsp.verdict == VERDICT_FORWARD;
  assign vl_error = rsp.verdict == VERDICT_VL_ERROR;
  assign vlan_drop = rsp.verdict == VERDICT_VLAN;
  assign sync_drop = forward_verdict && rsp.cls == CLASS_SYNC && !s6_r.sync_ok;
  assign window_drop     = forward_verdict && rsp.cls == CLASS_TT && rsp.entry.win_enable
                        && !w4_inside_r;
  assign police_drop = s6_r.police && !police_accept;
  assign no_dest = forward_verdict && !sync_drop && !window_drop && !police_drop && rsp.mask == '0;
  assign forward = forward_verdict && !sync_drop && !window_drop && !police_drop && rsp.mask != '0;
  assign critical = forward_verdict && rsp.cls != CLASS_BE;

  // Fault code, the reason of a VL error taken from the entry and DA
  always_comb begin
    if (sync_drop) begin
      fault_code = FAULT_SYNC_PAYLOAD;
    end else if (window_drop) begin
      fault_code = FAULT_TT_WINDOW;
    end else if (!rsp.entry.valid || rsp.entry.cls == CLASS_BE) begin
      fault_code = FAULT_VL_UNKNOWN;
    end else if (rsp.entry.in_port != rsp.port) begin
      fault_code = FAULT_VL_PORT;
    end else begin
      fault_code = FAULT_VL_DA;
    end
  end

  always_comb begin
    verdict             = '0;
    verdict.forward     = forward;
    verdict.cls         = rsp.cls;
    verdict.mask        = rsp.mask;
    verdict.queue       = rsp.queue;
    verdict.vl          = rsp.vl;
    verdict.tt_limit    = (rsp.cls == CLASS_TT) ? rsp.entry.tt_limit : '0;
    verdict.police      = s6_r.police && police_accept;
    verdict.police_next = police_next;
    verdict.learn       = forward_verdict && rsp.cls == CLASS_BE;
    verdict.sync_rec    = forward_verdict && rsp.cls == CLASS_SYNC && !sync_drop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_verdict_valid <= '0;
      o_cnt_ev        <= '0;
      o_fault_valid   <= 1'b0;
      o_stats_valid   <= 1'b0;
    end else begin
      o_verdict_valid <= '0;
      o_cnt_ev        <= '0;
      o_fault_valid   <= valid_r[6] && (vl_error || sync_drop || window_drop);
      o_stats_valid   <= valid_r[6] && critical && (forward || window_drop || police_drop);
      if (valid_r[6]) begin
        o_verdict_valid[rsp.port]            <= 1'b1;
        o_cnt_ev[rsp.port][CNT_DROP_VL]      <= vl_error || sync_drop;
        o_cnt_ev[rsp.port][CNT_DROP_VLAN]    <= vlan_drop;
        o_cnt_ev[rsp.port][CNT_DROP_WINDOW]  <= window_drop;
        o_cnt_ev[rsp.port][CNT_DROP_POLICE]  <= police_drop;
        o_cnt_ev[rsp.port][CNT_DROP_NO_DEST] <= no_dest;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      o_verdict <= verdict;
      o_fault <= '{code: fault_code, port: rsp.port, vl: rsp.vl};
      o_stats_vl <= rsp.vl[VL_IDX_W-1:0];
      o_stats_kind <= window_drop ? 2'(STAT_WINDOW)
                    : police_drop ? 2'(STAT_POLICE) : 2'(STAT_ACCEPTED);
    end
  end

  // ==========================================================================
  // Retirement
  // ==========================================================================

  logic       [NUM_PORTS-1:0] retire_ready_r;
  logic       [NUM_PORTS-1:0] retire_request;
  logic       [NUM_PORTS-1:0] retire_pick;
  nk_retire_t                 retire;

  // The work is done in the cycle of the pick and the ready follows a cycle
  // later, while the port still shows its retirement. Each port holds one
  // retirement at most, so fixed priority cannot starve.
  assign retire_request = i_retire_valid & ~retire_ready_r;

  always_comb begin
    retire_pick = '0;
    retire      = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (retire_request[port]) begin
        retire_pick = NUM_PORTS'(1) << port;
        retire      = i_retire[port];
      end
    end
  end

  assign o_retire_ready       = retire_ready_r;
  assign o_police_write_valid = |retire_pick && retire.police;
  assign o_police_write_vl    = retire.vl[VL_IDX_W-1:0];
  assign o_police_write_next  = retire.police_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_ready_r   <= '0;
      o_learn_valid    <= 1'b0;
      o_sync_rec_valid <= 1'b0;
    end else begin
      retire_ready_r   <= retire_pick;
      o_learn_valid    <= |retire_pick && retire.learn;
      o_sync_rec_valid <= |retire_pick && retire.sync;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|retire_pick) begin
      o_learn    <= retire.learn_req;
      o_sync_rec <= retire.sync_rec;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_lk_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lk_req_valid && !i_lk_req_ready |=> o_lk_req_valid && $stable(
      o_lk_req
  ));

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_grant));

  // A request stays up until its registered grant
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_grant & ~i_req_valid) == '0);

  // The grant goes to the port whose request was just registered
  a_grant_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_grant == '0 || (o_lk_req_valid && o_req_grant[o_lk_req.port]));

  a_rsp_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_lk_rsp_valid && valid_r[1]));

  a_rsp_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_lk_rsp_valid || 32'(i_lk_rsp.port) < NUM_PORTS);

  a_police_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(valid_r[3] && s3_r.police) || i_police_data_valid);

  a_known_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !valid_r[6] || forward_verdict || vl_error || vlan_drop);

  a_retire_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_retire_ready));

  a_retire_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_retire_ready & ~i_retire_valid) == '0);
`endif

endmodule
