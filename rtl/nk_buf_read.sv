// ============================================================================
// nk_buf_read.sv : cell read arbiter, decode and response
// ============================================================================

module nk_buf_read
  import nk_pkg::*;
  import nk_buffer_pkg::*;
#(
    parameter  int NUM_CELLS = DEFAULT_NUM_CELLS,
    localparam int CELL_W    = $clog2(NUM_CELLS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase,
    input logic i_init_done,

    // Requests and responses
    input  logic       [NUM_PORTS-1:0] i_rd_req_valid,
    input  nk_rd_req_t [NUM_PORTS-1:0] i_rd_req,
    output logic       [NUM_PORTS-1:0] o_rd_req_ready,
    output logic       [NUM_PORTS-1:0] o_rd_rsp_valid,
    output nk_rd_rsp_t                 o_rd_rsp,

    // Cell read of the next cycle, word 0 in odd cycles and word 1 in even
    // cycles, with the data a cycle after the read
    output logic              o_bank_re_nxt,
    output logic [CELL_W-1:0] o_bank_addr_nxt,
    input  logic [ ROW_W-1:0] i_bank0_rdata,
    input  logic [ ROW_W-1:0] i_bank1_rdata,

    // Chain walk and descriptor
    output logic                  o_walk_re_nxt,
    output logic     [CELL_W-1:0] o_walk_addr_nxt,
    input  logic     [CELL_W-1:0] i_walk_next,
    output logic                  o_desc_re_nxt,
    output logic     [CELL_W-1:0] o_desc_addr_nxt,
    input  nk_desc_t              i_desc,

    // Errors
    output logic      o_ecc_corrected,
    output logic      o_ecc_double,
    output logic      o_fault_valid,
    output nk_fault_t o_fault
);

  // ==========================================================================
  // Arbitration, odd cycles
  // ==========================================================================

  logic [NUM_PORTS-1:0] ready_r;
  logic [   PORT_W-1:0] ready_port_r;
  logic [   PORT_W-1:0] last_port_r;
  logic [   PORT_W-1:0] pick;
  logic                 arbitrate;

  assign pick      = rr_pick(i_rd_req_valid, last_port_r);
  assign arbitrate = i_phase && i_init_done && (i_rd_req_valid != '0);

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

  assign o_rd_req_ready = ready_r;

  // ==========================================================================
  // Request, held for the two-cycle slot
  // ==========================================================================

  logic              rq_valid_r;
  logic [PORT_W-1:0] rq_port_r;
  logic [CELL_W-1:0] rq_addr_r;
  logic              rq_first_r;

  logic              rq_valid_nxt;
  logic [CELL_W-1:0] rq_addr_nxt;
  logic              rq_first_nxt;

  // The next values also feed the bank and descriptor reads, which are
  // registered in copies at the RAM tiles
  assign rq_valid_nxt = !i_rst_n ? 1'b0
                      : (!i_phase ? ((ready_r & i_rd_req_valid) != '0) : rq_valid_r);
  assign rq_addr_nxt = (ready_r != '0) ? i_rd_req[ready_port_r].cell_idx[CELL_W-1:0] : rq_addr_r;
  assign rq_first_nxt = (ready_r != '0) ? i_rd_req[ready_port_r].first : rq_first_r;

  always_ff @(posedge i_clk) begin
    rq_valid_r <= rq_valid_nxt;
    rq_addr_r  <= rq_addr_nxt;
    rq_first_r <= rq_first_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (ready_r != '0) begin
      rq_port_r <= ready_port_r;
    end
  end

  assign o_bank_re_nxt   = rq_valid_nxt;
  assign o_bank_addr_nxt = rq_addr_nxt;
  assign o_walk_re_nxt   = rq_valid_nxt && !i_phase;
  assign o_walk_addr_nxt = rq_addr_nxt;
  assign o_desc_re_nxt   = rq_valid_nxt && !i_phase && rq_first_nxt;
  assign o_desc_addr_nxt = rq_addr_nxt;

  // ==========================================================================
  // Read tokens
  // ==========================================================================

  logic              tk1_valid_r;
  logic              tk1_word_r;
  logic [PORT_W-1:0] tk1_port_r;
  logic              tk1_first_r;
  logic              tk2_valid_r;
  logic              tk2_word_r;
  logic [PORT_W-1:0] tk2_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tk1_valid_r <= 1'b0;
      tk2_valid_r <= 1'b0;
    end else begin
      tk1_valid_r <= rq_valid_r;
      tk2_valid_r <= tk1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tk1_word_r  <= !i_phase;
    tk1_port_r  <= rq_port_r;
    tk1_first_r <= rq_first_r;
    tk2_word_r  <= tk1_word_r;
    tk2_port_r  <= tk1_port_r;
  end

  // Next pointer and descriptor, held for both words
  logic     [CELL_W-1:0] meta_next_r;
  nk_desc_t              meta_desc_r;

  always_ff @(posedge i_clk) begin
    if (tk1_valid_r && !tk1_word_r) begin
      meta_next_r <= i_walk_next;
      meta_desc_r <= tk1_first_r ? i_desc : '0;
    end
  end

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic [    ROW_W-1:0] row;
  logic [   WORD_W-1:0] data;
  logic [ECC_LANES-1:0] single;
  logic [ECC_LANES-1:0] double;

  // The bank select is the slot phase, registered in one copy per slice of
  // the row so that no copy drives more than a slice of multiplexers
  localparam int ROW_SLICES = (ROW_W + nk_ram_pkg::SELECT_FANOUT - 1) / nk_ram_pkg::SELECT_FANOUT;

  (* keep *) logic [ROW_SLICES-1:0] bank1_sel_r;

  always_ff @(posedge i_clk) begin
    bank1_sel_r <= {ROW_SLICES{i_rst_n && !i_phase}};
  end

  always_comb begin
    for (int bit_index = 0; bit_index < ROW_W; bit_index++) begin
      row[bit_index] = bank1_sel_r[bit_index/nk_ram_pkg::SELECT_FANOUT] ? i_bank1_rdata[bit_index]
                                                                        : i_bank0_rdata[bit_index];
    end
  end

  for (genvar lane = 0; lane < ECC_LANES; lane++) begin : g_lane
    nk_secded_dec u_dec (
        .i_clk   (i_clk),
        .i_code  (row[lane*ECC_CODE_W+:ECC_CODE_W]),
        .o_data  (data[lane*ECC_DATA_W+:ECC_DATA_W]),
        .o_single(single[lane]),
        .o_double(double[lane])
    );
  end

  // ==========================================================================
  // Response
  // ==========================================================================

  logic       [NUM_PORTS-1:0] rsp_valid_r;
  nk_rd_rsp_t                 rsp_r;
  logic                       corrected_r;
  logic                       double_r;
  logic                       cell_double_r;
  logic                       fault_valid_r;
  nk_fault_t                  fault_r;
  logic                       word_double;

  assign word_double = tk2_valid_r && (double != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r   <= '0;
      corrected_r   <= 1'b0;
      double_r      <= 1'b0;
      cell_double_r <= 1'b0;
      fault_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= '0;
      if (tk2_valid_r) begin
        rsp_valid_r[tk2_port_r] <= 1'b1;
      end
      corrected_r   <= tk2_valid_r && (single != '0);
      double_r      <= word_double;
      cell_double_r <= word_double && !tk2_word_r;
      fault_valid_r <= tk2_valid_r && tk2_word_r && (word_double || cell_double_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (tk2_valid_r) begin
      rsp_r.data     <= data;
      rsp_r.word_idx <= tk2_word_r;
      rsp_r.dbl_err  <= double != '0;
      rsp_r.next     <= CELL_IDX_W'(meta_next_r);
      rsp_r.desc     <= meta_desc_r;
      fault_r.code   <= FAULT_ECC_DOUBLE;
      fault_r.port   <= tk2_port_r;
      fault_r.vl     <= '0;
    end
  end

  assign o_rd_rsp_valid  = rsp_valid_r;
  assign o_rd_rsp        = rsp_r;
  assign o_ecc_corrected = corrected_r;
  assign o_ecc_double    = double_r;
  assign o_fault_valid   = fault_valid_r;
  assign o_fault         = fault_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ready_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ready_r & (ready_r - 1'b1)) == '0);

  a_bank_select_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank1_sel_r == {ROW_SLICES{i_phase}})
  else $error("nk_buf_read: bank select copy differs from the slot phase");

`ifndef FORMAL
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rd_req_valid[p] && !o_rd_req_ready[p] |=> i_rd_req_valid[p] && $stable(
        i_rd_req[p]
    ))
    else $error("nk_buf_read: port %0d changed its request before it was taken", p);
  end

  a_words_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tk2_valid_r && !tk2_word_r |=> tk2_valid_r && tk2_word_r);
`endif
`endif

endmodule
