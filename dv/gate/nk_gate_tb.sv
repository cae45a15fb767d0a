// ============================================================================
// nk_gate_tb.sv : directed traffic test of the synthesized top
// ============================================================================

`timescale 1ns / 1fs

module nk_gate_tb;

  localparam integer NUM_NET_PORTS = 8;
  localparam integer NUM_FRAMES = 6;
  localparam integer MAX_LEN = 128;
  localparam integer MAX_RX = 4;
  localparam integer WATCHDOG_CYCLES = 40000;

  // Core cycles checked out of reset by a run with +x_only
  localparam integer X_ONLY_CYCLES = 1000;

  // Register map
  localparam [23:0] REG_CTRL = 24'h000008;
  localparam [23:0] REG_STATUS = 24'h00000C;
  localparam [23:0] REG_CT_MARKER = 24'h000010;
  localparam [23:0] REG_LINK_STATUS = 24'h00001C;
  localparam [23:0] REG_TIME_NS_LO = 24'h000200;
  localparam [23:0] REG_HOST_CTRL = 24'h000500;
  localparam [23:0] BLK_RING = 24'h000540;
  localparam [23:0] BLK_SCHED = 24'h000800;
  localparam [23:0] BLK_PORT = 24'h001000;
  localparam [23:0] TBL_VL = 24'h100000;
  localparam [23:0] TBL_VLAN = 24'h120000;
  localparam [23:0] TBL_SCHED = 24'h200000;

  localparam [7:0] SREG_CTRL = 8'h00;
  localparam [7:0] SREG_STATUS = 8'h08;
  localparam [7:0] SREG_START_LO = 8'h0C;
  localparam [7:0] SREG_START_HI = 8'h10;
  localparam [7:0] SREG_ENTRIES0 = 8'h1C;

  localparam [7:0] RING_BASE_LO = 8'h00;
  localparam [7:0] RING_BASE_HI = 8'h04;
  localparam [7:0] RING_SIZE = 8'h08;
  localparam [7:0] RING_PROD = 8'h0C;
  localparam [7:0] RING_CONS = 8'h10;
  localparam [7:0] RING_CTRL = 8'h14;
  localparam integer RING_TX_RC = 1;
  localparam integer RING_RX_RC = 4;

  localparam integer CNT_RX_FRAMES = 0;
  localparam integer CNT_TX_FRAMES = 18;

  // Addressing of the test
  localparam [31:0] CT_MARKER = 32'h0200_1234;
  localparam [11:0] TT_VL = 12'h010;
  localparam [11:0] RC_VL = 12'h020;
  localparam integer TT_PORT = 1;
  localparam integer RC_PORT = 2;
  localparam [11:0] HOST_OUT_VL = 12'h030;
  localparam [11:0] HOST_IN_VL = 12'h031;
  localparam integer HOST_OUT_PORT = 4;
  localparam integer HOST_PORT = 8;
  localparam [31:0] WINDOW_OFFSET = 32'd2000;
  localparam [31:0] WINDOW_LENGTH = 32'd1500;

  // Host memory: one 4 KiB page with both rings and both buffers. The
  // buffers start off word alignment on purpose.
  localparam integer HOST_MEM_BYTES = 4096;
  localparam [47:0] HOST_PAGE = 48'h0012_3456_7000;
  localparam [11:0] TX_RING_OFFSET = 12'h000;
  localparam [11:0] RX_RING_OFFSET = 12'h100;
  localparam [11:0] TX_BUFFER_OFFSET = 12'h403;
  localparam [11:0] RX_BUFFER_OFFSET = 12'h805;
  localparam integer RX_BUFFER_SIZE = 256;
  localparam [7:0] MEM_FILL = 8'hA5;

  // Fixed dispatch latency of an XGMII port and its allowed error
  localparam real T_FIX = 36.4;
  localparam real T_ERR = 4.1;

  // ==========================================================================
  // Clocks
  // ==========================================================================

  reg core_clk = 1'b0;
  reg xgmii_clk = 1'b0;
  reg gmii_clk = 1'b0;

  always #(5.0 / 6.0) core_clk = ~core_clk;
  always #3.2 xgmii_clk = ~xgmii_clk;
  always #4.0 gmii_clk = ~gmii_clk;

  // Ports 6 and 7 are GMII in the default build
  wire [NUM_NET_PORTS-1:0] port_clk = {{2{gmii_clk}}, {6{xgmii_clk}}};

  // ==========================================================================
  // Pins
  // ==========================================================================

  reg                         core_rst_n = 1'b0;
  reg  [   NUM_NET_PORTS-1:0] rx_rst_n = '0;
  reg  [   NUM_NET_PORTS-1:0] tx_rst_n = '0;
  reg  [NUM_NET_PORTS*64-1:0] xgmii_rxd;
  reg  [ NUM_NET_PORTS*8-1:0] xgmii_rxc;
  wire [NUM_NET_PORTS*64-1:0] xgmii_txd;
  wire [ NUM_NET_PORTS*8-1:0] xgmii_txc;
  reg  [ NUM_NET_PORTS*8-1:0] gmii_rxd = '0;
  reg  [   NUM_NET_PORTS-1:0] gmii_rx_dv = '0;
  reg  [   NUM_NET_PORTS-1:0] gmii_rx_er = '0;
  wire [ NUM_NET_PORTS*8-1:0] gmii_txd;
  wire [   NUM_NET_PORTS-1:0] gmii_tx_en;
  wire [   NUM_NET_PORTS-1:0] gmii_tx_er;

  reg         axil_awvalid = 1'b0;
  wire        axil_awready;
  reg  [23:0] axil_awaddr = '0;
  reg         axil_wvalid = 1'b0;
  wire        axil_wready;
  reg  [31:0] axil_wdata = '0;
  wire        axil_bvalid;
  reg         axil_bready = 1'b0;
  wire [ 1:0] axil_bresp;
  reg         axil_arvalid = 1'b0;
  wire        axil_arready;
  reg  [23:0] axil_araddr = '0;
  wire        axil_rvalid;
  reg         axil_rready = 1'b0;
  wire [31:0] axil_rdata;
  wire [ 1:0] axil_rresp;

  wire [  3:0] axi_awid;
  wire [ 47:0] axi_awaddr;
  wire [  7:0] axi_awlen;
  wire [  2:0] axi_awsize;
  wire [  1:0] axi_awburst;
  wire         axi_awvalid;
  wire [127:0] axi_wdata;
  wire [ 15:0] axi_wstrb;
  wire         axi_wlast;
  wire         axi_wvalid;
  wire         axi_bready;
  wire [  3:0] axi_arid;
  wire [ 47:0] axi_araddr;
  wire [  7:0] axi_arlen;
  wire [  2:0] axi_arsize;
  wire [  1:0] axi_arburst;
  wire         axi_arvalid;
  wire         axi_rready;
  wire         irq;

  reg  [  3:0] axi_bid = '0;
  reg          axi_bvalid = 1'b0;
  reg  [  3:0] axi_rid = '0;
  reg  [127:0] axi_rdata = '0;
  reg          axi_rlast = 1'b0;
  reg          axi_rvalid = 1'b0;

  integer lane;
  initial begin
    for (lane = 0; lane < NUM_NET_PORTS * 8; lane = lane + 1) begin
      xgmii_rxd[lane*8+:8] = 8'h07;
      xgmii_rxc[lane]      = 1'b1;
    end
  end

  // The RTL view of the same sizes checks the testbench itself
`ifdef NK_GATE_RTL
  nk_top #(
      .NUM_CELLS    (2048),
      .NUM_VLS      (128),
      .BE_TABLE_SETS(16),
      .SCHED_DEPTH  (64)
  ) u_dut (
`else
  nk_top u_dut (
`endif
      .i_core_clk    (core_clk),
      .i_core_rst_n  (core_rst_n),
      .i_rx_clk      (port_clk),
      .i_rx_rst_n    (rx_rst_n),
      .i_tx_clk      (port_clk),
      .i_tx_rst_n    (tx_rst_n),
      .i_xgmii_rxd   (xgmii_rxd),
      .i_xgmii_rxc   (xgmii_rxc),
      .o_xgmii_txd   (xgmii_txd),
      .o_xgmii_txc   (xgmii_txc),
      .i_gmii_rxd    (gmii_rxd),
      .i_gmii_rx_dv  (gmii_rx_dv),
      .i_gmii_rx_er  (gmii_rx_er),
      .o_gmii_txd    (gmii_txd),
      .o_gmii_tx_en  (gmii_tx_en),
      .o_gmii_tx_er  (gmii_tx_er),
      .i_phy_link_up ({NUM_NET_PORTS{1'b1}}),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awprot (3'd0),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (4'hF),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arprot (3'd0),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_axi_awid    (axi_awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (1'b1),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (1'b1),
      .i_axi_bid     (axi_bid),
      .i_axi_bresp   (2'd0),
      .i_axi_bvalid  (axi_bvalid),
      .o_axi_bready  (axi_bready),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (1'b1),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (2'd0),
      .i_axi_rlast   (axi_rlast),
      .i_axi_rvalid  (axi_rvalid),
      .o_axi_rready  (axi_rready),
      .o_irq         (irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  integer errors = 0;

  task fail(input [8*96-1:0] message);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("nk_gate_tb: ERROR at %0.1f ns: %0s", $realtime, message);
    end
  endtask

  // Every control output must be known once the core has left reset
  reg check_x = 1'b0;

  always @(negedge core_clk) begin
    if (check_x && ^{axil_awready, axil_wready, axil_bvalid, axil_bresp, axil_arready,
                     axil_rvalid, axil_rresp, axi_awvalid, axi_wvalid, axi_bready,
                     axi_arvalid, axi_rready, irq} === 1'bx) begin
      fail("unknown control output on the register or DMA pins");
    end
  end

  always @(negedge xgmii_clk) begin
    if (check_x && ^{xgmii_txc[47:0], gmii_tx_en[5:0], gmii_tx_er[5:0]} === 1'bx) begin
      fail("unknown control output on an XGMII port");
    end
  end

  always @(negedge gmii_clk) begin
    if (check_x && ^{xgmii_txc[63:48], gmii_tx_en[7:6], gmii_tx_er[7:6]} === 1'bx) begin
      fail("unknown control output on a GMII port");
    end
  end

  // Cycle watchdog
  integer cycles = 0;

  always @(posedge core_clk) begin
    cycles = cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      fail("watchdog: test did not end");
      $display("nk_gate_tb: FAIL, %0d errors", errors);
      $finish;
    end
  end

  // ==========================================================================
  // Host memory
  // ==========================================================================

  reg [7:0] host_mem[0:HOST_MEM_BYTES-1];

  // Bursts are answered in the order of their address handshakes
  reg     [ 3:0] read_id       [0:15];
  reg     [11:0] read_offset   [0:15];
  reg     [ 7:0] read_len      [0:15];
  integer        read_head = 0;
  integer        read_tail = 0;
  integer        read_beat = 0;
  reg     [ 3:0] write_id      [0:15];
  reg     [11:0] write_offset  [0:15];
  reg     [ 7:0] write_len     [0:15];
  integer        write_head = 0;
  integer        write_tail = 0;
  integer        write_beat = 0;
  reg     [ 3:0] response_id   [0:15];
  integer        response_head = 0;
  integer        response_tail = 0;
  integer        mem_lane;
  reg     [11:0] beat_offset;

  // Every burst must stay in the host page, in 16-byte beats
  task check_burst(input [47:0] address, input [7:0] len, input [2:0] size, input [1:0] burst);
    begin
      if (address[47:12] !== HOST_PAGE[47:12]) fail("DMA address outside the host page");
      if (size !== 3'd4 || burst !== 2'b01) fail("DMA burst not INCR of 16-byte beats");
      if ({4'd0, address[11:4]} + len > 12'd255) fail("DMA burst crosses 4 KiB");
    end
  endtask

  // The answers are driven at the falling edge, and the handshakes of the
  // next rising edge are taken once the outputs have settled before it
  always @(negedge core_clk) begin
    axi_rvalid = (read_head != read_tail);
    axi_rid    = read_id[read_head%16];
    axi_rlast  = axi_rvalid && (read_beat == read_len[read_head%16]);
    beat_offset = (read_offset[read_head%16] & 12'hFF0) + 12'(16 * read_beat);
    for (mem_lane = 0; mem_lane < 16; mem_lane = mem_lane + 1) begin
      axi_rdata[mem_lane*8+:8] = host_mem[beat_offset+12'(mem_lane)];
    end
    axi_bvalid = (response_head != response_tail);
    axi_bid    = response_id[response_head%16];

    #0.75;

    // Read data
    if (axi_rvalid && axi_rready === 1'b1) begin
      if (axi_rlast) begin
        read_head = read_head + 1;
        read_beat = 0;
      end else begin
        read_beat = read_beat + 1;
      end
    end

    // Write responses
    if (axi_bvalid && axi_bready === 1'b1) response_head = response_head + 1;

    // Addresses
    if (axi_arvalid === 1'b1) begin
      check_burst(axi_araddr, axi_arlen, axi_arsize, axi_arburst);
      if (read_tail - read_head == 16) fail("more than 16 DMA reads outstanding");
      read_id[read_tail%16]     = axi_arid;
      read_offset[read_tail%16] = axi_araddr[11:0];
      read_len[read_tail%16]    = axi_arlen;
      read_tail                 = read_tail + 1;
    end
    if (axi_awvalid === 1'b1) begin
      check_burst(axi_awaddr, axi_awlen, axi_awsize, axi_awburst);
      if (write_tail - write_head == 16) fail("more than 16 DMA writes outstanding");
      write_id[write_tail%16]     = axi_awid;
      write_offset[write_tail%16] = axi_awaddr[11:0];
      write_len[write_tail%16]    = axi_awlen;
      write_tail                  = write_tail + 1;
    end

    // Write data, strobed bytes only
    if (axi_wvalid === 1'b1) begin
      if (write_head == write_tail) begin
        fail("DMA write data ahead of its address");
      end else begin
        beat_offset = (write_offset[write_head%16] & 12'hFF0) + 12'(16 * write_beat);
        for (mem_lane = 0; mem_lane < 16; mem_lane = mem_lane + 1) begin
          if (axi_wstrb[mem_lane]) host_mem[beat_offset+12'(mem_lane)] = axi_wdata[mem_lane*8+:8];
        end
        if (axi_wlast !== (write_beat == write_len[write_head%16])) fail("WLAST out of place");
        if (axi_wlast === 1'b1) begin
          response_id[response_tail%16] = write_id[write_head%16];
          response_tail                 = response_tail + 1;
          write_head                    = write_head + 1;
          write_beat                    = 0;
        end else begin
          write_beat = write_beat + 1;
        end
      end
    end
  end

  task mem_word(input [11:0] offset, input [31:0] value);
    begin
      {host_mem[offset+3], host_mem[offset+2], host_mem[offset+1], host_mem[offset]} = value;
    end
  endtask

  function [31:0] mem_read(input [11:0] offset);
    begin
      mem_read = {host_mem[offset+3], host_mem[offset+2], host_mem[offset+1], host_mem[offset]};
    end
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================

  task axil_write(input [23:0] address, input [31:0] data);
    reg     address_done;
    reg     data_done;
    reg     answered;
    integer wait_cycles;
    begin
      @(negedge core_clk);
      axil_awaddr  = address;
      axil_awvalid = 1'b1;
      axil_wdata   = data;
      axil_wvalid  = 1'b1;
      axil_bready  = 1'b1;
      address_done = 1'b0;
      data_done    = 1'b0;
      answered     = 1'b0;
      wait_cycles  = 0;
      while (!answered && wait_cycles < 4000) begin
        #0.1;
        if (axil_awvalid && axil_awready === 1'b1) address_done = 1'b1;
        if (axil_wvalid && axil_wready === 1'b1) data_done = 1'b1;
        if (address_done && data_done && axil_bvalid === 1'b1) begin
          answered = 1'b1;
          if (axil_bresp !== 2'b00) fail("register write answered with an error");
        end
        @(negedge core_clk);
        if (address_done) axil_awvalid = 1'b0;
        if (data_done) axil_wvalid = 1'b0;
        wait_cycles = wait_cycles + 1;
      end
      if (!answered) fail("register write not answered");
      axil_awvalid = 1'b0;
      axil_wvalid  = 1'b0;
      axil_bready  = 1'b0;
    end
  endtask

  // The time of the address handshake and of the answer bound the instant
  // at which the register was read
  realtime read_issued;
  realtime read_answered;

  task axil_read(input [23:0] address, output [31:0] data);
    reg     address_done;
    reg     answered;
    integer wait_cycles;
    begin
      @(negedge core_clk);
      axil_araddr  = address;
      axil_arvalid = 1'b1;
      axil_rready  = 1'b1;
      address_done = 1'b0;
      answered     = 1'b0;
      wait_cycles  = 0;
      data         = 32'hx;
      while (!answered && wait_cycles < 4000) begin
        #0.1;
        if (axil_arvalid && axil_arready === 1'b1 && !address_done) begin
          address_done = 1'b1;
          read_issued  = $realtime;
        end else if (address_done && axil_rvalid === 1'b1) begin
          answered      = 1'b1;
          data          = axil_rdata;
          read_answered = $realtime + 1.0;
          if (axil_rresp !== 2'b00) fail("register read answered with an error");
        end
        @(negedge core_clk);
        if (address_done) axil_arvalid = 1'b0;
        wait_cycles = wait_cycles + 1;
      end
      if (!answered) fail("register read not answered");
      axil_arvalid = 1'b0;
      axil_rready  = 1'b0;
    end
  endtask

  task poll(input [23:0] address, input [31:0] mask, input [31:0] value, input integer tries);
    reg [31:0] data;
    integer    count;
    begin
      count = 0;
      axil_read(address, data);
      while ((data & mask) !== value && count < tries) begin
        repeat (50) @(negedge core_clk);
        axil_read(address, data);
        count = count + 1;
      end
      if ((data & mask) !== value) begin
        $display("nk_gate_tb: register %06h reads %08h", address, data);
        fail("register did not reach its expected value");
      end
    end
  endtask

  task expect_reg(input [23:0] address, input [31:0] value);
    reg [31:0] data;
    begin
      axil_read(address, data);
      if (data !== value) begin
        $display("nk_gate_tb: register %06h reads %08h, expected %08h", address, data, value);
        fail("register value differs");
      end
    end
  endtask

  // ==========================================================================
  // Frames
  // ==========================================================================

  reg     [7:0] frame_data[0:NUM_FRAMES*MAX_LEN-1];
  integer       frame_len [0:NUM_FRAMES-1];
  reg     [8:0] frame_dest[0:NUM_FRAMES-1];

  function [31:0] crc32_byte(input [31:0] crc, input [7:0] data);
    integer bit_index;
    begin
      crc32_byte = crc ^ {24'd0, data};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        crc32_byte = crc32_byte[0] ? (crc32_byte >> 1) ^ 32'hEDB8_8320 : crc32_byte >> 1;
      end
    end
  endfunction

  // Header, a numbered payload and the FCS, least significant byte first
  task build_frame(input integer index, input [47:0] da, input [47:0] sa, input [15:0] ethertype,
                   input integer length, input [8:0] dest);
    integer    position;
    reg [31:0] crc;
    reg [ 7:0] value;
    begin
      crc = 32'hFFFF_FFFF;
      for (position = 0; position < length - 4; position = position + 1) begin
        if (position < 6) value = da[47-8*position-:8];
        else if (position < 12) value = sa[47-8*(position-6)-:8];
        else if (position < 14) value = ethertype[15-8*(position-12)-:8];
        else value = 8'(index * 16 + position);
        frame_data[index*MAX_LEN+position] = value;
        crc = crc32_byte(crc, value);
      end
      crc = ~crc;
      for (position = 0; position < 4; position = position + 1) begin
        frame_data[index*MAX_LEN+length-4+position] = crc[8*position+:8];
      end
      frame_len[index]  = length;
      frame_dest[index] = dest;
    end
  endtask

  // One frame on an XGMII port, /S/ in lane 0
  task send_xgmii(input integer port, input integer index);
    integer position;
    integer column;
    integer total;
    reg [7:0] value;
    reg control;
    begin
      total = 8 + frame_len[index] + 1;
      for (column = 0; column < (total + 7) / 8; column = column + 1) begin
        @(negedge xgmii_clk);
        for (lane = 0; lane < 8; lane = lane + 1) begin
          position = column * 8 + lane;
          if (position == 0) begin
            value   = 8'hFB;
            control = 1'b1;
          end else if (position < 7) begin
            value   = 8'h55;
            control = 1'b0;
          end else if (position == 7) begin
            value   = 8'hD5;
            control = 1'b0;
          end else if (position < 8 + frame_len[index]) begin
            value   = frame_data[index*MAX_LEN+position-8];
            control = 1'b0;
          end else if (position == 8 + frame_len[index]) begin
            value   = 8'hFD;
            control = 1'b1;
          end else begin
            value   = 8'h07;
            control = 1'b1;
          end
          xgmii_rxd[port*64+lane*8+:8] = value;
          xgmii_rxc[port*8+lane]       = control;
        end
      end
      repeat (2) begin
        @(negedge xgmii_clk);
        xgmii_rxd[port*64+:64] = {8{8'h07}};
        xgmii_rxc[port*8+:8]   = 8'hFF;
      end
    end
  endtask

  task send_gmii(input integer port, input integer index);
    integer position;
    begin
      for (position = 0; position < 8 + frame_len[index]; position = position + 1) begin
        @(negedge gmii_clk);
        gmii_rx_dv[port] = 1'b1;
        if (position < 7) gmii_rxd[port*8+:8] = 8'h55;
        else if (position == 7) gmii_rxd[port*8+:8] = 8'hD5;
        else gmii_rxd[port*8+:8] = frame_data[index*MAX_LEN+position-8];
      end
      @(negedge gmii_clk);
      gmii_rx_dv[port]    = 1'b0;
      gmii_rxd[port*8+:8] = 8'h00;
      repeat (12) @(negedge gmii_clk);
    end
  endtask

  // ==========================================================================
  // Transmit monitors
  // ==========================================================================

  // States of the byte parser
  localparam integer RX_IDLE = 0;
  localparam integer RX_PREAMBLE = 1;
  localparam integer RX_DATA = 2;

  reg     [7:0] rx_data    [0:NUM_NET_PORTS*MAX_RX*MAX_LEN-1];
  integer       rx_len     [0:NUM_NET_PORTS*MAX_RX-1];
  integer       rx_count   [0:NUM_NET_PORTS-1];
  integer       rx_state   [0:NUM_NET_PORTS-1];
  integer       rx_position[0:NUM_NET_PORTS-1];
  realtime      rx_start   [0:NUM_NET_PORTS*MAX_RX-1];

  integer port_index;
  initial begin
    for (port_index = 0; port_index < NUM_NET_PORTS; port_index = port_index + 1) begin
      rx_count[port_index] = 0;
      rx_state[port_index] = RX_IDLE;
    end
  end

  task take_byte(input integer port, input [7:0] value, input control, input realtime edge_time);
    integer slot;
    begin
      slot = port * MAX_RX + rx_count[port];
      case (rx_state[port])
        RX_IDLE: begin
          if (control && value == 8'hFB) begin
            rx_state[port]    = RX_PREAMBLE;
            rx_position[port] = 0;
            if (rx_count[port] < MAX_RX) rx_start[slot] = edge_time;
          end else if (!(control && value == 8'h07)) begin
            fail("unexpected character between frames");
          end
        end
        RX_PREAMBLE: begin
          rx_position[port] = rx_position[port] + 1;
          if (control || value != ((rx_position[port] == 7) ? 8'hD5 : 8'h55)) begin
            fail("bad preamble on a transmit port");
            rx_state[port] = RX_IDLE;
          end else if (rx_position[port] == 7) begin
            rx_state[port]    = RX_DATA;
            rx_position[port] = 0;
          end
        end
        default: begin
          if (control) begin
            if (value != 8'hFD) fail("frame ended by a character other than /T/");
            if (rx_count[port] < MAX_RX) rx_len[slot] = rx_position[port];
            rx_count[port] = rx_count[port] + 1;
            rx_state[port] = RX_IDLE;
          end else begin
            if (rx_count[port] < MAX_RX && rx_position[port] < MAX_LEN) begin
              rx_data[slot*MAX_LEN+rx_position[port]] = value;
            end
            rx_position[port] = rx_position[port] + 1;
          end
        end
      endcase
    end
  endtask

  // Words are driven at the rising edge and read at the falling one
  integer monitor_port;
  integer monitor_lane;

  always @(negedge xgmii_clk) begin
    if (check_x) begin
      for (monitor_port = 0; monitor_port < 6; monitor_port = monitor_port + 1) begin
        for (monitor_lane = 0; monitor_lane < 8; monitor_lane = monitor_lane + 1) begin
          take_byte(monitor_port, xgmii_txd[monitor_port*64+monitor_lane*8+:8],
                    xgmii_txc[monitor_port*8+monitor_lane], $realtime - 3.2);
        end
      end
    end
  end

  // GMII bytes go through the same parser as XGMII lanes
  reg [NUM_NET_PORTS-1:0] gmii_was_en = '0;

  always @(negedge gmii_clk) begin
    if (check_x) begin
      for (monitor_port = 6; monitor_port < 8; monitor_port = monitor_port + 1) begin
        if (gmii_tx_er[monitor_port]) fail("TX_ER on a GMII port");
        if (gmii_tx_en[monitor_port] && !gmii_was_en[monitor_port]) begin
          take_byte(monitor_port, 8'hFB, 1'b1, $realtime - 4.0);
          rx_position[monitor_port] = 7 - 1;
          if (gmii_txd[monitor_port*8+:8] != 8'h55) fail("GMII frame not started by 0x55");
        end else if (gmii_tx_en[monitor_port]) begin
          if (rx_state[monitor_port] == RX_PREAMBLE && gmii_txd[monitor_port*8+:8] == 8'h55) begin
            rx_position[monitor_port] = 7 - 1;
          end else begin
            take_byte(monitor_port, gmii_txd[monitor_port*8+:8], 1'b0, $realtime - 4.0);
          end
        end else if (gmii_was_en[monitor_port]) begin
          take_byte(monitor_port, 8'hFD, 1'b1, $realtime - 4.0);
        end
        gmii_was_en[monitor_port] = gmii_tx_en[monitor_port];
      end
    end
  end

  // ==========================================================================
  // Comparison
  // ==========================================================================

  // Frames are forwarded unmodified, so each port must show exactly the
  // frames whose destination set holds it, each once, in any order between
  // ingress ports
  task compare_port(input integer port);
    integer expected;
    integer received;
    integer index;
    integer position;
    integer found;
    reg     matched[0:NUM_FRAMES-1];
    begin
      expected = 0;
      for (index = 0; index < NUM_FRAMES; index = index + 1) begin
        matched[index] = 1'b0;
        if (frame_dest[index][port]) expected = expected + 1;
      end
      if (rx_count[port] != expected) begin
        $display("nk_gate_tb: port %0d sent %0d frames, expected %0d", port, rx_count[port],
                 expected);
        fail("wrong number of frames on a port");
      end
      for (received = 0; received < rx_count[port] && received < MAX_RX; received = received + 1) begin
        found = -1;
        for (index = 0; index < NUM_FRAMES; index = index + 1) begin
          if (found < 0 && frame_dest[index][port] && !matched[index] &&
              rx_len[port*MAX_RX+received] == frame_len[index]) begin
            found = index;
            for (position = 0; position < frame_len[index]; position = position + 1) begin
              if (rx_data[(port*MAX_RX+received)*MAX_LEN+position] !==
                  frame_data[index*MAX_LEN+position]) begin
                found = -1;
              end
            end
          end
        end
        if (found < 0) begin
          $display("nk_gate_tb: frame %0d on port %0d (%0d bytes) matches no expected frame",
                   received, port, rx_len[port*MAX_RX+received]);
          fail("unexpected frame contents");
        end else begin
          matched[found] = 1'b1;
        end
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  reg      [31:0] data;
  reg      [31:0] time_read;
  realtime        time_issued;
  realtime        time_answered;
  reg      [63:0] start_ns;
  realtime        launch_early;
  realtime        launch_late;
  integer         port;
  integer         word;
  integer         position;
  reg      [31:0] descriptor[0:7];

  task ring_setup(input integer ring, input [11:0] offset);
    reg [23:0] block;
    begin
      block = BLK_RING + 24'(ring * 32);
      axil_write(block + RING_BASE_LO, {HOST_PAGE[31:12], offset});
      axil_write(block + RING_BASE_HI, {16'd0, HOST_PAGE[47:32]});
      axil_write(block + RING_SIZE, 32'd2);
      axil_write(block + RING_CTRL, 32'd1);
    end
  endtask

  task post_descriptor(input [11:0] offset, input [11:0] buffer, input integer length);
    begin
      mem_word(offset, {HOST_PAGE[31:12], buffer});
      mem_word(offset + 4, {16'd0, HOST_PAGE[47:32]});
      mem_word(offset + 8, 32'(length));
      for (word = 3; word < 8; word = word + 1) mem_word(offset + 12'(4 * word), 32'd0);
    end
  endtask

  initial begin
    $display("nk_gate_tb: reset from unknown state");

    // Port domains leave reset first, then the core
    repeat (8) @(negedge xgmii_clk);
    rx_rst_n = '1;
    tx_rst_n = '1;
    repeat (4) @(negedge gmii_clk);
    repeat (32) @(negedge core_clk);
    core_rst_n = 1'b1;
    repeat (4) @(negedge core_clk);
    check_x = 1'b1;

    // The traffic takes long in Icarus on the whole netlist, so the X check
    // may be run alone
    if ($test$plusargs("x_only")) begin
      repeat (X_ONLY_CYCLES) @(negedge core_clk);
      $display("nk_gate_tb: control outputs checked for %0d core cycles out of reset",
               X_ONLY_CYCLES);
      if (errors == 0) $display("nk_gate_tb: PASS");
      else $display("nk_gate_tb: FAIL, %0d errors", errors);
      $finish;
    end

    // INIT_DONE comes 4,096 + 1,024 core cycles out of reset at these sizes
    poll(REG_STATUS, 32'h1, 32'h1, 200);
    poll(REG_LINK_STATUS, 32'hFF, 32'hFF, 40);
    $display("nk_gate_tb: out of reset at %0.1f ns, links up", $realtime);

    // Critical links, VLAN 1 on ports 0, 3 and 6, free-running TT dispatch
    axil_write(REG_CT_MARKER, CT_MARKER);
    axil_write(TBL_VL + TT_VL * 32, {8'd0, 1'b0, 4'd0, 3'd0, 9'(1 << TT_PORT), 4'd0, 2'd2, 1'b1});
    for (word = 1; word < 8; word = word + 1) axil_write(TBL_VL + TT_VL * 32 + 4 * word, 32'd0);
    axil_write(TBL_VL + RC_VL * 32, {8'd0, 1'b0, 4'd0, 3'd0, 9'(1 << RC_PORT), 4'd0, 2'd1, 1'b1});
    for (word = 1; word < 8; word = word + 1) axil_write(TBL_VL + RC_VL * 32 + 4 * word, 32'd0);
    axil_write(TBL_VLAN + 4, 32'h049);
    axil_write(REG_CTRL, 32'h1);

    // RC links from the host to port 4 and from port 0 to the host
    axil_write(TBL_VL + HOST_OUT_VL * 32,
               {8'd0, 1'b0, 4'd0, 3'd0, 9'(1 << HOST_OUT_PORT), 4'(HOST_PORT), 2'd1, 1'b1});
    for (word = 1; word < 8; word = word + 1) axil_write(TBL_VL + HOST_OUT_VL * 32 + 4 * word, 32'd0);
    axil_write(TBL_VL + HOST_IN_VL * 32,
               {8'd0, 1'b0, 4'd0, 3'd0, 9'(1 << HOST_PORT), 4'd0, 2'd1, 1'b1});
    for (word = 1; word < 8; word = word + 1) axil_write(TBL_VL + HOST_IN_VL * 32 + 4 * word, 32'd0);

    // Host rings of the RC class, one descriptor each
    build_frame(4, {CT_MARKER, 4'h0, HOST_IN_VL}, 48'h02_00_00_00_00_03, 16'h88B6, 76, 9'h100);
    build_frame(5, {CT_MARKER, 4'h0, HOST_OUT_VL}, 48'h02_00_00_00_00_08, 16'h88B6, 88, 9'h010);
    for (position = 0; position < HOST_MEM_BYTES; position = position + 1) begin
      host_mem[position] = MEM_FILL;
    end
    for (position = 0; position < frame_len[5] - 4; position = position + 1) begin
      host_mem[TX_BUFFER_OFFSET+position] = frame_data[5*MAX_LEN+position];
    end
    post_descriptor(TX_RING_OFFSET, TX_BUFFER_OFFSET, frame_len[5] - 4);
    post_descriptor(RX_RING_OFFSET, RX_BUFFER_OFFSET, RX_BUFFER_SIZE);
    axil_write(REG_HOST_CTRL, 32'h1);
    ring_setup(RING_TX_RC, TX_RING_OFFSET);
    ring_setup(RING_RX_RC, RX_RING_OFFSET);
    axil_write(BLK_RING + RING_RX_RC * 32 + RING_PROD, 32'd1);

    // One TT window on port 1, starting in a whole microsecond
    axil_write(TBL_SCHED + (TT_PORT * 2 * 4096) * 16, WINDOW_OFFSET);
    axil_write(TBL_SCHED + (TT_PORT * 2 * 4096) * 16 + 4, WINDOW_LENGTH);
    axil_write(TBL_SCHED + (TT_PORT * 2 * 4096) * 16 + 8, {20'd0, TT_VL});
    axil_write(TBL_SCHED + (TT_PORT * 2 * 4096) * 16 + 12, 32'd0);
    axil_write(BLK_SCHED + TT_PORT * 128 + SREG_ENTRIES0, 32'd1);
    axil_read(REG_TIME_NS_LO, time_read);
    time_issued   = read_issued;
    time_answered = read_answered;
    start_ns      = ((time_read + 4000) / 1000 + 1) * 1000;
    axil_write(BLK_SCHED + TT_PORT * 128 + SREG_START_LO, start_ns[31:0]);
    axil_write(BLK_SCHED + TT_PORT * 128 + SREG_START_HI, 32'd0);
    axil_write(BLK_SCHED + TT_PORT * 128 + SREG_CTRL, 32'd1);
    poll(BLK_SCHED + TT_PORT * 128 + SREG_STATUS, 32'hC, 32'hC, 20);

    // The first word of the TT frame leaves at the window start plus T_FIX.
    // Local time at an instant is known to within the time the read took.
    launch_early = start_ns + WINDOW_OFFSET - time_read + time_issued + T_FIX - T_ERR;
    launch_late  = start_ns + WINDOW_OFFSET - time_read + time_answered + T_FIX + T_ERR;

    // One frame of each class. The BE frames flood VLAN 1.
    build_frame(0, {CT_MARKER, 4'h0, TT_VL}, 48'h02_00_00_00_00_01, 16'h88B6, 96, 9'h002);
    build_frame(1, {CT_MARKER, 4'h0, RC_VL}, 48'h02_00_00_00_00_01, 16'h88B6, 80, 9'h004);
    build_frame(2, 48'hFF_FF_FF_FF_FF_FF, 48'h02_00_00_00_00_02, 16'h88B6, 64, 9'h048);
    build_frame(3, 48'h02_00_00_00_99_01, 48'h02_00_00_00_06_01, 16'h88B6, 72, 9'h009);
    axil_write(BLK_RING + RING_TX_RC * 32 + RING_PROD, 32'd1);
    fork
      begin
        send_xgmii(0, 0);
        send_xgmii(0, 1);
        send_xgmii(0, 2);
        send_xgmii(0, 4);
      end
      send_gmii(6, 3);
    join

    // Wait for the TT window and every copy, then for anything extra
    while (cycles < WATCHDOG_CYCLES - 2000 &&
           (rx_count[0] < 1 || rx_count[1] < 1 || rx_count[2] < 1 || rx_count[3] < 2 ||
            rx_count[4] < 1 || rx_count[6] < 1 || host_mem[RX_RING_OFFSET+12][0] !== 1'b1)) begin
      @(negedge core_clk);
    end
    repeat (1200) @(negedge core_clk);

    for (port = 0; port < NUM_NET_PORTS; port = port + 1) compare_port(port);
    if (rx_count[TT_PORT] > 0) begin
      $display("nk_gate_tb: TT first word at %0.1f ns, allowed %0.1f to %0.1f ns",
               rx_start[TT_PORT*MAX_RX], launch_early, launch_late);
      if (rx_start[TT_PORT*MAX_RX] < launch_early || rx_start[TT_PORT*MAX_RX] > launch_late) begin
        fail("TT frame left outside its launch instant");
      end
    end

    // Host rings
    poll(BLK_RING + RING_TX_RC * 32 + RING_CONS, 32'hFFF, 32'd1, 20);
    poll(BLK_RING + RING_RX_RC * 32 + RING_CONS, 32'hFFF, 32'd1, 20);
    for (word = 0; word < 8; word = word + 1) begin
      descriptor[word] = mem_read(RX_RING_OFFSET + 12'(4 * word));
    end
    if (descriptor[2][13:0] !== 14'(frame_len[4] - 4)) begin
      $display("nk_gate_tb: host descriptor length %0d, expected %0d", descriptor[2][13:0],
               frame_len[4] - 4);
      fail("wrong frame length in the host descriptor");
    end
    if (descriptor[3][0] !== 1'b1) fail("host descriptor not marked done");
    if (descriptor[3][11:8] !== 4'd0) fail("wrong ingress port in the host descriptor");
    if (descriptor[3][27:16] !== HOST_IN_VL) fail("wrong VL in the host descriptor");
    for (position = 0; position < frame_len[4] - 4; position = position + 1) begin
      if (host_mem[RX_BUFFER_OFFSET+position] !== frame_data[4*MAX_LEN+position]) begin
        $display("nk_gate_tb: host buffer byte %0d reads %02h, expected %02h", position,
                 host_mem[RX_BUFFER_OFFSET+position], frame_data[4*MAX_LEN+position]);
        fail("host buffer differs from the frame");
      end
    end
    if (host_mem[RX_BUFFER_OFFSET-1] !== MEM_FILL ||
        host_mem[RX_BUFFER_OFFSET+frame_len[4]-4] !== MEM_FILL) begin
      fail("host buffer written outside the frame");
    end

    // Counters of the specification
    expect_reg(BLK_PORT + 0 * 256 + 8'h80 + 4 * CNT_RX_FRAMES, 32'd4);
    expect_reg(BLK_PORT + 6 * 256 + 8'h80 + 4 * CNT_RX_FRAMES, 32'd1);
    expect_reg(BLK_PORT + 1 * 256 + 8'h80 + 4 * CNT_TX_FRAMES, 32'd1);
    expect_reg(BLK_PORT + 2 * 256 + 8'h80 + 4 * CNT_TX_FRAMES, 32'd1);
    expect_reg(BLK_PORT + 3 * 256 + 8'h80 + 4 * CNT_TX_FRAMES, 32'd2);
    expect_reg(BLK_PORT + 4 * 256 + 8'h80 + 4 * CNT_TX_FRAMES, 32'd1);
    expect_reg(BLK_PORT + 8 * 256 + 8'h80 + 4 * CNT_RX_FRAMES, 32'd1);
    expect_reg(BLK_PORT + 8 * 256 + 8'h80 + 4 * CNT_TX_FRAMES, 32'd1);

    $display("nk_gate_tb: %0d core cycles, %0.1f ns", cycles, $realtime);
    if (errors == 0) $display("nk_gate_tb: PASS");
    else $display("nk_gate_tb: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
