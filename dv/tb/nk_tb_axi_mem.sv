// ============================================================================
// nk_tb_axi_mem.sv : host memory on the AXI4 DMA master
// ============================================================================

module nk_tb_axi_mem
  import nk_pkg::*;
  import nk_model_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic [AXI_ID_W-1:0]     i_awid,
  input  logic [AXI_ADDR_W-1:0]   i_awaddr,
  input  logic [7:0]              i_awlen,
  input  logic [2:0]              i_awsize,
  input  logic [1:0]              i_awburst,
  input  logic                    i_awvalid,
  output logic                    o_awready,
  input  logic [AXI_DATA_W-1:0]   i_wdata,
  input  logic [AXI_DATA_W/8-1:0] i_wstrb,
  input  logic                    i_wlast,
  input  logic                    i_wvalid,
  output logic                    o_wready,
  output logic [AXI_ID_W-1:0]     o_bid,
  output logic [1:0]              o_bresp,
  output logic                    o_bvalid,
  input  logic                    i_bready,
  input  logic [AXI_ID_W-1:0]     i_arid,
  input  logic [AXI_ADDR_W-1:0]   i_araddr,
  input  logic [7:0]              i_arlen,
  input  logic [2:0]              i_arsize,
  input  logic [1:0]              i_arburst,
  input  logic                    i_arvalid,
  output logic                    o_arready,
  output logic [AXI_ID_W-1:0]     o_rid,
  output logic [AXI_DATA_W-1:0]   o_rdata,
  output logic [1:0]              o_rresp,
  output logic                    o_rlast,
  output logic                    o_rvalid,
  input  logic                    i_rready
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  // Latency in cycles and addresses that answer SLVERR
  int unsigned latency = 20;
  logic [AXI_ADDR_W-1:0] error_base = '1;
  logic [AXI_ADDR_W-1:0] error_limit = '1;

  byte unsigned memory[logic [AXI_ADDR_W-1:0]];

  // Activity seen on the master, checked idle while the host port is absent
  int unsigned requests;
  int unsigned active_cycles;
  int unsigned protocol_errors;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    longint unsigned       due;
  } burst_t;

  burst_t          write_bursts[$];
  burst_t          write_done[$];
  burst_t          read_bursts[$];
  longint unsigned cycle;

  function automatic bit in_error(logic [AXI_ADDR_W-1:0] addr);
    return addr >= error_base && addr <= error_limit;
  endfunction

  // Master outputs must be known once the core is out of reset
  always @(posedge i_clk) begin
    if (i_rst_n && ($isunknown(i_awvalid) || $isunknown(i_wvalid) || $isunknown(i_arvalid))) begin
      protocol_errors++;
      check(0, "AXI4 master valid is unknown");
    end
    if (i_rst_n && (i_awvalid === 1'b1 || i_wvalid === 1'b1 || i_arvalid === 1'b1)) begin
      active_cycles++;
    end
  end

  initial begin
    o_awready = 1'b0;
    o_wready  = 1'b0;
    o_bvalid  = 1'b0;
    o_bid     = '0;
    o_bresp   = '0;
    o_arready = 1'b0;
    o_rvalid  = 1'b0;
    o_rid     = '0;
    o_rdata   = '0;
    o_rresp   = '0;
    o_rlast   = 1'b0;
    requests  = 0;
    active_cycles = 0;
    protocol_errors = 0;
    cycle     = 0;
    forever begin
      @(posedge i_clk);
      cycle++;

      // Address channels
      if (i_awvalid && o_awready) begin
        automatic burst_t burst = '{i_awid, i_awaddr, int'(i_awlen) + 1, cycle + latency};
        requests++;
        if (i_awburst != 2'b01 || i_awsize != 3'($clog2(BEAT_BYTES))) protocol_errors++;
        write_bursts.push_back(burst);
      end
      if (i_arvalid && o_arready) begin
        automatic burst_t burst = '{i_arid, i_araddr, int'(i_arlen) + 1, cycle + latency};
        requests++;
        if (i_arburst != 2'b01 || i_arsize != 3'($clog2(BEAT_BYTES))) protocol_errors++;
        read_bursts.push_back(burst);
      end

      // Write data into the oldest write burst
      if (i_wvalid && o_wready && write_bursts.size() != 0) begin
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (i_wstrb[b]) memory[write_bursts[0].addr + AXI_ADDR_W'(b)] = i_wdata[8*b+:8];
        end
        write_bursts[0].addr  += BEAT_BYTES;
        write_bursts[0].beats -= 1;
        if (i_wlast != (write_bursts[0].beats == 0)) protocol_errors++;
        if (write_bursts[0].beats == 0) write_done.push_back(write_bursts.pop_front());
      end

      // Write responses
      if (o_bvalid && i_bready) o_bvalid <= 1'b0;
      if ((!o_bvalid || i_bready) && write_done.size() != 0 && write_done[0].due <= cycle) begin
        automatic burst_t burst = write_done.pop_front();
        o_bvalid <= 1'b1;
        o_bid    <= burst.id;
        o_bresp  <= in_error(burst.addr - AXI_ADDR_W'(BEAT_BYTES)) ? 2'b10 : 2'b00;
      end

      // Read data
      if (o_rvalid && i_rready) o_rvalid <= 1'b0;
      if ((!o_rvalid || i_rready) && read_bursts.size() != 0 && read_bursts[0].due <= cycle) begin
        logic [AXI_DATA_W-1:0] beat;
        for (int b = 0; b < BEAT_BYTES; b++) begin
          automatic logic [AXI_ADDR_W-1:0] addr = read_bursts[0].addr + AXI_ADDR_W'(b);
          beat[8*b+:8] = memory.exists(addr) ? memory[addr] : 8'h00;
        end
        o_rvalid <= 1'b1;
        o_rid    <= read_bursts[0].id;
        o_rdata  <= beat;
        o_rresp  <= in_error(read_bursts[0].addr) ? 2'b10 : 2'b00;
        o_rlast  <= read_bursts[0].beats == 1;
        read_bursts[0].addr  += BEAT_BYTES;
        read_bursts[0].beats -= 1;
        if (read_bursts[0].beats == 0) void'(read_bursts.pop_front());
      end

      o_awready <= $urandom_range(0, 3) != 0;
      o_wready  <= $urandom_range(0, 3) != 0;
      o_arready <= $urandom_range(0, 3) != 0;
    end
  end

endmodule
