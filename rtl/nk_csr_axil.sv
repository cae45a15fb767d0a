// ============================================================================
// nk_csr_axil.sv : AXI4-Lite slave front end
// ============================================================================

module nk_csr_axil
  import nk_pkg::*;
  import nk_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                  i_axil_awvalid,
    output logic                  o_axil_awready,
    input  logic [CSR_ADDR_W-1:0] i_axil_awaddr,
    input  logic                  i_axil_wvalid,
    output logic                  o_axil_wready,
    input  logic [          31:0] i_axil_wdata,
    input  logic [           3:0] i_axil_wstrb,
    output logic                  o_axil_bvalid,
    input  logic                  i_axil_bready,
    output logic [           1:0] o_axil_bresp,
    input  logic                  i_axil_arvalid,
    output logic                  o_axil_arready,
    input  logic [CSR_ADDR_W-1:0] i_axil_araddr,
    output logic                  o_axil_rvalid,
    input  logic                  i_axil_rready,
    output logic [          31:0] o_axil_rdata,
    output logic [           1:0] o_axil_rresp,

    // Register access, one at a time
    output logic                  o_access_valid,
    output nk_csr_access_t        o_access,
    input  logic                  i_rsp_valid,
    input  logic           [31:0] i_rsp_rdata,
    input  logic                  i_rsp_err
);

  // ==========================================================================
  // Address and data holding registers
  // ==========================================================================

  logic                  aw_full_r;
  logic [CSR_ADDR_W-1:0] aw_addr_r;
  logic                  w_full_r;
  logic [          31:0] w_data_r;
  logic [           3:0] w_strb_r;
  logic                  ar_full_r;
  logic [CSR_ADDR_W-1:0] ar_addr_r;

  logic                  aw_take;
  logic                  w_take;
  logic                  ar_take;

  // The readies also follow the reset input so that no transfer completes in
  // the cycle that starts a reset.
  assign o_axil_awready = i_rst_n && !aw_full_r;
  assign o_axil_wready = i_rst_n && !w_full_r;
  assign o_axil_arready = i_rst_n && !ar_full_r;

  assign aw_take = i_axil_awvalid && o_axil_awready;
  assign w_take = i_axil_wvalid && o_axil_wready;
  assign ar_take = i_axil_arvalid && o_axil_arready;

  // ==========================================================================
  // Launch arbitration
  // ==========================================================================

  logic busy_r;
  logic busy_write_r;
  logic prefer_read_r;
  logic bvalid_r;
  logic rvalid_r;

  logic write_ready;
  logic read_ready;
  logic launch_write;
  logic launch_read;

  assign write_ready  = aw_full_r && w_full_r && !bvalid_r && !busy_r;
  assign read_ready   = ar_full_r && !rvalid_r && !busy_r;
  assign launch_write = write_ready && (!read_ready || !prefer_read_r);
  assign launch_read  = read_ready && (!write_ready || prefer_read_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r      <= 1'b0;
      w_full_r       <= 1'b0;
      ar_full_r      <= 1'b0;
      busy_r         <= 1'b0;
      busy_write_r   <= 1'b0;
      prefer_read_r  <= 1'b0;
      o_access_valid <= 1'b0;
    end else begin
      o_access_valid <= launch_write || launch_read;

      if (aw_take) begin
        aw_full_r <= 1'b1;
      end else if (launch_write) begin
        aw_full_r <= 1'b0;
      end

      if (w_take) begin
        w_full_r <= 1'b1;
      end else if (launch_write) begin
        w_full_r <= 1'b0;
      end

      if (ar_take) begin
        ar_full_r <= 1'b1;
      end else if (launch_read) begin
        ar_full_r <= 1'b0;
      end

      if (launch_write || launch_read) begin
        busy_r        <= 1'b1;
        busy_write_r  <= launch_write;
        prefer_read_r <= launch_write;
      end else if (i_rsp_valid) begin
        busy_r <= 1'b0;
      end
    end
  end

  // Payload registers
  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr_r <= i_axil_araddr;
    end

    if (launch_write) begin
      o_access <= '{write: 1'b1, addr: aw_addr_r, wdata: w_data_r, wstrb: w_strb_r};
    end else if (launch_read) begin
      o_access <= '{write: 1'b0, addr: ar_addr_r, wdata: 32'd0, wstrb: 4'd0};
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      rvalid_r <= 1'b0;
    end else begin
      if (i_rsp_valid && busy_write_r) begin
        bvalid_r <= 1'b1;
      end else if (i_axil_bready) begin
        bvalid_r <= 1'b0;
      end

      if (i_rsp_valid && !busy_write_r) begin
        rvalid_r <= 1'b1;
      end else if (i_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_axil_bresp <= AXI_RESP_OKAY;
      o_axil_rdata <= '0;
      o_axil_rresp <= AXI_RESP_OKAY;
    end else begin
      if (i_rsp_valid && busy_write_r) begin
        o_axil_bresp <= i_rsp_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
      if (i_rsp_valid && !busy_write_r) begin
        o_axil_rdata <= i_rsp_err ? 32'd0 : i_rsp_rdata;
        o_axil_rresp <= i_rsp_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  assign o_axil_bvalid = bvalid_r;
  assign o_axil_rvalid = rvalid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Each stall is sampled with its payload, so the next cycle can check that
  // valid and payload held.
  logic                  b_stall_r;
  logic                  r_stall_r;
  logic                  aw_stall_r;
  logic                  w_stall_r;
  logic                  ar_stall_r;
  logic [           1:0] bresp_r;
  logic [          31:0] rdata_r;
  logic [           1:0] rresp_r;
  logic [CSR_ADDR_W-1:0] awaddr_r;
  logic [          31:0] wdata_r;
  logic [           3:0] wstrb_r;
  logic [CSR_ADDR_W-1:0] araddr_r;

  always_ff @(posedge i_clk) begin
    b_stall_r  <= i_rst_n && o_axil_bvalid && !i_axil_bready;
    r_stall_r  <= i_rst_n && o_axil_rvalid && !i_axil_rready;
    aw_stall_r <= i_rst_n && i_axil_awvalid && !o_axil_awready;
    w_stall_r  <= i_rst_n && i_axil_wvalid && !o_axil_wready;
    ar_stall_r <= i_rst_n && i_axil_arvalid && !o_axil_arready;
    bresp_r    <= o_axil_bresp;
    rdata_r    <= o_axil_rdata;
    rresp_r    <= o_axil_rresp;
    awaddr_r   <= i_axil_awaddr;
    wdata_r    <= i_axil_wdata;
    wstrb_r    <= i_axil_wstrb;
    araddr_r   <= i_axil_araddr;
  end

  // Slave side
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !b_stall_r || (o_axil_bvalid && o_axil_bresp == bresp_r));
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !r_stall_r || (o_axil_rvalid && o_axil_rdata == rdata_r && o_axil_rresp == rresp_r));
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rsp_valid || busy_r);
  a_launch_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(launch_write && launch_read));

  // Master side
  a_awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !aw_stall_r || (i_axil_awvalid && i_axil_awaddr == awaddr_r));
  a_wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !w_stall_r || (i_axil_wvalid && i_axil_wdata == wdata_r && i_axil_wstrb == wstrb_r));
  a_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ar_stall_r || (i_axil_arvalid && i_axil_araddr == araddr_r));
`endif

endmodule
