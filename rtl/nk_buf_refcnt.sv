// ============================================================================
// nk_buf_refcnt.sv : release arbiter and reference count pipeline
// ============================================================================

module nk_buf_refcnt
  import nk_pkg::*;
  import nk_buffer_pkg::*;
#(
    parameter  int NUM_CELLS = DEFAULT_NUM_CELLS,
    localparam int CELL_W    = $clog2(NUM_CELLS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Releases
    input  logic        [NUM_PORTS-1:0] i_rel_valid,
    input  nk_release_t [NUM_PORTS-1:0] i_rel,
    output logic        [NUM_PORTS-1:0] o_rel_ready,

    // Slot and queue room
    input logic i_eof_hint,
    input logic i_free_room,

    // Commit
    input logic                           i_set_valid,
    input logic            [  CELL_W-1:0] i_set_head,
    input logic            [REFCNT_W-1:0] i_set_count,
    input nk_buf_relinfo_t                i_set_relinfo,

    // Frames to free and backlog to return
    output logic                        o_free_valid,
    output nk_buf_chain_t               o_free,
    output logic                        o_ret_valid,
    output logic          [ PORT_W-1:0] o_ret_port,
    output nk_qclass_e                  o_ret_qclass,
    output logic          [CELLS_W-1:0] o_ret_cells
);

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // A frame end in the writer now may become a count set in the modify stage
  // three cycles later, where a release taken next cycle would be. No release
  // is taken then.
  logic [NUM_PORTS-1:0] ready_r;
  logic [   PORT_W-1:0] ready_port_r;
  logic [   PORT_W-1:0] last_port_r;
  logic [NUM_PORTS-1:0] request;
  logic [   PORT_W-1:0] pick;
  logic                 arbitrate;

  assign request   = i_rel_valid & ~ready_r;
  assign pick      = rr_pick(request, last_port_r);
  assign arbitrate = i_init_done && !i_eof_hint && i_free_room && (request != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= '0;
      ready_port_r <= '0;
      last_port_r  <= PORT_W'(NUM_PORTS - 1);
    end else begin
      ready_r <= '0;
      if (arbitrate) begin
        ready_r[pick] <= 1'b1;
        ready_port_r  <= pick;
        last_port_r   <= pick;
      end
    end
  end

  assign o_rel_ready = ready_r;

  // ==========================================================================
  // Read stage
  // ==========================================================================

  logic              rl1_valid_r;
  logic [PORT_W-1:0] rl1_port_r;
  logic [CELL_W-1:0] rl1_head_r;
  logic              rl2_valid_r;
  logic [PORT_W-1:0] rl2_port_r;
  logic [CELL_W-1:0] rl2_head_r;

  logic              rl1_valid_nxt;
  logic [CELL_W-1:0] rl1_head_nxt;

  // The next values also feed the RAM reads, which are registered in copies
  // at the RAM tiles
  assign rl1_valid_nxt = i_rst_n && ((ready_r & i_rel_valid) != '0);
  assign rl1_head_nxt  = (ready_r != '0) ? i_rel[ready_port_r].head[CELL_W-1:0] : rl1_head_r;

  always_ff @(posedge i_clk) begin
    rl1_valid_r <= rl1_valid_nxt;
    rl1_head_r  <= rl1_head_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rl2_valid_r <= 1'b0;
    end else begin
      rl2_valid_r <= rl1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ready_r != '0) begin
      rl1_port_r <= ready_port_r;
    end
    rl2_port_r <= rl1_port_r;
    rl2_head_r <= rl1_head_r;
  end

  logic            [REFCNT_W-1:0] count_rdata;
  nk_buf_relinfo_t                relinfo_rdata;

  logic                           count_we;
  logic            [  CELL_W-1:0] count_waddr;
  logic            [REFCNT_W-1:0] count_wdata;

  nk_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (REFCNT_W),
      .EARLY_READ(1'b1)
  ) u_count_ram (
      .i_clk  (i_clk),
      .i_we   (count_we),
      .i_waddr(count_waddr),
      .i_wdata(count_wdata),
      .i_re   (rl1_valid_nxt),
      .i_raddr(rl1_head_nxt),
      .o_rdata(count_rdata)
  );

  nk_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     ($bits(nk_buf_relinfo_t)),
      .EARLY_READ(1'b1)
  ) u_relinfo_ram (
      .i_clk  (i_clk),
      .i_we   (i_set_valid),
      .i_waddr(i_set_head),
      .i_wdata(i_set_relinfo),
      .i_re   (rl1_valid_nxt),
      .i_raddr(rl1_head_nxt),
      .o_rdata(relinfo_rdata)
  );

  // ==========================================================================
  // Modify stage with forwarding
  // ==========================================================================

  logic                           rl3_valid_r;
  logic                           rl3_release_r;
  logic            [  CELL_W-1:0] rl3_head_r;
  logic            [REFCNT_W-1:0] rl3_count_r;
  logic            [  PORT_W-1:0] rl3_port_r;
  nk_buf_relinfo_t                rl3_relinfo_r;
  logic                           wb_valid_r;
  logic            [  CELL_W-1:0] wb_head_r;
  logic            [REFCNT_W-1:0] wb_count_r;
  logic            [REFCNT_W-1:0] count_now;

  // Newest pending write first: the one being written now, then the one
  // written last cycle, which the RAM read issued alongside it missed.
  always_comb begin
    if (rl3_valid_r && (rl3_head_r == rl2_head_r)) begin
      count_now = rl3_count_r;
    end else if (wb_valid_r && (wb_head_r == rl2_head_r)) begin
      count_now = wb_count_r;
    end else begin
      count_now = count_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rl3_valid_r   <= 1'b0;
      rl3_release_r <= 1'b0;
      wb_valid_r    <= 1'b0;
    end else begin
      rl3_valid_r   <= i_set_valid || rl2_valid_r;
      rl3_release_r <= !i_set_valid && rl2_valid_r;
      wb_valid_r    <= rl3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_set_valid) begin
      rl3_head_r  <= i_set_head;
      rl3_count_r <= i_set_count;
    end else begin
      rl3_head_r  <= rl2_head_r;
      rl3_count_r <= count_now - 1'b1;
    end
    rl3_port_r    <= rl2_port_r;
    rl3_relinfo_r <= relinfo_rdata;
    wb_head_r     <= rl3_head_r;
    wb_count_r    <= rl3_count_r;
  end

  // ==========================================================================
  // Write back and results
  // ==========================================================================

  assign count_we      = rl3_valid_r;
  assign count_waddr   = rl3_head_r;
  assign count_wdata   = rl3_count_r;

  assign o_free_valid  = rl3_release_r && (rl3_count_r == '0);
  assign o_free.head   = CELL_IDX_W'(rl3_head_r);
  assign o_free.tail   = rl3_relinfo_r.tail;
  assign o_free.cells  = rl3_relinfo_r.cells;
  assign o_free.qclass = rl3_relinfo_r.qclass;
  assign o_ret_valid   = rl3_release_r;
  assign o_ret_port    = rl3_port_r;
  assign o_ret_qclass  = rl3_relinfo_r.qclass;
  assign o_ret_cells   = rl3_relinfo_r.cells;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_set_valid && rl2_valid_r))
  else $error("nk_buf_refcnt: commit and release met in the pipeline");

  a_set_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_set_valid && (i_set_count == '0)));

  a_ready_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ready_r & (ready_r - 1'b1)) == '0);

  // A release never finds a frame with no references left
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(!i_set_valid && rl2_valid_r && (count_now == '0)))
  else $error("nk_buf_refcnt: release of frame %0d with count zero", rl2_head_r);

`ifndef FORMAL
  // Shadow of the frames alive, indexed by head
  logic shadow_live[NUM_CELLS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        shadow_live[c] <= 1'b0;
      end
    end else begin
      if (i_set_valid) begin
        if (shadow_live[i_set_head]) begin
          $error("nk_buf_refcnt: frame %0d committed while alive", i_set_head);
        end
        shadow_live[i_set_head] <= 1'b1;
      end
      if (rl2_valid_r && !i_set_valid && !shadow_live[rl2_head_r]) begin
        $error("nk_buf_refcnt: release of frame %0d that is not alive", rl2_head_r);
      end
      if (o_free_valid) begin
        shadow_live[rl3_head_r] <= 1'b0;
      end
    end
  end
`endif
`endif

endmodule
