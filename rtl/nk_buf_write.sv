// ============================================================================
// nk_buf_write.sv : cell write arbiter and cell writer
// ============================================================================

module nk_buf_write
  import nk_pkg::*;
  import nk_buffer_pkg::*;
#(
    parameter  int NUM_CELLS = DEFAULT_NUM_CELLS,
    localparam int CELL_W    = $clog2(NUM_CELLS),
    localparam int PF_CNT_W  = $clog2(PREFETCH_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase,
    input logic i_init_done,

    // Ingress cells
    input  logic           [NUM_PORTS-1:0] i_cell_valid,
    input  nk_cell_t       [NUM_PORTS-1:0] i_cell,
    input  nk_frame_info_t [NUM_PORTS-1:0] i_cell_info,
    output logic           [NUM_PORTS-1:0] o_cell_ready,

    // Allocation
    input  logic       [      CELL_W-1:0] i_alloc_cell,
    input  logic       [    PF_CNT_W-1:0] i_alloc_count,
    output logic                          o_alloc,
    output nk_qclass_e                    o_alloc_qclass,
    input  logic       [NUM_QCLASSES-1:0] i_under_quota,
    input  logic                          i_end_room,

    // Cell write of the next cycle, word 1 to bank 1 in odd cycles and
    // word 0 to bank 0 in the even cycle after
    output logic                                 o_bank_we_nxt,
    output logic [        CELL_W-1:0]            o_bank_addr_nxt,
    output logic [WORDS_PER_CELL-1:0][ROW_W-1:0] o_bank_wdata,

    // Frame links
    output logic              o_link_we,
    output logic [CELL_W-1:0] o_link_addr,
    output logic [CELL_W-1:0] o_link_next,

    // Frame ends
    output logic        o_end_valid,
    output nk_buf_end_t o_end,
    output logic        o_eof_hint,

    // Quota drops
    output logic      [NUM_PORTS-1:0] o_quota_drop,
    output logic                      o_fault_valid,
    output nk_fault_t                 o_fault
);

  // ==========================================================================
  // Arbitration, odd cycles
  // ==========================================================================

  logic       [NUM_PORTS-1:0] grant_r;
  logic       [   PORT_W-1:0] grant_port_r;
  logic                       grant_no_room_r;
  logic       [   PORT_W-1:0] last_port_r;
  logic       [   PORT_W-1:0] pick;
  logic                       alloc_room;
  nk_qclass_e [NUM_PORTS-1:0] cell_qclass;
  logic       [NUM_PORTS-1:0] needs_no_cell;
  logic       [NUM_PORTS-1:0] no_cell_r;
  logic       [NUM_PORTS-1:0] request;
  logic                       arbitrate;
  logic                       w1_valid_r;

  assign alloc_room = (i_alloc_count >= PF_CNT_W'(2))
                    || ((i_alloc_count == PF_CNT_W'(1)) && !w1_valid_r);

  // Cells over quota and error ends are taken without a free cell, so that a
  // buffer with every class at its quota refuses them instead of stalling
  // every port until a release. The test is registered to keep the class
  // lookup off the arbiter, and it holds only for a cell that was already
  // waiting in the cycle before, because a port keeps its cell until taken.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_no_cell
    assign cell_qclass[p]   = qclass_of(i_cell_info[p].cls);
    assign needs_no_cell[p] = !i_under_quota[cell_qclass[p]] || (i_cell[p].eof && i_cell[p].err);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      no_cell_r <= '0;
    end else begin
      no_cell_r <= i_cell_valid & ~grant_r & needs_no_cell;
    end
  end

  assign request   = alloc_room ? i_cell_valid : (i_cell_valid & no_cell_r);
  assign arbitrate = i_phase && i_init_done && i_end_room && (request != '0);
  assign pick      = rr_pick(request, last_port_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r      <= '0;
      grant_port_r <= '0;
      last_port_r  <= PORT_W'(NUM_PORTS - 1);
    end else begin
      grant_r <= '0;
      if (arbitrate) begin
        grant_r[pick] <= 1'b1;
        grant_port_r  <= pick;
        last_port_r   <= pick;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (arbitrate) begin
      grant_no_room_r <= !alloc_room;
    end
  end

  assign o_cell_ready = grant_r;

  // ==========================================================================
  // Cell capture, even cycles
  // ==========================================================================

  logic           [        PORT_W-1:0]             w1_port_r;
  logic           [WORDS_PER_CELL-1:0][WORD_W-1:0] w1_data_r;
  logic                                            w1_sof_r;
  logic                                            w1_eof_r;
  logic                                            w1_err_r;
  logic                                            w1_no_room_r;
  nk_frame_info_t                                  w1_info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= (grant_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_r != '0) begin
      w1_port_r <= grant_port_r;
      w1_data_r <= i_cell[grant_port_r].data;
      w1_sof_r <= i_cell[grant_port_r].sof;
      w1_eof_r <= i_cell[grant_port_r].eof;
      w1_err_r <= i_cell[grant_port_r].err;
      w1_no_room_r <= grant_no_room_r;
      w1_info_r <= i_cell_info[grant_port_r];
    end
  end

  assign o_eof_hint = w1_valid_r && w1_eof_r;

  // ==========================================================================
  // Quota check and frame state, odd cycles
  // ==========================================================================

  logic       [NUM_PORTS-1:0]              open_r;
  logic       [NUM_PORTS-1:0]              alive_r;
  logic       [NUM_PORTS-1:0][ CELL_W-1:0] head_r;
  logic       [NUM_PORTS-1:0][ CELL_W-1:0] prev_r;
  logic       [NUM_PORTS-1:0][CELLS_W-1:0] cells_r;

  nk_qclass_e                              qclass;
  logic                                    first;
  logic                                    alive;
  logic                                    err_end;
  logic                                    need_alloc;
  logic                                    alloc;
  logic                                    quota_fail;
  logic       [  CELLS_W-1:0]              written;
  logic       [   CELL_W-1:0]              frame_head;
  logic                                    commit;
  logic                                    free_partial;

  assign qclass       = qclass_of(w1_info_r.cls);
  assign first        = w1_sof_r;
  assign alive        = first || alive_r[w1_port_r];
  assign err_end      = w1_eof_r && w1_err_r;
  assign need_alloc   = w1_valid_r && alive && !err_end;
  // A cell taken with no free cell held for it is refused even if a release
  // has brought its class below the quota since the grant
  assign alloc        = need_alloc && i_under_quota[qclass] && !w1_no_room_r;
  assign quota_fail   = need_alloc && (!i_under_quota[qclass] || w1_no_room_r);
  assign written      = first ? '0 : cells_r[w1_port_r];
  assign frame_head   = first ? i_alloc_cell : head_r[w1_port_r];
  assign commit       = alloc && w1_eof_r;
  assign free_partial = w1_valid_r && alive && (quota_fail || err_end) && (written != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      alive_r <= '0;
    end else if (w1_valid_r) begin
      open_r[w1_port_r] <= !w1_eof_r;
      if (alloc) begin
        alive_r[w1_port_r] <= !w1_eof_r;
      end else if (first || quota_fail || w1_eof_r) begin
        alive_r[w1_port_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      head_r[w1_port_r]  <= frame_head;
      prev_r[w1_port_r]  <= i_alloc_cell;
      cells_r[w1_port_r] <= written + 1'b1;
    end
  end

  // ==========================================================================
  // Pop, encode and write, even and odd cycles
  // ==========================================================================

  // The allocation is registered, so that no path runs from the free list's
  // occupancy and prefetch head to the bank controls. The cell is popped and
  // counted in the even cycle after its check, and is still the prefetch head
  // then because only this writer pops. Word 1 is written in the odd cycle
  // after the pop and word 0 in the even cycle after that.
  logic                                       alloc_r;
  logic                                       word0_r;
  nk_qclass_e                                 alloc_qclass_r;
  logic       [        CELL_W-1:0]            cell_r;
  logic       [WORDS_PER_CELL-1:0][ROW_W-1:0] row;
  logic       [WORDS_PER_CELL-1:0][ROW_W-1:0] row_r;
  logic                                       link_r;
  logic       [        CELL_W-1:0]            link_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= 1'b0;
      word0_r <= 1'b0;
      link_r  <= 1'b0;
    end else begin
      alloc_r <= alloc;
      word0_r <= alloc_r;
      link_r  <= alloc && !first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      alloc_qclass_r <= qclass;
      cell_r         <= i_alloc_cell;
      link_addr_r    <= prev_r[w1_port_r];
    end
  end

  for (genvar w = 0; w < WORDS_PER_CELL; w++) begin : g_word
    for (genvar lane = 0; lane < ECC_LANES; lane++) begin : g_lane
      nk_secded_enc u_enc (
          .i_data(w1_data_r[w][lane*ECC_DATA_W+:ECC_DATA_W]),
          .o_code(row[w][lane*ECC_CODE_W+:ECC_CODE_W])
      );
    end
  end

  // The capture register still holds the cell in the pop cycle, because the
  // next grant loads it at the end of that cycle
  always_ff @(posedge i_clk) begin
    if (alloc_r) begin
      row_r <= row;
    end
  end

  assign o_alloc         = alloc_r;
  assign o_alloc_qclass  = alloc_qclass_r;

  // The controls also feed the bank mux, and are registered in copies at the
  // RAM tiles
  assign o_bank_we_nxt   = i_rst_n && (alloc_r || word0_r);
  assign o_bank_addr_nxt = cell_r;
  assign o_bank_wdata    = row_r;
  assign o_link_we       = link_r;
  assign o_link_addr     = link_addr_r;
  assign o_link_next     = cell_r;

  // ==========================================================================
  // Frame end record and drop events
  // ==========================================================================

  logic                        end_valid_r;
  nk_buf_end_t                 end_r;
  logic        [NUM_PORTS-1:0] quota_drop_r;
  logic                        fault_valid_r;
  nk_fault_t                   fault_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r   <= 1'b0;
      quota_drop_r  <= '0;
      fault_valid_r <= 1'b0;
    end else begin
      end_valid_r   <= commit || free_partial;
      quota_drop_r  <= '0;
      fault_valid_r <= 1'b0;
      if (quota_fail) begin
        quota_drop_r[w1_port_r] <= 1'b1;
        fault_valid_r <= (qclass != QCLASS_BE);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit || free_partial) begin
      end_r.commit       <= commit;
      end_r.chain.head   <= CELL_IDX_W'(frame_head);
      end_r.chain.tail   <= CELL_IDX_W'(commit ? i_alloc_cell : prev_r[w1_port_r]);
      end_r.chain.cells  <= commit ? written + 1'b1 : written;
      end_r.chain.qclass <= qclass;
      end_r.info         <= w1_info_r;
    end
    if (quota_fail) begin
      fault_r.code <= (qclass == QCLASS_RC) ? FAULT_QUOTA_RC : FAULT_QUOTA_TT;
      fault_r.port <= w1_port_r;
      fault_r.vl   <= w1_info_r.vl;
    end
  end

  assign o_end_valid   = end_valid_r;
  assign o_end         = end_r;
  assign o_quota_drop  = quota_drop_r;
  assign o_fault_valid = fault_valid_r;
  assign o_fault       = fault_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_valid_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !grant_r[p] || i_cell_valid[p])
    else $error("nk_buf_write: port %0d dropped valid while granted", p);
  end

  a_frame_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !w1_valid_r || (w1_sof_r == !open_r[w1_port_r]))
  else $error("nk_buf_write: port %0d sof out of order", w1_port_r);

  a_frame_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !alloc || (written < CELLS_W'(MAX_FRAME_CELLS)));

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant_r & (grant_r - 1'b1)) == '0);

  a_no_room_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(alloc && w1_no_room_r))
  else $error("nk_buf_write: cell allocated without a free cell held for it");

  a_grant_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant_r == '0) || !i_phase);

  a_pop_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !alloc_r || !i_phase);

  a_pop_checked_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !alloc_r || (i_alloc_cell == cell_r))
  else $error("nk_buf_write: popped cell %0d, checked cell %0d", i_alloc_cell, cell_r);

`ifndef FORMAL
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_stable
    a_cell_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_cell_valid[p] && !o_cell_ready[p] |=> i_cell_valid[p] && $stable(
        i_cell[p]
    ))
    else $error("nk_buf_write: port %0d changed its cell before it was taken", p);
  end
`endif
`endif

endmodule
