// ============================================================================
// nk_buf_free.sv : free list, next pointers and class occupancy
// ============================================================================

module nk_buf_free
  import nk_pkg::*;
  import nk_buffer_pkg::*;
#(
    parameter  int NUM_CELLS = DEFAULT_NUM_CELLS,
    localparam int CELL_W    = $clog2(NUM_CELLS),
    localparam int PF_CNT_W  = $clog2(PREFETCH_DEPTH + 1),
    localparam int FR_CNT_W  = $clog2(FREE_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase,

    // Allocation
    output logic       [  CELL_W-1:0] o_alloc_cell,
    output logic       [PF_CNT_W-1:0] o_alloc_count,
    input  logic                      i_alloc,
    input  nk_qclass_e                i_alloc_qclass,

    // Frame links, even cycles
    input logic              i_link_we,
    input logic [CELL_W-1:0] i_link_addr,
    input logic [CELL_W-1:0] i_link_next,

    // Chain walk for readers, odd cycles
    input  logic              i_walk_re_nxt,
    input  logic [CELL_W-1:0] i_walk_addr_nxt,
    output logic [CELL_W-1:0] o_walk_next,

    // Freed chains
    input  logic                         i_wfree_valid,
    input  nk_buf_chain_t                i_wfree,
    output logic          [FR_CNT_W-1:0] o_wfree_count,
    input  logic                         i_rfree_valid,
    input  nk_buf_chain_t                i_rfree,
    output logic          [FR_CNT_W-1:0] o_rfree_count,

    // Occupancy
    input  logic [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] i_quota,
    output logic [NUM_QCLASSES-1:0]                 o_under_quota,
    output logic [  CELL_CNT_W-1:0]                 o_free_cells,
    output logic [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] o_used_cells,
    output logic                                    o_init_done
);

  // ==========================================================================
  // Free list linking after reset
  // ==========================================================================

  logic              init_busy_r;
  logic              init_done_r;
  logic [CELL_W-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (init_busy_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == CELL_W'(NUM_CELLS - 2)) begin
        init_busy_r <= 1'b0;
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ==========================================================================
  // Freed chain queues
  // ==========================================================================

  logic          wfree_valid;
  nk_buf_chain_t wfree_head;
  logic          wfree_pop;
  logic          rfree_valid;
  nk_buf_chain_t rfree_head;
  logic          rfree_pop;
  logic          wfree_ready;
  logic          rfree_ready;

  nk_fifo #(
      .WIDTH($bits(nk_buf_chain_t)),
      .DEPTH(FREE_DEPTH)
  ) u_wfree_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_wfree_valid),
      .i_wr_data (i_wfree),
      .o_wr_ready(wfree_ready),
      .o_rd_valid(wfree_valid),
      .o_rd_data (wfree_head),
      .i_rd_ready(wfree_pop),
      .o_count   (o_wfree_count)
  );

  nk_fifo #(
      .WIDTH($bits(nk_buf_chain_t)),
      .DEPTH(FREE_DEPTH)
  ) u_rfree_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_rfree_valid),
      .i_wr_data (i_rfree),
      .o_wr_ready(rfree_ready),
      .o_rd_valid(rfree_valid),
      .o_rd_data (rfree_head),
      .i_rd_ready(rfree_pop),
      .o_count   (o_rfree_count)
  );

  // ==========================================================================
  // Append, odd cycles
  // ==========================================================================

  logic                           fl_pop_pending_r;
  logic          [    CELL_W-1:0] fl_head_r;
  logic          [    CELL_W-1:0] fl_tail_r;
  logic          [CELL_CNT_W-1:0] fl_count_r;
  logic                           prefer_release_r;
  logic                           append;
  logic                           append_release;
  nk_buf_chain_t                  append_chain;
  logic                           append_write;
  logic          [    CELL_W-1:0] next_rdata;

  assign append_release = rfree_valid && (!wfree_valid || prefer_release_r);
  assign append         = i_phase && init_done_r && (wfree_valid || rfree_valid);
  assign append_chain   = append_release ? rfree_head : wfree_head;
  assign append_write   = append && (fl_count_r != '0);
  assign wfree_pop      = append && !append_release;
  assign rfree_pop      = append && append_release;

  // ==========================================================================
  // Pop into the prefetch queue, even cycles
  // ==========================================================================

  logic                pop;
  logic                pf_ready;
  logic                pf_valid;
  logic [PF_CNT_W-1:0] pf_count;

  assign pop = !i_phase && init_done_r && (fl_count_r != '0) && pf_ready;

  nk_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(pop),
      .i_wr_data (fl_head_r),
      .o_wr_ready(pf_ready),
      .o_rd_valid(pf_valid),
      .o_rd_data (o_alloc_cell),
      .i_rd_ready(i_alloc),
      .o_count   (pf_count)
  );

  assign o_alloc_count = pf_count;

  // ==========================================================================
  // List head, tail and length
  // ==========================================================================

  logic [CELL_W-1:0] fl_head_nxt;

  // The head is reloaded from the pointer read one cycle after a pop. When
  // that pop emptied the list, the pointer is stale and a chain appended in
  // the same cycle supplies the new head instead.
  assign fl_head_nxt = !i_rst_n ? '0
                     : (append && (fl_count_r == '0)) ? append_chain.head[CELL_W-1:0]
                     : (fl_pop_pending_r && (fl_count_r != '0)) ? next_rdata : fl_head_r;

  always_ff @(posedge i_clk) begin
    fl_head_r <= fl_head_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fl_pop_pending_r <= 1'b0;
      fl_tail_r        <= CELL_W'(NUM_CELLS - 1);
      fl_count_r       <= CELL_CNT_W'(NUM_CELLS);
      prefer_release_r <= 1'b0;
    end else begin
      fl_pop_pending_r <= pop;

      if (append) begin
        fl_tail_r        <= append_chain.tail[CELL_W-1:0];
        prefer_release_r <= !append_release;
      end

      fl_count_r <= fl_count_r - CELL_CNT_W'(pop) + (append ? CELL_CNT_W'(append_chain.cells) : '0);
    end
  end

  // ==========================================================================
  // Next-pointer RAM
  // ==========================================================================

  logic              next_we;
  logic [CELL_W-1:0] next_waddr;
  logic [CELL_W-1:0] next_wdata;
  logic              next_re;
  logic [CELL_W-1:0] next_raddr;

  always_comb begin
    if (init_busy_r) begin
      next_we    = 1'b1;
      next_waddr = init_addr_r;
      next_wdata = init_addr_r + 1'b1;
    end else if (i_phase) begin
      next_we    = append_write;
      next_waddr = fl_tail_r;
      next_wdata = append_chain.head[CELL_W-1:0];
    end else begin
      next_we    = i_link_we;
      next_waddr = i_link_addr;
      next_wdata = i_link_next;
    end
  end

  // Reads are chosen a cycle ahead and registered in copies at the RAM
  // tiles. The free-list slot reads the head's pointer in every even cycle,
  // and the result is used only after a pop.
  logic phase_nxt;

  assign phase_nxt  = i_rst_n && !i_phase;
  assign next_re    = phase_nxt ? i_walk_re_nxt : 1'b1;
  assign next_raddr = phase_nxt ? i_walk_addr_nxt : fl_head_nxt;

  nk_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (CELL_W),
      .EARLY_READ(1'b1)
  ) u_next_ram (
      .i_clk  (i_clk),
      .i_we   (next_we),
      .i_waddr(next_waddr),
      .i_wdata(next_wdata),
      .i_re   (next_re),
      .i_raddr(next_raddr),
      .o_rdata(next_rdata)
  );

  assign o_walk_next = next_rdata;

  // ==========================================================================
  // Cells held per quota class
  // ==========================================================================

  logic [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] used_r;
  logic [NUM_QCLASSES-1:0]                 under_r;
  logic [  CELL_CNT_W-1:0]                 free_cells_r;
  logic [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] used_out_r;

  // The writer pops a cell in the cycle between its quota check and the next
  // one, so the class state for the next check counts that pop. Both
  // comparisons are made ahead of the pop, which only selects one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r       <= '0;
      under_r      <= '0;
      free_cells_r <= CELL_CNT_W'(NUM_CELLS);
      used_out_r   <= '0;
    end else begin
      for (int q = 0; q < NUM_QCLASSES; q++) begin
        used_r[q] <= used_r[q]
                   + CELL_CNT_W'(i_alloc && (i_alloc_qclass == nk_qclass_e'(q)))
                   - ((append && (append_chain.qclass == nk_qclass_e'(q)))
                      ? CELL_CNT_W'(append_chain.cells) : '0);
        under_r[q] <= (i_alloc && (i_alloc_qclass == nk_qclass_e'(q)))
                    ? ((CELL_CNT_W + 1)'(used_r[q]) + 1'b1 < (CELL_CNT_W + 1)'(i_quota[q]))
                    : (used_r[q] < i_quota[q]);
      end
      free_cells_r <= fl_count_r + CELL_CNT_W'(pf_count);
      used_out_r   <= used_r;
    end
  end

  assign o_under_quota = under_r;
  assign o_free_cells  = free_cells_r;
  assign o_used_cells  = used_out_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [CELL_CNT_W+1:0] held_cells;

  assign held_cells = (CELL_CNT_W + 2)'(fl_count_r) + (CELL_CNT_W + 2)'(pf_count)
                    + (CELL_CNT_W + 2)'(used_r[0]) + (CELL_CNT_W + 2)'(used_r[1])
                    + (CELL_CNT_W + 2)'(used_r[2]);

  a_cells_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   held_cells == (CELL_CNT_W + 2)'(NUM_CELLS))
  else $error("nk_buf_free: %0d cells accounted for", held_cells);

  a_list_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fl_count_r <= CELL_CNT_W'(NUM_CELLS));

  a_link_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_link_we && (i_phase || init_busy_r)));

  a_walk_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_walk_re_nxt && i_phase));

  a_alloc_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc && i_phase));

  a_alloc_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc && !pf_valid));

  a_wfree_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wfree_valid && !wfree_ready));

  a_rfree_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rfree_valid && !rfree_ready));

  a_append_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !append || (append_chain.cells != '0));

`ifndef FORMAL
  // Per-cell ownership shadow: a cell is taken once from the list and
  // returned once, and every freed chain runs from its head to its tail.
  logic              shadow_held[NUM_CELLS];
  logic [CELL_W-1:0] shadow_next[NUM_CELLS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        shadow_held[c] <= 1'b0;
      end
    end else begin
      if (i_link_we && !init_busy_r) begin
        shadow_next[i_link_addr] <= i_link_next;
      end
      if (i_alloc) begin
        if (shadow_held[o_alloc_cell]) begin
          $error("nk_buf_free: cell %0d allocated twice", o_alloc_cell);
        end
        shadow_held[o_alloc_cell] <= 1'b1;
      end
      if (append) begin
        automatic logic [CELL_W-1:0] walk = append_chain.head[CELL_W-1:0];
        for (int k = 0; k < 32'(append_chain.cells); k++) begin
          if (!shadow_held[walk] || (i_alloc && (o_alloc_cell == walk))) begin
            $error("nk_buf_free: cell %0d freed while not held", walk);
          end
          shadow_held[walk] <= 1'b0;
          if (k + 1 < 32'(append_chain.cells)) begin
            walk = shadow_next[walk];
          end
        end
        if (walk != append_chain.tail[CELL_W-1:0]) begin
          $error("nk_buf_free: chain from %0d ends at %0d, not at tail %0d", append_chain.head,
                 walk, append_chain.tail);
        end
      end
    end
  end
`endif
`endif

endmodule
