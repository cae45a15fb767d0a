// ============================================================================
// nk_sched.sv : per-port schedules, cycles, swap and window look-ahead
// ============================================================================

module nk_sched
  import nk_pkg::*;
  import nk_sched_pkg::*;
#(
    parameter logic [NUM_NET_PORTS-1:0] PORT_GMII   = DEFAULT_PORT_GMII,
    parameter int                       SCHED_DEPTH = DEFAULT_SCHED_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only FREE_RUN is read here
    // verilator lint_off UNUSEDSIGNAL
    input nk_cfg_t                     i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input nk_time_t                    i_now,
    input logic                        i_step_valid,
    input logic                        i_step_next,
    // Only the sign is read, as the catch-up measures the distance itself
    // verilator lint_off UNUSEDSIGNAL
    input logic signed [TIME_NS_W-1:0] i_step_delta,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        i_synced,

    // Register port
    input  logic        i_req_valid,
    input  nk_csr_req_t i_req,
    output logic        o_req_ready,
    output logic        o_rsp_valid,
    output nk_csr_rsp_t o_rsp,

    // Windows to each egress, in start order
    output logic    [NUM_NET_PORTS-1:0]       o_win_valid,
    output nk_win_t [NUM_NET_PORTS-1:0]       o_win,
    input  logic    [NUM_NET_PORTS-1:0]       i_win_take,
    output logic    [NUM_NET_PORTS-1:0]       o_win_known,
    output logic    [NUM_NET_PORTS-1:0][31:0] o_max_gap,
    output logic    [NUM_NET_PORTS-1:0]       o_running,
    output logic    [NUM_NET_PORTS-1:0]       o_tt_active,

    // Cycles for the acceptance windows
    output nk_sched_cyc_t [NUM_NET_PORTS-1:0] o_cyc,

    output logic      o_swap_irq,
    output logic      o_fault_valid,
    output nk_fault_t o_fault
);

  localparam int IDX_W = $clog2(SCHED_DEPTH);
  localparam int PORT_SEL_W = $clog2(NUM_NET_PORTS);
  localparam int FAULT_GAP = 16;

  // ==========================================================================
  // Time, registered once for every port
  // ==========================================================================

  nk_time_t now_r;
  logic     step_r;
  logic     step_back_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r       <= '0;
      step_r      <= 1'b0;
      step_back_r <= 1'b0;
    end else begin
      now_r       <= i_now;
      step_r      <= i_step_valid;
      step_back_r <= i_step_valid && i_step_delta[TIME_NS_W-1];
    end
  end

  // ==========================================================================
  // Register decode
  // ==========================================================================

  typedef enum logic [2:0] {
    CSR_IDLE,
    CSR_DECODE,
    CSR_TBL_READ,
    CSR_TBL_WAIT,
    CSR_TBL_DATA,
    CSR_RESPOND
  } csr_state_e;

  csr_state_e                                csr_state_r;
  nk_csr_req_t                               req_r;
  logic            [             31:0]       rsp_rdata_r;
  logic                                      rsp_err_r;

  logic                                      blk_hit;
  logic            [   PORT_SEL_W-1:0]       blk_port;
  logic            [  SREG_WORD_W-1:0]       blk_word;
  logic                                      tbl_hit;
  logic            [   PORT_SEL_W-1:0]       tbl_port;
  logic                                      tbl_bank;
  logic            [             11:0]       tbl_entry;
  logic            [              1:0]       tbl_word;
  logic                                      tbl_refused;
  logic                                      ctrl_wait;

  logic            [NUM_NET_PORTS-1:0]       reg_read;
  logic            [NUM_NET_PORTS-1:0]       reg_write;
  logic            [NUM_NET_PORTS-1:0]       reg_err;
  logic            [NUM_NET_PORTS-1:0][31:0] reg_rdata;
  logic            [NUM_NET_PORTS-1:0]       tbl_we;
  logic            [NUM_NET_PORTS-1:0]       tbl_re;
  nk_sched_entry_t [NUM_NET_PORTS-1:0]       tbl_rdata;
  logic            [NUM_NET_PORTS-1:0]       active_bank;
  logic            [NUM_NET_PORTS-1:0]       swap_pending;
  logic            [NUM_NET_PORTS-1:0]       running;
  logic            [NUM_NET_PORTS-1:0]       gap_busy;

  logic            [             31:0]       stage_offset_r;
  logic            [             31:0]       stage_len_r;
  logic            [             31:0]       stage_vl_r;
  nk_sched_entry_t                           stage_entry;
  nk_sched_entry_t                           read_entry;

  // Port blocks at 0x800 to 0xBFF, the rest of BLK_SCHED is unmapped
  assign blk_hit = (req_r.addr[CSR_ADDR_W-1:11] == BLK_SCHED[CSR_ADDR_W-1:11]) && !req_r.addr[10];
  assign blk_port = req_r.addr[9:7];
  assign blk_word = req_r.addr[6:2];

  assign tbl_hit     = (req_r.addr[CSR_ADDR_W-1:20] == TBL_SCHED[CSR_ADDR_W-1:20])
                    && (32'(req_r.addr[15:4]) < SCHED_DEPTH);
  assign tbl_port = req_r.addr[19:17];
  assign tbl_bank = req_r.addr[16];
  assign tbl_entry = req_r.addr[15:4];
  assign tbl_word = req_r.addr[3:2];
  assign tbl_refused = running[tbl_port]
                    && ((active_bank[tbl_port] == tbl_bank) || swap_pending[tbl_port]);

  always_comb begin
    stage_entry        = '0;
    stage_entry.offset = stage_offset_r;
    stage_entry.len    = stage_len_r;
    stage_entry.vl     = stage_vl_r[VL_W-1:0];
    stage_entry.sync   = stage_vl_r[SWORD_SYNC_BIT];
  end

  assign read_entry = tbl_rdata[tbl_port];

  // A start or a swap waits until the longest gaps of the port are known.
  // The port ignores the strobes of the cycles that wait, and refuses a
  // table write itself, so that no strobe depends on a port output.
  assign ctrl_wait = blk_hit && req_r.write && gap_busy[blk_port]
                  && ((blk_word == SREG_CTRL) || (blk_word == SREG_SWAP));

  always_comb begin
    reg_read  = '0;
    reg_write = '0;
    tbl_we    = '0;
    tbl_re    = '0;
    if (csr_state_r == CSR_DECODE && blk_hit) begin
      reg_read[blk_port]  = !req_r.write;
      reg_write[blk_port] = req_r.write;
    end
    if (csr_state_r == CSR_DECODE && tbl_hit && req_r.write && tbl_word == SWORD_COMMIT) begin
      tbl_we[tbl_port] = 1'b1;
    end
    if (csr_state_r == CSR_TBL_READ) begin
      tbl_re[tbl_port] = 1'b1;
    end
  end

  assign o_req_ready = (csr_state_r == CSR_IDLE) && !o_rsp_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csr_state_r    <= CSR_IDLE;
      o_rsp_valid    <= 1'b0;
      rsp_rdata_r    <= '0;
      rsp_err_r      <= 1'b0;
      stage_offset_r <= '0;
      stage_len_r    <= '0;
      stage_vl_r     <= '0;
    end else begin
      o_rsp_valid <= 1'b0;
      case (csr_state_r)
        CSR_IDLE: begin
          if (i_req_valid) begin
            csr_state_r <= CSR_DECODE;
          end
        end

        CSR_DECODE: begin
          rsp_rdata_r <= '0;
          rsp_err_r   <= 1'b0;
          csr_state_r <= CSR_RESPOND;
          if (ctrl_wait) begin
            csr_state_r <= CSR_DECODE;
          end else if (blk_hit) begin
            // The port answers from its own access register a cycle later
          end else if (tbl_hit && req_r.write) begin
            rsp_err_r <= tbl_refused;
            if (!tbl_refused) begin
              case (tbl_word)
                SWORD_OFFSET: stage_offset_r <= req_r.wdata;
                SWORD_LEN:    stage_len_r <= req_r.wdata;
                SWORD_VL:     stage_vl_r <= req_r.wdata;
                default:      ;
              endcase
            end
          end else if (tbl_hit) begin
            if (tbl_word != SWORD_COMMIT) begin
              csr_state_r <= CSR_TBL_READ;
            end
          end else begin
            rsp_err_r <= 1'b1;
          end
        end

        CSR_TBL_READ: csr_state_r <= CSR_TBL_WAIT;

        CSR_TBL_WAIT: csr_state_r <= CSR_TBL_DATA;

        CSR_TBL_DATA: begin
          case (tbl_word)
            SWORD_OFFSET: rsp_rdata_r <= read_entry.offset;
            SWORD_LEN:    rsp_rdata_r <= read_entry.len;
            default: begin
              rsp_rdata_r                 <= 32'(read_entry.vl);
              rsp_rdata_r[SWORD_SYNC_BIT] <= read_entry.sync;
            end
          endcase
          csr_state_r <= CSR_RESPOND;
        end

        CSR_RESPOND: begin
          if (blk_hit) begin
            rsp_rdata_r <= req_r.write ? '0 : reg_rdata[blk_port];
            rsp_err_r   <= reg_err[blk_port];
          end
          o_rsp_valid <= 1'b1;
          csr_state_r <= CSR_IDLE;
        end

        default: csr_state_r <= CSR_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid && o_req_ready) begin
      req_r <= i_req;
    end
  end

  assign o_rsp = '{rdata: rsp_rdata_r, err: rsp_err_r};

  // ==========================================================================
  // Port schedulers
  // ==========================================================================

  logic      [NUM_NET_PORTS-1:0] win_valid;
  logic      [NUM_NET_PORTS-1:0] swap;
  logic      [NUM_NET_PORTS-1:0] fault_req;
  nk_fault_t [NUM_NET_PORTS-1:0] fault;
  logic      [NUM_NET_PORTS-1:0] fault_ack_r;

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_port
    nk_sched_port #(
        .PORT_ID    (p),
        .GMII       (PORT_GMII[p]),
        .SCHED_DEPTH(SCHED_DEPTH)
    ) u_port (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_now         (now_r),
        .i_step_valid  (step_r),
        .i_step_back   (step_back_r),
        .i_step_next   (i_step_next),
        .i_synced      (i_synced),
        .i_free_run    (i_cfg.free_run),
        .i_reg_read    (reg_read[p]),
        .i_reg_write   (reg_write[p]),
        .i_reg_word    (blk_word),
        .i_reg_wdata   (req_r.wdata),
        .o_reg_err     (reg_err[p]),
        .o_reg_rdata   (reg_rdata[p]),
        .i_tbl_we      (tbl_we[p]),
        .i_tbl_wbank   (tbl_bank),
        .i_tbl_widx    (tbl_entry[IDX_W-1:0]),
        .i_tbl_wdata   (stage_entry),
        .i_tbl_re      (tbl_re[p]),
        .i_tbl_rbank   (tbl_bank),
        .i_tbl_ridx    (tbl_entry[IDX_W-1:0]),
        .o_tbl_rdata   (tbl_rdata[p]),
        .o_active_bank (active_bank[p]),
        .o_swap_pending(swap_pending[p]),
        .o_win_valid   (win_valid[p]),
        .o_win         (o_win[p]),
        .i_win_take    (i_win_take[p]),
        .o_win_known   (o_win_known[p]),
        .o_max_gap     (o_max_gap[p]),
        .o_gap_busy    (gap_busy[p]),
        .o_running     (running[p]),
        .o_tt_active   (o_tt_active[p]),
        .o_cyc         (o_cyc[p]),
        .o_swap        (swap[p]),
        .o_fault_req   (fault_req[p]),
        .o_fault       (fault[p]),
        .i_fault_ack   (fault_ack_r[p])
    );
  end

  assign o_win_valid = win_valid;
  assign o_running   = running;

  // ==========================================================================
  // Interrupt and faults
  // ==========================================================================

  // Order faults are rare, so they leave spaced out and the log's place for
  // this source is free again before the next one. The acknowledge reaches
  // the port a cycle after the pick, well inside the spacing.
  logic [$clog2(FAULT_GAP)-1:0] fault_wait_r;
  logic [       PORT_SEL_W-1:0] fault_pick;
  logic [    NUM_NET_PORTS-1:0] fault_grant;

  always_comb begin
    fault_pick  = '0;
    fault_grant = '0;
    for (int p = NUM_NET_PORTS - 1; p >= 0; p--) begin
      if (fault_req[p]) begin
        fault_pick = PORT_SEL_W'(p);
      end
    end
    if (fault_wait_r == '0 && fault_req != '0) begin
      fault_grant[fault_pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_swap_irq    <= 1'b0;
      o_fault_valid <= 1'b0;
      o_fault       <= '0;
      fault_wait_r  <= '0;
      fault_ack_r   <= '0;
    end else begin
      o_swap_irq    <= |swap;
      o_fault_valid <= |fault_grant;
      fault_ack_r   <= fault_grant;
      if (fault_wait_r != '0) begin
        fault_wait_r <= fault_wait_r + 1'b1;
      end
      if (|fault_grant) begin
        o_fault      <= fault[fault_pick];
        fault_wait_r <= $clog2(FAULT_GAP)'(1);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> !(i_req_valid && o_req_ready));

  a_fault_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault_valid |=> !o_fault_valid);

  a_ack_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fault_ack_r & ~fault_req) == '0);
`endif

endmodule
