// ============================================================================
// nk_lookup_be.sv : BE learning table and its update pipeline
// ============================================================================

module nk_lookup_be
  import nk_pkg::*;
  import nk_classify_pkg::*;
#(
    parameter  int BE_TABLE_SETS = DEFAULT_BE_TABLE_SETS,
    parameter  bit EN_LEARNING   = 1'b1,
    localparam int SET_W         = $clog2(BE_TABLE_SETS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rmw_slot,

    // DA lookups, a cycle ahead of their read, outside the update slot
    input  logic                   i_lk_re,
    input  logic       [VID_W-1:0] i_lk_vid,
    input  logic       [     47:0] i_lk_mac,
    output nk_be_row_t             o_lk_row,

    // Host commands and table reads
    input  logic         i_op_valid,
    input  nk_be_op_t    i_op,
    output logic         o_op_ready,
    output logic         o_op_done,
    output logic         o_op_fail,
    output nk_be_entry_t o_op_entry,

    // Learning and aging
    input  logic             i_learn_valid,
    input  nk_learn_t        i_learn,
    input  logic             i_learn_enable,
    input  logic      [23:0] i_age_period,
    output logic             o_learn_fail,
    output logic             o_learn_lost,

    // Ports with a learning request not yet applied
    output logic [NUM_PORTS-1:0] o_learn_busy,

    output logic o_init_done
);

  localparam int ROW_W = $bits(nk_be_row_t);
  localparam int LEARN_W = $bits(nk_learn_t);
  localparam int LEARN_DEPTH = 16;
  localparam int PEND_W = $clog2(LEARN_DEPTH + 4);
  localparam int AGE_SHIFT = (SET_W < 16) ? 16 - SET_W : 1;

  // ==========================================================================
  // Init sweep
  // ==========================================================================

  logic             init_active_r;
  logic [SET_W-1:0] init_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r <= 1'b1;
      init_set_r    <= '0;
    end else if (init_active_r) begin
      init_set_r <= init_set_r + 1'b1;
      if (init_set_r == SET_W'(BE_TABLE_SETS - 1)) begin
        init_active_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_active_r;

  // ==========================================================================
  // Learn queue
  // ==========================================================================

  logic      learn_push;
  logic      learn_take;
  logic      learn_space;
  logic      learn_pending;
  nk_learn_t learn_head;
  logic      learn_pop;

  assign learn_push = EN_LEARNING && i_learn_valid && i_learn_enable && o_init_done
                    && !i_learn.sa[40];
  assign learn_take = learn_push && learn_space;

  // Occupancy is not needed, because a push is simply refused when full
  // verilator lint_off PINCONNECTEMPTY
  nk_fifo #(
      .WIDTH(LEARN_W),
      .DEPTH(LEARN_DEPTH)
  ) u_learn_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(learn_take),
      .i_wr_data (i_learn),
      .o_wr_ready(learn_space),
      .o_rd_valid(learn_pending),
      .o_rd_data (learn_head),
      .i_rd_ready(learn_pop),
      .o_count   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // A request that finds the queue full is lost and counted. The ingress
  // holds at most one request per port, so this needs a queue misused.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_learn_lost <= 1'b0;
    end else begin
      o_learn_lost <= learn_push && !learn_space;
    end
  end

  // ==========================================================================
  // Aging pace
  // ==========================================================================

  // One set is visited every period * 2^16 / BE_TABLE_SETS cycles, so the
  // whole table is swept once per period. The count runs from 1 to the period
  // to keep a subtraction out of the compare.
  logic [AGE_SHIFT-1:0] age_prescale_r;
  logic [         23:0] age_count_r;
  logic                 age_pending_r;
  logic [    SET_W-1:0] age_set_r;
  logic                 age_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_prescale_r <= '0;
      age_count_r    <= 24'd1;
      age_pending_r  <= 1'b0;
      age_set_r      <= '0;
    end else begin
      age_prescale_r <= age_prescale_r + 1'b1;
      if (!EN_LEARNING || i_age_period == '0 || !o_init_done) begin
        age_count_r   <= 24'd1;
        age_pending_r <= 1'b0;
      end else if (&age_prescale_r) begin
        if (age_count_r >= i_age_period) begin
          age_count_r   <= 24'd1;
          age_pending_r <= 1'b1;
        end else begin
          age_count_r <= age_count_r + 1'b1;
        end
      end
      if (age_issue) begin
        age_pending_r <= 1'b0;
        age_set_r     <= age_set_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic                  issue_valid;
  nk_be_op_t             issue_op;
  logic      [SET_W-1:0] issue_set;
  logic      [SET_W-1:0] key_set;
  logic                  key_op;

  // Host first, then learning, then aging
  always_comb begin
    issue_valid = 1'b0;
    issue_op    = i_op;
    o_op_ready  = i_rmw_slot && o_init_done;
    learn_pop   = 1'b0;
    age_issue   = 1'b0;
    if (i_rmw_slot && o_init_done) begin
      if (i_op_valid) begin
        issue_valid = 1'b1;
      end else if (learn_pending) begin
        issue_valid   = 1'b1;
        learn_pop     = 1'b1;
        issue_op      = '0;
        issue_op.op   = BE_OP_LEARN;
        issue_op.mac  = learn_head.sa;
        issue_op.vid  = learn_head.vid;
        issue_op.port = learn_head.port;
      end else if (age_pending_r) begin
        issue_valid  = 1'b1;
        age_issue    = 1'b1;
        issue_op     = '0;
        issue_op.op  = BE_OP_AGE;
        issue_op.set = BE_SET_MAX_W'(age_set_r);
      end
    end
  end

  nk_be_hash #(
      .SET_W(SET_W)
  ) u_op_hash (
      .i_vid(issue_op.vid),
      .i_mac(issue_op.mac),
      .o_set(key_set)
  );

  assign key_op    = (issue_op.op != BE_OP_READ) && (issue_op.op != BE_OP_AGE);
  assign issue_set = key_op ? key_set : issue_op.set[SET_W-1:0];

  // ==========================================================================
  // Table RAM
  // ==========================================================================

  logic                   ram_we;
  logic       [SET_W-1:0] ram_waddr;
  nk_be_row_t             ram_wdata;
  logic                   ram_re;
  logic       [SET_W-1:0] ram_raddr;
  nk_be_row_t             ram_rdata;
  logic       [SET_W-1:0] lk_set;

  logic                   wr_valid_r;
  logic       [SET_W-1:0] wr_set_r;
  nk_be_row_t             wr_row_r;

  nk_be_hash #(
      .SET_W(SET_W)
  ) u_lk_hash (
      .i_vid(i_lk_vid),
      .i_mac(i_lk_mac),
      .o_set(lk_set)
  );

  assign ram_re    = i_lk_re || issue_valid;
  assign ram_raddr = i_rmw_slot ? issue_set : lk_set;
  assign ram_we    = init_active_r || wr_valid_r;
  assign ram_waddr = init_active_r ? init_set_r : wr_set_r;
  assign ram_wdata = init_active_r ? '0 : wr_row_r;

  // Read address, enable and forwarding compare are taken into the wrapper's
  // register copies in the issue cycle, and the macros are read a cycle later
  nk_ram_1r1w #(
      .DEPTH     (BE_TABLE_SETS),
      .WIDTH     (ROW_W),
      .EARLY_READ(1'b1)
  ) u_table (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  assign o_lk_row = ram_rdata;

  // ==========================================================================
  // Read-modify-write pipeline
  // ==========================================================================

  logic                     read_valid_r;
  nk_be_op_t                read_op_r;
  logic       [  SET_W-1:0] read_set_r;

  logic                     data_valid_r;
  nk_be_op_t                data_op_r;
  logic       [  SET_W-1:0] data_set_r;

  logic                     row_valid_r;
  nk_be_op_t                row_op_r;
  logic       [  SET_W-1:0] row_set_r;
  nk_be_row_t               row_raw_r;
  logic                     row_from_wr_r;
  logic                     row_from_hist1_r;
  logic                     row_from_hist2_r;

  logic                     cmp_valid_r;
  // The key and set of an operation are not needed after the compare
  // verilator lint_off UNUSEDSIGNAL
  nk_be_op_t                cmp_op_r;
  // verilator lint_on UNUSEDSIGNAL
  logic       [  SET_W-1:0] cmp_set_r;
  nk_be_row_t               cmp_row_r;
  logic       [BE_WAYS-1:0] cmp_hit_r;
  logic       [BE_WAYS-1:0] cmp_free_r;

  logic                     wr_next;
  logic                     hist1_valid_r;
  logic       [  SET_W-1:0] hist1_set_r;
  nk_be_row_t               hist1_row_r;
  nk_be_row_t               hist2_row_r;

  nk_be_row_t               row_current;
  logic       [BE_WAYS-1:0] row_hit;
  logic       [BE_WAYS-1:0] row_free;

  // Address stage, the macros are read in the cycle after issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      data_valid_r <= 1'b0;
      row_valid_r  <= 1'b0;
    end else begin
      read_valid_r <= issue_valid;
      data_valid_r <= read_valid_r;
      row_valid_r  <= data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_valid) begin
      read_op_r  <= issue_op;
      read_set_r <= issue_set;
    end
    if (read_valid_r) begin
      data_op_r  <= read_op_r;
      data_set_r <= read_set_r;
    end
  end

  // The read sees every write presented up to its issue cycle. The writes
  // presented in the three cycles after it are forwarded, and the compares
  // are made in the data cycle against the writes as they will stand in the
  // row cycle: the decision in the compare stage, the write register and the
  // first history register.
  always_ff @(posedge i_clk) begin
    if (data_valid_r) begin
      row_op_r         <= data_op_r;
      row_set_r        <= data_set_r;
      row_raw_r        <= ram_rdata;
      row_from_wr_r    <= wr_next && cmp_set_r == data_set_r;
      row_from_hist1_r <= wr_valid_r && wr_set_r == data_set_r;
      row_from_hist2_r <= hist1_valid_r && hist1_set_r == data_set_r;
    end
  end

  // The newest pending write wins
  always_comb begin
    if (row_from_wr_r) begin
      row_current = wr_row_r;
    end else if (row_from_hist1_r) begin
      row_current = hist1_row_r;
    end else if (row_from_hist2_r) begin
      row_current = hist2_row_r;
    end else begin
      row_current = row_raw_r;
    end
  end

  // Way compare
  always_comb begin
    for (int way = 0; way < BE_WAYS; way++) begin
      row_hit[way]  = row_current[way].valid && row_current[way].mac == row_op_r.mac
                   && row_current[way].vid == row_op_r.vid;
      row_free[way] = !row_current[way].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= row_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_valid_r) begin
      cmp_op_r   <= row_op_r;
      cmp_set_r  <= row_set_r;
      cmp_row_r  <= row_current;
      cmp_hit_r  <= row_hit;
      cmp_free_r <= row_free;
    end
  end

  // ==========================================================================
  // Update decision
  // ==========================================================================

  logic                       hit_any;
  logic         [BE_WAYS-1:0] free_first;
  logic         [BE_WAYS-1:0] target;
  nk_be_entry_t               new_entry;
  nk_be_row_t                 new_row;
  logic                       new_we;
  logic                       op_fail;
  logic                       op_done;
  logic                       learn_fail;

  assign hit_any = |cmp_hit_r;

  always_comb begin
    free_first = '0;
    for (int way = BE_WAYS - 1; way >= 0; way--) begin
      if (cmp_free_r[way]) begin
        free_first = BE_WAYS'(1) << way;
      end
    end
  end

  assign target = hit_any ? cmp_hit_r : free_first;

  always_comb begin
    new_entry           = '0;
    new_entry.valid     = 1'b1;
    new_entry.is_static = (cmp_op_r.op == BE_OP_INSERT);
    new_entry.port      = cmp_op_r.port;
    new_entry.vid       = cmp_op_r.vid;
    new_entry.mac       = cmp_op_r.mac;
  end

  always_comb begin
    new_row    = cmp_row_r;
    new_we     = 1'b0;
    op_fail    = 1'b0;
    op_done    = 1'b0;
    learn_fail = 1'b0;
    case (cmp_op_r.op)
      BE_OP_READ: begin
        op_done = 1'b1;
      end

      BE_OP_INSERT: begin
        op_done = 1'b1;
        op_fail = (target == '0);
        new_we  = (target != '0);
        for (int way = 0; way < BE_WAYS; way++) begin
          if (target[way]) begin
            new_row[way] = new_entry;
          end
        end
      end

      BE_OP_DELETE: begin
        op_done = 1'b1;
        op_fail = !hit_any;
        new_we  = hit_any;
        for (int way = 0; way < BE_WAYS; way++) begin
          if (cmp_hit_r[way]) begin
            new_row[way] = '0;
          end
        end
      end

      BE_OP_LEARN: begin
        learn_fail = (target == '0);
        for (int way = 0; way < BE_WAYS; way++) begin
          if (target[way] && !cmp_row_r[way].is_static) begin
            new_row[way] = new_entry;
            new_we       = 1'b1;
          end
        end
      end

      BE_OP_AGE: begin
        new_we = 1'b1;
        for (int way = 0; way < BE_WAYS; way++) begin
          if (cmp_row_r[way].valid && !cmp_row_r[way].is_static) begin
            if (&cmp_row_r[way].age) begin
              new_row[way] = '0;
            end else begin
              new_row[way].age = cmp_row_r[way].age + 1'b1;
            end
          end
        end
      end

      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Write and history
  // ==========================================================================

  assign wr_next = cmp_valid_r && new_we;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r    <= 1'b0;
      hist1_valid_r <= 1'b0;
      o_op_done     <= 1'b0;
      o_op_fail     <= 1'b0;
      o_learn_fail  <= 1'b0;
    end else begin
      wr_valid_r    <= wr_next;
      hist1_valid_r <= wr_valid_r;
      o_op_done     <= cmp_valid_r && op_done;
      o_op_fail     <= cmp_valid_r && op_fail;
      o_learn_fail  <= cmp_valid_r && learn_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_valid_r) begin
      wr_set_r   <= cmp_set_r;
      wr_row_r   <= new_row;
      o_op_entry <= cmp_row_r[cmp_op_r.way];
    end
    hist1_set_r <= wr_set_r;
    hist1_row_r <= wr_row_r;
    hist2_row_r <= hist1_row_r;
  end

  // ==========================================================================
  // Learning requests not yet applied, per port
  // ==========================================================================

  // A request leaves the count in its compare cycle, so that a lookup
  // accepted in the next cycle reads the table after the write.
  logic                             learn_applied;
  logic [NUM_PORTS-1:0]             pend_up;
  logic [NUM_PORTS-1:0]             pend_down;
  logic [NUM_PORTS-1:0][PEND_W-1:0] pend_r;

  assign learn_applied = cmp_valid_r && cmp_op_r.op == BE_OP_LEARN;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      pend_up[port]      = learn_take && i_learn.port == PORT_W'(port);
      pend_down[port]    = learn_applied && cmp_op_r.port == PORT_W'(port);
      o_learn_busy[port] = pend_r[port] != '0 || pend_up[port];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (pend_up[port] && !pend_down[port]) begin
          pend_r[port] <= pend_r[port] + 1'b1;
        end else if (pend_down[port] && !pend_up[port]) begin
          pend_r[port] <= pend_r[port] - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Lookups and updates own alternate cycles
  a_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_lk_re && issue_valid));

  a_lookup_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_lk_re && i_rmw_slot));

  // Forwarding needs operations at least two cycles apart
  a_op_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_valid_r && issue_valid));

  a_single_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cmp_valid_r || $onehot0(cmp_hit_r));

  a_no_op_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(init_active_r && issue_valid));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_pend_checks
    a_pend_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_down[port] |-> pend_r[port] != '0);

    a_pend_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_r[port] <= PEND_W'(LEARN_DEPTH + 3));
  end

  a_learn_port_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !learn_take || 32'(i_learn.port) < NUM_PORTS);
`endif

endmodule
