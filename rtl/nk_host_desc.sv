// ============================================================================
// nk_host_desc.sv : descriptor prefetch for the six host rings
// ============================================================================

module nk_host_desc
  import nk_pkg::*;
  import nk_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_host_enable,
    input nk_ring_cfg_t [NUM_RINGS-1:0] i_ring_cfg,

    // Descriptor fetches
    output logic        o_ar_valid,
    output nk_axi_req_t o_ar,
    input  logic        i_ar_ready,
    output logic        o_fetch_valid,

    // Read data of every ID, descriptor beats are picked out here. Only the
    // address and length words of a descriptor are used.
    input logic                  i_r_valid,
    input logic [  AXI_ID_W-1:0] i_r_id,
    // verilator lint_off UNUSEDSIGNAL
    input logic [AXI_DATA_W-1:0] i_r_data,
    // verilator lint_on UNUSEDSIGNAL
    input logic [           1:0] i_r_resp,
    input logic                  i_r_last,

    // Fetched descriptors of each ring
    output logic          [     NUM_RINGS-1:0]                 o_head_valid,
    output nk_host_desc_t [     NUM_RINGS-1:0]                 o_head,
    output logic          [     NUM_RINGS-1:0][DESC_CNT_W-1:0] o_head_count,
    input  logic                                               i_tx_ready,
    input  logic          [NUM_HOST_RINGS-1:0]                 i_rx_pop,

    // Frames of a ring finished, kept or discarded
    input  logic [     NUM_RINGS-1:0] i_done,
    // Rings stopped by an AXI error of a frame transfer or of a fetch
    input  logic [NUM_HOST_RINGS-1:0] i_tx_stop,
    input  logic [NUM_HOST_RINGS-1:0] i_rx_stop,
    output logic [     NUM_RINGS-1:0] o_stop,
    output logic [     NUM_RINGS-1:0] o_drain
);

  logic [     NUM_RINGS-1:0]                          cfg_ok;
  logic [     NUM_RINGS-1:0]                          cfg_ok_r;
  logic [     NUM_RINGS-1:0]                          eligible;
  logic [     NUM_RINGS-1:0][         DESC_CNT_W-1:0] fetch_count;
  logic [     NUM_RINGS-1:0]                          busy_r;
  logic [     NUM_RINGS-1:0]                          need_sync_r;
  logic [     NUM_RINGS-1:0]                          drain_r;
  logic [     NUM_RINGS-1:0][              IDX_W-1:0] fetch_r;
  logic [     NUM_RINGS-1:0][              IDX_W-1:0] arrive_r;
  logic [     NUM_RINGS-1:0]                          odd_r;
  logic [     NUM_RINGS-1:0]                          rerr_r;
  logic [     NUM_RINGS-1:0][         INFLIGHT_W-1:0] inflight_r;
  logic [     NUM_RINGS-1:0]                          quiet_r;
  logic [     NUM_RINGS-1:0]                          ready_r;
  logic [     NUM_RINGS-1:0][         DESC_CNT_W-1:0] count_r;
  logic [     NUM_RINGS-1:0][AXI_ADDR_W-1:DESC_OFF_W] fetch_addr_r;
  logic [     NUM_RINGS-1:0][AXI_ADDR_W-1:DESC_OFF_W] arrive_addr_r;

  logic                                               req_free;
  logic                                               pick_valid;
  logic [        RING_W-1:0]                          pick;

  logic                                               beat;
  logic [        RING_W-1:0]                          beat_ring;
  logic                                               beat_bad;

  logic [     NUM_RINGS-1:0]                          stop;
  logic [NUM_HOST_RINGS-1:0]                          tx_valid;
  logic [NUM_HOST_RINGS-1:0]                          tx_pop;
  logic [     NUM_RINGS-1:0]                          pop;

  // Every stop of this cycle. The outputs carry only this unit's own, and the
  // transmit and receive units fold in theirs, so that no input reaches them.
  assign stop = o_stop | {i_rx_stop, i_tx_stop};

  function automatic logic [SIZE_W-1:0] min_size(input logic [SIZE_W-1:0] a,
                                                 input logic [SIZE_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ==========================================================================
  // Fetch choice
  // ==========================================================================

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_size
    logic [             SIZE_W-1:0] avail;
    logic [             SIZE_W-1:0] to_wrap;
    logic [             SIZE_W-1:0] to_page;
    logic [             SIZE_W-1:0] space;
    logic [                    6:0] page_index;
    logic [             SIZE_W-1:0] count;
    logic [AXI_ADDR_W-1:DESC_OFF_W] base_r;
    logic [              IDX_W-1:0] mask_r;
    logic [              IDX_W-1:0] prod_r;

    // The ring settings behind the burst size and address are registered
    // first, because the sums are too long to follow an input. A new PROD
    // is therefore fetched a cycle later. The base and size change only
    // while the ring is off, and a ring that comes on resyncs first.
    always_ff @(posedge i_clk) begin
      base_r <= i_ring_cfg[r].base;
      mask_r <= i_ring_cfg[r].mask;
      prod_r <= i_ring_cfg[r].prod;
    end

    // Descriptors left before the ring wraps and before the 4 KiB page ends
    assign avail = SIZE_W'((prod_r - fetch_r[r]) & mask_r);
    assign to_wrap = SIZE_W'(mask_r - fetch_r[r]) + 1'b1;
    assign page_index = base_r[11:DESC_OFF_W] + fetch_r[r][6:0];
    assign to_page = SIZE_W'(8'd128 - 8'(page_index));
    assign space = SIZE_W'(DESC_DEPTH) - SIZE_W'(o_head_count[r]);
    assign count = min_size(min_size(avail, to_wrap), min_size(to_page, space));

    assign cfg_ok[r] = i_host_enable && i_ring_cfg[r].enable && !i_ring_cfg[r].stopped
                       && i_ring_cfg[r].sized;

    // The burst size and address are registered a cycle ahead. A ring is
    // chosen only after its fetch index has held still for a cycle, so that
    // neither is stale.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        quiet_r[r]  <= 1'b0;
        ready_r[r]  <= 1'b0;
        count_r[r]  <= '0;
        cfg_ok_r[r] <= 1'b0;
      end else begin
        quiet_r[r]  <= !busy_r[r] && !need_sync_r[r];
        ready_r[r]  <= cfg_ok[r] && (count != '0);
        count_r[r]  <= DESC_CNT_W'(count);
        cfg_ok_r[r] <= cfg_ok[r];
      end
      fetch_addr_r[r] <= base_r + (AXI_ADDR_W - DESC_OFF_W)'(fetch_r[r]);
    end

    assign fetch_count[r] = count_r[r];
    assign eligible[r] = ready_r[r] && quiet_r[r] && cfg_ok[r] && !need_sync_r[r] && !busy_r[r]
                         && !stop[r];
  end

  // Transmit rings first, TT ahead of RC and BE
  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) begin
      if (eligible[r]) begin
        pick_valid = 1'b1;
        pick       = RING_W'(r);
      end
    end
  end

  assign req_free = !o_ar_valid || i_ar_ready;

  // Frame reads yield to fetches. The copy goes straight to the transmit
  // unit, which takes the same ready.
  assign o_fetch_valid = o_ar_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ar_valid <= 1'b0;
      o_ar       <= '0;
    end else if (req_free) begin
      o_ar_valid <= pick_valid;
      if (pick_valid) begin
        o_ar.id   <= AXI_ID_W'(pick);
        o_ar.addr <= {fetch_addr_r[pick], DESC_OFF_W'(0)};
        o_ar.len  <= 8'(DESC_BEATS * int'(fetch_count[pick]) - 1);
      end
    end
  end

  // ==========================================================================
  // Transmit frame start
  // ==========================================================================

  // The transmit unit starts a frame from the first usable head in ring
  // order whenever it is ready. The same choice is made here from its ready,
  // so that its pop need not cross back.
  assign tx_valid = o_head_valid[NUM_HOST_RINGS-1:0] & ~i_tx_stop;

  always_comb begin
    tx_pop = '0;
    for (int c = NUM_HOST_RINGS - 1; c >= 0; c--) begin
      if (tx_valid[c]) begin
        tx_pop    = '0;
        tx_pop[c] = i_tx_ready;
      end
    end
  end

  assign pop = {i_rx_pop, tx_pop};

  // ==========================================================================
  // Descriptor beats
  // ==========================================================================

  // Beats of an ID with no fetch outstanding are left over from before a
  // core reset and are ignored
  assign beat      = i_r_valid && !i_r_id[ID_DATA_BIT] && (int'(i_r_id) < NUM_RINGS)
                     && busy_r[RING_W'(i_r_id)];
  assign beat_ring = RING_W'(i_r_id);
  assign beat_bad = (i_r_resp != AXI_OKAY);

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic          this_beat;
    logic          this_pick;
    logic          push;
    logic          fifo_valid;
    logic          idle;
    nk_host_desc_t desc;

    assign this_beat = beat && (beat_ring == RING_W'(r));
    assign this_pick = req_free && pick_valid && (pick == RING_W'(r));
    assign push = this_beat && !odd_r[r] && !beat_bad && !rerr_r[r] && !need_sync_r[r];
    assign idle = (inflight_r[r] == '0) && !busy_r[r] && (o_head_count[r] == '0);

    // Words 0 to 2 of a descriptor are in its first beat
    assign desc = '{
            addr: i_r_data[AXI_ADDR_W-1:0],
            len: i_r_data[64+:LEN_W],
            idx: arrive_r[r],
            slot: arrive_addr_r[r]
        };

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r[r]      <= 1'b0;
        need_sync_r[r] <= 1'b0;
        drain_r[r]     <= 1'b0;
        fetch_r[r]     <= '0;
        arrive_r[r]    <= '0;
        odd_r[r]       <= 1'b0;
        rerr_r[r]      <= 1'b0;
        o_stop[r]      <= 1'b0;
        inflight_r[r]  <= '0;
      end else begin
        o_stop[r] <= this_beat && beat_bad && !rerr_r[r];

        if (this_pick) begin
          busy_r[r]   <= 1'b1;
          arrive_r[r] <= fetch_r[r];
          arrive_addr_r[r] <= fetch_addr_r[r];
          fetch_r[r]  <= (fetch_r[r] + IDX_W'(fetch_count[r])) & i_ring_cfg[r].mask;
          odd_r[r]    <= 1'b0;
          rerr_r[r]   <= 1'b0;
        end
        if (this_beat) begin
          odd_r[r] <= !odd_r[r];
          if (beat_bad) begin
            rerr_r[r] <= 1'b1;
          end
          if (odd_r[r]) begin
            arrive_r[r] <= (arrive_r[r] + 1'b1) & i_ring_cfg[r].mask;
            arrive_addr_r[r] <= arrive_addr_r[r] + 1'b1;
          end
          if (i_r_last) begin
            busy_r[r] <= 1'b0;
          end
        end

        inflight_r[r] <= inflight_r[r] + INFLIGHT_W'(pop[r]) - INFLIGHT_W'(i_done[r]);

        // A ring that stops or is switched off drops what it prefetched and
        // restarts from CONS once its frames in flight have finished
        if (stop[r] || !cfg_ok[r]) begin
          need_sync_r[r] <= 1'b1;
        end else if (need_sync_r[r] && idle) begin
          need_sync_r[r] <= 1'b0;
        end
        if (need_sync_r[r] && idle) begin
          fetch_r[r] <= i_ring_cfg[r].cons;
        end
        if (stop[r]) begin
          drain_r[r] <= 1'b1;
        end else if (need_sync_r[r] && idle) begin
          drain_r[r] <= 1'b0;
        end
      end
    end

    nk_fifo #(
        .WIDTH($bits(nk_host_desc_t)),
        .DEPTH(DESC_DEPTH)
    ) u_fifo (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_wr_valid(push),
        .i_wr_data (desc),
        // verilator lint_off PINCONNECTEMPTY
        .o_wr_ready(),
        // verilator lint_on PINCONNECTEMPTY
        .o_rd_valid(fifo_valid),
        .o_rd_data (o_head[r]),
        .i_rd_ready(pop[r] || need_sync_r[r]),
        .o_count   (o_head_count[r])
    );

    // The drain and resync flags follow a stop pulse by a cycle, so the pulse
    // itself counts as stopped. Otherwise a frame of the ring could start,
    // or complete and advance CONS, in the cycle after the failed response.
    // The outputs come from flops alone, so a register write that turns the
    // ring off reaches them a cycle later, with the resync flag.
    assign o_head_valid[r] = fifo_valid && cfg_ok_r[r] && !need_sync_r[r] && !o_stop[r];
    assign o_drain[r]      = drain_r[r] || o_stop[r];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar
  ))
  else $error("nk_host_desc: fetch request changed before it was taken");

  a_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ar_valid |-> 32'(o_ar.addr[11:0]) + BEAT_BYTES * (32'(o_ar.len) + 1) <= 4096)
  else $error("nk_host_desc: fetch crosses a 4 KiB page");

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_check
    // A receive ring's pop is registered and takes the head shown a cycle
    // earlier, which is still in the FIFO even if the ring has since stopped
    if (r >= RX_RING0) begin : g_late_pop
      a_pop_valid :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       pop[r] |-> g_ring[r].fifo_valid && $past(
          o_head_valid[r]
      ))
      else $error("nk_host_desc: pop of ring %0d with no descriptor", r);
    end else begin : g_pop
      a_pop_valid :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) pop[r] |-> o_head_valid[r] && !stop[r])
      else $error("nk_host_desc: pop of ring %0d with no descriptor", r);
    end

    a_inflight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_done[r] |-> (inflight_r[r] != '0) || pop[r])
    else $error("nk_host_desc: ring %0d finished a frame it never started", r);

    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     g_ring[r].push |-> 32'(o_head_count[r]) < DESC_DEPTH)
    else $error("nk_host_desc: descriptor FIFO of ring %0d overflows", r);
  end
`endif

endmodule
