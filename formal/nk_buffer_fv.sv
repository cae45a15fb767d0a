// ============================================================================
// nk_buffer_fv.sv : shared buffer proof harness
// ============================================================================

module nk_buffer_fv
  import nk_pkg::*;
  import nk_buffer_pkg::*;
#(
    parameter  int NUM_CELLS  = 8,
    parameter  int IN_PORTS   = 2,
    parameter  int OUT_PORTS  = 2,
    parameter  bit TAIL_PROOF = 1'b0,
    localparam int CELL_W     = $clog2(NUM_CELLS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      [    IN_PORTS-1:0]                                   i_valid,
    input logic      [    IN_PORTS-1:0]                                   i_sof,
    input logic      [    IN_PORTS-1:0]                                   i_eof,
    input logic      [    IN_PORTS-1:0]                                   i_err,
    input nk_class_e [    IN_PORTS-1:0]                                   i_cls,
    input logic      [    IN_PORTS-1:0][   OUT_PORTS-1:0]                 i_mask,
    input logic      [NUM_QCLASSES-1:0][  CELL_CNT_W-1:0]                 i_quota,
    input logic      [   OUT_PORTS-1:0][NUM_QCLASSES-1:0][CELL_CNT_W-1:0] i_backlog,
    input logic      [   OUT_PORTS-1:0]                                   i_link_up,
    input logic      [   OUT_PORTS-1:0]                                   i_tt_active,
    input logic      [   OUT_PORTS-1:0]                                   i_rel_valid,
    input logic      [   OUT_PORTS-1:0][      CELL_W-1:0]                 i_rel_head
);

  // ==========================================================================
  // Unit
  // ==========================================================================

  // Ports above IN_PORTS write nothing and ports above OUT_PORTS take no
  // frame. Cell data is zero and nothing is read, so the data path is
  // removed and only the cell bookkeeping is left.
  nk_cfg_t                                           cfg;
  logic           [   NUM_PORTS-1:0]                 write_valid;
  nk_cell_t       [   NUM_PORTS-1:0]                 write_cell;
  nk_frame_info_t [   NUM_PORTS-1:0]                 write_info;
  logic           [   NUM_PORTS-1:0]                 write_ready;
  logic           [   NUM_PORTS-1:0]                 link_up;
  logic           [   NUM_PORTS-1:0]                 tt_active;
  logic                                              enq_valid;
  nk_enq_t                                           enq;
  logic           [   NUM_PORTS-1:0]                 rd_req_ready;
  logic           [   NUM_PORTS-1:0]                 rd_rsp_valid;
  nk_rd_rsp_t                                        rd_rsp;
  logic           [   NUM_PORTS-1:0]                 rel_valid;
  nk_release_t    [   NUM_PORTS-1:0]                 rel;
  logic           [   NUM_PORTS-1:0]                 rel_ready;
  nk_cnt_ev_t     [   NUM_PORTS-1:0]                 cnt_ev;
  logic                                              fault_valid;
  nk_fault_t                                         fault;
  logic                                              ecc_corrected;
  logic                                              ecc_double;
  logic           [  CELL_CNT_W-1:0]                 free_cells;
  logic           [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] used_cells;
  logic                                              init_done;

  always_comb begin
    cfg         = '0;
    cfg.quota   = i_quota;
    write_valid = '0;
    write_cell  = '0;
    write_info  = '0;
    link_up     = '0;
    tt_active   = '0;
    rel_valid   = '0;
    rel         = '0;
    for (int p = 0; p < OUT_PORTS; p++) begin
      cfg.port[p].backlog = i_backlog[p];
      link_up[p]          = i_link_up[p];
      tt_active[p]        = i_tt_active[p];
      rel_valid[p]        = i_rel_valid[p];
      rel[p].head         = CELL_IDX_W'(i_rel_head[p]);
    end
    for (int p = 0; p < IN_PORTS; p++) begin
      write_valid[p]        = i_valid[p];
      write_cell[p].nbytes  = CELL_NB_W'(CELL_BYTES);
      write_cell[p].sof     = i_sof[p];
      write_cell[p].eof     = i_eof[p];
      write_cell[p].err     = i_err[p];
      write_info[p].cls     = i_cls[p];
      write_info[p].mask    = NUM_PORTS'(i_mask[p]);
      write_info[p].in_port = PORT_W'(p);
      write_info[p].len     = LEN_W'(CELL_BYTES);
    end
  end

  nk_buffer #(
      .NUM_CELLS(NUM_CELLS)
  ) u_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_cell_valid   (write_valid),
      .i_cell         (write_cell),
      .i_cell_info    (write_info),
      .o_cell_ready   (write_ready),
      .i_link_up      (link_up),
      .i_tt_active    (tt_active),
      .o_enq_valid    (enq_valid),
      .o_enq          (enq),
      .i_rd_req_valid ('0),
      .i_rd_req       ('0),
      .o_rd_req_ready (rd_req_ready),
      .o_rd_rsp_valid (rd_rsp_valid),
      .o_rd_rsp       (rd_rsp),
      .i_rel_valid    (rel_valid),
      .i_rel          (rel),
      .o_rel_ready    (rel_ready),
      .o_cnt_ev       (cnt_ev),
      .o_fault_valid  (fault_valid),
      .o_fault        (fault),
      .o_ecc_corrected(ecc_corrected),
      .o_ecc_double   (ecc_double),
      .o_free_cells   (free_cells),
      .o_used_cells   (used_cells),
      .o_init_done    (init_done)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Each writer holds a write_cell until it is taken, starts a frame with sof and
  // keeps the frame's class and mask to its end, which is at most two cells
  // later. Quotas and limits are fixed after reset and the quotas fit in the
  // buffer. A port releases only a frame committed to it and not yet
  // released, and holds the release until it is taken.
  logic                                                           start_r;
  logic      [    IN_PORTS-1:0]                                   open_r;
  logic      [    IN_PORTS-1:0]                                   second_r;
  logic      [    IN_PORTS-1:0]                                   stall_r;
  logic      [    IN_PORTS-1:0]                                   last_sof_r;
  logic      [    IN_PORTS-1:0]                                   last_eof_r;
  logic      [    IN_PORTS-1:0]                                   last_err_r;
  nk_class_e [    IN_PORTS-1:0]                                   frame_cls_r;
  logic      [    IN_PORTS-1:0][   OUT_PORTS-1:0]                 frame_mask_r;
  logic      [NUM_QCLASSES-1:0][  CELL_CNT_W-1:0]                 quota_r;
  logic      [   OUT_PORTS-1:0][NUM_QCLASSES-1:0][CELL_CNT_W-1:0] backlog_r;
  logic      [   OUT_PORTS-1:0][   NUM_CELLS-1:0]                 owed_r;
  logic      [   OUT_PORTS-1:0]                                   rel_stall_r;
  logic      [   OUT_PORTS-1:0][      CELL_W-1:0]                 rel_head_r;

  initial start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r    <= 1'b0;
    quota_r    <= i_quota;
    backlog_r  <= i_backlog;
    stall_r    <= i_valid & ~write_ready[IN_PORTS-1:0];
    last_sof_r <= i_sof;
    last_eof_r <= i_eof;
    last_err_r <= i_err;
    rel_stall_r <= i_rel_valid & ~rel_ready[OUT_PORTS-1:0];
    rel_head_r  <= i_rel_head;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= '0;
      second_r <= '0;
      owed_r   <= '0;
    end else begin
      for (int p = 0; p < IN_PORTS; p++) begin
        if (i_valid[p] && write_ready[p]) begin
          open_r[p]   <= !i_eof[p];
          second_r[p] <= !i_eof[p];
          if (i_sof[p]) begin
            frame_cls_r[p]  <= i_cls[p];
            frame_mask_r[p] <= i_mask[p];
          end
        end
      end
      for (int p = 0; p < OUT_PORTS; p++) begin
        for (int c = 0; c < NUM_CELLS; c++) begin
          if (enq_valid && enq.mask[p] && (32'(enq.head) == c)) begin
            owed_r[p][c] <= 1'b1;
          end
          if (i_rel_valid[p] && rel_ready[p] && (32'(i_rel_head[p]) == c)) begin
            owed_r[p][c] <= 1'b0;
          end
        end
      end
    end
  end

  logic [CELL_CNT_W+1:0] quota_sum;

  assign quota_sum = (CELL_CNT_W + 2)'(i_quota[0]) + (CELL_CNT_W + 2)'(i_quota[1])
                   + (CELL_CNT_W + 2)'(i_quota[2]);

  always_comb begin
    if (start_r) begin
      assume (!i_rst_n);
    end else begin
      assume ((i_quota == quota_r) && (i_backlog == backlog_r));
    end
    assume (quota_sum <= (CELL_CNT_W + 2)'(NUM_CELLS));
    for (int p = 0; p < IN_PORTS; p++) begin
      if (stall_r[p] && i_rst_n) begin
        assume (i_valid[p] && (i_sof[p] == last_sof_r[p]) && (i_eof[p] == last_eof_r[p])
                && (i_err[p] == last_err_r[p]));
      end
      if (i_valid[p]) begin
        assume (i_sof[p] == !open_r[p]);
        assume (!second_r[p] || i_eof[p]);
        if (open_r[p]) begin
          assume ((i_cls[p] == frame_cls_r[p]) && (i_mask[p] == frame_mask_r[p]));
        end
      end
    end
    for (int p = 0; p < OUT_PORTS; p++) begin
      if (rel_stall_r[p] && i_rst_n) begin
        assume (i_rel_valid[p] && (i_rel_head[p] == rel_head_r[p]));
      end
      if (i_rel_valid[p]) begin
        assume (owed_r[p][i_rel_head[p]]);
      end
    end
  end

  // ==========================================================================
  // Cell ownership shadow
  // ==========================================================================

  // Every write_cell is in exactly one place: on the free list, in the prefetch
  // queue, or held by a frame being written or stored. Frame links are
  // recorded as the writer makes them, so a freed chain can be walked.
  logic          [NUM_CELLS-1:0]             listed_r;
  logic          [NUM_CELLS-1:0]             fetched_r;
  logic          [NUM_CELLS-1:0]             held_r;
  logic          [NUM_CELLS-1:0][CELL_W-1:0] next_r;
  logic                                      pop;
  logic          [   CELL_W-1:0]             pop_cell;
  logic                                      alloc;
  logic          [   CELL_W-1:0]             alloc_cell;
  logic                                      append;
  nk_buf_chain_t                             chain;
  logic          [NUM_CELLS-1:0]             chain_cells;
  logic          [   CELL_W-1:0]             chain_end;
  logic                                      chain_clean;
  logic                                      link_we;

  assign pop        = u_buffer.u_free.pop;
  assign pop_cell   = u_buffer.u_free.fl_head_r;
  assign alloc      = u_buffer.u_free.i_alloc;
  assign alloc_cell = u_buffer.u_free.o_alloc_cell;
  assign append     = u_buffer.u_free.append;
  assign chain      = u_buffer.u_free.append_chain;
  assign link_we    = u_buffer.u_free.i_link_we && !u_buffer.u_free.init_busy_r;

  // Walk of the chain being appended, one write_cell per step
  always_comb begin
    logic [CELL_W-1:0] walk;
    chain_cells = '0;
    chain_clean = 1'b1;
    walk        = chain.head[CELL_W-1:0];
    chain_end   = walk;
    for (int k = 0; k < NUM_CELLS; k++) begin
      if (k < 32'(chain.cells)) begin
        if (chain_cells[walk] || !held_r[walk] || listed_r[walk] || fetched_r[walk]) begin
          chain_clean = 1'b0;
        end
        chain_cells[walk] = 1'b1;
        chain_end         = walk;
        walk              = next_r[walk];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r  <= '1;
      fetched_r <= '0;
      held_r    <= '0;
    end else begin
      if (pop) begin
        listed_r[pop_cell]  <= 1'b0;
        fetched_r[pop_cell] <= 1'b1;
      end
      if (alloc) begin
        fetched_r[alloc_cell] <= 1'b0;
        held_r[alloc_cell]    <= 1'b1;
      end
      if (append) begin
        listed_r <= (listed_r & ~(pop ? (NUM_CELLS'(1) << pop_cell) : '0)) | chain_cells;
        held_r   <= (held_r & ~chain_cells) | (alloc ? (NUM_CELLS'(1) << alloc_cell) : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (link_we) begin
      next_r[u_buffer.u_free.i_link_addr] <= u_buffer.u_free.i_link_next;
    end
  end

  function automatic logic [CELL_CNT_W-1:0] ones(input logic [NUM_CELLS-1:0] bits);
    logic [CELL_CNT_W-1:0] count;
    count = '0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      count = count + CELL_CNT_W'(bits[c]);
    end
    return count;
  endfunction

  // ==========================================================================
  // Reference shadow
  // ==========================================================================

  // References a frame still holds, by head cell, from the commit mask and
  // the releases taken. A frame that reaches zero owes exactly one free.
  logic [NUM_CELLS-1:0][REFCNT_W-1:0] refs_r;
  logic [NUM_CELLS-1:0]               due_r;
  logic [NUM_CELLS-1:0][         2:0] due_age_r;
  logic                               free;
  logic [   CELL_W-1:0]               free_head;

  assign free      = u_buffer.u_refcnt.o_free_valid;
  assign free_head = u_buffer.u_refcnt.o_free.head[CELL_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refs_r    <= '0;
      due_r     <= '0;
      due_age_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        logic [REFCNT_W-1:0] taken;
        taken = '0;
        for (int p = 0; p < OUT_PORTS; p++) begin
          taken = taken + REFCNT_W'(i_rel_valid[p] && rel_ready[p] && (32'(i_rel_head[p]) == c));
        end
        if (enq_valid && (32'(enq.head) == c)) begin
          refs_r[c] <= REFCNT_W'(enq.mask[0]) + REFCNT_W'(enq.mask[1]) + REFCNT_W'(enq.mask[2]);
        end else begin
          refs_r[c] <= refs_r[c] - taken;
          if ((taken != '0) && (refs_r[c] == taken)) begin
            due_r[c] <= 1'b1;
          end
        end
        if (free && (32'(free_head) == c)) begin
          due_r[c] <= 1'b0;
        end
        due_age_r[c] <= due_r[c] ? due_age_r[c] + 1'b1 : '0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic late;

  always_comb begin
    late = 1'b0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      late = late || (due_age_r[c] == 3'd7);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      // Conservation, in the shadow and at the status outputs
      a_one_place :
      assert ((listed_r & fetched_r) == '0 && (listed_r & held_r) == '0
                            && (fetched_r & held_r) == '0
                            && (listed_r | fetched_r | held_r) == '1);
      a_list_count : assert (ones(listed_r) == u_buffer.u_free.fl_count_r);
      a_fetch_count : assert (32'(ones(fetched_r)) == 32'(u_buffer.u_free.pf_count));
      a_status :
      assert ((CELL_CNT_W + 2)'(free_cells) + (CELL_CNT_W + 2)'(used_cells[0])
                         + (CELL_CNT_W + 2)'(used_cells[1]) + (CELL_CNT_W + 2)'(used_cells[2])
                         == (CELL_CNT_W + 2)'(NUM_CELLS));

      // A write_cell leaves the list, the prefetch queue and a frame only from there
      if (pop) begin
        a_pop_listed : assert (listed_r[pop_cell]);
      end
      if (alloc) begin
        a_alloc_fetched : assert (fetched_r[alloc_cell]);
      end

      // A freed chain holds only cells in use, each once, and ends at its tail,
      // so no write_cell reaches the free list twice
      if (append) begin
        a_chain_clean : assert (chain_clean && (chain.cells != '0));
        a_chain_tail : assert (chain_end == chain.tail[CELL_W-1:0]);
      end

      // A frame is freed exactly once, when its last reference is released,
      // and within eight cycles of it
      if (free) begin
        a_free_due : assert (due_r[free_head]);
      end
      a_free_soon : assert (!late);
    end
  end

  // ==========================================================================
  // Pointer of the last cell popped from an emptied list
  // ==========================================================================

  // An append to an empty list writes no next pointer, because the list has
  // no tail to link from. A write there would land on the cell popped last,
  // and stale_r marks such a cell until the design writes its pointer
  // itself. The write would be harmless if a marked cell never has a
  // successor linked (so it is not inside a frame and a chain walk never
  // follows it), and never stands on the list ahead of its tail (so a pop
  // never follows it). linked_r marks a cell whose successor was linked
  // since it was popped. These checks run only in the proof that sets
  // TAIL_PROOF.
  logic [NUM_CELLS-1:0] linked_r;
  logic [NUM_CELLS-1:0] stale_r;
  logic                 empty_append;
  logic                 tail_write;
  logic [   CELL_W-1:0] list_tail;
  logic [   CELL_W-1:0] link_addr;

  assign empty_append = append && (u_buffer.u_free.fl_count_r == '0);
  assign tail_write   = u_buffer.u_free.append_write;
  assign list_tail    = u_buffer.u_free.fl_tail_r;
  assign link_addr    = u_buffer.u_free.i_link_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r <= '0;
      stale_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        if (pop && (32'(pop_cell) == c)) begin
          linked_r[c] <= 1'b0;
        end
        if (link_we && (32'(link_addr) == c)) begin
          linked_r[c] <= 1'b1;
        end
        if (empty_append && (32'(list_tail) == c)) begin
          stale_r[c] <= 1'b1;
        end
        if ((link_we && (32'(link_addr) == c)) || (tail_write && (32'(list_tail) == c))) begin
          stale_r[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (TAIL_PROOF && i_rst_n && !start_r) begin
      if (empty_append) begin
        a_tail_unlinked : assert (!linked_r[list_tail]);
      end
      a_stale_unlinked : assert ((stale_r & linked_r) == '0);
      a_stale_at_tail : assert ((stale_r & listed_r & ~(NUM_CELLS'(1) << list_tail)) == '0);

      // A pop that leaves cells on the list follows the popped cell's pointer
      if (pop && (u_buffer.u_free.fl_count_r > CELL_CNT_W'(1))) begin
        a_stale_unfollowed : assert (!stale_r[pop_cell]);
      end
      c_empty_append : cover (empty_append);
      c_stale_reused : cover (alloc && stale_r[alloc_cell]);
      c_stale_listed : cover (append && (chain_cells & stale_r) != '0);
    end
  end

endmodule
