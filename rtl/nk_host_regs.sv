// ============================================================================
// nk_host_regs.sv : host port control, interrupt and ring registers
// ============================================================================

module nk_host_regs
  import nk_pkg::*;
  import nk_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register port
    input  logic        i_req_valid,
    input  nk_csr_req_t i_req,
    output logic        o_req_ready,
    output logic        o_rsp_valid,
    output nk_csr_rsp_t o_rsp,

    output logic                         o_host_enable,
    output nk_ring_cfg_t [NUM_RINGS-1:0] o_ring_cfg,

    // Hardware updates
    input logic [NUM_RINGS-1:0] i_cons_inc,
    input logic [NUM_RINGS-1:0] i_stop,
    input logic [   HIRQ_W-1:0] i_irq_set,

    output logic o_irq
);

  logic                                 req_valid_r;
  nk_csr_req_t                          req_r;
  logic                                 accept;
  logic                                 write;
  logic [          7:0]                 offset;
  logic                                 ring_space;
  logic [   RING_W-1:0]                 ring;
  logic [          4:0]                 ring_reg;

  logic                                 enable_r;
  logic [   HIRQ_W-1:0]                 cause_r;
  logic [   HIRQ_W-1:0]                 mask_r;
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] base_r;
  logic [NUM_RINGS-1:0][    SIZE_W-1:0] size_r;
  logic [NUM_RINGS-1:0][     IDX_W-1:0] prod_r;
  logic [NUM_RINGS-1:0][     IDX_W-1:0] cons_r;
  logic [NUM_RINGS-1:0]                 ring_enable_r;
  logic [NUM_RINGS-1:0]                 stopped_r;

  logic [         31:0]                 wdata;
  logic                                 size_ok;
  logic                                 err;
  logic [         31:0]                 rdata;
  logic [   HIRQ_W-1:0]                 cause_clear;

  // Nothing is accepted while the block is in reset
  assign o_req_ready = i_rst_n && !req_valid_r && !o_rsp_valid;
  assign accept = i_req_valid && o_req_ready;

  // Request stage
  // An access is decoded in the cycle after it is taken, because the ring
  // pick and size check behind its address do not fit behind an input.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      req_r <= i_req;
    end
  end

  assign write = req_valid_r && req_r.write;
  assign wdata = req_r.wdata;
  assign offset = req_r.addr[7:0];
  assign ring_space = (offset[7:5] >= 3'd2);
  assign ring = offset[7:5] - 3'd2;
  assign ring_reg = offset[4:0];

  // A ring holds a power of two from 2 to 4,096 descriptors. The test avoids
  // $onehot, which the synthesis front end does not take.
  assign size_ok     = (wdata[31:SIZE_W] == '0) && (wdata[SIZE_W-1:0] != '0)
                    && ((wdata[SIZE_W-1:0] & (wdata[SIZE_W-1:0] - 1'b1)) == '0) && !wdata[0];

  // ==========================================================================
  // Decode
  // ==========================================================================

  always_comb begin
    err         = 1'b0;
    rdata       = '0;
    cause_clear = '0;
    if (!ring_space) begin
      case (offset)
        HREG_CTRL:     rdata = 32'(enable_r);
        HREG_IRQ_CAUSE: begin
          rdata       = 32'(cause_r);
          cause_clear = wdata[HIRQ_W-1:0] & HIRQ_MASK;
        end
        HREG_IRQ_MASK: rdata = 32'(mask_r);
        HREG_STATUS: begin
          rdata[NUM_HOST_RINGS-1:0] = stopped_r[NUM_HOST_RINGS-1:0];
          rdata[4+:NUM_HOST_RINGS]  = stopped_r[NUM_RINGS-1:RX_RING0];
        end
        default:       err = 1'b1;
      endcase
    end else begin
      case (ring_reg)
        RREG_BASE_LO: begin
          rdata = {base_r[ring][31:DESC_OFF_W], DESC_OFF_W'(0)};
          err   = req_r.write && ring_enable_r[ring];
        end
        RREG_BASE_HI: begin
          rdata = 32'(base_r[ring][AXI_ADDR_W-1:32]);
          err   = req_r.write && ring_enable_r[ring];
        end
        RREG_SIZE: begin
          rdata = 32'(size_r[ring]);
          err   = req_r.write && (ring_enable_r[ring] || !size_ok);
        end
        RREG_PROD: begin
          rdata = 32'(prod_r[ring]);
          err   = req_r.write && (wdata >= 32'(size_r[ring]));
        end
        RREG_CONS: rdata = 32'(cons_r[ring]);
        RREG_CTRL: rdata = {30'd0, stopped_r[ring], ring_enable_r[ring]};
        default:   err = 1'b1;
      endcase
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_valid <= 1'b0;
      o_rsp       <= '0;
    end else begin
      o_rsp_valid <= req_valid_r;
      if (req_valid_r) begin
        o_rsp.err   <= err;
        o_rsp.rdata <= (req_r.write || err) ? '0 : rdata;
      end
    end
  end

  // ==========================================================================
  // Global registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      cause_r  <= '0;
      mask_r   <= '0;
      o_irq    <= 1'b0;
    end else begin
      if (write && !ring_space && offset == HREG_CTRL) begin
        enable_r <= wdata[0];
      end
      if (write && !ring_space && offset == HREG_IRQ_MASK) begin
        mask_r <= wdata[HIRQ_W-1:0] & HIRQ_MASK;
      end

      // A hardware set wins over a clear in the same cycle
      cause_r <= (cause_r & ~(write ? cause_clear : '0)) | (i_irq_set & HIRQ_MASK);
      o_irq   <= |(cause_r & mask_r);
    end
  end

  // ==========================================================================
  // Ring registers
  // ==========================================================================

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic ring_write;

    assign ring_write = write && !err && ring_space && (ring == RING_W'(r));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        base_r[r]        <= '0;
        size_r[r]        <= '0;
        prod_r[r]        <= '0;
        cons_r[r]        <= '0;
        ring_enable_r[r] <= 1'b0;
        stopped_r[r]     <= 1'b0;
      end else begin
        if (ring_write && ring_reg == RREG_BASE_LO) begin
          base_r[r][31:0] <= {wdata[31:DESC_OFF_W], DESC_OFF_W'(0)};
        end
        if (ring_write && ring_reg == RREG_BASE_HI) begin
          base_r[r][AXI_ADDR_W-1:32] <= wdata[AXI_ADDR_W-33:0];
        end
        if (ring_write && ring_reg == RREG_PROD) begin
          prod_r[r] <= wdata[IDX_W-1:0];
        end
        if (ring_write && ring_reg == RREG_CTRL) begin
          ring_enable_r[r] <= wdata[0];
        end

        // A new size restarts both indices
        if (ring_write && ring_reg == RREG_SIZE) begin
          size_r[r] <= wdata[SIZE_W-1:0];
          prod_r[r] <= '0;
          cons_r[r] <= '0;
        end else if (i_cons_inc[r]) begin
          cons_r[r] <= (cons_r[r] + 1'b1) & o_ring_cfg[r].mask;
        end

        if (i_stop[r]) begin
          stopped_r[r] <= 1'b1;
        end else if (ring_write && ring_reg == RREG_CTRL && wdata[1]) begin
          stopped_r[r] <= 1'b0;
        end
      end
    end

    assign o_ring_cfg[r] = '{
            base: base_r[r][AXI_ADDR_W-1:DESC_OFF_W],
            mask: IDX_W'(size_r[r] - 1'b1),
            sized: (size_r[r] != '0),
            prod: prod_r[r],
            cons: cons_r[r],
            enable: ring_enable_r[r],
            stopped: stopped_r[r]
        };
  end

  assign o_host_enable = enable_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_valid_r || o_rsp_valid) |-> !accept)
  else $error("nk_host_regs: access accepted while another is served");

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_check
    a_cons_in_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     size_r[r] == '0 || 32'(cons_r[r]) < 32'(size_r[r]))
    else $error("nk_host_regs: CONS outside ring %0d", r);

    a_size_power :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) size_r[r] == '0 || ($onehot(
        size_r[r]
    ) && !size_r[r][0]))
    else $error("nk_host_regs: SIZE of ring %0d not a power of two", r);
  end
`endif

endmodule
