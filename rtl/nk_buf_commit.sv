// ============================================================================
// nk_buf_commit.sv : frame commit, destination pruning and backlog
// ============================================================================

module nk_buf_commit
  import nk_pkg::*;
  import nk_buffer_pkg::*;
#(
    parameter  int NUM_CELLS = DEFAULT_NUM_CELLS,
    localparam int CELL_W    = $clog2(NUM_CELLS)
) (
    input logic                                                   i_clk,
    input logic                                                   i_rst_n,
    input logic [NUM_PORTS-1:0][NUM_QCLASSES-1:0][CELL_CNT_W-1:0] i_backlog_limit,

    // Frame ends from the writer
    input logic        i_end_valid,
    input nk_buf_end_t i_end,

    // Port state
    input logic [NUM_PORTS-1:0] i_link_up,
    input logic [NUM_PORTS-1:0] i_tt_active,

    // Backlog returned by releases
    input logic                     i_ret_valid,
    input logic       [ PORT_W-1:0] i_ret_port,
    input nk_qclass_e               i_ret_qclass,
    input logic       [CELLS_W-1:0] i_ret_cells,

    // Enqueue broadcast
    output logic    o_enq_valid,
    output nk_enq_t o_enq,

    // Descriptor and release field writes
    output logic                         o_desc_we,
    output logic            [CELL_W-1:0] o_desc_addr,
    output nk_desc_t                     o_desc,
    output nk_buf_relinfo_t              o_relinfo,

    // Reference count set
    output logic                o_set_valid,
    output logic [  CELL_W-1:0] o_set_head,
    output logic [REFCNT_W-1:0] o_set_count,

    // Frames to free
    output logic          o_free_valid,
    output nk_buf_chain_t o_free,

    output nk_cnt_ev_t [NUM_PORTS-1:0] o_cnt_ev
);

  // ==========================================================================
  // Backlog room
  // ==========================================================================

  // The host port has no schedule, so TT dispatch never stops there
  localparam logic [NUM_PORTS-1:0] HOST_MASK = NUM_PORTS'(1) << HOST_PORT;

  logic           [NUM_PORTS-1:0][NUM_QCLASSES-1:0][CELL_CNT_W-1:0] backlog_r;

  logic                                                             c1_commit_r;
  logic                                                             c1_free_r;
  nk_buf_chain_t                                                    c1_chain_r;
  nk_frame_info_t                                                   c1_info_r;
  logic           [NUM_PORTS-1:0][NUM_QCLASSES-1:0]                 c1_room_r;
  logic           [NUM_PORTS-1:0]                                   c1_link_r;
  logic           [NUM_PORTS-1:0]                                   c1_tt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_commit_r <= 1'b0;
      c1_free_r   <= 1'b0;
    end else begin
      c1_commit_r <= i_end_valid && i_end.commit;
      c1_free_r   <= i_end_valid && !i_end.commit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_end_valid) begin
      c1_chain_r <= i_end.chain;
      c1_info_r <= i_end.info;
      c1_link_r <= i_link_up;
      c1_tt_r <= (i_end.info.cls == CLASS_TT) ? (i_tt_active | HOST_MASK) : '1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int q = 0; q < NUM_QCLASSES; q++) begin
          c1_room_r[p][q] <= ((CELL_CNT_W + 1)'(backlog_r[p][q])
                              + (CELL_CNT_W + 1)'(i_end.chain.cells))
                           <= (CELL_CNT_W + 1)'(i_backlog_limit[p][q]);
        end
      end
    end
  end

  // ==========================================================================
  // Pruning
  // ==========================================================================

  nk_qclass_e                 c1_qclass;
  logic       [NUM_PORTS-1:0] c1_mask;
  logic       [NUM_PORTS-1:0] room;
  logic       [NUM_PORTS-1:0] accept;
  logic                       commit;
  logic                       no_dest;

  assign c1_qclass = c1_chain_r.qclass;
  assign c1_mask   = c1_info_r.mask;

  // Room is compared for every class and chosen here, so that the frame's
  // class from the writer's pins selects no operands of the adders
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_room
    assign room[p] = c1_room_r[p][c1_qclass];
  end

  assign accept  = c1_mask & c1_link_r & c1_tt_r & room;
  assign commit  = c1_commit_r && (accept != '0);
  assign no_dest = c1_commit_r && (accept == '0);

  // ==========================================================================
  // Backlog per port and quota class
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int q = 0; q < NUM_QCLASSES; q++) begin
          backlog_r[p][q] <= backlog_r[p][q]
                           + ((commit && accept[p] && (c1_qclass == nk_qclass_e'(q)))
                              ? CELL_CNT_W'(c1_chain_r.cells) : '0)
                           - ((i_ret_valid && (i_ret_port == PORT_W'(p))
                               && (i_ret_qclass == nk_qclass_e'(q)))
                              ? CELL_CNT_W'(i_ret_cells) : '0);
        end
      end
    end
  end

  // ==========================================================================
  // Commit outputs
  // ==========================================================================

  logic                            enq_valid_r;
  nk_enq_t                         enq_r;
  logic            [   CELL_W-1:0] head_r;
  nk_desc_t                        desc_r;
  nk_buf_relinfo_t                 relinfo_r;
  logic            [NUM_PORTS-1:0] accept_r;
  logic                            free_valid_r;
  nk_buf_chain_t                   free_r;
  nk_cnt_ev_t      [NUM_PORTS-1:0] cnt_ev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_valid_r  <= 1'b0;
      free_valid_r <= 1'b0;
      cnt_ev_r     <= '0;
    end else begin
      enq_valid_r  <= commit;
      free_valid_r <= c1_free_r || no_dest;
      cnt_ev_r     <= '0;
      if (c1_commit_r) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          cnt_ev_r[p][CNT_DROP_LINK]    <= c1_mask[p] && !c1_link_r[p];
          cnt_ev_r[p][CNT_DROP_TT_STOP] <= c1_mask[p] && c1_link_r[p] && !c1_tt_r[p];
          cnt_ev_r[p][CNT_DROP_BACKLOG] <= c1_mask[p] && c1_link_r[p] && c1_tt_r[p] && !room[p];
        end
        if (no_dest) begin
          cnt_ev_r[c1_info_r.in_port][CNT_DROP_NO_DEST] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_commit_r || c1_free_r) begin
      head_r           <= c1_chain_r.head[CELL_W-1:0];
      accept_r         <= accept;
      free_r           <= c1_chain_r;

      enq_r.mask       <= accept;
      enq_r.cls        <= c1_info_r.cls;
      enq_r.queue      <= c1_info_r.queue;
      enq_r.vl         <= c1_info_r.vl;
      enq_r.head       <= c1_chain_r.head;
      enq_r.len        <= c1_info_r.len;
      enq_r.in_port    <= c1_info_r.in_port;
      enq_r.tt_limit   <= c1_info_r.tt_limit;

      desc_r.len       <= c1_info_r.len;
      desc_r.tail      <= c1_chain_r.tail;
      desc_r.cells     <= c1_chain_r.cells;
      desc_r.cls       <= c1_info_r.cls;
      desc_r.vl        <= c1_info_r.vl;
      desc_r.in_port   <= c1_info_r.in_port;
      desc_r.ts        <= c1_info_r.ts;

      relinfo_r.tail   <= c1_chain_r.tail;
      relinfo_r.cells  <= c1_chain_r.cells;
      relinfo_r.qclass <= c1_qclass;
    end
  end

  assign o_enq_valid  = enq_valid_r;
  assign o_enq        = enq_r;
  assign o_desc_we    = enq_valid_r;
  assign o_desc_addr  = head_r;
  assign o_desc       = desc_r;
  assign o_relinfo    = relinfo_r;
  assign o_set_valid  = enq_valid_r;
  assign o_set_head   = head_r;
  assign o_set_count  = REFCNT_W'($countones(accept_r));
  assign o_free_valid = free_valid_r;
  assign o_free       = free_r;
  assign o_cnt_ev     = cnt_ev_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_commit_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_enq_valid && (o_enq.mask == '0)))
  else $error("nk_buf_commit: commit with a reference count of zero");

  a_end_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_end_valid && c1_commit_r));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_backlog_checks
    for (genvar q = 0; q < NUM_QCLASSES; q++) begin : g_class
      a_backlog_return :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       !(i_ret_valid && (i_ret_port == PORT_W'(p))
                         && (i_ret_qclass == nk_qclass_e'(q))
                         && (backlog_r[p][q] < CELL_CNT_W'(i_ret_cells))))
      else $error("nk_buf_commit: port %0d returned more backlog than it held", p);
    end
  end
`endif

endmodule
