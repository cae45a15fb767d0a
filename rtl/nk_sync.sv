// ============================================================================
// nk_sync.sv : clock synchronization, compression and startup
// ============================================================================

module nk_sync
  import nk_pkg::*;
  import nk_sync_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input nk_cfg_t                     i_cfg,
    input nk_time_t                    i_now,
    input nk_time_t                    i_now_mono,
    input logic                        i_step_valid,
    input logic signed [TIME_NS_W-1:0] i_step_delta,
    // verilator lint_on UNUSEDSIGNAL

    // Register port
    input  logic        i_req_valid,
    input  nk_csr_req_t i_req,
    output logic        o_req_ready,
    output logic        o_rsp_valid,
    output nk_csr_rsp_t o_rsp,

    // Received sync frames
    input logic         i_rec_valid,
    input nk_sync_rec_t i_rec,

    // Generated frames to each network egress
    output logic         [NUM_NET_PORTS-1:0] o_gen_valid,
    output nk_sync_gen_t                     o_gen,
    input  logic         [NUM_NET_PORTS-1:0] i_gen_ready,

    // Time base corrections
    output nk_time_cmd_t o_time_cmd,

    output logic      [1:0] o_state,
    output logic            o_synced,
    output logic            o_fault_valid,
    output nk_fault_t       o_fault
);

  nk_sync_cfg_t                      sync_cfg;
  logic                              period_written;
  logic                              ctrl_changed;
  logic                              restart;
  logic            [           15:0] col_num;
  logic            [  TIME_NS_W-1:0] col_expect;
  logic                              settling;
  logic                              close;
  logic            [           15:0] close_num;
  logic            [  TIME_NS_W-1:0] close_expect;
  logic                              frame_valid;
  nk_sync_frame_t                    frame;
  logic                              judge;
  logic                              cs_valid;
  logic            [   MASTER_W-1:0] cs_master;
  logic                              outside;
  nk_fault_t                         outside_fault;
  logic                              result_valid;
  nk_sync_result_t                   result;
  nk_sync_state_e                    state;
  logic            [    COUNT_W-1:0] members;
  logic            [NUM_MASTERS-1:0] membership;
  logic            [           31:0] last_correction;
  logic            [           31:0] bias;
  logic                              reintegration;

  // ==========================================================================
  // Registers
  // ==========================================================================

  nk_sync_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (i_req_valid),
      .i_req            (i_req),
      .o_req_ready      (o_req_ready),
      .o_rsp_valid      (o_rsp_valid),
      .o_rsp            (o_rsp),
      .i_state          (state),
      .i_synced         (o_synced),
      .i_members        (members),
      .i_membership     (membership),
      .i_integ_cycle    (col_num),
      .i_last_correction(last_correction),
      .i_outside        (outside),
      .i_reintegration  (reintegration),
      .i_bias           (bias),
      .o_cfg            (sync_cfg),
      .o_period_written (period_written),
      .o_ctrl_changed   (ctrl_changed)
  );

  // ==========================================================================
  // Integration cycles
  // ==========================================================================

  // Any step moves local time under the cycle count, so it is derived again
  assign restart = i_step_valid || period_written;

  nk_sync_cycle u_cycle (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (sync_cfg),
      .i_now_ns      (i_now.ns),
      .i_restart     (restart),
      .o_col_num     (col_num),
      .o_col_expect  (col_expect),
      .o_settling    (settling),
      .o_close       (close),
      .o_close_num   (close_num),
      .o_close_expect(close_expect)
  );

  // ==========================================================================
  // Received frames and collection
  // ==========================================================================

  nk_sync_rx u_rx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_sync_cfg  (sync_cfg),
      .i_col_num   (col_num),
      .i_col_expect(col_expect),
      .i_settling  (settling),
      .i_rec_valid (i_rec_valid),
      .i_rec       (i_rec),
      .o_valid     (frame_valid),
      .o_frame     (frame)
  );

  nk_sync_mid u_mid (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sync_cfg      (sync_cfg),
      .i_col_num       (col_num),
      .i_judge         (judge),
      .i_all_candidates(!judge),
      .i_flush         (settling),
      .i_valid         (frame_valid),
      .i_frame         (frame),
      .o_cs_valid      (cs_valid),
      .o_cs_master     (cs_master),
      .o_outside       (outside),
      .o_outside_fault (outside_fault),
      .i_close         (close),
      .o_result_valid  (result_valid),
      .o_result        (result)
  );

  // ==========================================================================
  // States, corrections and generated frames
  // ==========================================================================

  nk_sync_fsm u_fsm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sync_cfg       (sync_cfg),
      .i_ctrl_changed   (ctrl_changed),
      .i_now_ns         (i_now.ns),
      .i_step_valid     (i_step_valid),
      .i_close_num      (close_num),
      .i_close_expect   (close_expect),
      .i_result_valid   (result_valid),
      .i_result         (result),
      .i_cs_valid       (cs_valid),
      .i_cs_master      (cs_master),
      .o_judge          (judge),
      .o_gen_valid      (o_gen_valid),
      .o_gen            (o_gen),
      .i_gen_ready      (i_gen_ready),
      .o_time_cmd       (o_time_cmd),
      .o_state          (state),
      .o_synced         (o_synced),
      .o_members        (members),
      .o_membership     (membership),
      .o_last_correction(last_correction),
      .o_reintegration  (reintegration),
      .o_bias           (bias)
  );

  assign o_state       = state;
  assign o_fault_valid = outside;
  assign o_fault       = outside_fault;

endmodule
