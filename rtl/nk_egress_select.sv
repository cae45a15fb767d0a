// ============================================================================
// nk_egress_select.sv : sync, RC and BE frame choice
// ============================================================================

module nk_egress_select
  import nk_pkg::*;
  import nk_queue_pkg::*;
#(
    parameter bit TIMED_SYNC = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                              i_drain,
    input logic [NUM_CLASS_QUEUES-1:0]       i_be_strict,
    input logic [NUM_CLASS_QUEUES-1:0][15:0] i_be_quantum,

    input logic [  NUM_REG_QUEUES-1:0] i_rq_fit,
    input logic [NUM_CLASS_QUEUES-1:0] i_be_known,
    input logic [  NUM_REG_QUEUES-1:0] i_rq_drop,
    input logic [NUM_CLASS_QUEUES-1:0] i_rc_first,
    input logic                        i_first_pass,
    input logic                        i_fit_block,
    input logic                        i_hold,
    input logic                        i_untimed_ok,

    input  logic      [NUM_REG_QUEUES-1:0] i_rq_nonempty,
    input  logic      [NUM_REG_QUEUES-1:0] i_rq_ready,
    input  nk_qhead_t [NUM_REG_QUEUES-1:0] i_rq_head,
    input  logic      [NUM_REG_QUEUES-1:0] i_rq_old,
    output logic                           o_deq_valid,
    output logic      [   REG_QUEUE_W-1:0] o_deq_qid,

    output logic      o_pick_valid,
    output nk_qhead_t o_pick,
    output logic      o_pick_drain,
    output logic      o_pick_guard,
    input  logic      i_pick_ready
);

  localparam int NQ = NUM_CLASS_QUEUES;
  localparam int DEFICIT_W = 17;

  typedef logic [NQ-1:0] qmask_t;
  typedef logic [QUEUE_W-1:0] qidx_t;

  // First set bit after position last, wrapping
  function automatic qidx_t rr_next(qmask_t request, qidx_t last);
    qidx_t winner;
    winner = last;
    for (int step = NQ; step >= 1; step--) begin
      if (request[(int'(last)+step)%NQ]) begin
        winner = qidx_t'((int'(last) + step) % NQ);
      end
    end
    return winner;
  endfunction

  function automatic logic [NUM_REG_QUEUES-1:0] lowest(logic [NUM_REG_QUEUES-1:0] request);
    logic [NUM_REG_QUEUES-1:0] onehot;
    logic                      found;
    onehot = '0;
    found  = 1'b0;
    for (int q = 0; q < NUM_REG_QUEUES; q++) begin
      onehot[q] = request[q] && !found;
      found     = found || request[q];
    end
    return onehot;
  endfunction

  function automatic qidx_t highest(qmask_t request);
    qidx_t winner;
    winner = '0;
    for (int q = 0; q < NQ; q++) begin
      if (request[q]) begin
        winner = qidx_t'(q);
      end
    end
    return winner;
  endfunction

  // One-hot forms of the winners above, for the head muxes
  function automatic qmask_t lowest_bit(qmask_t request);
    qmask_t below;
    below[0] = 1'b0;
    for (int q = 1; q < NQ; q++) begin
      below[q] = below[q-1] || request[q-1];
    end
    return request & ~below;
  endfunction

  function automatic qmask_t highest_bit(qmask_t request);
    qmask_t above;
    above[NQ-1] = 1'b0;
    for (int q = NQ - 2; q >= 0; q--) begin
      above[q] = above[q+1] || request[q+1];
    end
    return request & ~above;
  endfunction

  function automatic qmask_t first_after(qmask_t request, qidx_t last);
    qmask_t upper;
    for (int q = 0; q < NQ; q++) begin
      upper[q] = request[q] && (q > int'(last));
    end
    return lowest_bit((upper != '0) ? upper : request);
  endfunction

  // ==========================================================================
  // Queue views
  // ==========================================================================

  qmask_t rc_nonempty;
  qmask_t be_nonempty;
  qmask_t strict_nonempty;
  qmask_t weighted_nonempty;
  qmask_t be_ready;
  qmask_t rc_fit;
  qmask_t be_fit;
  qmask_t rc_first;
  logic   first_claim;
  logic   sync_nonempty;
  logic   slot_free;
  logic   ahead_ok;

  assign rc_nonempty       = i_rq_nonempty[QID_RC0+:NQ];
  assign be_nonempty       = i_rq_nonempty[QID_BE0+:NQ];
  assign be_ready          = i_rq_ready[QID_BE0+:NQ];
  assign strict_nonempty   = be_nonempty & i_be_strict;
  assign weighted_nonempty = be_nonempty & ~i_be_strict;
  assign sync_nonempty     = i_rq_nonempty[QID_SYNC] && i_rq_fit[QID_SYNC];
  assign slot_free         = !o_pick_valid && !i_hold;
  assign rc_fit            = i_rq_fit[QID_RC0+:NQ];
  assign be_fit            = i_rq_fit[QID_BE0+:NQ];
  assign rc_first          = i_rc_first & rc_nonempty;
  assign first_claim       = i_first_pass;

  // An untimed head is chosen only once the frame before it has left the
  // fetch, so that heads arriving meanwhile still compete
  assign ahead_ok          = i_untimed_ok || (TIMED_SYNC && sync_nonempty);

  // ==========================================================================
  // Deficit round robin
  // ==========================================================================

  qidx_t                          dwrr_ptr_r;
  logic                           dwrr_visit_r;
  logic   [NQ-1:0][DEFICIT_W-1:0] deficit_r;
  logic   [NQ-1:0]                enough;
  qmask_t                         be_known;
  qmask_t                         weighted_fit;
  logic                           dwrr_here;
  logic                           dwrr_wait;
  logic                           dwrr_grant;
  logic                           dwrr_ok;
  logic                           dwrr_advance;
  qidx_t                          dwrr_next;
  logic                           take_dwrr;
  logic                           dwrr_stale_r;

  // The deficit is compared with the head length a cycle ahead, because a
  // compare of a length from the queue with the deficit missed the core
  // clock. The round waits a cycle whenever the compare may be stale, that is
  // after a deficit change and when a head has just changed.
  logic      [NQ-1:0] enough_r;
  nk_qhead_t [NQ-1:0] be_head_r;
  logic      [NQ-1:0] head_moved;
  logic               deficit_moved_r;

  for (genvar q = 0; q < NQ; q++) begin : g_enough
    always_ff @(posedge i_clk) begin
      enough_r[q]  <= (deficit_r[q] >= DEFICIT_W'(i_rq_head[QID_BE0+q].len));
      be_head_r[q] <= i_rq_head[QID_BE0+q];
    end

    assign enough[q]     = enough_r[q];
    assign head_moved[q] = (i_rq_head[QID_BE0+q] != be_head_r[q]);
  end

  // Quanta are configuration, taken a cycle late to keep the port off the add
  logic [NQ-1:0][15:0] quantum_r;

  always_ff @(posedge i_clk) begin
    quantum_r <= i_be_quantum;
  end

  assign be_known = i_be_known;
  assign weighted_fit = weighted_nonempty & be_ready & be_known & be_fit;
  assign dwrr_here = weighted_nonempty[dwrr_ptr_r];

  // A head that waits for its link or for its guard-band margin is neither
  // served nor passed over. The queue shows the served head for one more
  // cycle, so the round also waits a cycle after a take.
  assign dwrr_wait = dwrr_stale_r || deficit_moved_r
                   || (dwrr_here && (!be_ready[dwrr_ptr_r] || !be_known[dwrr_ptr_r]
                                     || head_moved[dwrr_ptr_r]));

  // The quantum is added once per visit, when the head is known to fit
  assign dwrr_grant = !i_drain && !i_fit_block && !dwrr_wait && dwrr_visit_r
                    && weighted_fit[dwrr_ptr_r];
  assign dwrr_ok = !dwrr_wait && !dwrr_visit_r && weighted_fit[dwrr_ptr_r] && enough[dwrr_ptr_r];

  // The round moves only while some weighted head fits, so a window that
  // holds the wire leaves it where it is
  assign dwrr_advance = !i_drain && !i_fit_block && !dwrr_wait && !dwrr_grant && !dwrr_ok
                      && (weighted_fit != '0);
  assign dwrr_next = rr_next(weighted_nonempty, dwrr_ptr_r);

  // A taken frame is charged a cycle later, in the cycle in which the round
  // waits for the queue to show the next head
  logic [LEN_W-1:0] spend_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dwrr_stale_r <= 1'b0;
    end else begin
      dwrr_stale_r <= take_dwrr;
    end
  end

  always_ff @(posedge i_clk) begin
    spend_len_r <= i_rq_head[int'(QID_BE0)+int'(dwrr_ptr_r)].len;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dwrr_ptr_r      <= '0;
      dwrr_visit_r    <= 1'b1;
      deficit_r       <= '0;
      deficit_moved_r <= 1'b0;
    end else if (i_drain) begin
      deficit_r       <= '0;
      deficit_moved_r <= 1'b1;
    end else begin
      deficit_moved_r <= 1'b0;
      if (dwrr_stale_r) begin
        deficit_r[dwrr_ptr_r] <= deficit_r[dwrr_ptr_r] - DEFICIT_W'(spend_len_r);
        deficit_moved_r       <= 1'b1;
      end else if (dwrr_grant) begin
        deficit_r[dwrr_ptr_r] <= deficit_r[dwrr_ptr_r] + DEFICIT_W'(quantum_r[dwrr_ptr_r]);
        dwrr_visit_r          <= 1'b0;
        deficit_moved_r       <= 1'b1;
      end else if (!dwrr_wait && !dwrr_here) begin
        deficit_r[dwrr_ptr_r] <= '0;
        deficit_moved_r       <= (deficit_r[dwrr_ptr_r] != '0);
      end

      if (dwrr_advance) begin
        dwrr_ptr_r   <= dwrr_next;
        dwrr_visit_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Class order
  // ==========================================================================

  qidx_t                    rc_last_r;
  qidx_t                    rc_winner;
  qidx_t                    strict_winner;
  qmask_t                   rc_cand;
  qmask_t                   strict_cand;
  logic                     pick;
  logic                     pick_rc;
  logic   [REG_QUEUE_W-1:0] pick_qid;
  logic   [REG_QUEUE_W-1:0] drain_qid;
  logic   [REG_QUEUE_W-1:0] guard_qid;
  logic   [REG_QUEUE_W-1:0] blocked_qid;
  logic                     guard_drop;
  logic   [REG_QUEUE_W-1:0] old_qid;
  logic                     old_drop;
  qmask_t                   rc_onehot;
  qmask_t                   strict_onehot;
  nk_qhead_t                rc_head;
  nk_qhead_t                strict_head;
  nk_qhead_t                weighted_head;
  nk_qhead_t                sync_head;
  nk_qhead_t                pick_head;
  nk_qhead_t                blocked_head;

  // A held RC head that passes goes ahead of every other RC and BE head
  assign rc_cand       = (first_claim ? rc_first : rc_nonempty) & rc_fit;
  assign strict_cand   = strict_nonempty & be_fit;
  assign rc_winner     = rr_next(rc_cand, rc_last_r);
  assign strict_winner = highest(strict_cand);
  assign rc_onehot     = first_after(rc_cand, rc_last_r);
  assign strict_onehot = highest_bit(strict_cand);

  // Each class has its own head mux, and the class is chosen after them,
  // because one mux behind the class order missed the core clock
  assign weighted_head = i_rq_head[int'(QID_BE0)+int'(dwrr_ptr_r)];
  assign sync_head     = i_rq_head[QID_SYNC];

  always_comb begin
    rc_head     = '0;
    strict_head = '0;
    for (int q = 0; q < NQ; q++) begin
      rc_head     = rc_head | (rc_onehot[q] ? i_rq_head[int'(QID_RC0)+q] : '0);
      strict_head = strict_head | (strict_onehot[q] ? i_rq_head[int'(QID_BE0)+q] : '0);
    end
  end

  // The class is chosen on occupancy and waits a cycle for a pending head.
  // The weighted queue is named whether or not its deficit covers the head,
  // so that the length compare stays off the head mux select.
  always_comb begin
    pick      = 1'b0;
    pick_rc   = 1'b0;
    pick_qid  = QID_SYNC;
    pick_head = sync_head;
    take_dwrr = 1'b0;
    if (sync_nonempty) begin
      pick = i_rq_ready[QID_SYNC];
    end else if (rc_cand != '0) begin
      pick_qid  = QID_RC0 + REG_QUEUE_W'(rc_winner);
      pick_head = rc_head;
      pick      = (rc_onehot & i_rq_ready[QID_RC0+:NQ]) != '0;
      pick_rc   = pick;
    end else if (first_claim) begin
      pick = 1'b0;
    end else if (strict_cand != '0) begin
      pick_qid  = QID_BE0 + REG_QUEUE_W'(strict_winner);
      pick_head = strict_head;
      pick      = (strict_onehot & be_ready) != '0;
    end else begin
      pick_qid  = QID_BE0 + REG_QUEUE_W'(dwrr_ptr_r);
      pick_head = weighted_head;
      pick      = dwrr_ok;
      take_dwrr = dwrr_ok && slot_free && !i_drain && !old_drop && !guard_drop && ahead_ok
                && !i_fit_block;
    end
  end

  // Draining takes any ready queue
  always_comb begin
    drain_qid = '0;
    for (int q = NUM_REG_QUEUES - 1; q >= 0; q--) begin
      if (i_rq_ready[q]) begin
        drain_qid = REG_QUEUE_W'(q);
      end
    end
  end

  // Heads that fit no gap of the schedule
  always_comb begin
    guard_qid = '0;
    for (int q = NUM_REG_QUEUES - 1; q >= 0; q--) begin
      if (i_rq_ready[q] && i_rq_drop[q]) begin
        guard_qid = REG_QUEUE_W'(q);
      end
    end
  end

  assign guard_drop = (i_rq_ready & i_rq_drop) != '0;

  // Heads committed before the port last opened, drained ahead of any choice
  always_comb begin
    old_qid = '0;
    for (int q = NUM_REG_QUEUES - 1; q >= 0; q--) begin
      if (i_rq_ready[q] && i_rq_old[q]) begin
        old_qid = REG_QUEUE_W'(q);
      end
    end
  end

  assign old_drop = (i_rq_ready & i_rq_old) != '0;

  // The queue that the order above names when no head fits. It picks
  // nothing, but its head is still loaded into the pick register.
  assign blocked_qid  = first_claim ? QID_SYNC : QID_BE0 + REG_QUEUE_W'(dwrr_ptr_r);
  assign blocked_head = first_claim ? sync_head : weighted_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rc_last_r <= qidx_t'(NQ - 1);
    end else if (slot_free && !i_drain && !old_drop && !guard_drop && pick_rc && ahead_ok
                 && !i_fit_block) begin
      rc_last_r <= rc_winner;
    end
  end

  // ==========================================================================
  // Pick register
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pick_valid <= 1'b0;
      o_deq_valid  <= 1'b0;
    end else begin
      o_deq_valid <= 1'b0;
      if (o_pick_valid && i_pick_ready) begin
        o_pick_valid <= 1'b0;
      end else if (slot_free) begin
        if (i_drain) begin
          o_pick_valid <= (i_rq_ready != '0);
          o_deq_valid  <= (i_rq_ready != '0);
        end else if (old_drop || guard_drop) begin
          o_pick_valid <= 1'b1;
          o_deq_valid  <= 1'b1;
        end else begin
          o_pick_valid <= pick && ahead_ok && !i_fit_block;
          o_deq_valid  <= pick && ahead_ok && !i_fit_block;
        end
      end
    end
  end

  // Head of a drained or dropped queue
  logic      [NUM_REG_QUEUES-1:0] clear_select;
  nk_qhead_t                      clear_head;

  always_comb begin
    if (i_drain) begin
      clear_select = lowest(i_rq_ready);
    end else if (old_drop) begin
      clear_select = lowest(i_rq_ready & i_rq_old);
    end else begin
      clear_select = lowest(i_rq_ready & i_rq_drop);
    end
    clear_head   = '0;
    for (int q = 0; q < NUM_REG_QUEUES; q++) begin
      clear_head = clear_head | (clear_select[q] ? i_rq_head[q] : '0);
    end
  end

  // The step strobe blocks every fit bit. It arrives too late to pass
  // through the class order, so the choice is made without it and replaced
  // here by the choice with no head fitting.
  always_ff @(posedge i_clk) begin
    if (slot_free) begin
      if (i_drain || old_drop || guard_drop) begin
        o_deq_qid <= i_drain ? drain_qid : (old_drop ? old_qid : guard_qid);
        o_pick    <= clear_head;
      end else if (i_fit_block) begin
        o_deq_qid <= blocked_qid;
        o_pick    <= blocked_head;
      end else begin
        o_deq_qid <= pick_qid;
        o_pick    <= pick_head;
      end
      o_pick_drain <= i_drain || old_drop || guard_drop;
      o_pick_guard <= !i_drain && !old_drop && guard_drop;
    end else if (i_drain) begin
      // A frame chosen before the link went down is drained, even when the
      // link is back before the fetch takes it
      o_pick_drain <= 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pick_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pick_valid && !i_pick_ready |=> o_pick_valid && $stable(
      o_pick
  ))
  else $error("nk_egress_select: pick changed while waiting");

  a_deq_with_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_deq_valid || o_pick_valid)
  else $error("nk_egress_select: dequeue without a pick");

  a_held_rc_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   first_claim && (rc_cand != '0) |-> (rc_onehot & rc_first) != '0)
  else $error("nk_egress_select: another RC head chosen over a held head that passes");

  a_deficit_covers_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !take_dwrr || (deficit_r[dwrr_ptr_r]
                                  >= DEFICIT_W'(i_rq_head[int'(QID_BE0)+int'(dwrr_ptr_r)].len)))
  else $error("nk_egress_select: weighted frame served beyond its deficit");

  a_enough_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !dwrr_wait && dwrr_here |-> enough[dwrr_ptr_r] == (deficit_r[dwrr_ptr_r]
                   >= DEFICIT_W'(i_rq_head[int'(QID_BE0)+int'(dwrr_ptr_r)].len)))
  else $error("nk_egress_select: deficit compare used while stale");

  a_deficit_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !dwrr_grant || (deficit_r[dwrr_ptr_r] < DEFICIT_W'(MAX_STORED_BYTES)))
  else $error("nk_egress_select: deficit grows past one frame");

  a_dwrr_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {take_dwrr, dwrr_grant, dwrr_advance}
  ))
  else $error("nk_egress_select: more than one round step in a cycle");
`endif

endmodule
