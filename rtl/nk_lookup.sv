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
  logic         [ VL_IDX_W-1:0] host_vl_idx_r;
  logic         [VID_IDX_W-1:0] host_vid_idx_r;
  nk_vl_entry_t                 host_vl_entry;
  logic         [NUM_PORTS-1:0] host_vlan_members;

  logic                         l1_valid_r;
  nk_lkup_req_t                 l1_req_r;
  logic                         l1_in_range;

  // Lookups present their addresses in even cycles and host reads in odd
  // ones, so the address select is the phase flop
  assign vl_we      = (init_active_r && 32'(init_count_r) < NUM_VLS) || host_vl_we;
  assign vl_waddr   = init_active_r ? init_count_r[VL_IDX_W-1:0] : host_vl_idx_r;
  assign vl_wdata   = init_active_r ? '0 : host_vl_entry;
  assign vl_re      = (l1_valid_r && l1_in_range) || host_vl_re;
  assign vl_raddr   = phase_r ? host_vl_idx_r : l1_req_r.vl[VL_IDX_W-1:0];

  assign vlan_we    = init_active_r || host_vlan_we;
  assign vlan_waddr = init_active_r ? init_count_r[VID_IDX_W-1:0] : host_vid_idx_r;
  assign vlan_wdata = init_active_r ? '1 : host_vlan_members;
  assign vlan_re    = l1_valid_r || host_vlan_re;
  assign vlan_raddr = phase_r ? host_vid_idx_r : l1_req_r.vid;

  nk_ram_1r1w #(
      .DEPTH     (NUM_VLS),
      .WIDTH     (VL_ENTRY_W),
      .EARLY_READ(1'b1)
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
      .DEPTH     (NUM_VIDS),
      .WIDTH     (NUM_PORTS),
      .EARLY_READ(1'b1)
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
  logic                         l1_busy;
  logic                         l1_held;

  logic                         l2_valid_r;
  nk_lkup_req_t                 l2_req_r;
  logic                         l2_in_range_r;

  logic                         l3_valid_r;
  nk_lkup_req_t                 l3_req_r;
  logic                         l3_in_range_r;

  logic                         l4_valid_r;
  nk_lkup_req_t                 l4_req_r;
  nk_vl_entry_t                 l4_entry_r;
  logic         [NUM_PORTS-1:0] l4_vlan_r;
  nk_be_row_t                   l4_row_r;

  logic         [  BE_WAYS-1:0] l4_hit;
  logic         [   PORT_W-1:0] l4_hit_port;
  logic         [NUM_PORTS-1:0] l4_in_bit;

  logic                         l5_valid_r;
  // The addresses are not needed after the compare
  // verilator lint_off UNUSEDSIGNAL
  nk_lkup_req_t                 l5_req_r;
  // verilator lint_on UNUSEDSIGNAL
  nk_vl_entry_t                 l5_entry_r;
  logic                         l5_vl_ok_r;
  logic                         l5_member_r;
  logic                         l5_unicast_hit_r;
  logic         [NUM_PORTS-1:0] l5_hit_bit_r;
  logic         [NUM_PORTS-1:0] l5_vlan_r;
  logic         [NUM_PORTS-1:0] l5_in_bit_r;

  nk_lkup_rsp_t                 rsp;

  // ==========================================================================
  // Requests held behind a learn
  // ==========================================================================

  // A request whose port has a learning request not yet applied leaves the
  // pipeline in its address cycle and waits in its port's hold register, so
  // that it sees the station learned from that port's previous frame. Other
  // ports' requests pass it. A held request is put back in the request slot
  // once its port's learns are applied, and that slot takes no new request.
  // Each port has at most one request in flight, so one register per port
  // is enough.
  logic         [NUM_PORTS-1:0] hold_valid_r;
  nk_lkup_req_t [NUM_PORTS-1:0] hold_req_r;
  logic         [NUM_PORTS-1:0] hold_ready;
  logic         [NUM_PORTS-1:0] hold_first;
  logic                         replay_r;
  logic         [   PORT_W-1:0] replay_port_r;
  logic         [   PORT_W-1:0] replay_pick;

  assign hold_ready = hold_valid_r & ~be_learn_busy;

  always_comb begin
    hold_first  = '0;
    replay_pick = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (hold_ready[port]) begin
        hold_first  = NUM_PORTS'(1) << port;
        replay_pick = PORT_W'(port);
      end
    end
  end

  // The replay is chosen in the even cycle before the request slot, so that
  // the ready signal comes from flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_r <= 1'b0;
    end else begin
      replay_r <= !phase_r && |hold_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!phase_r) begin
      replay_port_r <= replay_pick;
    end
  end

  always_comb begin
    l1_busy = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (l1_req_r.port == PORT_W'(port)) begin
        l1_busy = be_learn_busy[port];
      end
    end
  end

  assign l1_held = l1_valid_r && l1_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (l1_held && l1_req_r.port == PORT_W'(port)) begin
          hold_valid_r[port] <= 1'b1;
        end else if (replay_r && phase_r && replay_port_r == PORT_W'(port)) begin
          hold_valid_r[port] <= 1'b0;
        end
      end
    end
  end

  // Each address cycle stores its request, held or not, which keeps the busy
  // compare off the load enables
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (l1_valid_r && l1_req_r.port == PORT_W'(port)) begin
        hold_req_r[port] <= l1_req_r;
      end
    end
  end

  // ==========================================================================
  // Request slot and table read
  // ==========================================================================

  // Requests are taken in odd cycles, so that their addresses reach the
  // tables in even ones and the tables are read in odd ones
  assign o_req_ready = init_done_r && phase_r && !replay_r;
  assign accept      = i_req_valid && o_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r  <= 1'b0;
      l2_valid_r  <= 1'b0;
      l3_valid_r  <= 1'b0;
      l4_valid_r  <= 1'b0;
      l5_valid_r  <= 1'b0;
      o_rsp_valid <= 1'b0;
    end else begin
      l1_valid_r  <= accept || (replay_r && phase_r);
      l2_valid_r  <= l1_valid_r && !l1_busy;
      l3_valid_r  <= l2_valid_r;
      l4_valid_r  <= l3_valid_r;
      l5_valid_r  <= l4_valid_r;
      o_rsp_valid <= l5_valid_r;
    end
  end

  assign l1_in_range = (32'(l1_req_r.vl) < NUM_VLS);

  always_ff @(posedge i_clk) begin
    if (replay_r && phase_r) begin
      l1_req_r <= hold_req_r[replay_port_r];
    end else if (accept) begin
      l1_req_r <= i_req;
    end
    if (l1_valid_r) begin
      l2_req_r      <= l1_req_r;
      l2_in_range_r <= l1_in_range;
    end
    if (l2_valid_r) begin
      l3_req_r      <= l2_req_r;
      l3_in_range_r <= l2_in_range_r;
    end
  end

  // Registered RAM outputs
  always_ff @(posedge i_clk) begin
    if (l3_valid_r) begin
      l4_req_r   <= l3_req_r;
      l4_entry_r <= l3_in_range_r ? vl_rdata : '0;
      l4_vlan_r  <= vlan_rdata;
      l4_row_r   <= be_lk_row;
    end
  end

  // Way compare and entry checks
  always_comb begin
    l4_hit_port = '0;
    for (int way = 0; way < BE_WAYS; way++) begin
      l4_hit[way] = l4_row_r[way].valid && l4_row_r[way].mac == l4_req_r.da
                 && l4_row_r[way].vid == l4_req_r.vid;
      l4_hit_port = l4_hit_port | (l4_hit[way] ? l4_row_r[way].port : '0);
    end
    l4_in_bit = NUM_PORTS'(1) << l4_req_r.port;
  end

  always_ff @(posedge i_clk) begin
    if (l4_valid_r) begin
      l5_req_r <= l4_req_r;
      l5_entry_r <= l4_entry_r;
      l5_vl_ok_r       <= l4_entry_r.valid && l4_entry_r.cls != CLASS_BE
                       && l4_entry_r.in_port == l4_req_r.port && l4_req_r.da[15:12] == 4'd0;
      l5_member_r <= |(l4_vlan_r & l4_in_bit);
      l5_unicast_hit_r <= |l4_hit && !l4_req_r.da[40];
      l5_hit_bit_r <= NUM_PORTS'(1) << l4_hit_port;
      l5_vlan_r <= l4_vlan_r;
      l5_in_bit_r <= l4_in_bit;
    end
  end

  // Verdict
  always_comb begin
    rsp      = '0;
    rsp.port = l5_req_r.port;
    if (l5_req_r.critical) begin
      rsp.vl    = l5_req_r.vl;
      rsp.entry = l5_entry_r;
      rsp.cls   = l5_entry_r.cls;
      if (l5_vl_ok_r) begin
        rsp.verdict = VERDICT_FORWARD;
        rsp.mask    = l5_entry_r.mask & ~l5_in_bit_r;
        rsp.queue   = (l5_entry_r.cls == CLASS_RC) ? l5_entry_r.rc_queue : '0;
      end else begin
        rsp.verdict = VERDICT_VL_ERROR;
      end
    end else begin
      rsp.cls   = CLASS_BE;
      rsp.queue = i_cfg.port[l5_req_r.port].pcp_map[l5_req_r.pcp];
      if (!l5_member_r) begin
        rsp.verdict = VERDICT_VLAN;
      end else if (l5_unicast_hit_r) begin
        rsp.verdict = VERDICT_FORWARD;
        rsp.mask    = l5_hit_bit_r & ~l5_in_bit_r;
      end else begin
        rsp.verdict = VERDICT_FORWARD;
        rsp.mask    = l5_vlan_r & ~l5_in_bit_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (l5_valid_r) begin
      o_rsp <= rsp;
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  typedef enum logic [3:0] {
    CSR_IDLE,
    CSR_ADDRESS,
    CSR_DECODE,
    CSR_TABLE_READ,
    CSR_TABLE_WAIT,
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
  logic                               in_block_r;
  logic                               in_vl_r;
  logic                               in_vlan_r;
  logic                               in_be_r;
  logic        [     SET_W-1:0]       be_set_r;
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

  assign o_csr_ready = init_done_r && (csr_state_r == CSR_IDLE);

  // Address decode, a cycle ahead of the table access
  always_ff @(posedge i_clk) begin
    if (csr_state_r == CSR_ADDRESS) begin
      in_block_r     <= in_block;
      in_vl_r        <= in_vl;
      in_vlan_r      <= in_vlan;
      in_be_r        <= in_be;
      host_vl_idx_r  <= vl_offset[VL_IDX_W+4:5];
      host_vid_idx_r <= vlan_offset[VID_IDX_W+1:2];
      be_set_r       <= be_offset[SET_W+5:6];
    end
  end

  // Table accesses that need a read slot or the BE pipeline
  assign host_vl_we = (csr_state_r == CSR_DECODE) && in_vl_r && csr_req_r.write && vl_word == 3'd7;
  assign host_vlan_we = (csr_state_r == CSR_DECODE) && !in_vl_r && in_vlan_r && csr_req_r.write;
  assign host_vl_re = (csr_state_r == CSR_TABLE_READ) && phase_r && !csr_is_vlan_r;
  assign host_vlan_re = (csr_state_r == CSR_TABLE_READ) && phase_r && csr_is_vlan_r;

  assign be_op_valid = (csr_state_r == CSR_BE_ISSUE);
  assign be_op = be_op_r;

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
            csr_state_r <= CSR_ADDRESS;
          end
        end

        CSR_ADDRESS: begin
          csr_state_r <= CSR_DECODE;
        end

        CSR_DECODE: begin
          csr_err_r   <= 1'b0;
          csr_rdata_r <= '0;
          csr_state_r <= CSR_RESPOND;
          if (in_block_r) begin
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
          end else if (in_vl_r) begin
            if (csr_req_r.write) begin
              if (vl_word != 3'd7) begin
                stage_r[vl_word] <= csr_req_r.wdata;
              end
            end else begin
              csr_is_vlan_r <= 1'b0;
              csr_state_r   <= CSR_TABLE_READ;
            end
          end else if (in_vlan_r) begin
            if (!csr_req_r.write) begin
              csr_is_vlan_r <= 1'b1;
              csr_state_r   <= CSR_TABLE_READ;
            end
          end else if (in_be_r && !csr_req_r.write) begin
            be_op_r     <= '0;
            be_op_r.op  <= BE_OP_READ;
            be_op_r.set <= BE_SET_MAX_W'(be_set_r);
            be_op_r.way <= be_offset[5:4];
            csr_state_r <= CSR_BE_ISSUE;
          end else begin
            csr_err_r <= 1'b1;
          end
        end

        CSR_TABLE_READ: begin
          if (phase_r) begin
            csr_state_r <= CSR_TABLE_WAIT;
          end
        end

        CSR_TABLE_WAIT: begin
          csr_state_r <= CSR_TABLE_DATA;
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

  // A port has at most one request in flight, so its hold register is free
  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && hold_valid_r[i_req.port]));

  a_replay_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(replay_r && phase_r && !hold_valid_r[replay_port_r]));

  a_write_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(init_active_r && (host_vl_we || host_vlan_we)));
`endif

endmodule
