// ============================================================================
// nk_host_tx.sv : host frames read over AXI into the ingress as port 8
// ============================================================================

module nk_host_tx
  import nk_pkg::*;
  import nk_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input nk_time_t i_now,
    input nk_time_t i_now_mono,

    // Transmit ring descriptors
    input  logic          [NUM_HOST_RINGS-1:0] i_head_valid,
    input  nk_host_desc_t [NUM_HOST_RINGS-1:0] i_head,
    output logic                               o_start_ready,
    input  logic          [NUM_HOST_RINGS-1:0] i_drain,

    // Frame reads
    output logic        o_ar_valid,
    output nk_axi_req_t o_ar,
    input  logic        i_ar_ready,
    input  logic        i_fetch_valid,

    input logic                  i_r_valid,
    input logic [  AXI_ID_W-1:0] i_r_id,
    input logic [AXI_DATA_W-1:0] i_r_data,
    input logic [           1:0] i_r_resp,
    input logic                  i_r_last,

    // Frames into the ingress
    output logic        o_rx_valid,
    output nk_word_t    o_rx_word,
    output nk_rx_meta_t o_rx_meta,
    input  logic        i_rx_ready,

    // Ring and statistics events
    output logic       [NUM_HOST_RINGS-1:0] o_done,
    output logic       [NUM_HOST_RINGS-1:0] o_cons_inc,
    output logic       [NUM_HOST_RINGS-1:0] o_stop,
    output logic       [NUM_HOST_RINGS-1:0] o_desc_stop,
    output logic                            o_axi_error,
    output logic                            o_len_error,
    output logic                            o_code_error,
    output nk_len_ev_t                      o_rx_len_ev
);

  localparam int OUT_DEPTH = 8;
  localparam int OUT_W = $bits(nk_word_t) + $bits(nk_rx_meta_t);
  localparam int RAM_DEPTH = NUM_SLOTS * SLOT_BEATS;
  localparam int CHUNK_W = AXI_DATA_W;

  // One frame on its way through the reads
  typedef struct packed {
    logic [1:0]               ring;
    logic                     bad;
    logic [BEAT_OFF_W-1:0]    offset;
    logic [LEN_W-1:0]         len;
    logic [FRAME_BEATS_W-1:0] beats;
    logic [FRAME_BEATS_W-1:0] chunks;
    logic                     flush;
  } frame_t;

  // ==========================================================================
  // Frame start
  // ==========================================================================

  logic                               start_valid;
  logic          [               1:0] start_ring;
  // The index matters only to the receive rings
  // verilator lint_off UNUSEDSIGNAL
  nk_host_desc_t                      start_desc;
  // verilator lint_on UNUSEDSIGNAL
  frame_t                             start_frame;
  logic                               start;
  logic          [NUM_HOST_RINGS-1:0] head_valid;
  logic          [NUM_HOST_RINGS-1:0] drain;
  logic                               frame_ready;
  logic                               frame_valid;
  frame_t                             frame;
  logic                               frame_pop;

  logic                               iss_active_r;
  logic          [               1:0] iss_ring_r;
  logic          [   BEAT_ADDR_W-1:0] iss_addr_r;
  logic          [ FRAME_BEATS_W-1:0] iss_left_r;

  // The descriptor unit leaves out this unit's stop pulse, so that none of its
  // inputs reaches its ring outputs. The pulse is folded in here, and the
  // descriptor unit pops the same head by the same choice.
  assign head_valid = i_head_valid & ~o_stop;
  assign drain      = i_drain | o_stop;

  // TT first, then RC, then BE
  always_comb begin
    start_valid = 1'b0;
    start_ring  = '0;
    for (int c = NUM_HOST_RINGS - 1; c >= 0; c--) begin
      if (head_valid[c]) begin
        start_valid = 1'b1;
        start_ring  = 2'(c);
      end
    end
  end

  assign start_desc    = i_head[start_ring];
  assign o_start_ready = !iss_active_r && frame_ready;
  assign start         = start_valid && o_start_ready;

  always_comb begin
    start_frame = '0;
    start_frame.ring = start_ring;
    start_frame.bad    = (start_desc.len < LEN_W'(HOST_MIN_LEN))
                         || (start_desc.len > LEN_W'(HOST_MAX_LEN));
    start_frame.offset = start_desc.addr[BEAT_OFF_W-1:0];
    start_frame.len = start_desc.len;
    start_frame.beats  = FRAME_BEATS_W'((32'(start_frame.offset) + 32'(start_desc.len)
                                         + BEAT_BYTES - 1) >> BEAT_OFF_W);
    start_frame.chunks = FRAME_BEATS_W'((32'(start_desc.len) + BEAT_BYTES - 1) >> BEAT_OFF_W);
    start_frame.flush = (start_frame.beats == start_frame.chunks);
  end

  nk_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(NUM_SLOTS)
  ) u_frame_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(start),
      .i_wr_data (start_frame),
      .o_wr_ready(frame_ready),
      .o_rd_valid(frame_valid),
      .o_rd_data (frame),
      .i_rd_ready(frame_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ==========================================================================
  // Burst issue
  // ==========================================================================

  logic [NUM_SLOTS-1:0]                  slot_busy_r;
  logic [NUM_SLOTS-1:0]                  slot_done_r;
  logic [NUM_SLOTS-1:0]                  slot_err_r;
  logic [NUM_SLOTS-1:0][    BURST_W-1:0] slot_beats_r;
  logic [NUM_SLOTS-1:0][            1:0] slot_ring_r;
  logic [NUM_SLOTS-1:0][SLOT_BEAT_W-1:0] slot_fill_r;
  logic [   SLOT_W-1:0]                  alloc_r;
  logic                                  ar_taken;
  logic                                  req_free;
  logic                                  issue;
  logic [  BURST_W-1:0]                  to_boundary;
  logic [  BURST_W-1:0]                  burst;
  logic [NUM_SLOTS-1:0]                  slot_alloc;
  logic [NUM_SLOTS-1:0]                  slot_free;

  // Bursts end at 512-byte boundaries, so none crosses a 4 KiB page
  assign to_boundary = BURST_W'(SLOT_BEATS) - BURST_W'(iss_addr_r[SLOT_BEAT_W-1:0]);
  assign burst = (FRAME_BEATS_W'(to_boundary) < iss_left_r) ? to_boundary : BURST_W'(iss_left_r);
  // A descriptor fetch goes ahead of a frame read on the shared channel
  assign ar_taken = i_ar_ready && !i_fetch_valid;
  assign req_free = !o_ar_valid || ar_taken;
  assign issue = iss_active_r && req_free && !slot_busy_r[alloc_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_active_r <= 1'b0;
      iss_ring_r   <= '0;
      iss_addr_r   <= '0;
      iss_left_r   <= '0;
      alloc_r      <= '0;
      o_ar_valid   <= 1'b0;
      o_ar         <= '0;
    end else begin
      if (start && !start_frame.bad) begin
        iss_active_r <= 1'b1;
        iss_ring_r   <= start_ring;
        iss_addr_r   <= start_desc.addr[AXI_ADDR_W-1:BEAT_OFF_W];
        iss_left_r   <= start_frame.beats;
      end else if (issue) begin
        iss_addr_r   <= iss_addr_r + BEAT_ADDR_W'(burst);
        iss_left_r   <= iss_left_r - FRAME_BEATS_W'(burst);
        iss_active_r <= (iss_left_r != FRAME_BEATS_W'(burst));
      end

      if (req_free) begin
        o_ar_valid <= issue;
      end
      if (issue) begin
        o_ar.id   <= {1'b1, (AXI_ID_W - 1)'(alloc_r)};
        o_ar.addr <= {iss_addr_r, BEAT_OFF_W'(0)};
        o_ar.len  <= 8'(burst - 1'b1);
        alloc_r   <= alloc_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read data into the reorder slots
  // ==========================================================================

  logic                         r_take;
  logic [           SLOT_W-1:0] r_slot;
  logic                         r_bad;
  logic                         ram_re;
  logic [$clog2(RAM_DEPTH)-1:0] ram_raddr;
  logic [       AXI_DATA_W-1:0] ram_rdata;

  assign r_slot = SLOT_W'(i_r_id);
  assign r_bad  = (i_r_resp != AXI_OKAY);

  // Beats of a slot with no read outstanding predate a core reset
  assign r_take = i_r_valid && i_r_id[ID_DATA_BIT] && slot_busy_r[r_slot] && !slot_done_r[r_slot];

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic this_beat;

    assign this_beat     = r_take && (r_slot == SLOT_W'(s));
    assign slot_alloc[s] = issue && (alloc_r == SLOT_W'(s));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_busy_r[s]  <= 1'b0;
        slot_done_r[s]  <= 1'b0;
        slot_err_r[s]   <= 1'b0;
        slot_fill_r[s]  <= '0;
        slot_beats_r[s] <= '0;
        slot_ring_r[s]  <= '0;
      end else begin
        if (slot_alloc[s]) begin
          slot_busy_r[s]  <= 1'b1;
          slot_done_r[s]  <= 1'b0;
          slot_err_r[s]   <= 1'b0;
          slot_fill_r[s]  <= '0;
          slot_beats_r[s] <= burst;
          slot_ring_r[s]  <= iss_ring_r;
        end else if (slot_free[s]) begin
          slot_busy_r[s] <= 1'b0;
          slot_done_r[s] <= 1'b0;
        end
        if (this_beat) begin
          slot_fill_r[s] <= slot_fill_r[s] + 1'b1;
          if (r_bad) begin
            slot_err_r[s] <= 1'b1;
          end
          if (i_r_last) begin
            slot_done_r[s] <= 1'b1;
          end
        end
      end
    end
  end

  // One error report per burst, at its last beat. The copy for the
  // descriptor unit meets no logic on its way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stop      <= '0;
      o_axi_error <= 1'b0;
    end else begin
      o_stop      <= '0;
      o_axi_error <= 1'b0;
      if (r_take && i_r_last && (r_bad || slot_err_r[r_slot])) begin
        o_stop[slot_ring_r[r_slot]] <= 1'b1;
        o_axi_error                 <= 1'b1;
      end
    end
  end

  assign o_desc_stop = o_stop;

  // Reads are issued one cycle ahead of the RAM read, so the macro read
  // enable comes from flops
  nk_ram_1r1w #(
      .DEPTH     (RAM_DEPTH),
      .WIDTH     (AXI_DATA_W),
      .EARLY_READ(1'b1)
  ) u_reorder (
      .i_clk  (i_clk),
      .i_we   (r_take),
      .i_waddr({r_slot, slot_fill_r[r_slot]}),
      .i_wdata(i_r_data),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // ==========================================================================
  // Frame read-out
  // ==========================================================================

  // Each beat of a frame is read once its slot is complete, and its data
  // comes two cycles later. The output FIFO keeps room for the three words
  // that can be on their way.

  typedef struct packed {
    logic   first;
    logic   last;
    logic   err;
    frame_t frame;
  } tag_t;

  logic   [             SLOT_W-1:0] drain_slot_r;
  logic   [        SLOT_BEAT_W-1:0] drain_beat_r;
  logic   [      FRAME_BEATS_W-1:0] frame_beat_r;
  logic                             bubble_r;
  logic                             c0_valid_r;
  tag_t                             c0_tag_r;
  logic                             c1_valid_r;
  logic                             flush_r;
  tag_t                             tag_r;
  frame_t                           cur_r;
  logic                             out_room;
  logic   [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic                             read_beat;
  logic                             bad_done;
  logic                             beat_last;
  logic                             slot_last;

  assign out_room = 32'(out_count) <= OUT_DEPTH - 4;
  assign beat_last = (frame_beat_r == frame.beats - 1'b1);
  assign slot_last = (BURST_W'(drain_beat_r) == slot_beats_r[drain_slot_r] - 1'b1);
  assign read_beat = frame_valid && !frame.bad && slot_done_r[drain_slot_r] && out_room
                     && !bubble_r;

  // A bad descriptor finishes with nothing in the pipeline, so that two
  // frames never finish in one cycle
  assign bad_done = frame_valid && frame.bad && !bubble_r && !c0_valid_r && !c1_valid_r && !flush_r;
  assign frame_pop = bad_done || (read_beat && beat_last);
  assign ram_re = read_beat;
  assign ram_raddr = {drain_slot_r, drain_beat_r};

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_free
    assign slot_free[s] = read_beat && slot_last && (drain_slot_r == SLOT_W'(s));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_slot_r <= '0;
      drain_beat_r <= '0;
      frame_beat_r <= '0;
      bubble_r     <= 1'b0;
      c0_valid_r   <= 1'b0;
      c1_valid_r   <= 1'b0;
    end else begin
      c0_valid_r <= read_beat;
      c1_valid_r <= c0_valid_r;
      bubble_r   <= read_beat && beat_last && frame.flush;
      if (read_beat) begin
        if (slot_last) begin
          drain_slot_r <= drain_slot_r + 1'b1;
          drain_beat_r <= '0;
        end else begin
          drain_beat_r <= drain_beat_r + 1'b1;
        end
        frame_beat_r <= beat_last ? '0 : frame_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_beat) begin
      c0_tag_r <= '{
          first: (frame_beat_r == '0),
          last: beat_last,
          err: slot_err_r[drain_slot_r],
          frame: frame
      };
    end
    if (c0_valid_r) begin
      tag_r <= c0_tag_r;
    end
  end

  // ==========================================================================
  // Realignment and packing
  // ==========================================================================

  logic        [      CHUNK_W-1:0] prev_r;
  logic        [      CHUNK_W-1:0] low_r;
  logic        [FRAME_BEATS_W-1:0] chunk_r;
  logic                            frame_err_r;
  frame_t                          cur_frame;
  logic                            chunk_valid;
  logic        [      CHUNK_W-1:0] chunk;
  // verilator lint_off UNUSEDSIGNAL
  logic        [    2*CHUNK_W-1:0] joined;
  // verilator lint_on UNUSEDSIGNAL
  logic                            word_valid;
  logic                            word_eof;
  logic                            word_err;
  nk_word_t                        word;
  nk_rx_meta_t                     meta;
  logic                            out_valid;
  logic        [        OUT_W-1:0] out_data;

  assign cur_frame   = (c1_valid_r && tag_r.first) ? tag_r.frame : cur_r;
  assign chunk_valid = flush_r || (c1_valid_r && !tag_r.first);
  assign joined      = {(flush_r ? CHUNK_W'(0) : ram_rdata), prev_r} >> (8 * cur_frame.offset);
  assign chunk       = joined[CHUNK_W-1:0];

  assign word_eof    = (chunk_r == cur_frame.chunks - 1'b1);
  assign word_valid  = chunk_valid && (chunk_r[0] || word_eof);
  assign word_err    = frame_err_r || (c1_valid_r && tag_r.err) || drain[cur_frame.ring];

  always_comb begin
    word        = '0;
    word.data   = chunk_r[0] ? {chunk, low_r} : {CHUNK_W'(0), chunk};
    word.sof    = (chunk_r[FRAME_BEATS_W-1:1] == '0);
    word.eof    = word_eof;
    word.nbytes = WORD_NB_W'(WORD_BYTES);
    if (word_eof && cur_frame.len[4:0] != '0) begin
      word.nbytes = WORD_NB_W'(cur_frame.len[4:0]);
    end
    word.err      = word_eof && word_err;
    word.err_code = RXERR_CODE;
    meta.ts       = {i_now.ns, i_now.frac[TIME_FRAC_W-1-:TS_FRAC_W]};
    meta.ts_mono  = {i_now_mono.ns, i_now_mono.frac[TIME_FRAC_W-1-:TS_FRAC_W]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r     <= 1'b0;
      chunk_r     <= '0;
      frame_err_r <= 1'b0;
    end else begin
      flush_r <= c1_valid_r && tag_r.last && tag_r.frame.flush;
      if (c1_valid_r && tag_r.first) begin
        chunk_r     <= '0;
        frame_err_r <= tag_r.err;
      end else begin
        if (chunk_valid) begin
          chunk_r <= chunk_r + 1'b1;
        end
        if (c1_valid_r && tag_r.err) begin
          frame_err_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_valid_r) begin
      prev_r <= ram_rdata;
    end
    if (c1_valid_r && tag_r.first) begin
      cur_r <= tag_r.frame;
    end
    if (chunk_valid && !chunk_r[0]) begin
      low_r <= chunk;
    end
  end

  // Meta is taken with the first word only, and is stamped as it enters
  assign out_valid = word_valid;
  assign out_data  = {word, meta};

  nk_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(out_valid),
      .i_wr_data (out_data),
      // verilator lint_off PINCONNECTEMPTY
      .o_wr_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .o_rd_valid(o_rx_valid),
      .o_rd_data ({o_rx_word, o_rx_meta}),
      .i_rd_ready(i_rx_ready),
      .o_count   (out_count)
  );

  // ==========================================================================
  // Frame completion
  // ==========================================================================

  logic   end_valid;
  logic   end_keep;
  // verilator lint_off UNUSEDSIGNAL
  frame_t end_frame;
  // verilator lint_on UNUSEDSIGNAL

  assign end_valid = bad_done || (word_valid && word_eof);
  assign end_frame = bad_done ? frame : cur_frame;
  assign end_keep  = bad_done ? !drain[frame.ring] : !word_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done       <= '0;
      o_cons_inc   <= '0;
      o_len_error  <= 1'b0;
      o_code_error <= 1'b0;
      o_rx_len_ev  <= '0;
    end else begin
      o_done       <= '0;
      o_cons_inc   <= '0;
      o_len_error  <= 1'b0;
      o_code_error <= 1'b0;
      o_rx_len_ev  <= '0;
      if (end_valid) begin
        o_done[end_frame.ring]     <= 1'b1;
        o_cons_inc[end_frame.ring] <= end_keep;
        o_len_error                <= end_keep && bad_done;
        o_code_error               <= !end_keep && !bad_done;
        o_rx_len_ev.valid          <= end_keep && !bad_done;
        o_rx_len_ev.len            <= end_frame.len + LEN_W'(FCS_BYTES);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ar_valid && !ar_taken |=> o_ar_valid && $stable(
      o_ar
  ))
  else $error("nk_host_tx: read request changed before it was taken");

  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ar_valid |-> 32'(o_ar.addr[11:0]) + BEAT_BYTES * (32'(o_ar.len) + 1) <= 4096)
  else $error("nk_host_tx: frame read crosses a 4 KiB page");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid |-> 32'(out_count) < OUT_DEPTH)
  else $error("nk_host_tx: output FIFO overflows");

  a_slot_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r_take |-> BURST_W'(slot_fill_r[r_slot]) < slot_beats_r[r_slot])
  else $error("nk_host_tx: more beats than the burst asked for");

  a_slot_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r_take && i_r_last |-> BURST_W'(slot_fill_r[r_slot]) == slot_beats_r[r_slot] - 1'b1)
  else $error("nk_host_tx: burst ended early");

  a_drain_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_beat |-> slot_busy_r[drain_slot_r])
  else $error("nk_host_tx: read-out of a free slot");

  a_rx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rx_valid && !i_rx_ready |=> o_rx_valid && $stable(
      o_rx_word
  ))
  else $error("nk_host_tx: ingress word changed while stalled");

  a_no_double_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bad_done && word_valid))
  else $error("nk_host_tx: two frames finished in one cycle");
`endif

endmodule
