// ============================================================================
// nk_lookup.sv : VL, VLAN and BE table lookup
// ============================================================================

module nk_lookup
  import nk_pkg::*;
  import nk_classify_pkg::*;
#(
    parameter int NUM_VLS       = DEFAULT_NUM_VLS,
    parameter int BE_TABLE_SETS = DEFAULT_BE_TABLE_SETS,
    parameter bit EN_LEARNING   = 1'b1
) (
    input logic    i_clk,
    input logic    i_rst_n,
    // Only the PCP maps of the configuration are used
    // verilator lint_off UNUSEDSIGNAL
    input nk_cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Classification requests
    input  logic         i_req_valid,
    input  nk_lkup_req_t i_req,
    output logic         o_req_ready,
    output logic         o_rsp_valid,
    output nk_lkup_rsp_t o_rsp,

    // Source address learning
    input logic      i_learn_valid,
    input nk_learn_t i_learn,

    // Register access
    input  logic        i_csr_valid,
    input  nk_csr_req_t i_csr,
    output logic        o_csr_ready,
    output logic        o_csr_rsp_valid,
    output nk_csr_rsp_t o_csr_rsp,

    output logic o_init_done
);

  localparam int VL_IDX_W = $clog2(NUM_VLS);
  localparam int VID_IDX_W = $clog2(NUM_VIDS);
  localparam int SET_W = $clog2(BE_TABLE_SETS);
  localparam int INIT_COUNT = (NUM_VLS > NUM_VIDS) ? NUM_VLS : NUM_VIDS;
  localparam int INIT_W = $clog2(INIT_COUNT);
  localparam int VL_ENTRY_W = $bits(nk_vl_entry_t);

  localparam int VL_TBL_BYTES = NUM_VLS * TBL_VL_STRIDE;
  localparam int VLAN_TBL_BYTES = NUM_VIDS * 4;
  localparam int BE_TBL_BYTES = BE_TABLE_SETS * BE_WAYS * TBL_BE_STRIDE;

  // ==========================================================================
  // Slot phase and init sweep
  // ==========================================================================

  // Lookups read the tables in even cycles, host reads and BE updates in odd
  // ones
  logic              phase_r;
  logic              init_active_r;
  logic [INIT_W-1:0] init_count_r;
  logic              be_init_done;
  logic              init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= 1'b0;
      init_active_r <= 1'b1;
      init_count_r  <= '0;
      init_done_r   <= 1'b0;
    end else begin
      phase_r     <= !phase_r;
      init_done_r <= !init_active_r && be_init_done;
      if (init_active_r) begin
        init_count_r <= init_count_r + 1'b1;
        if (init_count_r == INIT_W'(INIT_COUNT - 1)) begin
          init_active_r <= 1'b0;
        end
      end
    end
  end

  assign o_init_done = init_done_r;

  // ==========================================================================
  // Tables
  // ==========================================================================

  logic                         vl_we;
  logic         [ VL_IDX_W-1:0] vl_waddr;
  nk_vl_entry_t                 vl_wdata;
  logic                         vl_re;
  logic         [ VL_IDX_W-1:0] vl_raddr;
  nk_vl_entry_t                 vl_rdata;

  logic                         vlan_we;
  logic         [VID_IDX_W-1:0] vlan_waddr;
  logic         [NUM_PORTS-1:0] vlan_wdata;
  logic                         vlan_re;
  logic         [VID_IDX_W-1:0] vlan_raddr;
  logic         [NUM_PORTS-1:0] vlan_rdata;

  logic                         host_vl_we;
  logic                         host_vlan_we;
  logic                         host_vl_re;
  logic                         host_vlan_re;
  logic         [ VL_IDX_W-1:0] host_vl_idx;
  logic         [VID_IDX_W-1:0] host_vid_idx;
  nk_vl_entry_t                 host_vl_entry;
  logic         [NUM_PORTS-1:0] host_vlan_members;

  logic                         l1_valid_r;
  nk_lkup_req_t                 l1_req_r;
  logic                         l1_in_range;

  assign vl_we      = (init_active_r && 32'(init_count_r) < NUM_VLS) || host_vl_we;
  assign vl_waddr   = init_active_r ? init_count_r[VL_IDX_W-1:0] : host_vl_idx;
  assign vl_wdata   = init_active_r ? '0 : host_vl_entry;
  assign vl_re      = (l1_valid_r && l1_in_range) || host_vl_re;
  assign vl_raddr   = l1_valid_r ? l1_req_r.vl[VL_IDX_W-1:0] : host_vl_idx;

  assign vlan_we    = init_active_r || host_vlan_we;
  assign vlan_waddr = init_active_r ? init_count_r[VID_IDX_W-1:0] : host_vid_idx;
  assign vlan_wdata = init_active_r ? '1 : host_vlan_members;
  assign vlan_re    = l1_valid_r || host_vlan_re;
  assign vlan_raddr = l1_valid_r ? l1_req_r.vid : host_vid_idx;

  nk_ram_1r1w #(
      .DEPTH(NUM_VLS),
      .WIDTH(VL_ENTRY_W)
  ) u_vl_table (
      .i_clk  (i_clk),
      .i_we   (vl_we),
      .i_waddr(vl_waddr),
      .i_wdata(vl_wdata),
      .i_re   (vl_re),
      .i_raddr(vl_raddr),
      .o_rdata(vl_rdata)
  );

  nk_ram_1r1w #(
      .DEPTH(NUM_VIDS),
      .WIDTH(NUM_PORTS)
  ) u_vlan_table (
      .i_clk  (i_clk),
      .i_we   (vlan_we),
      .i_waddr(vlan_waddr),
      .i_wdata(vlan_wdata),
      .i_re   (vlan_re),
      .i_raddr(vlan_raddr),
      .o_rdata(vlan_rdata)
  );

  // ==========================================================================
  // BE table
  // ==========================================================================

  logic                         be_op_valid;
  nk_be_op_t                    be_op;
  logic                         be_op_ready;
  logic                         be_op_done;
  logic                         be_op_fail;
  nk_be_entry_t                 be_op_entry;
  logic                         be_learn_fail;
  logic                         be_learn_lost;
  logic         [NUM_PORTS-1:0] be_learn_busy;
  nk_be_row_t                   be_lk_row;
  logic         [         31:0] learn_ctrl_r;

  nk_lookup_be #(
      .BE_TABLE_SETS(BE_TABLE_SETS),
      .EN_LEARNING  (EN_LEARNING)
  ) u_be (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rmw_slot    (phase_r),
      .i_lk_re       (l1_valid_r),
      .i_lk_vid      (l1_req_r.vid),
      .i_lk_mac      (l1_req_r.da),
      .o_lk_row      (be_lk_row),
      .i_op_valid    (be_op_valid),
      .i_op          (be_op),
      .o_op_ready    (be_op_ready),
      .o_op_done     (be_op_done),
      .o_op_fail     (be_op_fail),
      .o_op_entry    (be_op_entry),
      .i_learn_valid (i_learn_valid),
      .i_learn       (i_learn),
      .i_learn_enable(learn_ctrl_r[0]),
      .i_age_period  (learn_ctrl_r[31:8]),
      .o_learn_fail  (be_learn_fail),
      .o_learn_lost  (be_learn_lost),
      .o_learn_busy  (be_learn_busy),
      .o_init_done   (be_init_done)
  );

  // ==========================================================================
  // Lookup pipeline
  // ==========================================================================

  logic                         accept;

  logic                         l2_valid_r;
  nk_lkup_req_t                 l2_req_r;
  logic                         l2_in_range_r;

  logic                         l3_valid_r;
  nk_lkup_req_t                 l3_req_r;
  logic                         l3_in_range_r;
  nk_vl_entry_t                 l3_entry_r;
  logic         [NUM_PORTS-1:0] l3_vlan_r;
  nk_be_row_t                   l3_row_r;

  logic         [  BE_WAYS-1:0] l3_hit;
  logic         [   PORT_W-1:0] l3_hit_port;
  logic         [NUM_PORTS-1:0] l3_in_bit;

  logic                         l4_valid_r;
  // The addresses are not needed after the compare
  // verilator lint_off UNUSEDSIGNAL
  nk_lkup_req_t                 l4_req_r;
  // verilator lint_on UNUSEDSIGNAL
  nk_vl_entry_t                 l4_entry_r;
  logic                         l4_vl_ok_r;
  logic                         l4_member_r;
  logic                         l4_unicast_hit_r;
  logic         [NUM_PORTS-1:0] l4_hit_bit_r;
  logic         [NUM_PORTS-1:0] l4_vlan_r;
  logic         [NUM_PORTS-1:0] l4_in_bit_r;

  nk_lkup_rsp_t                 rsp;
  logic                         req_port_busy;

  // A request waits while a learning request of its port is not yet applied,
  // so that it sees the station learned from that port's previous frame
  always_comb begin
    req_port_busy = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_req.port == PORT_W'(port)) begin
        req_port_busy = be_learn_busy[port];
      end
    end
  end

  // Requests are taken in odd cycles so that their reads fall in even ones
  assign o_req_ready = init_done_r && phase_r && !req_port_busy;
  assign accept      = i_req_valid && o_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r  <= 1'b0;
      l2_valid_r  <= 1'b0;
      l3_valid_r  <= 1'b0;
      l4_valid_r  <= 1'b0;
      o_rsp_valid <= 1'b0;
    end else begin
      l1_valid_r  <= accept;
      l2_valid_r  <= l1_valid_r;
      l3_valid_r  <= l2_valid_r;
      l4_valid_r  <= l3_valid_r;
      o_rsp_valid <= l4_valid_r;
    end
  end

  // Table read
  assign l1_in_range = (32'(l1_req_r.vl) < NUM_VLS);

  always_ff @(posedge i_clk) begin
    if (accept) begin
      l1_req_r <= i_req;
    end
    if (l1_valid_r) begin
      l2_req_r      <= l1_req_r;
      l2_in_range_r <= l1_in_range;
    end
  end

  // Registered RAM outputs
  always_ff @(posedge i_clk) begin
    if (l2_valid_r) begin
      l3_req_r      <= l2_req_r;
      l3_in_range_r <= l2_in_range_r;
      l3_entry_r    <= l2_in_range_r ? vl_rdata : '0;
      l3_vlan_r     <= vlan_rdata;
      l3_row_r      <= be_lk_row;
    end
  end

  // Way compare and entry checks
  always_comb begin
    l3_hit_port = '0;
    for (int way = 0; way < BE_WAYS; way++) begin
      l3_hit[way] = l3_row_r[way].valid && l3_row_r[way].mac == l3_req_r.da
                 && l3_row_r[way].vid == l3_req_r.vid;
      l3_hit_port = l3_hit_port | (l3_hit[way] ? l3_row_r[way].port : '0);
    end
    l3_in_bit = NUM_PORTS'(1) << l3_req_r.port;
  end

  always_ff @(posedge i_clk) begin
    if (l3_valid_r) begin
      l4_req_r <= l3_req_r;
      l4_entry_r <= l3_entry_r;
      l4_vl_ok_r       <= l3_in_range_r && l3_entry_r.valid && l3_entry_r.cls != CLASS_BE
                       && l3_entry_r.in_port == l3_req_r.port && l3_req_r.da[15:12] == 4'd0;
      l4_member_r <= |(l3_vlan_r & l3_in_bit);
      l4_unicast_hit_r <= |l3_hit && !l3_req_r.da[40];
      l4_hit_bit_r <= NUM_PORTS'(1) << l3_hit_port;
      l4_vlan_r <= l3_vlan_r;
      l4_in_bit_r <= l3_in_bit;
    end
  end

  // Verdict
  always_comb begin
    rsp      = '0;
    rsp.port = l4_req_r.port;
    if (l4_req_r.critical) begin
      rsp.vl    = l4_req_r.vl;
      rsp.entry = l4_entry_r;
      rsp.cls   = l4_entry_r.cls;
      if (l4_vl_ok_r) begin
        rsp.verdict = VERDICT_FORWARD;
        rsp.mask    = l4_entry_r.mask & ~l4_in_bit_r;
        rsp.queue   = (l4_entry_r.cls == CLASS_RC) ? l4_entry_r.rc_queue : '0;
      end else begin
        rsp.verdict = VERDICT_VL_ERROR;
      end
    end else begin
      rsp.cls   = CLASS_BE;
      rsp.queue = i_cfg.port[l4_req_r.port].pcp_map[l4_req_r.pcp];
      if (!l4_member_r) begin
        rsp.verdict = VERDICT_VLAN;
      end else if (l4_unicast_hit_r) begin
        rsp.verdict = VERDICT_FORWARD;
        rsp.mask    = l4_hit_bit_r & ~l4_in_bit_r;
      end else begin
        rsp.verdict = VERDICT_FORWARD;
        rsp.mask    = l4_vlan_r & ~l4_in_bit_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (l4_valid_r) begin
      o_rsp <= rsp;
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  typedef enum logic [2:0] {
    CSR_IDLE,
    CSR_DECODE,
    CSR_TABLE_READ,
    CSR_TABLE_DATA,
    CSR_BE_ISSUE,
    CSR_BE_WAIT,
    CSR_RESPOND
  } csr_state_e;

  csr_state_e                         csr_state_r;
  nk_csr_req_t                        csr_req_r;
  logic        [          31:0]       csr_rdata_r;
  logic                               csr_err_r;
  logic                               csr_is_vlan_r;

  logic        [           6:0][31:0] stage_r;
  logic        [          47:0]       be_mac_r;
  logic        [     VID_W-1:0]       be_vid_r;
  logic        [    PORT_W-1:0]       be_port_r;
  logic                               be_busy_r;
  logic                               be_failed_r;
  logic        [          31:0]       learn_fail_r;
  logic        [          31:0]       learn_lost_r;
  nk_be_op_t                          be_op_r;

  logic        [CSR_ADDR_W-1:0]       vl_offset;
  logic        [CSR_ADDR_W-1:0]       vlan_offset;
  logic        [CSR_ADDR_W-1:0]       be_offset;
  logic                               in_block;
  logic                               in_vl;
  logic                               in_vlan;
  logic                               in_be;
  logic        [           2:0]       vl_word;
  logic        [           1:0]       be_word;
  logic        [           7:0]       reg_offset;
  logic        [          31:0]       reg_rdata;
  logic                               reg_known;

  assign reg_offset        = csr_req_r.addr[7:0];
  assign vl_offset         = csr_req_r.addr - TBL_VL;
  assign vlan_offset       = csr_req_r.addr - TBL_VLAN;
  assign be_offset         = csr_req_r.addr - TBL_BE;

  assign in_block          = csr_req_r.addr[CSR_ADDR_W-1:8] == BLK_LOOKUP[CSR_ADDR_W-1:8];
  assign in_vl             = csr_req_r.addr >= TBL_VL && 32'(vl_offset) < VL_TBL_BYTES;
  assign in_vlan           = csr_req_r.addr >= TBL_VLAN && 32'(vlan_offset) < VLAN_TBL_BYTES;
  assign in_be             = csr_req_r.addr >= TBL_BE && 32'(be_offset) < BE_TBL_BYTES;
  assign vl_word           = csr_req_r.addr[4:2];
  assign be_word           = csr_req_r.addr[3:2];

  assign host_vl_idx       = vl_offset[VL_IDX_W+4:5];
  assign host_vid_idx      = vlan_offset[VID_IDX_W+1:2];

  assign host_vl_entry     = {csr_req_r.wdata, stage_r};
  assign host_vlan_members = csr_req_r.wdata[NUM_PORTS-1:0];

  // Register block read
  always_comb begin
    reg_rdata = '0;
    reg_known = 1'b1;
    case (reg_offset)
      LREG_BE_CMD:     reg_rdata = '0;
      LREG_BE_MAC_LO:  reg_rdata = be_mac_r[31:0];
      LREG_BE_MAC_HI:  reg_rdata = {4'd0, be_vid_r, be_mac_r[47:32]};
      LREG_BE_PORT:    reg_rdata = {28'd0, be_port_r};
      LREG_BE_STATUS:  reg_rdata = {30'd0, be_failed_r, be_busy_r};
      LREG_LEARN_FAIL: reg_rdata = learn_fail_r;
      LREG_LEARN_CTRL: reg_rdata = learn_ctrl_r;
      LREG_LEARN_LOST: reg_rdata = learn_lost_r;
      default:         reg_known = 1'b0;
    endcase
  end

  assign o_csr_ready  = init_done_r && (csr_state_r == CSR_IDLE);

  // Table accesses that need a read slot or the BE pipeline
  assign host_vl_we   = (csr_state_r == CSR_DECODE) && in_vl && csr_req_r.write && vl_word == 3'd7;
  assign host_vlan_we = (csr_state_r == CSR_DECODE) && !in_vl && in_vlan && csr_req_r.write;
  assign host_vl_re   = (csr_state_r == CSR_TABLE_READ) && phase_r && !csr_is_vlan_r;
  assign host_vlan_re = (csr_state_r == CSR_TABLE_READ) && phase_r && csr_is_vlan_r;

  assign be_op_valid  = (csr_state_r == CSR_BE_ISSUE);
  assign be_op        = be_op_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csr_state_r     <= CSR_IDLE;
      o_csr_rsp_valid <= 1'b0;
      stage_r         <= '0;
      be_mac_r        <= '0;
      be_vid_r        <= '0;
      be_port_r       <= '0;
      be_busy_r       <= 1'b0;
      be_failed_r     <= 1'b0;
      learn_fail_r    <= '0;
      learn_lost_r    <= '0;
      learn_ctrl_r    <= EN_LEARNING ? 32'h1 : 32'h0;
      csr_err_r       <= 1'b0;
      csr_rdata_r     <= '0;
      csr_is_vlan_r   <= 1'b0;
      be_op_r         <= '0;
    end else begin
      o_csr_rsp_valid <= 1'b0;

      if (be_op_done && be_op_r.op != BE_OP_READ) begin
        be_busy_r   <= 1'b0;
        be_failed_r <= be_op_fail;
      end
      if (EN_LEARNING && be_learn_fail) begin
        learn_fail_r <= learn_fail_r + 1'b1;
      end
      if (EN_LEARNING && be_learn_lost) begin
        learn_lost_r <= learn_lost_r + 1'b1;
      end

      case (csr_state_r)
        CSR_IDLE: begin
          if (i_csr_valid && o_csr_ready) begin
            csr_state_r <= CSR_DECODE;
          end
        end

        CSR_DECODE: begin
          csr_err_r   <= 1'b0;
          csr_rdata_r <= '0;
          csr_state_r <= CSR_RESPOND;
          if (in_block) begin
            if (!reg_known) begin
              csr_err_r <= 1'b1;
            end else if (!csr_req_r.write) begin
              csr_rdata_r <= reg_rdata;
            end else begin
              case (reg_offset)
                LREG_BE_CMD: begin
                  be_op_r <= '0;
                  be_op_r.mac <= be_mac_r;
                  be_op_r.vid <= be_vid_r;
                  be_op_r.port <= be_port_r;
                  be_op_r.op   <= (csr_req_r.wdata[1:0] == BE_CMD_DELETE) ? BE_OP_DELETE
                                                                          : BE_OP_INSERT;
                  if (be_busy_r) begin
                    // Held until the previous command has finished
                    csr_state_r <= CSR_DECODE;
                  end else if (csr_req_r.wdata[1:0] == BE_CMD_INSERT
                               || csr_req_r.wdata[1:0] == BE_CMD_DELETE) begin
                    be_busy_r   <= 1'b1;
                    csr_state_r <= CSR_BE_ISSUE;
                  end
                end
                LREG_BE_MAC_LO: be_mac_r[31:0] <= csr_req_r.wdata;
                LREG_BE_MAC_HI: begin
                  be_mac_r[47:32] <= csr_req_r.wdata[15:0];
                  be_vid_r        <= csr_req_r.wdata[27:16];
                end
                LREG_BE_PORT:   be_port_r <= csr_req_r.wdata[PORT_W-1:0];
                LREG_LEARN_CTRL: begin
                  if (EN_LEARNING) begin
                    learn_ctrl_r <= {csr_req_r.wdata[31:8], 7'd0, csr_req_r.wdata[0]};
                  end
                end
                default: begin
                end
              endcase
            end
          end else if (in_vl) begin
            if (csr_req_r.write) begin
              if (vl_word != 3'd7) begin
                stage_r[vl_word] <= csr_req_r.wdata;
              end
            end else begin
              csr_is_vlan_r <= 1'b0;
              csr_state_r   <= CSR_TABLE_READ;
            end
          end else if (in_vlan) begin
            if (!csr_req_r.write) begin
              csr_is_vlan_r <= 1'b1;
              csr_state_r   <= CSR_TABLE_READ;
            end
          end else if (in_be && !csr_req_r.write) begin
            be_op_r     <= '0;
            be_op_r.op  <= BE_OP_READ;
            be_op_r.set <= BE_SET_MAX_W'(be_offset[SET_W+5:6]);
            be_op_r.way <= be_offset[5:4];
            csr_state_r <= CSR_BE_ISSUE;
          end else begin
            csr_err_r <= 1'b1;
          end
        end

        CSR_TABLE_READ: begin
          if (phase_r) begin
            csr_state_r <= CSR_TABLE_DATA;
          end
        end

        CSR_TABLE_DATA: begin
          csr_rdata_r <= csr_is_vlan_r ? 32'(vlan_rdata) : vl_rdata[32*vl_word+:32];
          csr_state_r <= CSR_RESPOND;
        end

        CSR_BE_ISSUE: begin
          if (be_op_ready) begin
            csr_state_r <= (be_op_r.op == BE_OP_READ) ? CSR_BE_WAIT : CSR_RESPOND;
          end
        end

        CSR_BE_WAIT: begin
          if (be_op_done) begin
            case (be_word)
              2'd0: csr_rdata_r <= be_op_entry.mac[31:0];
              2'd1: csr_rdata_r <= {4'd0, be_op_entry.vid, be_op_entry.mac[47:32]};
              2'd2:
              csr_rdata_r <= {
                20'd0,
                be_op_entry.age,
                be_op_entry.is_static,
                be_op_entry.valid,
                4'd0,
                be_op_entry.port
              };
              default: csr_rdata_r <= '0;
            endcase
            csr_state_r <= CSR_RESPOND;
          end
        end

        CSR_RESPOND: begin
          o_csr_rsp_valid <= 1'b1;
          csr_state_r     <= CSR_IDLE;
        end

        default: csr_state_r <= CSR_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_csr_valid && o_csr_ready) begin
      csr_req_r <= i_csr;
    end
  end

  assign o_csr_rsp = '{rdata: csr_rdata_r, err: csr_err_r};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));

  a_req_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && l1_valid_r));

  a_no_req_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && !init_done_r));

  a_csr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_csr_valid && !o_csr_ready |=> i_csr_valid && $stable(
      i_csr
  ));

  a_csr_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_csr_rsp_valid && csr_state_r != CSR_IDLE));

  a_vl_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(l1_valid_r && host_vl_re));

  a_vlan_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(l1_valid_r && host_vlan_re));

  a_lookup_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(l1_valid_r && phase_r));

  a_write_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(init_active_r && (host_vl_we || host_vlan_we)));
`endif

endmodule
