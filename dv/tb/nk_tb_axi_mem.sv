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

  localparam int          BEAT_BYTES = AXI_DATA_W / 8;
  localparam int          NUM_IDS    = 1 << AXI_ID_W;
  localparam logic [1:0]  RESP_OKAY   = 2'b00;
  localparam logic [1:0]  RESP_SLVERR = 2'b10;
  localparam logic [1:0]  RESP_DECERR = 2'b11;
  localparam logic [1:0]  BURST_INCR  = 2'b01;

  // ==========================================================================
  // Settings, changed by tests
  // ==========================================================================

  // Cycles from address accepted to first read beat, and from last write beat
  // to its response
  int unsigned read_latency  = 20;
  int unsigned write_latency = 20;

  // Percent of cycles in which each ready is high and each valid is offered
  int unsigned aw_ready_pct = 75;
  int unsigned w_ready_pct  = 75;
  int unsigned ar_ready_pct = 75;
  int unsigned r_valid_pct  = 80;
  int unsigned b_valid_pct  = 80;

  // Responses of whole bursts are reordered across IDs, and beats of
  // different IDs are interleaved when this is set
  bit          interleave = 0;

  typedef struct {
    logic [AXI_ADDR_W-1:0] base;
    logic [AXI_ADDR_W-1:0] limit;
    logic [1:0]            resp;
    bit                    on_read;
    bit                    on_write;
  } error_region_t;

  error_region_t error_regions[$];

  // Two write bursts answered a set number of cycles apart, the first with
  // an error. The first is held until the second waits right behind it.
  bit                    pair_armed;
  logic [AXI_ADDR_W-1:0] pair_addr[2];
  logic [1:0]            pair_resp;
  int unsigned           pair_gap;
  int unsigned           pair_seen;
  int                    pair_id;
  longint unsigned       pair_due;
  int unsigned           b_role;

  // Cycles of the handshakes of the two responses, 0 until taken
  longint unsigned       pair_taken[2];

  byte unsigned memory[logic [AXI_ADDR_W-1:0]];

  // ==========================================================================
  // Activity and statistics
  // ==========================================================================

  int unsigned     requests;
  int unsigned     read_requests;
  int unsigned     write_requests;
  int unsigned     active_cycles;
  int unsigned     protocol_errors;
  int unsigned     error_responses;
  longint unsigned read_bytes;
  longint unsigned write_bytes;
  longint unsigned cycle;
  longint unsigned reset_end_cycle;
  longint unsigned first_request_cycle;
  int unsigned     requests_since_reset;
  int unsigned     outstanding_reads;
  int unsigned     outstanding_writes;
  int unsigned     max_outstanding_reads;
  int unsigned     max_outstanding_writes;

  // Start address of every read burst, in the order the master gave them
  logic [AXI_ADDR_W-1:0] read_log[$];

  // Every address offered on AW and AR, with the time of its first cycle.
  // Write data follows an accepted address, so a write is seen first here.
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    realtime               at;
  } offer_t;

  offer_t write_offers[$];
  offer_t read_offers[$];
  bit     aw_waiting;
  bit     ar_waiting;

  // Every read burst whose last beat has been given, with its start address
  // and length. RREADY is held high, so the beat is taken at the next edge.
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    realtime               at;
  } answer_t;

  answer_t read_answers[$];

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ADDR_W-1:0] start;
    int unsigned           beats;
    int unsigned           beat;
    longint unsigned       due;
    logic [1:0]            resp;
    int unsigned           pair_role;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0]   data;
    logic [AXI_DATA_W/8-1:0] strb;
    logic                    last;
  } beat_t;

  burst_t write_addr[$];
  beat_t  write_beats[$];
  burst_t write_resp[NUM_IDS][$];
  burst_t read_queue[NUM_IDS][$];
  int     read_current;
  bit     in_reset;
  logic   bvalid_next;
  logic   rvalid_next;

  // ==========================================================================
  // Memory access for the host driver
  // ==========================================================================

  function automatic byte unsigned peek(logic [AXI_ADDR_W-1:0] addr);
    return memory.exists(addr) ? memory[addr] : 8'h00;
  endfunction

  function automatic void poke(logic [AXI_ADDR_W-1:0] addr, byte unsigned value);
    memory[addr] = value;
  endfunction

  function automatic logic [31:0] peek32(logic [AXI_ADDR_W-1:0] addr);
    return {peek(addr + 3), peek(addr + 2), peek(addr + 1), peek(addr)};
  endfunction

  function automatic void poke32(logic [AXI_ADDR_W-1:0] addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) memory[addr+AXI_ADDR_W'(i)] = value[8*i+:8];
  endfunction

  function automatic void add_error(logic [AXI_ADDR_W-1:0] base, logic [AXI_ADDR_W-1:0] limit,
                                    logic [1:0] resp, bit on_read, bit on_write);
    error_region_t region;
    region.base     = base;
    region.limit    = limit;
    region.resp     = resp;
    region.on_read  = on_read;
    region.on_write = on_write;
    error_regions.push_back(region);
  endfunction

  function automatic void clear_errors();
    error_regions.delete();
    pair_armed = 0;
  endfunction

  // The write burst that starts at first is answered with resp, and the
  // one that starts at second gap cycles after it with OKAY
  function automatic void pair_error(logic [AXI_ADDR_W-1:0] first, logic [AXI_ADDR_W-1:0] second,
                                     logic [1:0] resp, int unsigned gap);
    pair_armed    = 1;
    pair_addr[0]  = first;
    pair_addr[1]  = second;
    pair_resp     = resp;
    pair_gap      = gap;
    pair_seen     = 0;
    pair_id       = -1;
    pair_taken[0] = 0;
    pair_taken[1] = 0;
  endfunction

  // A burst answers the first matching region that any of its bytes touch
  function automatic logic [1:0] burst_resp(logic [AXI_ADDR_W-1:0] start, int unsigned beats,
                                            bit is_write);
    logic [AXI_ADDR_W-1:0] last = (start & ~AXI_ADDR_W'(BEAT_BYTES - 1)) +
                                  AXI_ADDR_W'(beats * BEAT_BYTES - 1);
    foreach (error_regions[i]) begin
      if ((is_write ? error_regions[i].on_write : error_regions[i].on_read) &&
          start <= error_regions[i].limit && last >= error_regions[i].base) begin
        return error_regions[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic void protocol_error(string what);
    protocol_errors++;
    check(0, $sformatf("AXI4 master: %s", what));
  endfunction

  // ==========================================================================
  // Request checks
  // ==========================================================================

  function automatic void check_request(string kind, logic [AXI_ADDR_W-1:0] addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    int unsigned offset = int'(addr[11:0]) & ~(BEAT_BYTES - 1);
    if (burst != BURST_INCR) protocol_error($sformatf("%s burst type %0d", kind, burst));
    if (size != 3'($clog2(BEAT_BYTES))) protocol_error($sformatf("%s size %0d", kind, size));
    if (offset + (int'(len) + 1) * BEAT_BYTES > 4096) begin
      protocol_error($sformatf("%s at %012h of %0d beats crosses 4 KiB", kind, addr,
                               int'(len) + 1));
    end
  endfunction

  // Strobes of beat k may cover only the bytes from the start address on
  function automatic void check_strobe(logic [AXI_ADDR_W-1:0] start, int unsigned beat,
                                       logic [AXI_DATA_W/8-1:0] strb);
    int unsigned first_lane = (beat == 0) ? int'(start[3:0]) : 0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (b < first_lane && strb[b]) begin
        protocol_error($sformatf("write at %012h strobes lane %0d below its start", start, b));
        break;
      end
    end
  endfunction

  // ==========================================================================
  // Slave behaviour
  // ==========================================================================

  function automatic void reset_state();
    write_addr.delete();
    write_beats.delete();
    for (int id = 0; id < NUM_IDS; id++) begin
      write_resp[id].delete();
      read_queue[id].delete();
    end
    read_current       = -1;
    aw_waiting         = 0;
    ar_waiting         = 0;
    outstanding_reads  = 0;
    outstanding_writes = 0;
    pair_id            = -1;
    b_role             = 0;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Picks a random ID whose oldest burst is due
  function automatic int pick_due(bit is_read);
    int ready_ids[$];
    for (int id = 0; id < NUM_IDS; id++) begin
      if (is_read && read_queue[id].size() != 0 && read_queue[id][0].due <= cycle) begin
        ready_ids.push_back(id);
      end
      if (!is_read && write_resp[id].size() != 0 && write_resp[id][0].due <= cycle &&
          id != pair_id && pair_ready(id)) begin
        ready_ids.push_back(id);
      end
    end
    if (ready_ids.size() == 0) return -1;
    return ready_ids[$urandom_range(0, ready_ids.size() - 1)];
  endfunction

  // The first burst of a pair waits for the second right behind it
  function automatic bit pair_ready(int id);
    if (write_resp[id][0].pair_role != 1) return 1;
    return write_resp[id].size() > 1 && write_resp[id][1].pair_role == 2 &&
           write_resp[id][1].due <= cycle;
  endfunction

  // Write beats are matched to addresses in order, and may come first
  function automatic void retire_writes();
    while (write_addr.size() != 0 && write_beats.size() != 0) begin
      beat_t beat = write_beats.pop_front();
      check_strobe(write_addr[0].start, write_addr[0].beat, beat.strb);
      if (write_addr[0].resp == RESP_OKAY) begin
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (beat.strb[b]) begin
            memory[write_addr[0].addr+AXI_ADDR_W'(b)] = beat.data[8*b+:8];
            write_bytes++;
          end
        end
      end
      write_addr[0].addr += BEAT_BYTES;
      write_addr[0].beat++;
      if (beat.last != (write_addr[0].beat == write_addr[0].beats)) begin
        protocol_error($sformatf("WLAST %0d on beat %0d of %0d at %012h", beat.last,
                                 write_addr[0].beat, write_addr[0].beats, write_addr[0].start));
      end
      if (write_addr[0].beat == write_addr[0].beats) begin
        burst_t done = write_addr.pop_front();
        done.due = cycle + write_latency;
        write_resp[int'(done.id)].push_back(done);
      end
    end
  endfunction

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
    read_requests  = 0;
    write_requests = 0;
    active_cycles = 0;
    protocol_errors = 0;
    error_responses = 0;
    read_bytes  = 0;
    write_bytes = 0;
    cycle     = 0;
    reset_end_cycle = 0;
    first_request_cycle = 0;
    requests_since_reset = 0;
    max_outstanding_reads  = 0;
    max_outstanding_writes = 0;
    in_reset  = 1'b1;
    pair_armed = 0;
    reset_state();
    forever begin
      @(posedge i_clk);
      cycle++;

      // The interconnect is reset with the core and forgets every burst
      if (!i_rst_n) begin
        if (!in_reset) reset_state();
        in_reset  = 1'b1;
        o_awready <= 1'b0;
        o_wready  <= 1'b0;
        o_arready <= 1'b0;
        o_rvalid  <= 1'b0;
        o_bvalid  <= 1'b0;
        continue;
      end
      if (in_reset) begin
        in_reset = 1'b0;
        reset_end_cycle = cycle;
        requests_since_reset = 0;
      end
      if (i_awvalid === 1'b1 || i_wvalid === 1'b1 || i_arvalid === 1'b1) active_cycles++;

      // Offers, logged once however long they wait
      if (i_awvalid === 1'b1 && !aw_waiting) write_offers.push_back('{i_awaddr, $realtime});
      if (i_arvalid === 1'b1 && !ar_waiting) read_offers.push_back('{i_araddr, $realtime});
      aw_waiting = i_awvalid === 1'b1 && !o_awready;
      ar_waiting = i_arvalid === 1'b1 && !o_arready;

      // Address channels
      if (i_awvalid && o_awready) begin
        burst_t burst;
        check_request("write", i_awaddr, i_awlen, i_awsize, i_awburst);
        burst.id    = i_awid;
        burst.addr  = i_awaddr & ~AXI_ADDR_W'(BEAT_BYTES - 1);
        burst.start = i_awaddr;
        burst.beats = int'(i_awlen) + 1;
        burst.beat  = 0;
        burst.resp  = burst_resp(i_awaddr, burst.beats, 1'b1);
        burst.pair_role = 0;
        if (pair_armed && pair_seen < 2 && i_awaddr == pair_addr[pair_seen]) begin
          if (pair_seen == 0) burst.resp = pair_resp;
          pair_seen++;
          burst.pair_role = pair_seen;
        end
        write_addr.push_back(burst);
        requests++;
        write_requests++;
        if (requests_since_reset++ == 0) first_request_cycle = cycle;
        outstanding_writes++;
        if (outstanding_writes > max_outstanding_writes) max_outstanding_writes = outstanding_writes;
      end
      if (i_arvalid && o_arready) begin
        burst_t burst;
        check_request("read", i_araddr, i_arlen, i_arsize, i_arburst);
        burst.id    = i_arid;
        burst.addr  = i_araddr & ~AXI_ADDR_W'(BEAT_BYTES - 1);
        burst.start = i_araddr;
        burst.beats = int'(i_arlen) + 1;
        burst.beat  = 0;
        burst.due   = cycle + read_latency;
        burst.resp  = burst_resp(i_araddr, burst.beats, 1'b0);
        read_queue[int'(i_arid)].push_back(burst);
        read_log.push_back(i_araddr);
        requests++;
        read_requests++;
        if (requests_since_reset++ == 0) first_request_cycle = cycle;
        outstanding_reads++;
        if (outstanding_reads > max_outstanding_reads) max_outstanding_reads = outstanding_reads;
      end

      // Write data
      if (i_wvalid && o_wready) begin
        beat_t beat;
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        write_beats.push_back(beat);
      end
      retire_writes();

      // Write responses, reordered across IDs. Each valid is assigned once
      // per cycle, from its next value.
      if (o_bvalid && i_bready && b_role != 0) begin
        pair_taken[b_role-1] = cycle;
        b_role = 0;
      end
      bvalid_next = o_bvalid && !i_bready;
      if (!bvalid_next) begin
        automatic bit forced = pair_id >= 0 && cycle >= pair_due;
        automatic int id = forced ? pair_id : pick_due(1'b0);
        if (id >= 0 && (forced || chance(b_valid_pct))) begin
          automatic burst_t burst = write_resp[id].pop_front();
          bvalid_next = 1'b1;
          o_bid    <= burst.id;
          o_bresp  <= burst.resp;
          if (burst.resp != RESP_OKAY) error_responses++;
          outstanding_writes--;
          b_role = burst.pair_role;
          if (burst.pair_role == 1) begin
            pair_id  = id;
            pair_due = cycle + pair_gap;
          end
          if (burst.pair_role == 2) pair_id = -1;
        end
      end

      o_bvalid <= bvalid_next;

      // Read data, in order within an ID
      rvalid_next = o_rvalid && !i_rready;
      if (!rvalid_next) begin
        automatic int id = read_current;
        if (id < 0 || interleave) id = pick_due(1'b1);
        if (id >= 0 && chance(r_valid_pct)) begin
          logic [AXI_DATA_W-1:0] data;
          automatic burst_t burst = read_queue[id][0];
          for (int b = 0; b < BEAT_BYTES; b++) begin
            data[8*b+:8] = peek(burst.addr + AXI_ADDR_W'(b));
          end
          rvalid_next = 1'b1;
          o_rid    <= burst.id;
          o_rdata  <= data;
          o_rresp  <= burst.resp;
          o_rlast  <= burst.beat + 1 == burst.beats;
          read_bytes += BEAT_BYTES;
          if (burst.resp != RESP_OKAY && burst.beat == 0) error_responses++;
          read_queue[id][0].addr += BEAT_BYTES;
          read_queue[id][0].beat++;
          read_current = id;
          if (read_queue[id][0].beat == read_queue[id][0].beats) begin
            read_answers.push_back('{burst.start, burst.beats, $realtime});
            void'(read_queue[id].pop_front());
            read_current = -1;
            outstanding_reads--;
          end
        end
      end
      o_rvalid <= rvalid_next;

      o_awready <= chance(aw_ready_pct);
      o_wready  <= chance(w_ready_pct);
      o_arready <= chance(ar_ready_pct);
    end
  end

  // ==========================================================================
  // Assertions on the master
  // ==========================================================================

`ifndef SYNTHESIS
  // Outputs are known and idle once the core has been in reset for a cycle
  a_known: assert property (@(posedge i_clk) i_rst_n |->
                            !$isunknown({i_awvalid, i_wvalid, i_arvalid, i_bready, i_rready}))
  else protocol_error("valid or ready unknown out of reset");

  // Counted rather than taken from $past, whose value at the first edge is
  // the random initial state
  int unsigned reset_cycles;
  initial reset_cycles = 0;
  always @(posedge i_clk) reset_cycles <= i_rst_n ? 0 : reset_cycles + 1;

  a_idle_in_reset: assert property (@(posedge i_clk) !i_rst_n && reset_cycles != 0 |->
                                    !i_awvalid && !i_wvalid && !i_arvalid)
  else protocol_error("valid high during core reset");

  // A valid is held with its payload until it is accepted
  a_aw_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                i_awvalid && !o_awready |=> i_awvalid &&
                                $stable({i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}))
  else protocol_error("AWVALID dropped or payload changed before AWREADY");

  a_w_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                               i_wvalid && !o_wready |=> i_wvalid &&
                               $stable({i_wdata, i_wstrb, i_wlast}))
  else protocol_error("WVALID dropped or payload changed before WREADY");

  a_ar_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                i_arvalid && !o_arready |=> i_arvalid &&
                                $stable({i_arid, i_araddr, i_arlen, i_arsize, i_arburst}))
  else protocol_error("ARVALID dropped or payload changed before ARREADY");

  a_aw_burst: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                               i_awvalid |-> i_awburst == BURST_INCR && i_awsize == 3'd4)
  else protocol_error("write burst not INCR of 16-byte beats");

  a_ar_burst: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                               i_arvalid |-> i_arburst == BURST_INCR && i_arsize == 3'd4)
  else protocol_error("read burst not INCR of 16-byte beats");

  a_aw_4k: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                            i_awvalid |-> {1'b0, i_awaddr[11:4]} + {1'b0, i_awlen} <= 9'd255)
  else protocol_error("write burst crosses 4 KiB");

  a_ar_4k: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                            i_arvalid |-> {1'b0, i_araddr[11:4]} + {1'b0, i_arlen} <= 9'd255)
  else protocol_error("read burst crosses 4 KiB");
`endif

endmodule
