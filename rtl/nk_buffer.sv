// ============================================================================
// nk_buffer.sv : shared cell buffer
// ============================================================================

module nk_buffer
  import nk_pkg::*;
  import nk_buffer_pkg::*;
#(
    parameter  int NUM_CELLS = DEFAULT_NUM_CELLS,
    localparam int CELL_W    = $clog2(NUM_CELLS),
    localparam int PF_CNT_W  = $clog2(PREFETCH_DEPTH + 1),
    localparam int FR_CNT_W  = $clog2(FREE_DEPTH + 1)
) (
    input logic    i_clk,
    input logic    i_rst_n,
    // Only the quotas and the backlog limits of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input nk_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Cell writes from the ingress
    input  logic           [NUM_PORTS-1:0] i_cell_valid,
    input  nk_cell_t       [NUM_PORTS-1:0] i_cell,
    input  nk_frame_info_t [NUM_PORTS-1:0] i_cell_info,
    output logic           [NUM_PORTS-1:0] o_cell_ready,

    // Port state
    input logic [NUM_PORTS-1:0] i_link_up,
    input logic [NUM_PORTS-1:0] i_tt_active,

    // Commit broadcast
    output logic    o_enq_valid,
    output nk_enq_t o_enq,

    // Cell reads from the egress
    input  logic       [NUM_PORTS-1:0] i_rd_req_valid,
    input  nk_rd_req_t [NUM_PORTS-1:0] i_rd_req,
    output logic       [NUM_PORTS-1:0] o_rd_req_ready,
    output logic       [NUM_PORTS-1:0] o_rd_rsp_valid,
    output nk_rd_rsp_t                 o_rd_rsp,

    // Releases
    input  logic        [NUM_PORTS-1:0] i_rel_valid,
    input  nk_release_t [NUM_PORTS-1:0] i_rel,
    output logic        [NUM_PORTS-1:0] o_rel_ready,

    // Statistics, faults and status
    output nk_cnt_ev_t [   NUM_PORTS-1:0]                 o_cnt_ev,
    output logic                                          o_fault_valid,
    output nk_fault_t                                     o_fault,
    output logic                                          o_ecc_corrected,
    output logic                                          o_ecc_double,
    output logic       [  CELL_CNT_W-1:0]                 o_free_cells,
    output logic       [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] o_used_cells,
    output logic                                          o_init_done
);

  // ==========================================================================
  // Configuration
  // ==========================================================================

  logic [NUM_PORTS-1:0][NUM_QCLASSES-1:0][CELL_CNT_W-1:0] backlog_limit;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_backlog_limit
    assign backlog_limit[p] = i_cfg.port[p].backlog;
  end

  // ==========================================================================
  // Slot phase
  // ==========================================================================

  // Even cycles: writer on bank 0, reader on bank 1. Odd cycles: the reverse.
  logic phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  // ==========================================================================
  // Internal connections
  // ==========================================================================

  logic                                            init_done;

  logic            [        CELL_W-1:0]            alloc_cell;
  logic            [      PF_CNT_W-1:0]            alloc_count;
  logic                                            alloc;
  nk_qclass_e                                      alloc_qclass;
  logic            [  NUM_QCLASSES-1:0]            under_quota;

  logic                                            wr_bank_we_nxt;
  logic            [        CELL_W-1:0]            wr_bank_addr_nxt;
  logic            [WORDS_PER_CELL-1:0][ROW_W-1:0] wr_bank_wdata;
  logic                                            link_we;
  logic            [        CELL_W-1:0]            link_addr;
  logic            [        CELL_W-1:0]            link_next;

  logic                                            end_valid;
  nk_buf_end_t                                     end_record;
  logic                                            eof_hint;

  logic                                            rd_bank_re_nxt;
  logic            [        CELL_W-1:0]            rd_bank_addr_nxt;
  logic            [         ROW_W-1:0]            bank0_rdata;
  logic            [         ROW_W-1:0]            bank1_rdata;
  logic                                            walk_re_nxt;
  logic            [        CELL_W-1:0]            walk_addr_nxt;
  logic            [        CELL_W-1:0]            walk_next;
  logic                                            desc_re_nxt;
  logic            [        CELL_W-1:0]            desc_raddr_nxt;
  nk_desc_t                                        desc_rdata;

  logic                                            desc_we;
  logic            [        CELL_W-1:0]            desc_waddr;
  nk_desc_t                                        desc_wdata;
  nk_buf_relinfo_t                                 relinfo;
  logic                                            set_valid;
  logic            [        CELL_W-1:0]            set_head;
  logic            [      REFCNT_W-1:0]            set_count;

  logic                                            wfree_valid;
  nk_buf_chain_t                                   wfree;
  logic            [      FR_CNT_W-1:0]            wfree_count;
  logic                                            rfree_valid;
  nk_buf_chain_t                                   rfree;
  logic            [      FR_CNT_W-1:0]            rfree_count;

  logic                                            ret_valid;
  logic            [        PORT_W-1:0]            ret_port;
  nk_qclass_e                                      ret_qclass;
  logic            [       CELLS_W-1:0]            ret_cells;

  logic            [     NUM_PORTS-1:0]            quota_drop;
  nk_cnt_ev_t      [     NUM_PORTS-1:0]            commit_cnt_ev;
  logic                                            quota_fault_valid;
  nk_fault_t                                       quota_fault;
  logic                                            ecc_fault_valid;
  nk_fault_t                                       ecc_fault;

  // Room left in the free queues for records already in flight
  logic                                            end_room;
  logic                                            release_room;

  assign end_room     = (wfree_count <= FR_CNT_W'(FREE_DEPTH - 4));
  assign release_room = (rfree_count <= FR_CNT_W'(FREE_DEPTH - 5));

  // ==========================================================================
  // Writer
  // ==========================================================================

  nk_buf_write #(
      .NUM_CELLS(NUM_CELLS)
  ) u_write (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_phase        (phase_r),
      .i_init_done    (init_done),
      .i_cell_valid   (i_cell_valid),
      .i_cell         (i_cell),
      .i_cell_info    (i_cell_info),
      .o_cell_ready   (o_cell_ready),
      .i_alloc_cell   (alloc_cell),
      .i_alloc_count  (alloc_count),
      .o_alloc        (alloc),
      .o_alloc_qclass (alloc_qclass),
      .i_under_quota  (under_quota),
      .i_end_room     (end_room),
      .o_bank_we_nxt  (wr_bank_we_nxt),
      .o_bank_addr_nxt(wr_bank_addr_nxt),
      .o_bank_wdata   (wr_bank_wdata),
      .o_link_we      (link_we),
      .o_link_addr    (link_addr),
      .o_link_next    (link_next),
      .o_end_valid    (end_valid),
      .o_end          (end_record),
      .o_eof_hint     (eof_hint),
      .o_quota_drop   (quota_drop),
      .o_fault_valid  (quota_fault_valid),
      .o_fault        (quota_fault)
  );

  // ==========================================================================
  // Cell banks
  // ==========================================================================

  logic              phase_nxt;
  logic              bank0_en;
  logic              bank0_we;
  logic [CELL_W-1:0] bank0_addr;
  logic              bank1_en;
  logic              bank1_we;
  logic [CELL_W-1:0] bank1_addr;

  // The bank controls are chosen a cycle ahead, from the next slot phase and
  // the next writer and reader requests, and registered in copies at the
  // tiles. Bank 0 always takes word 0 and bank 1 word 1.
  assign phase_nxt  = i_rst_n && !phase_r;
  assign bank0_en   = phase_nxt ? rd_bank_re_nxt : wr_bank_we_nxt;
  assign bank0_we   = !phase_nxt && wr_bank_we_nxt;
  assign bank0_addr = phase_nxt ? rd_bank_addr_nxt : wr_bank_addr_nxt;
  assign bank1_en   = phase_nxt ? wr_bank_we_nxt : rd_bank_re_nxt;
  assign bank1_we   = phase_nxt && wr_bank_we_nxt;
  assign bank1_addr = phase_nxt ? wr_bank_addr_nxt : rd_bank_addr_nxt;

  nk_ram_sp #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (ROW_W),
      .EARLY_CTRL(1'b1)
  ) u_bank0 (
      .i_clk  (i_clk),
      .i_en   (bank0_en),
      .i_we   (bank0_we),
      .i_addr (bank0_addr),
      .i_wdata(wr_bank_wdata[0]),
      .o_rdata(bank0_rdata)
  );

  nk_ram_sp #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (ROW_W),
      .EARLY_CTRL(1'b1)
  ) u_bank1 (
      .i_clk  (i_clk),
      .i_en   (bank1_en),
      .i_we   (bank1_we),
      .i_addr (bank1_addr),
      .i_wdata(wr_bank_wdata[1]),
      .o_rdata(bank1_rdata)
  );

  // ==========================================================================
  // Free list
  // ==========================================================================

  nk_buf_free #(
      .NUM_CELLS(NUM_CELLS)
  ) u_free (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_phase        (phase_r),
      .o_alloc_cell   (alloc_cell),
      .o_alloc_count  (alloc_count),
      .i_alloc        (alloc),
      .i_alloc_qclass (alloc_qclass),
      .i_link_we      (link_we),
      .i_link_addr    (link_addr),
      .i_link_next    (link_next),
      .i_walk_re_nxt  (walk_re_nxt),
      .i_walk_addr_nxt(walk_addr_nxt),
      .o_walk_next    (walk_next),
      .i_wfree_valid  (wfree_valid),
      .i_wfree        (wfree),
      .o_wfree_count  (wfree_count),
      .i_rfree_valid  (rfree_valid),
      .i_rfree        (rfree),
      .o_rfree_count  (rfree_count),
      .i_quota        (i_cfg.quota),
      .o_under_quota  (under_quota),
      .o_free_cells   (o_free_cells),
      .o_used_cells   (o_used_cells),
      .o_init_done    (init_done)
  );

  assign o_init_done = init_done;

  // ==========================================================================
  // Commit
  // ==========================================================================

  nk_buf_commit #(
      .NUM_CELLS(NUM_CELLS)
  ) u_commit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_backlog_limit(backlog_limit),
      .i_end_valid    (end_valid),
      .i_end          (end_record),
      .i_link_up      (i_link_up),
      .i_tt_active    (i_tt_active),
      .i_ret_valid    (ret_valid),
      .i_ret_port     (ret_port),
      .i_ret_qclass   (ret_qclass),
      .i_ret_cells    (ret_cells),
      .o_enq_valid    (o_enq_valid),
      .o_enq          (o_enq),
      .o_desc_we      (desc_we),
      .o_desc_addr    (desc_waddr),
      .o_desc         (desc_wdata),
      .o_relinfo      (relinfo),
      .o_set_valid    (set_valid),
      .o_set_head     (set_head),
      .o_set_count    (set_count),
      .o_free_valid   (wfree_valid),
      .o_free         (wfree),
      .o_cnt_ev       (commit_cnt_ev)
  );

  nk_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     ($bits(nk_desc_t)),
      .EARLY_READ(1'b1)
  ) u_desc_ram (
      .i_clk  (i_clk),
      .i_we   (desc_we),
      .i_waddr(desc_waddr),
      .i_wdata(desc_wdata),
      .i_re   (desc_re_nxt),
      .i_raddr(desc_raddr_nxt),
      .o_rdata(desc_rdata)
  );

  // ==========================================================================
  // Reference counts
  // ==========================================================================

  nk_buf_refcnt #(
      .NUM_CELLS(NUM_CELLS)
  ) u_refcnt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (init_done),
      .i_rel_valid  (i_rel_valid),
      .i_rel        (i_rel),
      .o_rel_ready  (o_rel_ready),
      .i_eof_hint   (eof_hint),
      .i_free_room  (release_room),
      .i_set_valid  (set_valid),
      .i_set_head   (set_head),
      .i_set_count  (set_count),
      .i_set_relinfo(relinfo),
      .o_free_valid (rfree_valid),
      .o_free       (rfree),
      .o_ret_valid  (ret_valid),
      .o_ret_port   (ret_port),
      .o_ret_qclass (ret_qclass),
      .o_ret_cells  (ret_cells)
  );

  // ==========================================================================
  // Reader
  // ==========================================================================

  nk_buf_read #(
      .NUM_CELLS(NUM_CELLS)
  ) u_read (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_phase        (phase_r),
      .i_init_done    (init_done),
      .i_rd_req_valid (i_rd_req_valid),
      .i_rd_req       (i_rd_req),
      .o_rd_req_ready (o_rd_req_ready),
      .o_rd_rsp_valid (o_rd_rsp_valid),
      .o_rd_rsp       (o_rd_rsp),
      .o_bank_re_nxt  (rd_bank_re_nxt),
      .o_bank_addr_nxt(rd_bank_addr_nxt),
      .i_bank0_rdata  (bank0_rdata),
      .i_bank1_rdata  (bank1_rdata),
      .o_walk_re_nxt  (walk_re_nxt),
      .o_walk_addr_nxt(walk_addr_nxt),
      .i_walk_next    (walk_next),
      .o_desc_re_nxt  (desc_re_nxt),
      .o_desc_addr_nxt(desc_raddr_nxt),
      .i_desc         (desc_rdata),
      .o_ecc_corrected(o_ecc_corrected),
      .o_ecc_double   (o_ecc_double),
      .o_fault_valid  (ecc_fault_valid),
      .o_fault        (ecc_fault)
  );

  // ==========================================================================
  // Statistics and faults
  // ==========================================================================

  // Quota drops are registered once more here, so that no path runs from
  // the writer's pins through this level to the counters
  logic [NUM_PORTS-1:0] quota_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quota_drop_r <= '0;
    end else begin
      quota_drop_r <= quota_drop;
    end
  end

  always_comb begin
    o_cnt_ev = commit_cnt_ev;
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_cnt_ev[p][CNT_DROP_QUOTA] = commit_cnt_ev[p][CNT_DROP_QUOTA] || quota_drop_r[p];
    end
  end

  // Both sources fire at most every second cycle, so one held record is
  // enough when they meet.
  logic      fault_valid_r;
  nk_fault_t fault_r;
  logic      held_valid_r;
  nk_fault_t held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_valid_r <= 1'b0;
      held_valid_r  <= 1'b0;
    end else begin
      fault_valid_r <= ecc_fault_valid || quota_fault_valid || held_valid_r;
      held_valid_r  <= quota_fault_valid && (ecc_fault_valid || held_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ecc_fault_valid) begin
      fault_r <= ecc_fault;
    end else if (held_valid_r) begin
      fault_r <= held_r;
    end else begin
      fault_r <= quota_fault;
    end
    if (quota_fault_valid) begin
      held_r <= quota_fault;
    end
  end

  assign o_fault_valid = fault_valid_r;
  assign o_fault       = fault_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_fault_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(held_valid_r && ecc_fault_valid))
  else $error("nk_buffer: fault record lost");

  a_cells_size :
  assert property (@(posedge i_clk) (NUM_CELLS >= 4) && ((NUM_CELLS & (NUM_CELLS - 1)) == 0)
                   && (CELL_W <= CELL_IDX_W));

  a_no_ready_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   init_done || ((o_cell_ready == '0) && (o_rd_req_ready == '0) && (o_rel_ready == '0)));

`ifndef FORMAL
  a_one_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enq_valid |=> !o_enq_valid);
`endif
`endif

endmodule
