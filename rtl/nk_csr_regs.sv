// ============================================================================
// nk_csr_regs.sv : configuration, status and interrupt registers
// ============================================================================

module nk_csr_regs
  import nk_pkg::*;
  import nk_csr_pkg::*;
#(
    parameter logic [NUM_NET_PORTS-1:0] PORT_GMII      = DEFAULT_PORT_GMII,
    parameter int                       NUM_CELLS      = DEFAULT_NUM_CELLS,
    parameter bit                       EN_LEARNING    = 1'b1,
    parameter bit                       EN_HOSTPORT    = 1'b1,
    parameter bit                       EN_RC_POLICING = 1'b1,
    parameter bit                       EN_RESIDENCE   = 1'b1,
    parameter bit                       EN_STATISTICS  = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic               i_access_valid,
    input  nk_csr_access_t     i_access,
    output nk_csr_access_rsp_t o_access_rsp,

    // Status inputs
    input logic [   NUM_PORTS-1:0]                 i_link_up,
    input logic                                    i_init_done,
    input logic                                    i_ecc_corrected,
    input logic                                    i_ecc_double,
    input logic [  CELL_CNT_W-1:0]                 i_free_cells,
    input logic [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] i_used_cells,
    input logic [             1:0]                 i_sync_state,
    input logic                                    i_sched_irq,
    input logic                                    i_host_irq,

    // Fault log events
    input  logic i_fault_logged,
    input  logic i_fault_lost,
    output logic o_quota_refused,

    output nk_cfg_t o_cfg,
    output logic    o_irq
);

  // ==========================================================================
  // Register identifiers
  // ==========================================================================

  localparam logic [31:0] ID_VALUE = 32'h4E4B_5454;

  localparam int CELLS_LOG2 = $clog2(NUM_CELLS);

  localparam logic [CELL_CNT_W-1:0] QUOTA_TT_RESET = CELL_CNT_W'(NUM_CELLS / 8);
  localparam logic [CELL_CNT_W-1:0] QUOTA_RC_RESET = CELL_CNT_W'(NUM_CELLS / 4);
  localparam logic [CELL_CNT_W-1:0] QUOTA_BE_RESET =
    CELL_CNT_W'(NUM_CELLS - NUM_CELLS / 8 - NUM_CELLS / 4);
  localparam logic [CELL_CNT_W-1:0] BACKLOG_RESET = CELL_CNT_W'(NUM_CELLS);

  localparam logic [23:0] PCP_MAP_RESET = 24'hFA_C688;
  localparam logic [15:0] BE_QUANTUM_RESET = 16'd2048;

  typedef enum logic [4:0] {
    G_ID,
    G_BUILD,
    G_CTRL,
    G_STATUS,
    G_CT_MARKER,
    G_IRQ_CAUSE,
    G_IRQ_MASK,
    G_LINK_STATUS,
    G_ECC_CORRECTED,
    G_ECC_DOUBLE,
    G_QUOTA_TT,
    G_QUOTA_RC,
    G_QUOTA_BE,
    G_QUOTA_STATUS,
    G_FREE_CELLS,
    G_USED_TT,
    G_USED_RC,
    G_USED_BE
  } nk_csr_global_reg_e;

  // Per-port word index (offset / 4)
  typedef enum logic [3:0] {
    P_CTRL        = 4'd0,
    P_PCP_MAP     = 4'd1,
    P_VLAN        = 4'd2,
    P_BACKLOG_TT  = 4'd3,
    P_BACKLOG_RC  = 4'd4,
    P_BACKLOG_BE  = 4'd5,
    P_BE_STRICT   = 4'd6,
    P_CABLE_DELAY = 4'd7
  } nk_csr_port_reg_e;

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic               [CSR_ADDR_W-1:0] word_addr;
  logic                                global_hit;
  nk_csr_global_reg_e                  global_sel;
  logic                                port_hit;

  assign word_addr = {i_access.addr[CSR_ADDR_W-1:2], 2'b00};

  always_comb begin
    global_hit = 1'b1;
    global_sel = G_ID;
    case (word_addr)
      REG_ID:            global_sel = G_ID;
      REG_BUILD:         global_sel = G_BUILD;
      REG_CTRL:          global_sel = G_CTRL;
      REG_STATUS:        global_sel = G_STATUS;
      REG_CT_MARKER:     global_sel = G_CT_MARKER;
      REG_IRQ_CAUSE:     global_sel = G_IRQ_CAUSE;
      REG_IRQ_MASK:      global_sel = G_IRQ_MASK;
      REG_LINK_STATUS:   global_sel = G_LINK_STATUS;
      REG_ECC_CORRECTED: global_sel = G_ECC_CORRECTED;
      REG_ECC_DOUBLE:    global_sel = G_ECC_DOUBLE;
      REG_QUOTA_TT:      global_sel = G_QUOTA_TT;
      REG_QUOTA_RC:      global_sel = G_QUOTA_RC;
      REG_QUOTA_BE:      global_sel = G_QUOTA_BE;
      REG_QUOTA_STATUS:  global_sel = G_QUOTA_STATUS;
      REG_FREE_CELLS:    global_sel = G_FREE_CELLS;
      REG_USED_TT:       global_sel = G_USED_TT;
      REG_USED_RC:       global_sel = G_USED_RC;
      REG_USED_BE:       global_sel = G_USED_BE;
      default:           global_hit = 1'b0;
    endcase
  end

  assign port_hit = (i_access.addr[CSR_ADDR_W-1:12] == BLK_PORT[CSR_ADDR_W-1:12])
                 && (i_access.addr[11:8] < PORT_W'(NUM_PORTS))
                 && (i_access.addr[7:6] == 2'b00);

  // Stage 1
  logic                            access_d1;
  logic                            write_d1;
  logic               [      31:0] wdata_d1;
  logic               [       3:0] wstrb_d1;
  logic                            global_hit_d1;
  nk_csr_global_reg_e              global_sel_d1;
  logic                            port_hit_d1;
  logic               [PORT_W-1:0] port_d1;
  logic               [       3:0] port_idx_d1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_d1 <= 1'b0;
    end else begin
      access_d1 <= i_access_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    write_d1      <= i_access.write;
    wdata_d1      <= i_access.wdata;
    wstrb_d1      <= i_access.wstrb;
    global_hit_d1 <= global_hit;
    global_sel_d1 <= global_sel;
    port_hit_d1   <= port_hit;
    port_d1       <= i_access.addr[11:8];
    port_idx_d1   <= i_access.addr[5:2];
  end

  logic global_wr;
  logic port_wr;

  assign global_wr = access_d1 && write_d1 && global_hit_d1;
  assign port_wr   = access_d1 && write_d1 && port_hit_d1;

  // ==========================================================================
  // Status inputs
  // ==========================================================================

  logic [   NUM_PORTS-1:0]                 link_r;
  logic [   NUM_PORTS-1:0]                 link_prev_r;
  logic                                    init_done_r;
  logic                                    ecc_corrected_r;
  logic                                    ecc_double_r;
  logic [             1:0]                 sync_state_r;
  logic [             1:0]                 sync_state_prev_r;
  logic                                    sched_irq_r;
  logic                                    host_irq_r;
  logic [  CELL_CNT_W-1:0]                 free_cells_r;
  logic [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] used_cells_r;
  logic [            31:0]                 ecc_corrected_count_r;
  logic [            31:0]                 ecc_double_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r                <= '0;
      link_prev_r           <= '0;
      init_done_r           <= 1'b0;
      ecc_corrected_r       <= 1'b0;
      ecc_double_r          <= 1'b0;
      sync_state_r          <= '0;
      sync_state_prev_r     <= '0;
      sched_irq_r           <= 1'b0;
      host_irq_r            <= 1'b0;
      free_cells_r          <= '0;
      used_cells_r          <= '0;
      ecc_corrected_count_r <= '0;
      ecc_double_count_r    <= '0;
    end else begin
      link_r                <= i_link_up;
      link_prev_r           <= link_r;
      init_done_r           <= i_init_done;
      ecc_corrected_r       <= i_ecc_corrected;
      ecc_double_r          <= i_ecc_double;
      sync_state_r          <= i_sync_state;
      sync_state_prev_r     <= sync_state_r;
      sched_irq_r           <= i_sched_irq;
      host_irq_r            <= i_host_irq;
      free_cells_r          <= i_free_cells;
      used_cells_r          <= i_used_cells;
      ecc_corrected_count_r <= ecc_corrected_count_r + 32'(ecc_corrected_r);
      ecc_double_count_r    <= ecc_double_count_r + 32'(ecc_double_r);
    end
  end

  // ==========================================================================
  // Global registers
  // ==========================================================================

  logic                                    free_run_r;
  logic [            31:0]                 ct_marker_r;
  logic [     NUM_IRQ-1:0]                 irq_cause_r;
  logic [     NUM_IRQ-1:0]                 irq_mask_r;
  logic [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] quota_r;
  logic                                    quota_status_r;

  logic [            31:0]                 global_merged;
  logic [     NUM_IRQ-1:0]                 irq_set;
  logic [     NUM_IRQ-1:0]                 irq_clear;
  logic                                    quota_commit;
  logic                                    quota_refuse;

  function automatic logic [31:0] global_word(input nk_csr_global_reg_e sel);
    global_word = '0;
    case (sel)
      G_ID:            global_word = ID_VALUE;
      G_BUILD: begin
        global_word[0]     = EN_LEARNING;
        global_word[1]     = EN_HOSTPORT;
        global_word[2]     = EN_RC_POLICING;
        global_word[3]     = EN_RESIDENCE;
        global_word[4]     = EN_STATISTICS;
        global_word[15:8]  = PORT_GMII;
        global_word[23:16] = 8'(CELLS_LOG2);
      end
      G_CTRL:          global_word[0] = free_run_r;
      G_STATUS:        global_word[0] = init_done_r;
      G_CT_MARKER:     global_word = ct_marker_r;
      G_IRQ_CAUSE:     global_word[NUM_IRQ-1:0] = irq_cause_r;
      G_IRQ_MASK:      global_word[NUM_IRQ-1:0] = irq_mask_r;
      G_LINK_STATUS:   global_word[NUM_PORTS-1:0] = link_r;
      G_ECC_CORRECTED: global_word = ecc_corrected_count_r;
      G_ECC_DOUBLE:    global_word = ecc_double_count_r;
      G_QUOTA_TT:      global_word[CELL_CNT_W-1:0] = quota_r[QCLASS_TT];
      G_QUOTA_RC:      global_word[CELL_CNT_W-1:0] = quota_r[QCLASS_RC];
      G_QUOTA_BE:      global_word[CELL_CNT_W-1:0] = quota_r[QCLASS_BE];
      G_QUOTA_STATUS:  global_word[0] = quota_status_r;
      G_FREE_CELLS:    global_word[CELL_CNT_W-1:0] = free_cells_r;
      G_USED_TT:       global_word[CELL_CNT_W-1:0] = used_cells_r[QCLASS_TT];
      G_USED_RC:       global_word[CELL_CNT_W-1:0] = used_cells_r[QCLASS_RC];
      G_USED_BE:       global_word[CELL_CNT_W-1:0] = used_cells_r[QCLASS_BE];
      default:         global_word = '0;
    endcase
  endfunction

  assign global_merged = merge_bytes(global_word(global_sel_d1), wdata_d1, wstrb_d1);

  // Interrupt causes
  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_FAULT]      = i_fault_logged;
    irq_set[IRQ_FAULT_OVF]  = i_fault_lost;
    irq_set[IRQ_LINK]       = link_r != link_prev_r;
    irq_set[IRQ_ECC_DOUBLE] = ecc_double_r;
    irq_set[IRQ_SYNC]       = sync_state_r != sync_state_prev_r;
    irq_set[IRQ_HOST]       = host_irq_r;
    irq_set[IRQ_SCHED]      = sched_irq_r;

    irq_clear               = '0;
    if (global_wr && global_sel_d1 == G_IRQ_CAUSE) begin
      irq_clear = wdata_d1[NUM_IRQ-1:0] & {NUM_IRQ{wstrb_d1[0]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_run_r     <= 1'b0;
      ct_marker_r    <= '0;
      irq_cause_r    <= '0;
      irq_mask_r     <= '0;
      quota_status_r <= 1'b0;
      o_irq          <= 1'b0;
    end else begin
      if (global_wr) begin
        case (global_sel_d1)
          G_CTRL:      free_run_r <= global_merged[0];
          G_CT_MARKER: ct_marker_r <= global_merged;
          G_IRQ_MASK:  irq_mask_r <= global_merged[NUM_IRQ-1:0];
          default:     ;
        endcase
      end

      // A hardware set wins over a software clear in the same cycle
      irq_cause_r <= (irq_cause_r & ~irq_clear) | irq_set;
      o_irq       <= |(irq_cause_r & irq_mask_r);

      if (quota_refuse) begin
        quota_status_r <= 1'b1;
      end else if (global_wr && global_sel_d1 == G_QUOTA_STATUS && wstrb_d1[0] && wdata_d1[0]) begin
        quota_status_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Quota writes
  // ==========================================================================

  // A quota write is checked against the sum of all three quotas before it
  // lands, which takes two extra stages.
  logic                          quota_wr_d2;
  logic [NUM_QCLASSES-1:0][31:0] quota_candidate_d2;
  logic [  CELL_CNT_W+1:0]       quota_sum;
  logic                          quota_high;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quota_wr_d2 <= 1'b0;
    end else begin
      quota_wr_d2 <= global_wr && (global_sel_d1 inside {G_QUOTA_TT, G_QUOTA_RC, G_QUOTA_BE});
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QCLASSES; q++) begin
      quota_candidate_d2[q] <= 32'(quota_r[q]);
    end
    case (global_sel_d1)
      G_QUOTA_TT: quota_candidate_d2[QCLASS_TT] <= global_merged;
      G_QUOTA_RC: quota_candidate_d2[QCLASS_RC] <= global_merged;
      G_QUOTA_BE: quota_candidate_d2[QCLASS_BE] <= global_merged;
      default:    ;
    endcase
  end

  always_comb begin
    quota_sum  = '0;
    quota_high = 1'b0;
    for (int q = 0; q < NUM_QCLASSES; q++) begin
      quota_sum  = quota_sum + (CELL_CNT_W + 2)'(quota_candidate_d2[q][CELL_CNT_W-1:0]);
      quota_high = quota_high || (quota_candidate_d2[q][31:CELL_CNT_W] != '0);
    end
  end

  assign quota_commit = quota_wr_d2 && !quota_high && (quota_sum <= (CELL_CNT_W + 2)'(NUM_CELLS));
  assign quota_refuse = quota_wr_d2 && !quota_commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quota_r[QCLASS_TT] <= QUOTA_TT_RESET;
      quota_r[QCLASS_RC] <= QUOTA_RC_RESET;
      quota_r[QCLASS_BE] <= QUOTA_BE_RESET;
      o_quota_refused    <= 1'b0;
    end else begin
      if (quota_commit) begin
        for (int q = 0; q < NUM_QCLASSES; q++) begin
          quota_r[q] <= quota_candidate_d2[q][CELL_CNT_W-1:0];
        end
      end
      o_quota_refused <= quota_refuse;
    end
  end

  // ==========================================================================
  // Per-port registers
  // ==========================================================================

  logic [NUM_PORTS-1:0]                                       port_enable_r;
  logic [NUM_PORTS-1:0][NUM_CLASS_QUEUES-1:0][   QUEUE_W-1:0] pcp_map_r;
  logic [NUM_PORTS-1:0][           VID_W-1:0]                 pvid_r;
  logic [NUM_PORTS-1:0][           PCP_W-1:0]                 default_pcp_r;
  logic [NUM_PORTS-1:0][    NUM_QCLASSES-1:0][CELL_CNT_W-1:0] backlog_r;
  logic [NUM_PORTS-1:0][NUM_CLASS_QUEUES-1:0]                 be_strict_r;
  logic [NUM_PORTS-1:0][                15:0]                 cable_delay_r;
  logic [NUM_PORTS-1:0][NUM_CLASS_QUEUES-1:0][          15:0] be_quantum_r;

  function automatic logic [31:0] port_word(input int port, input logic [3:0] index);
    port_word = '0;
    case (index)
      P_CTRL:        port_word[0] = port_enable_r[port];
      P_PCP_MAP:     port_word[23:0] = pcp_map_r[port];
      P_VLAN:        port_word[14:0] = {default_pcp_r[port], pvid_r[port]};
      P_BACKLOG_TT:  port_word[CELL_CNT_W-1:0] = backlog_r[port][QCLASS_TT];
      P_BACKLOG_RC:  port_word[CELL_CNT_W-1:0] = backlog_r[port][QCLASS_RC];
      P_BACKLOG_BE:  port_word[CELL_CNT_W-1:0] = backlog_r[port][QCLASS_BE];
      P_BE_STRICT:   port_word[7:0] = be_strict_r[port];
      P_CABLE_DELAY: port_word[15:0] = cable_delay_r[port];
      default:       port_word[15:0] = be_quantum_r[port][index[2:0]];
    endcase
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic        selected;
    logic [31:0] merged;

    logic [ 7:0] unused_merged;

    assign selected      = port_wr && (port_d1 == PORT_W'(p));
    assign merged        = merge_bytes(port_word(p, port_idx_d1), wdata_d1, wstrb_d1);
    assign unused_merged = merged[31:24];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        port_enable_r[p] <= 1'b1;
        pcp_map_r[p]     <= PCP_MAP_RESET;
        pvid_r[p]        <= VID_W'(1);
        default_pcp_r[p] <= '0;
        backlog_r[p]     <= {NUM_QCLASSES{BACKLOG_RESET}};
        be_strict_r[p]   <= '1;
        cable_delay_r[p] <= '0;
        be_quantum_r[p]  <= {NUM_CLASS_QUEUES{BE_QUANTUM_RESET}};
      end else if (selected) begin
        case (port_idx_d1)
          P_CTRL:        port_enable_r[p] <= merged[0];
          P_PCP_MAP:     pcp_map_r[p] <= merged[23:0];
          P_VLAN: begin
            pvid_r[p]        <= merged[11:0];
            default_pcp_r[p] <= merged[14:12];
          end
          P_BACKLOG_TT:  backlog_r[p][QCLASS_TT] <= merged[CELL_CNT_W-1:0];
          P_BACKLOG_RC:  backlog_r[p][QCLASS_RC] <= merged[CELL_CNT_W-1:0];
          P_BACKLOG_BE:  backlog_r[p][QCLASS_BE] <= merged[CELL_CNT_W-1:0];
          P_BE_STRICT:   be_strict_r[p] <= merged[7:0];
          P_CABLE_DELAY: cable_delay_r[p] <= merged[15:0];
          default:       be_quantum_r[p][port_idx_d1[2:0]] <= merged[15:0];
        endcase
      end
    end
  end

  // ==========================================================================
  // Configuration output
  // ==========================================================================

  always_comb begin
    o_cfg.ct_marker = ct_marker_r;
    o_cfg.free_run  = free_run_r;
    o_cfg.quota     = quota_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_cfg.port[p].be_quantum  = be_quantum_r[p];
      o_cfg.port[p].be_strict   = be_strict_r[p];
      o_cfg.port[p].backlog     = backlog_r[p];
      o_cfg.port[p].pcp_map     = pcp_map_r[p];
      o_cfg.port[p].default_pcp = default_pcp_r[p];
      o_cfg.port[p].pvid        = pvid_r[p];
      o_cfg.port[p].cable_delay = cable_delay_r[p];
      o_cfg.port[p].enable      = port_enable_r[p];
    end
  end

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  logic                       global_hit_d2;
  logic [         31:0]       global_word_d2;
  logic                       port_hit_d2;
  logic [   PORT_W-1:0]       port_d2;
  logic [NUM_PORTS-1:0][31:0] port_word_d2;
  logic                       access_d2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_d2 <= 1'b0;
    end else begin
      access_d2 <= access_d1;
    end
  end

  always_ff @(posedge i_clk) begin
    global_hit_d2  <= global_hit_d1;
    global_word_d2 <= global_word(global_sel_d1);
    port_hit_d2    <= port_hit_d1;
    port_d2        <= port_d1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_word_d2[p] <= port_word(p, port_idx_d1);
    end
  end

  always_ff @(posedge i_clk) begin
    o_access_rsp.hit   <= access_d2 && (global_hit_d2 || port_hit_d2);
    o_access_rsp.err   <= quota_refuse;
    o_access_rsp.rdata <= '0;
    if (global_hit_d2) begin
      o_access_rsp.rdata <= global_word_d2;
    end else if (port_hit_d2) begin
      o_access_rsp.rdata <= port_word_d2[port_d2];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_quota_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(quota_r[QCLASS_TT]) + 32'(quota_r[QCLASS_RC]) + 32'(quota_r[QCLASS_BE])
      <= NUM_CELLS);
  a_decode_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(global_hit_d1 && port_hit_d1));
`endif

endmodule
