// ============================================================================
// tb_nk_host.sv : host port unit testbench for AXI error timing
// ============================================================================

module tb_nk_host;

  import nk_pkg::*;
  import nk_host_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  // ==========================================================================
  // Bench constants
  // ==========================================================================

  // BE rings of each direction, their index among the six and their bit of
  // HOST_STATUS
  localparam int TX_BE = 2;
  localparam int RX_BE = RX_RING0 + 2;
  localparam int RX_BE_CLASS = RX_BE - RX_RING0;
  localparam int TX_STOPPED_BIT = 2;
  localparam int RX_STOPPED_BIT = 4 + 2;

  localparam int RING_SIZE = 16;
  localparam logic [AXI_ADDR_W-1:0] DESC_BASE[NUM_RINGS] = '{
      48'h0001_0000,
      48'h0001_1000,
      48'h0001_2000,
      48'h0002_0000,
      48'h0002_1000,
      48'h0002_2000
  };
  localparam logic [AXI_ADDR_W-1:0] BUF_BASE = 48'h0010_0000;
  localparam int BUF_STRIDE = 'h800;
  localparam int RX_BUF_LEN = 2048;

  // A 64-byte frame on the wire, stored without its FCS
  localparam int FRAME_LEN = 60;

  localparam int R_LATENCY = 6;
  localparam int B_LATENCY = 6;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================

  logic                               clk = 1'b0;
  logic                               rst_n;
  nk_time_t                           now;
  logic                               req_valid;
  nk_csr_req_t                        req;
  logic                               req_ready;
  logic                               rsp_valid;
  nk_csr_rsp_t                        rsp;
  logic                               rx_valid;
  nk_word_t                           rx_word;
  nk_rx_meta_t                        rx_meta;
  logic                               tx_valid;
  nk_word_t                           tx_word;
  nk_host_meta_t                      tx_meta;
  logic                               tx_ready;
  logic          [NUM_HOST_RINGS-1:0] ring_ok;
  logic                               link_up;
  nk_cnt_ev_t                         cnt_ev;
  nk_len_ev_t                         rx_len_ev;
  nk_len_ev_t                         tx_len_ev;
  logic                               irq;
  logic                               fault_valid;
  nk_fault_t                          fault;

  logic          [      AXI_ID_W-1:0] awid;
  logic          [    AXI_ADDR_W-1:0] awaddr;
  logic          [               7:0] awlen;
  logic          [               2:0] awsize;
  logic          [               1:0] awburst;
  logic                               awvalid;
  logic                               awready;
  logic          [    AXI_DATA_W-1:0] wdata;
  logic          [  AXI_DATA_W/8-1:0] wstrb;
  logic                               wlast;
  logic                               wvalid;
  logic                               wready;
  logic          [               1:0] bresp;
  logic                               bvalid;
  logic                               bready;
  logic          [      AXI_ID_W-1:0] arid;
  logic          [    AXI_ADDR_W-1:0] araddr;
  logic          [               7:0] arlen;
  logic          [               2:0] arsize;
  logic          [               1:0] arburst;
  logic                               arvalid;
  logic                               arready;
  logic          [      AXI_ID_W-1:0] rid;
  logic          [    AXI_DATA_W-1:0] rdata;
  logic          [               1:0] rresp;
  logic                               rlast;
  logic                               rvalid;
  logic                               rready;

  always #1 clk = !clk;

  nk_hostport dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_now        (now),
      .i_now_mono   (now),
      .i_req_valid  (req_valid),
      .i_req        (req),
      .o_req_ready  (req_ready),
      .o_rsp_valid  (rsp_valid),
      .o_rsp        (rsp),
      .o_rx_valid   (rx_valid),
      .o_rx_word    (rx_word),
      .o_rx_meta    (rx_meta),
      .i_rx_ready   (1'b1),
      .i_tx_valid   (tx_valid),
      .i_tx_word    (tx_word),
      .i_tx_meta    (tx_meta),
      .o_tx_ready   (tx_ready),
      .o_ring_ok    (ring_ok),
      .o_link_up    (link_up),
      .o_cnt_ev     (cnt_ev),
      .o_rx_len_ev  (rx_len_ev),
      .o_tx_len_ev  (tx_len_ev),
      .o_irq        (irq),
      .o_fault_valid(fault_valid),
      .o_fault      (fault),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .i_axi_bid    ('0),
      .i_axi_bresp  (bresp),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready)
  );

  // ==========================================================================
  // Check counting
  // ==========================================================================

  int     passed = 0;
  int     failed = 0;
  longint cyc = 0;
  string  test_name;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL %s @%0d: %s", test_name, cyc, what);
    end
  endfunction

  // ==========================================================================
  // Host memory and AXI slave
  // ==========================================================================

  byte unsigned memory[logic [AXI_ADDR_W-1:0]];

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    longint                due;
  } read_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    int                    beat;
  } write_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    bit                    writeback;
    longint                due;
    logic [1:0]            resp;
    longint                answered;
  } answer_t;

  read_t                    reads               [$];
  write_t                   writes              [$];
  answer_t                  answers             [$];
  answer_t                  answered            [$];
  logic    [AXI_ADDR_W-1:0] data_reads          [$];

  // Read data beats of frame data (as opposed to descriptors) wait while
  // hold_data_reads is set, and every AR waits while hold_ar is set. Write
  // responses wait while hold_b is set, except for release_b of them, which
  // leave one per cycle.
  bit                       hold_data_reads = 0;
  bit                       hold_ar = 0;
  logic    [AXI_ADDR_W-1:0] hold_ar_after = '1;
  bit                       hold_b = 0;
  int                       release_b = 0;
  bit                       manual_r = 0;

  function automatic logic [31:0] peek32(logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++)
    value[8*i+:8] = memory.exists(addr + AXI_ADDR_W'(i)) ? memory[addr+AXI_ADDR_W'(i)] : 8'h00;
    return value;
  endfunction

  function automatic void poke32(logic [AXI_ADDR_W-1:0] addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) memory[addr+AXI_ADDR_W'(i)] = value[8*i+:8];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] data;
    for (int b = 0; b < AXI_DATA_W / 8; b++)
    data[8*b+:8] = memory.exists(addr + AXI_ADDR_W'(b)) ? memory[addr+AXI_ADDR_W'(b)] : 8'h00;
    return data;
  endfunction

  function automatic bit is_writeback(logic [AXI_ADDR_W-1:0] addr);
    return addr >= DESC_BASE[RX_RING0] && addr < DESC_BASE[RX_BE] + 32 * RING_SIZE;
  endfunction

  function automatic int pending_answers(bit writeback);
    int count;
    count = 0;
    foreach (answers[i]) if (answers[i].writeback == writeback) count++;
    return count;
  endfunction

  // Slave outputs change after the negedge, inputs are sampled at the posedge
  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      answers.delete();
    end else begin
      if (arvalid && arready) begin
        read_t burst;
        burst = '{id: arid, addr: araddr, beats: int'(arlen) + 1, due: cyc + R_LATENCY};
        reads.push_back(burst);
        if (arid[ID_DATA_BIT]) data_reads.push_back(araddr);
        if (araddr == hold_ar_after) hold_ar = 1;
      end
      if (awvalid && awready) begin
        write_t burst;
        burst = '{addr: awaddr, beats: int'(awlen) + 1, beat: 0};
        writes.push_back(burst);
      end
      if (wvalid && wready) begin
        check(writes.size() != 0, "write beat ahead of its address");
        if (writes.size() != 0) begin
          for (int b = 0; b < AXI_DATA_W / 8; b++)
          if (wstrb[b]) memory[writes[0].addr+AXI_ADDR_W'(16*writes[0].beat+b)] = wdata[8*b+:8];
          writes[0].beat++;
          check(wlast == (writes[0].beat == writes[0].beats), "WLAST out of place");
          if (writes[0].beat == writes[0].beats) begin
            answer_t answer;
            answer = '{
                addr: writes[0].addr,
                writeback: is_writeback(writes[0].addr),
                due: cyc + B_LATENCY,
                resp: RESP_OKAY,
                answered: 0
            };
            answers.push_back(answer);
            void'(writes.pop_front());
          end
        end
      end
      if (rvalid && rready && !manual_r) begin
        reads[0].addr += 16;
        reads[0].beats--;
        if (reads[0].beats == 0) void'(reads.pop_front());
      end
      if (bvalid) begin
        answer_t answer;
        answer = answers.pop_front();
        answer.answered = cyc;
        answered.push_back(answer);
      end
    end
  end

  always @(negedge clk) begin
    awready = 1'b1;
    wready  = 1'b1;
    arready = !hold_ar;
    bvalid  = 1'b0;
    if (rst_n && answers.size() != 0 && answers[0].due <= cyc) begin
      if (!hold_b) begin
        bvalid = 1'b1;
      end else if (release_b > 0) begin
        bvalid = 1'b1;
        release_b--;
      end
    end
    bresp = bvalid ? answers[0].resp : RESP_OKAY;
    if (!manual_r) begin
      rvalid = 1'b0;
      if (rst_n && reads.size() != 0 && reads[0].due <= cyc
          && !(hold_data_reads && reads[0].id[ID_DATA_BIT])) begin
        rvalid = 1'b1;
        rid    = reads[0].id;
        rdata  = beat_data(reads[0].addr);
        rresp  = RESP_OKAY;
        rlast  = reads[0].beats == 1;
      end
    end
  end

  // ==========================================================================
  // Events of the unit
  // ==========================================================================

  int tx_frames;
  int drops;
  int code_errors;
  int rx_frames;
  int axi_faults;
  int ingress_frames;
  int ingress_errors;

  always @(posedge clk) begin
    cyc++;
    if (rst_n) begin
      tx_frames += int'(cnt_ev[CNT_TX_FRAMES]);
      drops += int'(cnt_ev[CNT_DROP_HOST_RING]);
      code_errors += int'(cnt_ev[CNT_RX_CODE_ERR]);
      rx_frames += int'(cnt_ev[CNT_RX_FRAMES]);
      if (fault_valid && fault.code == FAULT_AXI_ERROR) axi_faults++;
      if (rx_valid && rx_word.sof) ingress_frames++;
      if (rx_valid && rx_word.eof && rx_word.err) ingress_errors++;
    end
  end

  function automatic void clear_events();
    tx_frames      = 0;
    drops          = 0;
    code_errors    = 0;
    rx_frames      = 0;
    axi_faults     = 0;
    ingress_frames = 0;
    ingress_errors = 0;
  endfunction

  // ==========================================================================
  // Register driver
  // ==========================================================================

  task automatic reg_access(input bit write, input int offset, input bit [31:0] value,
                            output bit [31:0] data, output bit err);
    int waited;
    @(negedge clk);
    req_valid = 1'b1;
    req       = '{write: write, addr: BLK_HOST + CSR_ADDR_W'(offset), wdata: value};
    waited    = 0;
    while (!req_ready && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    req_valid = 1'b0;
    waited    = 0;
    while (!rsp_valid && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(rsp_valid, $sformatf("response to the access of %02h", offset));
    data = rsp.rdata;
    err  = rsp.err || !rsp_valid;
  endtask

  task automatic reg_write(int offset, bit [31:0] value);
    bit [31:0] data;
    bit        err;
    reg_access(1'b1, offset, value, data, err);
    check(!err, $sformatf("write of %08h to %02h refused", value, offset));
  endtask

  task automatic reg_read(int offset, output bit [31:0] data);
    bit err;
    reg_access(1'b0, offset, 0, data, err);
    check(!err, $sformatf("read of %02h refused", offset));
  endtask

  function automatic int ring_reg(int ring, int offset);
    return int'(HREG_RING0) + RING_STRIDE * ring + offset;
  endfunction

  // ==========================================================================
  // Rings and frames
  // ==========================================================================

  function automatic logic [AXI_ADDR_W-1:0] buffer(int ring, int index);
    return BUF_BASE + AXI_ADDR_W'(ring * RING_SIZE * BUF_STRIDE + index * BUF_STRIDE);
  endfunction

  // Descriptor words: buffer address, then the buffer size or frame length
  function automatic void post_descriptor(int ring, int index, int length);
    logic [AXI_ADDR_W-1:0] slot;
    slot = DESC_BASE[ring] + AXI_ADDR_W'(32 * index);
    poke32(slot, buffer(ring, index) & 32'hFFFF_FFFF);
    poke32(slot + 4, 32'(buffer(ring, index) >> 32));
    poke32(slot + 8, length);
    poke32(slot + 12, 0);
    for (int i = 0; i < length; i++)
    memory[buffer(ring, index)+AXI_ADDR_W'(i)] = 8'($urandom_range(0, 255));
  endfunction

  task automatic ring_setup(int ring, int length);
    for (int i = 0; i < RING_SIZE; i++) post_descriptor(ring, i, length);
    reg_write(ring_reg(ring, RREG_BASE_LO), DESC_BASE[ring] & 32'hFFFF_FFFF);
    reg_write(ring_reg(ring, RREG_BASE_HI), 32'(DESC_BASE[ring] >> 32));
    reg_write(ring_reg(ring, RREG_SIZE), RING_SIZE);
    reg_write(ring_reg(ring, RREG_CTRL), 1);
  endtask

  // A frame of port 8's egress for the BE receive ring
  task automatic send_frame();
    int words;
    words = (FRAME_LEN + WORD_BYTES - 1) / WORD_BYTES;
    for (int w = 0; w < words; w++) begin
      @(negedge clk);
      tx_valid = 1'b1;
      for (int b = 0; b < WORD_BYTES; b++) tx_word.data[8*b+:8] = 8'($urandom_range(0, 255));
      tx_word.sof      = (w == 0);
      tx_word.eof      = (w == words - 1);
      tx_word.nbytes   = WORD_NB_W'((w == words - 1) ? FRAME_LEN - w * WORD_BYTES : WORD_BYTES);
      tx_word.err      = 1'b0;
      tx_word.err_code = RXERR_CODE;
      tx_meta          = '{cls: CLASS_BE, in_port: PORT_W'(1), vl: '0, ts: TS_W'(cyc)};
      do @(posedge clk); while (!tx_ready);
    end
    @(negedge clk);
    tx_valid = 1'b0;
  endtask

  task automatic wait_until_cons(int ring, int expected, int limit);
    bit [31:0] data;
    int        waited;
    waited = 0;
    do begin
      reg_read(ring_reg(ring, RREG_CONS), data);
      waited++;
    end while (data != 32'(expected) && waited < limit);
  endtask

  task automatic bench_reset();
    rst_n           = 1'b0;
    req_valid       = 1'b0;
    tx_valid        = 1'b0;
    manual_r        = 1'b0;
    hold_ar         = 0;
    hold_ar_after   = '1;
    hold_data_reads = 0;
    hold_b          = 0;
    release_b       = 0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    answered.delete();
    data_reads.delete();
    clear_events();
    reg_write(HREG_CTRL, 1);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Receive ring: the write-back of descriptor c fails and the write-backs of
  // the next frames are answered OKAY in the following cycles, one per cycle.
  // CONS stays at c, nothing counts as sent, and every frame of the attempt
  // counts CNT_DROP_HOST_RING.
  task automatic rx_writeback_error(int frames, int warm_up);
    bit     [31:0] data;
    int            waited;
    longint        first_answer;

    bench_reset();
    ring_setup(RX_BE, RX_BUF_LEN);
    reg_write(ring_reg(RX_BE, RREG_PROD), RING_SIZE - 1);
    repeat (50) @(negedge clk);

    // CONS moves to c on frames answered normally
    repeat (warm_up) send_frame();
    wait_until_cons(RX_BE, warm_up, 200);
    reg_read(ring_reg(RX_BE, RREG_CONS), data);
    check(data == 32'(warm_up), $sformatf("CONS %0d after %0d frames", data, warm_up));
    check(tx_frames == warm_up, $sformatf("%0d frames counted sent of %0d", tx_frames, warm_up));
    clear_events();
    answered.delete();

    // Data writes are answered back to back once all are out, then the
    // write-backs, the first with SLVERR
    hold_b = 1;
    for (int f = 0; f < frames; f++) send_frame();
    waited = 0;
    while (pending_answers(
        0
    ) < frames && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(pending_answers(0) == frames && pending_answers(1) == 0, $sformatf(
          "%0d data writes and %0d write-backs waiting, expected %0d and 0",
          pending_answers(
              0
          ),
          pending_answers(
              1
          ),
          frames
          ));
    repeat (B_LATENCY + 1) @(negedge clk);
    release_b = frames;
    waited = 0;
    while (pending_answers(
        1
    ) < frames && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(answers.size() == frames && pending_answers(1) == frames, $sformatf(
          "%0d write-backs waiting, expected %0d", pending_answers(1), frames));
    for (int f = 0; f < answers.size(); f++) begin
      check(answers[f].addr == DESC_BASE[RX_BE] + AXI_ADDR_W'(32 * (warm_up + f)), $sformatf(
            "write-back %0d at %012h", f, answers[f].addr));
    end
    repeat (B_LATENCY + 1) @(negedge clk);
    answers[0].resp = RESP_SLVERR;
    release_b = frames;
    repeat (200) @(negedge clk);

    // Answers one per cycle, as the case needs
    check(answered.size() == 2 * frames, $sformatf(
          "%0d answers, expected %0d", answered.size(), 2 * frames));
    first_answer = answered[frames].answered;
    for (int f = 0; f < frames && frames + f < answered.size(); f++) begin
      check(answered[frames+f].answered == first_answer + f, $sformatf(
            "write-back answer %0d %0d cycles after the failed one",
            f,
            answered[frames+f].answered - first_answer
            ));
    end

    reg_read(ring_reg(RX_BE, RREG_CONS), data);
    check(data == 32'(warm_up), $sformatf(
          "CONS %0d after the failed write-back of descriptor %0d", data, warm_up));
    reg_read(HREG_STATUS, data);
    check(data[RX_STOPPED_BIT] && data[TX_STOPPED_BIT] == 1'b0, $sformatf(
          "HOST_STATUS %08h, expected the BE receive ring stopped", data));
    check(tx_frames == 0, $sformatf("%0d frames counted sent after the failed write-back", tx_frames
          ));
    check(drops == frames, $sformatf("CNT_DROP_HOST_RING %0d, expected %0d", drops, frames));
    check(axi_faults == 1, $sformatf("%0d FAULT_AXI_ERROR records, expected 1", axi_faults));
  endtask

  // Transmit ring: the read of frame P fails at its last beat in the cycle
  // in which the read address channel frees the frames behind it, so the
  // ring's next descriptor B could start in the cycle after. P and the
  // frames already started end with an error, and B is not read.
  task automatic tx_read_error(int warm_up);
    bit    [31:0] data;
    int           waited;
    read_t        failed_read;

    bench_reset();
    ring_setup(TX_BE, FRAME_LEN);
    reg_write(ring_reg(TX_BE, RREG_PROD), warm_up);
    wait_until_cons(TX_BE, warm_up, 200);
    check(rx_frames == warm_up, $sformatf("%0d frames presented of %0d", rx_frames, warm_up));
    clear_events();
    data_reads.delete();

    // P is read and its data held; the address channel stops after it, with
    // Q waiting there, R in the transmit engine's request register and A
    // started behind them. B is the ring head.
    hold_data_reads = 1;
    hold_ar_after   = buffer(TX_BE, warm_up);
    reg_write(ring_reg(TX_BE, RREG_PROD), warm_up + 5);
    waited = 0;
    while (!(hold_ar && arvalid) && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    repeat (40) @(negedge clk);
    check(hold_ar && arvalid && araddr == buffer(TX_BE, warm_up + 1), $sformatf(
          "read of Q not waiting at the address channel (%012h)", araddr));
    check(data_reads.size() == 1 && reads.size() == 1 && reads[0].addr == buffer(TX_BE, warm_up),
          "read of P not the one outstanding");

    // P's beats back to back, the last with SLVERR, and the address channel
    // open in the cycle of that beat
    failed_read = reads.pop_front();
    manual_r = 1;
    for (int b = 0; b < failed_read.beats; b++) begin
      @(negedge clk);
      rvalid = 1'b1;
      rid    = failed_read.id;
      rdata  = beat_data(failed_read.addr + AXI_ADDR_W'(16 * b));
      rlast  = (b == failed_read.beats - 1);
      rresp  = rlast ? RESP_SLVERR : RESP_OKAY;
      if (rlast) begin
        hold_ar = 0;
        arready = 1'b1;
      end
    end
    @(negedge clk);
    rvalid = 1'b0;
    manual_r = 0;
    hold_data_reads = 0;
    repeat (400) @(negedge clk);

    check(data_reads.size() == 4, $sformatf(
          "%0d frame reads after the failed one, expected 3 (Q, R, A)", data_reads.size() - 1));
    foreach (data_reads[i])
      check(data_reads[i] != buffer(TX_BE, warm_up + 4), "frame B read after its ring stopped");
    reg_read(ring_reg(TX_BE, RREG_CONS), data);
    check(data == 32'(warm_up), $sformatf("CONS %0d after the failed read of %0d", data, warm_up));
    reg_read(HREG_STATUS, data);
    check(data[TX_STOPPED_BIT] && data[RX_STOPPED_BIT] == 1'b0, $sformatf(
          "HOST_STATUS %08h, expected the BE transmit ring stopped", data));
    check(ingress_frames == 4 && ingress_errors == 4, $sformatf(
          "%0d frames entered the ingress and %0d ended with an error, expected 4 and 4",
          ingress_frames,
          ingress_errors
          ));
    check(code_errors == 4 && rx_frames == 0, $sformatf(
          "CNT_RX_CODE_ERR %0d and CNT_RX_FRAMES %0d, expected 4 and 0", code_errors, rx_frames));
    check(axi_faults == 1, $sformatf("%0d FAULT_AXI_ERROR records, expected 1", axi_faults));
  endtask

  // Receive ring: descriptors are posted to an empty ring while the read
  // address channel is held, and a frame arrives at once. The ring takes
  // frames, so the frame waits for its descriptor and is written once the
  // fetch is answered. The next frame finds PROD at the ring's next
  // descriptor and is released.
  task automatic rx_fetch_wait(int hold);
    bit [31:0] data;
    bit [31:0] length;
    bit [31:0] status;

    bench_reset();
    ring_setup(RX_BE, RX_BUF_LEN);
    repeat (20) @(negedge clk);
    check(!ring_ok[RX_BE_CLASS], "BE receive ring takes frames with PROD equal to CONS");

    // The take flag follows the register a cycle after its answer
    hold_ar = 1;
    reg_write(ring_reg(RX_BE, RREG_PROD), 1);
    @(negedge clk);
    check(ring_ok[RX_BE_CLASS], "BE receive ring takes no frame after a descriptor is posted");
    send_frame();
    repeat (hold) @(negedge clk);
    check(arvalid && araddr == DESC_BASE[RX_BE], $sformatf(
          "descriptor fetch not waiting at the read address channel (%012h)", araddr));
    check(drops == 0 && tx_frames == 0, $sformatf(
          "CNT_DROP_HOST_RING %0d and CNT_TX_FRAMES %0d while the fetch waits, expected 0 and 0",
          drops,
          tx_frames
          ));

    hold_ar = 0;
    wait_until_cons(RX_BE, 1, 200);
    reg_read(ring_reg(RX_BE, RREG_CONS), data);
    check(data == 32'd1, $sformatf("CONS %0d after the fetch was answered, expected 1", data));
    check(tx_frames == 1 && drops == 0, $sformatf(
          "CNT_TX_FRAMES %0d and CNT_DROP_HOST_RING %0d, expected 1 and 0", tx_frames, drops));
    length = peek32(DESC_BASE[RX_BE] + 8);
    status = peek32(DESC_BASE[RX_BE] + 12);
    check(length == 32'(FRAME_LEN) && status[0], $sformatf(
          "descriptor 0 written back with length %0d and DONE %0d", length, status[0]));

    check(!ring_ok[RX_BE_CLASS], "BE receive ring takes frames with its one descriptor used");
    send_frame();
    repeat (100) @(negedge clk);
    check(drops == 1 && tx_frames == 1, $sformatf(
          "CNT_DROP_HOST_RING %0d and CNT_TX_FRAMES %0d after a frame with no descriptor free, expected 1 and 1",
          drops,
          tx_frames
          ));
    reg_read(ring_reg(RX_BE, RREG_CONS), data);
    check(data == 32'd1, $sformatf("CONS %0d after the released frame, expected 1", data));
  endtask

  // Receive ring: frames take their descriptors while the write responses
  // are held, HOST_CTRL.ENABLE is cleared and set again, and more frames
  // arrive. The ring resyncs only once the first frames have finished, and
  // the later frames wait for it instead of being released.
  task automatic rx_link_return(int first, int later);
    bit [31:0] data;
    int        waited;

    bench_reset();
    ring_setup(RX_BE, RX_BUF_LEN);
    reg_write(ring_reg(RX_BE, RREG_PROD), RING_SIZE - 1);
    repeat (50) @(negedge clk);

    hold_b = 1;
    repeat (first) send_frame();
    waited = 0;
    while (pending_answers(
        0
    ) < first && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(pending_answers(0) == first, $sformatf(
          "%0d data writes waiting for their answers, expected %0d", pending_answers(0), first));

    reg_write(HREG_CTRL, 0);
    reg_write(HREG_CTRL, 1);
    @(negedge clk);
    check(ring_ok[RX_BE_CLASS], "BE receive ring takes no frame after HOST_CTRL.ENABLE returns");
    send_frame();
    repeat (400) @(negedge clk);
    check(drops == 0 && tx_frames == 0, $sformatf(
          "CNT_DROP_HOST_RING %0d and CNT_TX_FRAMES %0d before the answers, expected 0 and 0",
          drops,
          tx_frames
          ));

    // The rest follow while the ring waits for its resync
    hold_b = 0;
    repeat (later - 1) send_frame();
    wait_until_cons(RX_BE, first + later, 400);
    reg_read(ring_reg(RX_BE, RREG_CONS), data);
    check(data == 32'(first + later), $sformatf(
          "CONS %0d after the link return, expected %0d", data, first + later));
    check(tx_frames == first + later && drops == 0, $sformatf(
          "CNT_TX_FRAMES %0d and CNT_DROP_HOST_RING %0d, expected %0d and 0",
          tx_frames,
          drops,
          first + later
          ));
  endtask

  // Receive ring: eight frames wait for the answers to their write-backs,
  // their data writes having been answered. A ninth frame does not start its
  // write meanwhile, so that at most eight frames complete after a link down.
  task automatic rx_begun_limit(int frames);
    bit [31:0] data;
    int        waited;

    bench_reset();
    ring_setup(RX_BE, RX_BUF_LEN);
    reg_write(ring_reg(RX_BE, RREG_PROD), RING_SIZE - 1);
    repeat (50) @(negedge clk);

    hold_b = 1;
    repeat (9) send_frame();
    waited = 0;
    while (pending_answers(
        0
    ) < 8 && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    repeat (B_LATENCY + 1) @(negedge clk);
    release_b = 8;
    repeat (300) @(negedge clk);
    check(pending_answers(1) == 8 && pending_answers(0) == 0, $sformatf(
          "%0d write-backs and %0d data writes waiting, expected 8 and 0",
          pending_answers(
              1
          ),
          pending_answers(
              0
          )
          ));

    hold_b = 0;
    repeat (frames - 9) send_frame();
    wait_until_cons(RX_BE, frames, 400);
    reg_read(ring_reg(RX_BE, RREG_CONS), data);
    check(data == 32'(frames), $sformatf("CONS %0d, expected %0d", data, frames));
    check(
        tx_frames == frames && drops == 0, $sformatf(
        "CNT_TX_FRAMES %0d and CNT_DROP_HOST_RING %0d, expected %0d and 0", tx_frames, drops, frames
        ));
  endtask

  task automatic run_test(string name);
    case (name)
      "rx_writeback_error": begin
        for (int frames = 2; frames <= 4; frames++)
        rx_writeback_error(frames, $urandom_range(1, 6));
      end
      "tx_read_error": tx_read_error($urandom_range(1, 6));
      "rx_fetch_wait": rx_fetch_wait($urandom_range(900, 1800));
      "rx_link_return": rx_link_return($urandom_range(1, 6), $urandom_range(1, 6));
      "rx_begun_limit": rx_begun_limit($urandom_range(9, 14));
      default: check(0, $sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rx_writeback_error";
    void'($urandom(seed));
    req     = '0;
    tx_word = '0;
    tx_meta = '0;
    rvalid  = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
    run_test(test_name);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  always @(posedge clk) now <= '{ns: 64'(cyc * 5 / 3), frac: '0};

  // Stop a run that hangs
  initial begin
    wait (cyc >= 200_000);
    check(0, "run did not finish");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
