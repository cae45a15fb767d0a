// ============================================================================
// nk_tb_axi_loop.sv : host memory model against a behavioral master
// ============================================================================

`timescale 1ns / 1fs

module nk_tb_axi_loop
  import nk_pkg::*;
  import nk_model_pkg::*;
();

  localparam int          BEAT_BYTES   = AXI_DATA_W / 8;
  localparam int          NUM_BURSTS   = 400;
  localparam logic [47:0] AREA_BASE    = 48'hA000_0000_0000;
  localparam int          AREA_BYTES   = 64 * 1024;
  localparam logic [47:0] ERROR_BASE   = AREA_BASE + 48'h8000;

  logic                    clk;
  logic                    rst_n;
  logic [AXI_ID_W-1:0]     awid;
  logic [AXI_ADDR_W-1:0]   awaddr;
  logic [7:0]              awlen;
  logic [2:0]              awsize;
  logic [1:0]              awburst;
  logic                    awvalid;
  logic                    awready;
  logic [AXI_DATA_W-1:0]   wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    wlast;
  logic                    wvalid;
  logic                    wready;
  logic [AXI_ID_W-1:0]     bid;
  logic [1:0]              bresp;
  logic                    bvalid;
  logic                    bready;
  logic [AXI_ID_W-1:0]     arid;
  logic [AXI_ADDR_W-1:0]   araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic                    arvalid;
  logic                    arready;
  logic [AXI_ID_W-1:0]     rid;
  logic [AXI_DATA_W-1:0]   rdata;
  logic [1:0]              rresp;
  logic                    rlast;
  logic                    rvalid;
  logic                    rready;

  nk_tb_clock #(
    .PERIOD_NS (1000.0 / 600.0)
  ) u_clock (
    .o_clk (clk)
  );

  nk_tb_axi_mem u_mem (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_awid    (awid),
    .i_awaddr  (awaddr),
    .i_awlen   (awlen),
    .i_awsize  (awsize),
    .i_awburst (awburst),
    .i_awvalid (awvalid),
    .o_awready (awready),
    .i_wdata   (wdata),
    .i_wstrb   (wstrb),
    .i_wlast   (wlast),
    .i_wvalid  (wvalid),
    .o_wready  (wready),
    .o_bid     (bid),
    .o_bresp   (bresp),
    .o_bvalid  (bvalid),
    .i_bready  (bready),
    .i_arid    (arid),
    .i_araddr  (araddr),
    .i_arlen   (arlen),
    .i_arsize  (arsize),
    .i_arburst (arburst),
    .i_arvalid (arvalid),
    .o_arready (arready),
    .o_rid     (rid),
    .o_rdata   (rdata),
    .o_rresp   (rresp),
    .o_rlast   (rlast),
    .o_rvalid  (rvalid),
    .i_rready  (rready)
  );

  // ==========================================================================
  // Bursts and the expected memory
  // ==========================================================================

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    logic [1:0]            resp;
    int unsigned           seq;
  } burst_t;

  byte unsigned shadow[logic [47:0]];
  burst_t       writes_open[16][$];
  burst_t       reads_open[16][$];
  int           read_beat[16];
  int unsigned  overtakes;
  int unsigned  b_seen;
  int unsigned  r_bursts_seen;
  int unsigned  issued;

  function automatic burst_t random_burst();
    burst_t      burst;
    logic [47:0] aligned;
    int          room;
    burst.id    = AXI_ID_W'($urandom_range(0, 15));
    burst.seq   = issued++;
    aligned     = AREA_BASE + 48'($urandom_range(0, AREA_BYTES / BEAT_BYTES - 1) * BEAT_BYTES);
    if ($urandom_range(0, 19) == 0) aligned = ERROR_BASE - 48'(BEAT_BYTES * $urandom_range(0, 3));
    room        = (4096 - int'(aligned[11:0])) / BEAT_BYTES;
    burst.beats = $urandom_range(1, room < 16 ? room : 16);
    burst.addr  = aligned + 48'($urandom_range(0, 3) == 0 ? $urandom_range(0, 15) : 0);
    burst.resp  = (aligned <= ERROR_BASE + 15 &&
                   aligned + 48'(burst.beats * BEAT_BYTES) > ERROR_BASE) ? 2'b10 : 2'b00;
    return burst;
  endfunction

  // A response overtakes when another ID has a burst open that was issued
  // before the one answered
  function automatic bit overtook(bit is_read, int id, int unsigned seq);
    for (int other = 0; other < 16; other++) begin
      if (other == id) continue;
      if (is_read && reads_open[other].size() != 0 && reads_open[other][0].seq < seq) return 1;
      if (!is_read && writes_open[other].size() != 0 && writes_open[other][0].seq < seq) return 1;
    end
    return 0;
  endfunction

  // ==========================================================================
  // Master
  // ==========================================================================

  task automatic send_write(burst_t burst);
    awvalid <= 1'b1;
    awid    <= burst.id;
    awaddr  <= burst.addr;
    awlen   <= 8'(burst.beats - 1);
    awsize  <= 3'd4;
    awburst <= 2'b01;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    writes_open[burst.id].push_back(burst);
    for (int beat = 0; beat < burst.beats; beat++) begin
      logic [AXI_DATA_W-1:0]   data = {$urandom, $urandom, $urandom, $urandom};
      logic [AXI_DATA_W/8-1:0] strb = 16'($urandom);
      logic [47:0]             base = (burst.addr & ~48'(BEAT_BYTES - 1)) + 48'(beat * BEAT_BYTES);
      if (beat == 0) strb &= 16'hFFFF << burst.addr[3:0];
      wvalid <= 1'b1;
      wdata  <= data;
      wstrb  <= strb;
      wlast  <= beat == burst.beats - 1;
      do @(posedge clk); while (!wready);
      if (burst.resp == 2'b00) begin
        for (int b = 0; b < BEAT_BYTES; b++) if (strb[b]) shadow[base+48'(b)] = data[8*b+:8];
      end
    end
    wvalid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (bvalid && bready) begin
      burst_t burst;
      b_seen++;
      if (writes_open[bid].size() == 0) begin
        check(0, $sformatf("write response for ID %0d with no burst open", bid));
      end else begin
        burst = writes_open[bid].pop_front();
        if (overtook(1'b0, int'(bid), burst.seq)) overtakes++;
        check(bresp == burst.resp, $sformatf("write at %012h answered %0d, expected %0d",
                                             burst.addr, bresp, burst.resp));
      end
    end
    if (rvalid && rready) begin
      if (reads_open[rid].size() == 0) begin
        check(0, $sformatf("read data for ID %0d with no burst open", rid));
      end else begin
        automatic burst_t      burst = reads_open[rid][0];
        automatic int          beat = read_beat[rid];
        automatic logic [47:0] base = (burst.addr & ~48'(BEAT_BYTES - 1)) + 48'(beat * BEAT_BYTES);
        automatic bit          same = 1;
        if (beat == 0 && overtook(1'b1, int'(rid), burst.seq)) overtakes++;
        for (int b = 0; b < BEAT_BYTES; b++) begin
          automatic byte unsigned expected = shadow.exists(base + 48'(b)) ? shadow[base+48'(b)] : 8'h00;
          if (burst.resp == 2'b00 && rdata[8*b+:8] != expected) same = 0;
        end
        check(same, $sformatf("read data at %012h", base));
        check(rresp == burst.resp && rlast == (beat == burst.beats - 1),
              $sformatf("read at %012h beat %0d: resp %0d last %0d", burst.addr, beat, rresp,
                        rlast));
        read_beat[rid] = beat + 1;
        if (beat + 1 == burst.beats) begin
          void'(reads_open[rid].pop_front());
          read_beat[rid] = 0;
          r_bursts_seen++;
        end
      end
    end
    bready <= $urandom_range(0, 3) != 0;
    rready <= $urandom_range(0, 3) != 0;
  end

  initial begin
    burst_t reads[$];
    int     writes_with_error = 0;

    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    rst_n   = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    u_mem.read_latency  = 40;
    u_mem.write_latency = 30;
    u_mem.add_error(ERROR_BASE, ERROR_BASE + 15, 2'b10, 1'b1, 1'b1);

    // Writes, then reads of the same area with many bursts open at once
    for (int i = 0; i < NUM_BURSTS; i++) begin
      automatic burst_t burst = random_burst();
      if (burst.resp != 2'b00) writes_with_error++;
      send_write(burst);
    end
    while (b_seen < NUM_BURSTS) @(posedge clk);

    // The second half of the reads has beats of different IDs interleaved
    for (int i = 0; i < NUM_BURSTS; i++) begin
      automatic burst_t burst = random_burst();
      if (i == NUM_BURSTS / 2) u_mem.interleave = 1;
      arvalid <= 1'b1;
      arid    <= burst.id;
      araddr  <= burst.addr;
      arlen   <= 8'(burst.beats - 1);
      arsize  <= 3'd4;
      arburst <= 2'b01;
      reads_open[burst.id].push_back(burst);
      do @(posedge clk); while (!arready);
    end
    arvalid <= 1'b0;
    repeat (20000) begin
      @(posedge clk);
      if (r_bursts_seen == NUM_BURSTS) break;
    end
    check(r_bursts_seen == NUM_BURSTS, $sformatf("%0d of %0d read bursts answered",
                                                 r_bursts_seen, NUM_BURSTS));
    check(overtakes > 10, $sformatf("%0d responses overtook an older ID", overtakes));
    check(writes_with_error > 0 && u_mem.error_responses > writes_with_error,
          $sformatf("%0d error responses", u_mem.error_responses));
    check(u_mem.protocol_errors == 0, "no protocol error from a correct master");
    $display("%0d write bursts with an error response, %0d overtakes, %0d reads, %0d bytes read",
             writes_with_error, overtakes, u_mem.read_requests, u_mem.read_bytes);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end

endmodule
