// ============================================================================
// nk_csr_fault.sv : time-stamped fault log
// ============================================================================

module nk_csr_fault
  import nk_pkg::*;
  import nk_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic               i_access_valid,
    input  nk_csr_access_t     i_access,
    output nk_csr_access_rsp_t o_access_rsp,

    // Fault sources
    input nk_time_t                 i_now,
    input logic      [NUM_FSRC-1:0] i_fault_valid,
    input nk_fault_t [NUM_FSRC-1:0] i_fault,
    input logic                     i_own_fault_valid,
    input nk_fault_t                i_own_fault,

    output logic o_fault_logged,
    output logic o_fault_lost
);

  // nk_csr itself is one more source after the unit sources
  localparam int NUM_SRC = NUM_FSRC + 1;
  localparam int SRC_OWN = NUM_FSRC;
  localparam int LOG_DEPTH = 16;
  localparam int COUNT_W = $clog2(LOG_DEPTH + 1);

  typedef struct packed {
    logic [TIME_NS_W-1:0] ns;
    nk_fault_t            fault;
  } nk_csr_fault_record_t;

  localparam int RECORD_W = $bits(nk_csr_fault_record_t);

  logic unused_frac;
  assign unused_frac = ^i_now.frac;

  // ==========================================================================
  // Holding registers
  // ==========================================================================

  logic      [NUM_SRC-1:0] src_valid;
  nk_fault_t [NUM_SRC-1:0] src_fault;

  always_comb begin
    src_valid[NUM_FSRC-1:0] = i_fault_valid;
    src_fault[NUM_FSRC-1:0] = i_fault;
    src_valid[SRC_OWN]      = i_own_fault_valid;
    src_fault[SRC_OWN]      = i_own_fault;
  end

  logic                 [NUM_SRC-1:0] hold_full_r;
  nk_csr_fault_record_t [NUM_SRC-1:0] hold_record_r;
  logic                 [NUM_SRC-1:0] grant;
  logic                 [NUM_SRC-1:0] hold_take;
  logic                 [NUM_SRC-1:0] hold_lost;

  assign hold_take = src_valid & (~hold_full_r | grant);
  assign hold_lost = src_valid & ~hold_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_full_r <= '0;
    end else begin
      hold_full_r <= (hold_full_r & ~grant) | hold_take;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SRC; s++) begin
      if (hold_take[s]) begin
        hold_record_r[s] <= '{ns: i_now.ns, fault: src_fault[s]};
      end
    end
  end

  // ==========================================================================
  // Round-robin merge
  // ==========================================================================

  // priority_r marks the sources after the last grant
  logic [NUM_SRC-1:0] priority_r;
  logic [NUM_SRC-1:0] request_high;
  logic [NUM_SRC-1:0] request_any;

  assign request_high = hold_full_r & priority_r;
  assign request_any  = (request_high != '0) ? request_high : hold_full_r;
  assign grant        = request_any & (~request_any + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_r <= '1;
    end else if (grant != '0) begin
      priority_r <= ~((grant << 1) - 1'b1);
    end
  end

  logic                 move_r;
  nk_csr_fault_record_t move_record_r;
  nk_csr_fault_record_t grant_record;

  always_comb begin
    grant_record = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      grant_record = grant_record | (hold_record_r[s] & {RECORD_W{grant[s]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_r <= 1'b0;
    end else begin
      move_r <= grant != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    move_record_r <= grant_record;
  end

  // ==========================================================================
  // Log
  // ==========================================================================

  logic                               log_wr_ready;
  logic                               log_push;
  logic                               log_valid;
  nk_csr_fault_record_t               log_head;
  logic                               log_pop;
  logic                 [COUNT_W-1:0] log_count;
  logic                               overflow_r;
  logic                               overflow_clear;

  assign log_push = move_r && log_wr_ready;

  nk_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(log_push),
      .i_wr_data (move_record_r),
      .o_wr_ready(log_wr_ready),
      .o_rd_valid(log_valid),
      .o_rd_data (log_head),
      .i_rd_ready(log_pop),
      .o_count   (log_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fault_logged <= 1'b0;
      o_fault_lost   <= 1'b0;
      overflow_r     <= 1'b0;
    end else begin
      o_fault_logged <= log_push;
      o_fault_lost   <= (move_r && !log_wr_ready) || (hold_lost != '0);
      if (o_fault_lost) begin
        overflow_r <= 1'b1;
      end else if (overflow_clear) begin
        overflow_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  typedef enum logic [2:0] {
    F_STATUS,
    F_POP,
    F_TIME_LO,
    F_TIME_HI,
    F_INFO
  } nk_csr_fault_reg_e;

  logic              [CSR_ADDR_W-1:0] word_addr;
  logic                               reg_hit;
  nk_csr_fault_reg_e                  reg_sel;

  assign word_addr = {i_access.addr[CSR_ADDR_W-1:2], 2'b00};

  always_comb begin
    reg_hit = 1'b1;
    reg_sel = F_STATUS;
    case (word_addr)
      REG_FAULT_STATUS:  reg_sel = F_STATUS;
      REG_FAULT_POP:     reg_sel = F_POP;
      REG_FAULT_TIME_LO: reg_sel = F_TIME_LO;
      REG_FAULT_TIME_HI: reg_sel = F_TIME_HI;
      REG_FAULT_INFO:    reg_sel = F_INFO;
      default:           reg_hit = 1'b0;
    endcase
  end

  logic                     access_d1;
  logic                     access_d2;
  logic                     pop_d1;
  logic                     clear_d1;
  logic                     hit_d1;
  logic                     hit_d2;
  nk_csr_fault_reg_e        sel_d1;
  logic              [31:0] word_d2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_d1 <= 1'b0;
      access_d2 <= 1'b0;
    end else begin
      access_d1 <= i_access_valid;
      access_d2 <= access_d1;
    end
  end

  always_ff @(posedge i_clk) begin
    pop_d1 <= i_access.write && reg_hit && reg_sel == F_POP;
    clear_d1 <= i_access.write && reg_hit && reg_sel == F_STATUS && i_access.wstrb[2] && i_access.wdata[16];
    hit_d1 <= reg_hit;
    sel_d1 <= reg_sel;
    hit_d2 <= hit_d1;
  end

  assign log_pop        = access_d1 && pop_d1 && log_valid;
  assign overflow_clear = access_d1 && clear_d1;

  always_ff @(posedge i_clk) begin
    word_d2 <= '0;
    case (sel_d1)
      F_STATUS: begin
        word_d2[COUNT_W-1:0] <= log_count;
        word_d2[16]          <= overflow_r;
      end
      F_TIME_LO: word_d2 <= log_valid ? log_head.ns[31:0] : '0;
      F_TIME_HI: word_d2 <= log_valid ? log_head.ns[63:32] : '0;
      F_INFO: begin
        if (log_valid) begin
          word_d2[7:0]   <= log_head.fault.code;
          word_d2[11:8]  <= log_head.fault.port;
          word_d2[27:16] <= log_head.fault.vl;
        end
      end
      default:   ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    o_access_rsp.hit   <= access_d2 && hit_d2;
    o_access_rsp.err   <= 1'b0;
    o_access_rsp.rdata <= hit_d2 ? word_d2 : '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_log_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !log_push || log_count < COUNT_W'(LOG_DEPTH));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_grant_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~hold_full_r) == '0);
`endif

endmodule
