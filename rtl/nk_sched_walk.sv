// ============================================================================
// nk_sched_walk.sv : schedule entry walk and window stream
// ============================================================================

module nk_sched_walk
  import nk_pkg::*;
  import nk_sched_pkg::*;
#(
    parameter  int PORT_ID     = 0,
    parameter  int SCHED_DEPTH = DEFAULT_SCHED_DEPTH,
    localparam int IDX_W       = $clog2(SCHED_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Walk control from the cycle tracking
    input  logic                   i_flush,
    input  logic                   i_load,
    input  logic                   i_load_ahead,
    input  logic                   i_load_bank,
    input  logic [  TIME_NS_W-1:0] i_load_base,
    input  logic [           31:0] i_load_len,
    input  logic [SCHED_CNT_W-1:0] i_load_count,
    input  logic [SCHED_CNT_W-1:0] i_load_first,
    input  logic                   i_keep,
    input  logic [  TIME_NS_W-1:0] i_floor,
    input  logic                   i_host_read,
    output logic                   o_active,
    output logic                   o_ahead,
    output logic                   o_bank,
    output logic                   o_idle,

    // Entry reads, data two cycles after the read
    output logic                        o_rd_valid,
    output logic                        o_rd_bank,
    output logic            [IDX_W-1:0] o_rd_idx,
    input  nk_sched_entry_t             i_rd_data,

    // Windows in start order
    output logic    o_win_valid,
    output nk_win_t o_win,
    input  logic    i_win_take,

    // Entries out of order
    input  logic             i_rearm,
    output logic      [31:0] o_order_errors,
    output logic             o_fault_req,
    output nk_fault_t        o_fault,
    input  logic             i_fault_ack
);

  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // ==========================================================================
  // Reads
  // ==========================================================================

  // One entry is read per cycle while the queue behind the RAM has room for
  // every read in flight, so skipped entries cost one cycle each
  logic                     active_r;
  logic                     ahead_r;
  logic                     bank_r;
  logic [    TIME_NS_W-1:0] base_r;
  logic [             31:0] len_r;
  logic [  SCHED_CNT_W-1:0] count_r;
  logic [  SCHED_CNT_W-1:0] idx_r;
  logic                     issued;
  logic                     read_r;
  logic                     data_r;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic                     room;

  assign issued     = (idx_r == count_r);
  assign room       = (32'(queue_count) + 32'(read_r) + 32'(data_r)) < QUEUE_DEPTH;
  assign o_rd_valid = active_r && !issued && room && !i_host_read && !i_flush && !i_load;
  assign o_rd_bank  = bank_r;
  assign o_rd_idx   = idx_r[IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      ahead_r  <= 1'b0;
      bank_r   <= 1'b0;
      idx_r    <= '0;
      count_r  <= '0;
      read_r   <= 1'b0;
      data_r   <= 1'b0;
    end else begin
      read_r <= o_rd_valid;
      data_r <= read_r && !i_flush;
      if (o_rd_valid) begin
        idx_r <= idx_r + 1'b1;
      end
      if (i_flush) begin
        active_r <= 1'b0;
        ahead_r  <= 1'b0;
      end
      if (i_load) begin
        active_r <= 1'b1;
        ahead_r  <= i_load_ahead;
        bank_r   <= i_load_bank;
        idx_r    <= i_load_first;
        count_r  <= i_load_count;
      end else if (i_keep) begin
        ahead_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      base_r <= i_load_base;
      len_r  <= i_load_len;
    end
  end

  // ==========================================================================
  // Entry queue and order check
  // ==========================================================================

  logic                       queue_valid;
  nk_sched_entry_t            head;
  logic                       pop;
  logic                       first_r;
  logic            [    31:0] last_off_r;
  logic                       in_order;
  logic                       a_valid_r;
  logic            [    32:0] a_lo_r;
  logic            [    31:0] a_hi_r;
  logic            [    31:0] a_hi_inc_r;
  logic            [    31:0] a_cycle_len_r;
  logic            [    31:0] a_len_r;
  logic            [VL_W-1:0] a_vl_r;
  logic                       a_sync_r;
  logic                       a_free;
  logic                       out_free;
  logic            [    31:0] a_hi;
  logic                       a_fresh;

  nk_fifo #(
      .WIDTH($bits(nk_sched_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_entry_queue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n && !i_flush),
      .i_wr_valid(data_r && !i_flush),
      .i_wr_data (i_rd_data),
      // verilator lint_off PINCONNECTEMPTY
      .o_wr_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .o_rd_valid(queue_valid),
      .o_rd_data (head),
      .i_rd_ready(pop),
      .o_count   (queue_count)
  );

  assign out_free = !o_win_valid || i_win_take;
  assign a_free = !a_valid_r || out_free;
  assign in_order = (first_r || (head.offset > last_off_r)) && (head.offset < len_r);
  assign pop = queue_valid && (!in_order || a_free) && !i_flush;
  // The count leaves out a flush of this cycle, so idle comes from flops only
  assign o_idle = !active_r || (issued && !read_r && !data_r && (queue_count == '0));

  // A window at or before the floor is dropped here, one cycle each
  assign a_hi = a_lo_r[32] ? a_hi_inc_r : a_hi_r;
  assign a_fresh  = (a_hi > i_floor[63:32]) || ((a_hi == i_floor[63:32]) && (a_lo_r[31:0] > i_floor[31:0]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r     <= 1'b1;
      a_valid_r   <= 1'b0;
      o_win_valid <= 1'b0;
    end else begin
      if (i_win_take) begin
        o_win_valid <= 1'b0;
      end
      if (a_valid_r && !a_fresh) begin
        a_valid_r <= 1'b0;
      end else if (a_valid_r && out_free) begin
        a_valid_r   <= 1'b0;
        o_win_valid <= 1'b1;
      end
      if (pop && in_order) begin
        first_r   <= 1'b0;
        a_valid_r <= 1'b1;
      end
      if (i_flush) begin
        a_valid_r   <= 1'b0;
        o_win_valid <= 1'b0;
      end
      if (i_load) begin
        first_r <= 1'b1;
      end
    end
  end

  // Window start, low half first
  always_ff @(posedge i_clk) begin
    if (pop && in_order) begin
      last_off_r    <= head.offset;
      a_lo_r        <= {1'b0, base_r[31:0]} + {1'b0, head.offset};
      a_hi_r        <= base_r[63:32];
      a_hi_inc_r    <= base_r[63:32] + 32'd1;
      a_cycle_len_r <= len_r;
      a_len_r       <= head.len;
      a_vl_r        <= head.vl;
      a_sync_r      <= head.sync;
    end

    if (a_valid_r && out_free) begin
      o_win.start     <= {a_lo_r[32] ? a_hi_inc_r : a_hi_r, a_lo_r[31:0]};
      o_win.cycle_len <= a_cycle_len_r;
      o_win.len       <= a_len_r;
      o_win.vl        <= a_vl_r;
      o_win.sync      <= a_sync_r;
    end
  end

  assign o_active = active_r;
  assign o_ahead  = ahead_r;
  assign o_bank   = bank_r;

  // ==========================================================================
  // Order faults
  // ==========================================================================

  // ORDER_ERRORS counts every skip, and one fault is logged per start or swap.
  // The acknowledge comes a cycle after the record was read, so it does not
  // clear a fault logged in between.
  logic      order_logged_r;
  logic      fault_pend_r;
  logic      fault_new_r;
  nk_fault_t fault_r;
  logic      skip;
  logic      log_fault;

  assign skip = pop && !in_order;
  assign log_fault = skip && !order_logged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_order_errors <= '0;
      order_logged_r <= 1'b0;
      fault_pend_r   <= 1'b0;
      fault_new_r    <= 1'b0;
    end else begin
      fault_new_r <= log_fault;
      if (i_fault_ack && !fault_new_r) begin
        fault_pend_r <= 1'b0;
      end
      if (skip) begin
        o_order_errors <= o_order_errors + 1'b1;
      end
      if (log_fault) begin
        order_logged_r <= 1'b1;
        fault_pend_r   <= 1'b1;
      end
      if (i_rearm) begin
        order_logged_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (log_fault) begin
      fault_r <= '{code: FAULT_SCHED_ORDER, port: PORT_W'(PORT_ID), vl: head.vl};
    end
  end

  assign o_fault_req = fault_pend_r;
  assign o_fault     = fault_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_win_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_win_valid && !i_win_take && !i_flush |=> o_win_valid && $stable(
      o_win
  ));

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_take |-> o_win_valid);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_r |-> 32'(queue_count) < QUEUE_DEPTH);

  a_idx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> 32'(idx_r) < SCHED_DEPTH);

  a_win_after_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_valid |-> o_win.start > i_floor);

  a_ahead_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    a_valid_r && o_win_valid |-> {a_lo_r[32] ? a_hi_inc_r : a_hi_r, a_lo_r[31:0]} > o_win.start);
`endif

endmodule
