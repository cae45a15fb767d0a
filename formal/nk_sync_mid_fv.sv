// ============================================================================
// nk_sync_mid_fv.sv : fault-tolerant midpoint proof harness
// ============================================================================

module nk_sync_mid_fv
  import nk_pkg::*;
  import nk_sync_pkg::*;
#(
    parameter bit CLOSE   = 1'b1,
    parameter int STEP_W  = 8,
    parameter int ENTRIES = 5
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [         1:0] i_k,
    input logic                i_judge,
    input logic                i_all_candidates,
    input logic                i_flush,
    input logic                i_valid,
    input logic                i_is_cs,
    input logic [MASTER_W-1:0] i_master,
    input logic                i_in_window,
    input logic                i_this_cycle,
    input logic [   KEY_W-1:0] i_step,
    input logic                i_close
);

  localparam logic [15:0] COLLECTION = 16'd7;

  nk_sync_cfg_t                   cfg;
  nk_sync_frame_t                 frame;
  logic                           cs_valid;
  logic            [MASTER_W-1:0] cs_master;
  logic                           outside;
  nk_fault_t                      outside_fault;
  logic                           result_valid;
  nk_sync_result_t                result;

  always_comb begin
    cfg             = '0;
    cfg.k           = i_k;
    cfg.acc_window  = 32'd1;
    frame           = '0;
    frame.is_cs     = i_is_cs;
    frame.master    = i_master;
    frame.in_window = i_in_window;
    frame.cycle     = i_this_cycle ? COLLECTION : COLLECTION + 1'b1;
    frame.step      = i_step;
  end

  nk_sync_mid u_mid (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sync_cfg      (cfg),
      .i_col_num       (COLLECTION),
      .i_judge         (i_judge),
      .i_all_candidates(i_all_candidates),
      .i_flush         (i_flush),
      .i_valid         (i_valid),
      .i_frame         (frame),
      .o_cs_valid      (cs_valid),
      .o_cs_master     (cs_master),
      .o_outside       (outside),
      .o_outside_fault (outside_fault),
      .i_close         (i_close),
      .o_result_valid  (result_valid),
      .o_result        (result)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // SYNC_K is 0 to 2 and fixed, and frames never find the queue full. A
  // flush may come at any time, also during a close.
  logic       start_r;
  logic [1:0] k_r;

  initial start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
    k_r     <= i_k;
  end

  always_comb begin
    if (!start_r) begin
      assume (i_k == k_r);
    end
    assume (i_k <= 2'd2);
    assume (!i_valid || u_mid.fifo_wr_ready);
  end

  // The insert task starts from reset and takes frames. The close task
  // starts from any collection the inserts can leave, that is a sorted prefix
  // of entries with the reference holding the same values, and closes it at
  // once with no frame after. It holds at most ENTRIES frames, and its steps
  // are sign-extended from STEP_W bits,
  // which keeps every order, tie and sign while the solver works on small
  // values.
  if (!CLOSE) begin : g_insert
    always_comb begin
      if (start_r) begin
        assume (!i_rst_n);
      end
    end
  end else begin : g_close
    always_comb begin
      assume (i_rst_n && !i_valid && !i_flush);
      if (start_r) begin
        assume (i_close);
        assume (!u_mid.busy_r && !u_mid.close_pend_r && !u_mid.head_valid_r
                && !u_mid.cmp_valid_r && !u_mid.o_result_valid);
        assume ((u_mid.u_fifo.count_r == '0) && !u_mid.u_fifo.stall_last_r);
        assume (((u_mid.valid_r + 1'b1) & u_mid.valid_r) == '0);
        assume (!u_mid.valid_r[ENTRIES]);
        assume (32'(u_mid.ref_taken_r) == 32'($countones(u_mid.valid_r)));
        for (int i = 0; i < NUM_MASTERS; i++) begin
          assume (u_mid.ref_inside_r[i] == (u_mid.valid_r[i] && u_mid.entry_r[i].in_set));
          assume (!u_mid.valid_r[i] || (u_mid.ref_step_r[i] == u_mid.entry_r[i].step));
          assume ($signed(
              u_mid.entry_r[i].step
          ) == KEY_W'($signed(
              u_mid.entry_r[i].step[STEP_W-1:0]
          )));
          if (i > 0) begin
            assume (!u_mid.valid_r[i] || (u_mid.entry_r[i-1].step <= u_mid.entry_r[i].step));
          end
        end
      end else begin
        assume (!i_close);
      end
    end
  end

endmodule
