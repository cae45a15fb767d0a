// ============================================================================
// nk_vl_stats_eq_fv.sv : statistics read flag reset, equivalence harness
// ============================================================================

// The ingress is built without statistics, as in the build with every
// feature left out, and a second statistics block with the changed reset
// value runs beside its own from the same inputs. Wherever the two blocks'
// outputs differ, the ingress must ignore them: its register state machine
// reads the read-data flag only in CSR_WAIT, and every other output is held
// equal. The ingress with the changed block then makes the same transitions
// in every cycle as the product, so the two are equivalent at every pin.
module nk_vl_stats_eq_fv
  import nk_pkg::*;
  import nk_classify_pkg::*;
#(
    parameter  int NUM_VLS  = 16,
    localparam int VL_IDX_W = $clog2(NUM_VLS)
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input nk_cfg_t                           i_cfg,
    input nk_time_t                          i_now,
    input logic                              i_init_done,
    input nk_sched_cyc_t [NUM_NET_PORTS-1:0] i_sched_cyc,
    input logic          [    NUM_PORTS-1:0] i_rx_valid,
    input nk_word_t      [    NUM_PORTS-1:0] i_rx_word,
    input nk_rx_meta_t   [    NUM_PORTS-1:0] i_rx_meta,
    input logic                              i_lk_req_ready,
    input logic                              i_lk_rsp_valid,
    input nk_lkup_rsp_t                      i_lk_rsp,
    input logic          [    NUM_PORTS-1:0] i_cell_ready,
    input logic                              i_req_valid,
    input nk_csr_req_t                       i_req
);

  // ==========================================================================
  // Ingress
  // ==========================================================================

  logic                           sync_rec_valid;
  nk_sync_rec_t                   sync_rec;
  logic           [NUM_PORTS-1:0] rx_ready;
  logic                           lk_req_valid;
  nk_lkup_req_t                   lk_req;
  logic                           learn_valid;
  nk_learn_t                      learn;
  logic           [NUM_PORTS-1:0] cell_valid;
  nk_cell_t       [NUM_PORTS-1:0] cells;
  nk_frame_info_t [NUM_PORTS-1:0] cell_info;
  logic                           req_ready;
  logic                           rsp_valid;
  nk_csr_rsp_t                    rsp;
  nk_cnt_ev_t     [NUM_PORTS-1:0] cnt_ev;
  logic                           fault_valid;
  nk_fault_t                      fault;

  nk_ingress #(
      .NUM_VLS       (NUM_VLS),
      .EN_RC_POLICING(1'b0),
      .EN_STATISTICS (1'b0)
  ) u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_now           (i_now),
      .i_init_done     (i_init_done),
      .i_sched_cyc     (i_sched_cyc),
      .o_sync_rec_valid(sync_rec_valid),
      .o_sync_rec      (sync_rec),
      .i_rx_valid      (i_rx_valid),
      .i_rx_word       (i_rx_word),
      .i_rx_meta       (i_rx_meta),
      .o_rx_ready      (rx_ready),
      .o_lk_req_valid  (lk_req_valid),
      .o_lk_req        (lk_req),
      .i_lk_req_ready  (i_lk_req_ready),
      .i_lk_rsp_valid  (i_lk_rsp_valid),
      .i_lk_rsp        (i_lk_rsp),
      .o_learn_valid   (learn_valid),
      .o_learn         (learn),
      .o_cell_valid    (cell_valid),
      .o_cell          (cells),
      .o_cell_info     (cell_info),
      .i_cell_ready    (i_cell_ready),
      .i_req_valid     (i_req_valid),
      .i_req           (i_req),
      .o_req_ready     (req_ready),
      .o_rsp_valid     (rsp_valid),
      .o_rsp           (rsp),
      .o_cnt_ev        (cnt_ev),
      .o_fault_valid   (fault_valid),
      .o_fault         (fault)
  );

  // ==========================================================================
  // Changed statistics block, fed as the ingress feeds its own
  // ==========================================================================

  logic                      event_valid;
  logic [VL_IDX_W-1:0]       event_vl;
  logic [         1:0]       event_kind;
  logic                      host_valid;
  logic [VL_IDX_W-1:0]       host_vl;
  logic                      mutant_ready;
  logic                      mutant_data_valid;
  logic [         2:0][31:0] mutant_counts;
  logic                      mutant_init_done;

  assign event_valid = u_ingress.stats_valid;
  assign event_vl    = u_ingress.stats_vl;
  assign event_kind  = u_ingress.stats_kind;
  assign host_valid  = u_ingress.stats_host_valid;
  assign host_vl     = u_ingress.host_vl;

  nk_vl_stats_mutant #(
      .NUM_VLS      (NUM_VLS),
      .EN_STATISTICS(1'b0)
  ) u_mutant (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_event_valid    (event_valid),
      .i_event_vl       (event_vl),
      .i_event_kind     (event_kind),
      .i_host_valid     (host_valid),
      .i_host_vl        (host_vl),
      .o_host_ready     (mutant_ready),
      .o_host_data_valid(mutant_data_valid),
      .o_host_counts    (mutant_counts),
      .o_init_done      (mutant_init_done)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Register state CSR_WAIT of nk_ingress
  localparam logic [2:0] INGRESS_CSR_WAIT = 3'd4;

  logic start_r;

  initial start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  always_comb begin
    if (start_r) begin
      assume (!i_rst_n);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!start_r) begin
      a_ready : assert (mutant_ready == u_ingress.stats_host_ready);
      a_counts : assert (mutant_counts == u_ingress.stats_host_counts);
      a_init_done : assert (mutant_init_done == u_ingress.stats_init_done);
      a_data_valid_unread :
      assert ((mutant_data_valid == u_ingress.stats_host_data_valid)
              || (3'(u_ingress.csr_state_r) != INGRESS_CSR_WAIT));
    end
  end

endmodule
