// ============================================================================
// nk_host_rx.sv : frames from port 8 written to the host receive rings
// ============================================================================

module nk_host_rx
  import nk_pkg::*;
  import nk_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Frames from the port 8 egress, whose error codes are not needed
    input  logic          i_tx_valid,
    input  nk_word_t      i_tx_word,
    input  nk_host_meta_t i_tx_meta,
    output logic          o_tx_ready,

    // Receive ring descriptors
    input  logic          [NUM_HOST_RINGS-1:0]                 i_head_valid,
    input  nk_host_desc_t [NUM_HOST_RINGS-1:0]                 i_head,
    input  logic          [NUM_HOST_RINGS-1:0][DESC_CNT_W-1:0] i_head_count,
    output logic          [NUM_HOST_RINGS-1:0]                 o_pop,
    input  logic          [NUM_HOST_RINGS-1:0]                 i_drain,
    input  logic          [NUM_HOST_RINGS-1:0]                 i_desc_stop,
    output logic          [NUM_HOST_RINGS-1:0]                 o_ring_ok,

    // Receive ring registers, of which the base is not needed here
    input logic                              i_host_enable,
    // verilator lint_off UNUSEDSIGNAL
    input nk_ring_cfg_t [NUM_HOST_RINGS-1:0] i_ring_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Write channels
    output logic                           o_aw_valid,
    output nk_axi_req_t                    o_aw,
    input  logic                           i_aw_ready,
    output logic                           o_w_valid,
    output logic        [  AXI_DATA_W-1:0] o_w_data,
    output logic        [AXI_DATA_W/8-1:0] o_w_strb,
    output logic                           o_w_last,
    input  logic                           i_w_ready,
    input  logic                           i_b_valid,
    input  logic        [             1:0] i_b_resp,
    output logic                           o_b_ready,

    // Ring and statistics events
    output logic       [NUM_HOST_RINGS-1:0] o_done,
    output logic       [NUM_HOST_RINGS-1:0] o_cons_inc,
    output logic       [NUM_HOST_RINGS-1:0] o_stop,
    output logic       [NUM_HOST_RINGS-1:0] o_desc_stop,
    output logic                            o_axi_error,
    output logic                            o_drop,
    output logic                            o_drain_drop,
    output nk_len_ev_t                      o_tx_len_ev
);

  localparam int BEAT_DEPTH = 128;
  localparam int FRAME_DEPTH = 8;
  localparam int TAG_DEPTH = 16;
  localparam int CHUNK_W = AXI_DATA_W;
  localparam int STRB_W = AXI_DATA_W / 8;
  localparam int POS_W = LEN_W + 1;
  localparam int CLAIM_W = $clog2(FRAME_DEPTH + 1);

  typedef struct packed {
    logic [CHUNK_W-1:0] data;
    logic [STRB_W-1:0]  strb;
  } beat_t;

  // A received frame, waiting for its data writes
  typedef struct packed {
    logic [1:0]                     ring;
    logic                           keep;
    logic                           claimed;
    logic                           count_drop;
    logic                           count_cut;
    logic                           has_data;
    logic [IDX_W-1:0]               idx;
    logic [AXI_ADDR_W-1:DESC_OFF_W] slot;
    logic [AXI_ADDR_W-1:0]          addr;
    logic [LEN_W-1:0]               len;
    logic [PORT_W-1:0]              in_port;
    logic [VL_W-1:0]                vl;
    nk_ts_t                         ts;
  } frame_t;

  // Write response bookkeeping, one per burst in issue order
  typedef struct packed {
    logic             wb;
    logic [1:0]       ring;
    logic [LEN_W-1:0] len;
  } btag_t;

  typedef struct packed {
    logic               wb;
    logic [BURST_W-1:0] beats;
  } worder_t;

  // ==========================================================================
  // Chunk sequencer
  // ==========================================================================

  // A word is cut into two 16-byte chunks, one per cycle, and each chunk
  // gives one beat shifted to the buffer's byte offset. A frame that spills
  // past its last chunk needs one more beat.

  typedef enum logic [1:0] {
    PH_LOW,
    PH_HIGH,
    PH_FLUSH
  } phase_e;

  logic                               in_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  nk_word_t                           in_word_r;
  // verilator lint_on UNUSEDSIGNAL
  nk_host_meta_t                      in_meta_r;
  logic                               in_ready;
  logic                               in_free;
  logic                               skid_valid_r;
  nk_word_t                           skid_word_r;
  nk_host_meta_t                      skid_meta_r;
  phase_e                             phase_r;
  logic                               fr_keep_r;
  logic                               fr_long_r;
  logic                               fr_err_r;
  logic          [               1:0] fr_ring_r;
  nk_host_desc_t                      fr_desc_r;
  nk_host_meta_t                      fr_meta_r;
  logic          [         POS_W-1:0] pos_r;
  logic          [         POS_W-1:0] fr_len_r;
  logic          [ FRAME_BEATS_W-1:0] fr_beats_r;
  logic          [       CHUNK_W-1:0] prev_data_r;
  logic          [        STRB_W-1:0] prev_mask_r;

  logic                               beat_room;
  logic                               frame_room;
  logic                               start_room;
  logic                               end_room;
  logic                               room;
  logic                               stray;
  logic                               fr_active_r;
  logic                               single;
  logic                               step;
  logic                               sof_now;
  logic          [               1:0] ring;
  logic          [               1:0] sof_ring;
  logic                               head_wait;
  logic                               keep;
  nk_host_desc_t                      desc;
  logic          [    BEAT_OFF_W-1:0] offset;
  logic          [       CHUNK_W-1:0] chunk;
  logic          [               4:0] chunk_bytes;
  logic          [        STRB_W-1:0] chunk_mask;
  logic                               final_chunk;
  logic                               spill;
  logic          [       CHUNK_W-1:0] prev_data;
  logic          [        STRB_W-1:0] prev_mask;
  // verilator lint_off UNUSEDSIGNAL
  logic          [     2*CHUNK_W-1:0] joined;
  logic          [      2*STRB_W-1:0] joined_mask;
  // verilator lint_on UNUSEDSIGNAL
  logic          [         POS_W-1:0] pos;
  logic          [         POS_W-1:0] through;
  logic                               long_now;
  logic                               long;
  logic                               beat_push;
  beat_t                              beat;
  logic                               frame_end;
  logic          [         POS_W-1:0] end_len;
  logic                               end_err;
  logic          [ FRAME_BEATS_W-1:0] end_beats;
  logic                               still_head;
  logic                               end_ok;
  logic          [NUM_HOST_RINGS-1:0] pop_next;
  logic          [NUM_HOST_RINGS-1:0] head_valid;
  logic          [NUM_HOST_RINGS-1:0] drain;
  logic          [NUM_HOST_RINGS-1:0] takes_r;
  logic          [       CLAIM_W-1:0] claims_r;
  logic                               claims_full;
  logic                               down_r;
  logic                               in_cut_r;
  logic                               skid_cut_r;
  logic                               fr_cut_r;
  logic                               cut;
  logic                               sof_wait;

  // The descriptor unit leaves out this unit's stop pulse, so that none of its
  // inputs reaches its ring outputs, and it is folded in here
  assign head_valid = i_head_valid & ~o_stop;
  assign drain      = i_drain | o_stop;

  // Port 8 is down while HOST_CTRL.ENABLE is clear. The enable is registered
  // first, as the egress does, to keep it off the input ready.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_r <= 1'b1;
    end else begin
      down_r <= !i_host_enable;
    end
  end

  // Input stage
  // The egress word and its metadata are registered before the ring choice,
  // because the descriptor pick behind the class is too long to follow an
  // input in the same cycle. The ready comes from a flop, because the ring
  // heads arrive too late for it. A word taken while the stage is full
  // waits in a skid register.
  assign in_free    = !in_valid_r || in_ready;
  assign o_tx_ready = !skid_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r   <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (in_free) begin
        in_valid_r <= skid_valid_r || i_tx_valid;
      end
      if (skid_valid_r) begin
        skid_valid_r <= !in_free;
      end else begin
        skid_valid_r <= i_tx_valid && !in_free;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_free && skid_valid_r) begin
      in_word_r <= skid_word_r;
      in_meta_r <= skid_meta_r;
    end else if (in_free && i_tx_valid) begin
      in_word_r <= i_tx_word;
      in_meta_r <= i_tx_meta;
    end
    if (!skid_valid_r && i_tx_valid) begin
      skid_word_r <= i_tx_word;
      skid_meta_r <= i_tx_meta;
    end
  end

  // Words held while the link is down
  // A frame that has not taken its descriptor when port 8 goes down is cut,
  // even if all of it is already here, so that it is not written once the
  // ring comes back. The egress marks every word that it passes after the
  // link down with an error, so a frame whose first word carries one is cut
  // too.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_cut_r   <= 1'b0;
      skid_cut_r <= 1'b0;
      fr_cut_r   <= 1'b0;
    end else begin
      if (in_free && skid_valid_r) begin
        in_cut_r <= skid_cut_r || down_r;
      end else if (in_free && i_tx_valid) begin
        in_cut_r <= down_r;
      end else begin
        in_cut_r <= in_cut_r || down_r;
      end
      if (!skid_valid_r && i_tx_valid) begin
        skid_cut_r <= down_r;
      end else begin
        skid_cut_r <= skid_cut_r || down_r;
      end
      if (step && sof_now) begin
        fr_cut_r <= cut;
      end else begin
        fr_cut_r <= fr_cut_r || down_r;
      end
    end
  end

  // Registered ring heads
  // A frame takes its descriptor from a copy of its ring head made a cycle
  // earlier, because the descriptor FIFO read is too long to reach the beat
  // FIFO in the same cycle. The copy is stale for two cycles after a pop (the
  // pop is registered) and for one after the FIFO was empty, and a frame of
  // that ring waits at its first chunk meanwhile.
  nk_host_desc_t [NUM_HOST_RINGS-1:0] shown_r;
  logic          [NUM_HOST_RINGS-1:0] shown_ok_r;
  logic          [NUM_HOST_RINGS-1:0] filled;

  for (genvar c = 0; c < NUM_HOST_RINGS; c++) begin : g_filled
    assign filled[c] = (i_head_count[c] != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shown_ok_r <= '0;
    end else begin
      shown_ok_r <= filled & ~pop_next & ~o_pop;
    end
    shown_r <= i_head;
  end

  // A word outside any frame is taken and ignored
  assign single    = in_word_r.eof && (in_word_r.nbytes <= WORD_NB_W'(BEAT_BYTES));
  assign sof_now   = (phase_r == PH_LOW) && in_word_r.sof;
  assign sof_ring  = rx_ring_of(in_meta_r.cls);
  assign cut       = (sof_now ? (in_cut_r || in_word_r.err) : fr_cut_r) || down_r;
  assign head_wait = sof_now && !cut && sof_wait;
  assign room      = beat_room && frame_room && start_room && end_room && !head_wait;
  assign stray     = (phase_r == PH_LOW) && !in_word_r.sof && !fr_active_r;
  assign step      = (phase_r == PH_FLUSH) ? room : (in_valid_r && room && !stray);
  assign in_ready  = stray || (room && ((phase_r == PH_HIGH) || ((phase_r == PH_LOW) && single)));

  // Ring and descriptor are chosen at the first chunk of a frame
  assign ring      = sof_now ? sof_ring : fr_ring_r;
  assign keep      = sof_now ? (head_valid[sof_ring] && !cut) : fr_keep_r;
  assign desc      = sof_now ? shown_r[sof_ring] : fr_desc_r;
  assign offset    = desc.addr[BEAT_OFF_W-1:0];
  assign pos       = sof_now ? '0 : pos_r;

  always_comb begin
    chunk       = '0;
    chunk_bytes = '0;
    final_chunk = 1'b0;
    case (phase_r)
      PH_LOW: begin
        chunk       = in_word_r.data[CHUNK_W-1:0];
        chunk_bytes = single ? 5'(in_word_r.nbytes) : 5'(BEAT_BYTES);
        final_chunk = single;
      end
      PH_HIGH: begin
        chunk = in_word_r.data[WORD_W-1:CHUNK_W];
        chunk_bytes = in_word_r.eof ? 5'(in_word_r.nbytes - WORD_NB_W'(BEAT_BYTES)) : 5'(BEAT_BYTES);
        final_chunk = in_word_r.eof;
      end
      default: ;
    endcase
  end

  assign chunk_mask = STRB_W'((17'd1 << chunk_bytes) - 1'b1);
  assign prev_data = sof_now ? '0 : prev_data_r;
  assign prev_mask = sof_now ? '0 : prev_mask_r;
  assign joined = {chunk, prev_data} >> (8 * (BEAT_BYTES - int'(offset)));
  assign joined_mask = {chunk_mask, prev_mask} >> (BEAT_BYTES - int'(offset));
  assign spill = (5'(offset) + chunk_bytes) > 5'(BEAT_BYTES);

  // Frame bytes up to the end of this beat, checked against the buffer size
  assign through  = (phase_r == PH_FLUSH) ? fr_len_r
                  : pos + POS_W'((chunk_bytes < 5'(BEAT_BYTES - int'(offset))) ? chunk_bytes
                                 : 5'(BEAT_BYTES - int'(offset)));
  assign long_now = through > POS_W'(desc.len);
  assign long = (!sof_now && fr_long_r) || long_now;

  assign beat.data = joined[CHUNK_W-1:0];
  assign beat.strb = joined_mask[STRB_W-1:0];
  assign beat_push = step && keep && !long && (beat.strb != '0);

  assign frame_end = step && ((phase_r == PH_FLUSH) || (final_chunk && !spill));
  assign end_len = (phase_r == PH_FLUSH) ? fr_len_r : pos + POS_W'(chunk_bytes);
  assign end_err = (phase_r == PH_FLUSH) ? fr_err_r : in_word_r.err;
  assign end_beats = fr_beats_r + FRAME_BEATS_W'(beat_push);

  // The descriptor is used only if it is still the head of a usable ring. At
  // the first chunk it is the head whenever it is kept.
  assign still_head = sof_now
                      || (head_valid[fr_ring_r] && (i_head[fr_ring_r].idx == fr_desc_r.idx));
  assign end_ok = keep && !long && !end_err && (end_len <= POS_W'(desc.len)) && still_head && !cut;

  for (genvar c = 0; c < NUM_HOST_RINGS; c++) begin : g_pop
    assign pop_next[c] = frame_end && end_ok && (ring == 2'(c));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pop <= '0;
    end else begin
      o_pop <= pop_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= PH_LOW;
      fr_active_r <= 1'b0;
      fr_keep_r   <= 1'b0;
      fr_long_r   <= 1'b0;
      fr_err_r    <= 1'b0;
      fr_ring_r   <= '0;
      pos_r       <= '0;
      fr_len_r    <= '0;
      fr_beats_r  <= '0;
    end else if (step) begin
      fr_active_r <= !frame_end;
      fr_long_r   <= long;
      fr_beats_r  <= frame_end ? '0 : end_beats;
      prev_mask_r <= chunk_mask;
      if (sof_now) begin
        fr_keep_r <= keep;
        fr_ring_r <= ring;
      end
      case (phase_r)
        PH_LOW: begin
          pos_r   <= pos + POS_W'(BEAT_BYTES);
          phase_r <= single ? (spill ? PH_FLUSH : PH_LOW) : PH_HIGH;
        end
        PH_HIGH: begin
          pos_r   <= pos + POS_W'(BEAT_BYTES);
          phase_r <= (in_word_r.eof && spill) ? PH_FLUSH : PH_LOW;
        end
        default: begin
          phase_r <= PH_LOW;
        end
      endcase
      if (final_chunk) begin
        fr_len_r <= end_len;
        fr_err_r <= in_word_r.err;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      prev_data_r <= chunk;
      if (sof_now) begin
        fr_desc_r <= desc;
        fr_meta_r <= in_meta_r;
      end
    end
  end

  // ==========================================================================
  // Rings that take frames
  // ==========================================================================

  // A ring takes frames while it is active and PROD is ahead of the next
  // descriptor that a frame will take. That index follows this unit's own
  // pops rather than the descriptor FIFO, which is empty while a fetch is
  // outstanding and flushed while the ring waits to resync. It is CONS while
  // no frame of the ring waits for its write-back and while a stopped ring
  // drains. A descriptor counts as taken at its pop, because a frame too
  // long for it leaves it in place.
  //
  // The flag is registered, so the egress sees a change a cycle late. A
  // frame that it sends to a ring that has just stopped or run out is
  // released at its first chunk here, and a register write that lets a ring
  // take frames is answered on AXI4-Lite after the flag has followed.
  for (genvar c = 0; c < NUM_HOST_RINGS; c++) begin : g_take
    logic [  IDX_W-1:0] take_r;
    logic [  IDX_W-1:0] take_base;
    logic [  IDX_W-1:0] take_next;
    logic [CLAIM_W-1:0] inflight_r;
    logic [CLAIM_W-1:0] inflight_left;
    logic               active;

    assign active = i_host_enable && i_ring_cfg[c].enable && i_ring_cfg[c].sized
                    && !i_ring_cfg[c].stopped && !i_desc_stop[c] && !o_stop[c];
    assign take_base = (drain[c] || (inflight_r == '0)) ? i_ring_cfg[c].cons : take_r;
    assign take_next = (take_base + 1'b1) & i_ring_cfg[c].mask;
    assign inflight_left = inflight_r - CLAIM_W'(o_done[c]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        take_r     <= '0;
        inflight_r <= '0;
        takes_r[c] <= 1'b0;
      end else begin
        take_r     <= pop_next[c] ? take_next : take_base;
        inflight_r <= pop_next[c] ? inflight_left + 1'b1 : inflight_left;
        takes_r[c] <= active && (i_ring_cfg[c].prod != take_r);
      end
    end
  end

  assign o_ring_ok = takes_r;

  // A frame waits at its first chunk for a fresh copy of its ring head, for
  // a descriptor of a ring that takes frames but shows none, and while eight
  // frames hold a descriptor. A cut frame never waits.
  logic [NUM_HOST_RINGS-1:0] ring_wait;

  for (genvar c = 0; c < NUM_HOST_RINGS; c++) begin : g_wait
    assign ring_wait[c] = head_valid[c] ? !shown_ok_r[c] : takes_r[c];
  end

  assign sof_wait = claims_full || ring_wait[sof_ring];

  // ==========================================================================
  // Beat, start, end and frame FIFOs
  // ==========================================================================

  logic                       beat_valid;
  beat_t                      beat_head;
  logic                       beat_pop;
  logic                       start_valid;
  logic   [  BEAT_ADDR_W-1:0] start_addr;
  logic                       start_pop;
  logic                       end_valid;
  logic   [FRAME_BEATS_W-1:0] end_head;
  logic                       end_pop;
  frame_t                     frame_in;
  logic                       frame_valid;
  frame_t                     frame;
  logic                       frame_pop;

  always_comb begin
    frame_in            = '0;
    frame_in.ring       = ring;
    frame_in.keep       = end_ok;
    frame_in.claimed    = keep;
    frame_in.count_drop = !end_ok && !end_err && !cut;
    frame_in.count_cut  = !end_ok && !end_err && cut;
    frame_in.has_data   = keep && (end_beats != '0);
    frame_in.idx        = desc.idx;
    frame_in.slot       = desc.slot;
    frame_in.addr       = desc.addr;
    frame_in.len        = LEN_W'(end_len);
    frame_in.in_port    = sof_now ? in_meta_r.in_port : fr_meta_r.in_port;
    frame_in.vl         = sof_now ? in_meta_r.vl : fr_meta_r.vl;
    frame_in.ts         = sof_now ? in_meta_r.ts : fr_meta_r.ts;
    if ((sof_now ? in_meta_r.cls : fr_meta_r.cls) == CLASS_BE) begin
      frame_in.vl = '0;
    end
  end

  nk_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(beat_push),
      .i_wr_data (beat),
      .o_wr_ready(beat_room),
      .o_rd_valid(beat_valid),
      .o_rd_data (beat_head),
      .i_rd_ready(beat_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  nk_fifo #(
      .WIDTH(BEAT_ADDR_W),
      .DEPTH(FRAME_DEPTH)
  ) u_start_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(step && sof_now && keep),
      .i_wr_data (desc.addr[AXI_ADDR_W-1:BEAT_OFF_W]),
      .o_wr_ready(start_room),
      .o_rd_valid(start_valid),
      .o_rd_data (start_addr),
      .i_rd_ready(start_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  nk_fifo #(
      .WIDTH(FRAME_BEATS_W),
      .DEPTH(FRAME_DEPTH)
  ) u_end_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(frame_end && keep),
      .i_wr_data (end_beats),
      .o_wr_ready(end_room),
      .o_rd_valid(end_valid),
      .o_rd_data (end_head),
      .i_rd_ready(end_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  nk_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(FRAME_DEPTH)
  ) u_frame_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(frame_end),
      .i_wr_data (frame_in),
      .o_wr_ready(frame_room),
      .o_rd_valid(frame_valid),
      .o_rd_data (frame),
      .i_rd_ready(frame_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ==========================================================================
  // Data bursts
  // ==========================================================================

  // A burst is issued once its beats are all waiting, or once the frame's
  // end is known. Bursts stop at 512-byte boundaries.

  logic    [  BEAT_ADDR_W-1:0] addr_r;
  logic                        fresh_r;
  logic    [FRAME_BEATS_W-1:0] issued_r;
  logic    [  FRAME_BEATS_W:0] avail_r;
  logic    [  FRAME_BEATS_W:0] avail_left;
  logic    [  BEAT_ADDR_W-1:0] cur_addr;
  logic    [      BURST_W-1:0] to_boundary;
  logic    [FRAME_BEATS_W-1:0] remaining;
  logic                        data_want;
  logic    [      BURST_W-1:0] data_beats;
  logic    [      BURST_W-1:0] bursts_r;
  logic                        count_room;
  logic                        data_issue;
  logic                        aw_free;
  logic                        tag_room;
  logic                        order_room;
  worder_t                     order_in;
  worder_t                     aw_order_r;
  logic                        wb_valid;
  // verilator lint_off UNUSEDSIGNAL
  frame_t                      wb_head;
  // verilator lint_on UNUSEDSIGNAL
  logic                        wb_issue;
  logic                        wbdata_room;

  // The beat push comes late, so it picks between two sums
  assign avail_left  = avail_r - (data_issue ? (FRAME_BEATS_W + 1)'(data_beats) : '0);
  assign cur_addr    = fresh_r ? start_addr : addr_r;
  assign to_boundary = BURST_W'(SLOT_BEATS) - BURST_W'(cur_addr[SLOT_BEAT_W-1:0]);
  assign remaining   = end_head - issued_r;

  always_comb begin
    data_want  = 1'b0;
    data_beats = to_boundary;
    if (start_valid && end_valid && remaining != '0) begin
      data_want = 1'b1;
      if (remaining <= FRAME_BEATS_W'(to_boundary)) begin
        data_beats = BURST_W'(remaining);
      end
    end else if (start_valid && !end_valid && avail_r >= (FRAME_BEATS_W + 1)'(to_boundary)) begin
      data_want = 1'b1;
    end
  end

  // The burst count of a frame is known once its last burst is out
  assign end_pop   = start_valid && end_valid && (remaining == '0) && count_room;
  assign start_pop = end_pop;

  assign aw_free    = !o_aw_valid || i_aw_ready;
  assign wb_issue   = aw_free && wb_valid && tag_room && wbdata_room;
  assign data_issue = aw_free && !wb_valid && data_want && tag_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r     <= '0;
      fresh_r    <= 1'b1;
      issued_r   <= '0;
      bursts_r   <= '0;
      avail_r    <= '0;
      o_aw_valid <= 1'b0;
      o_aw       <= '0;
      aw_order_r <= '0;
    end else begin
      avail_r <= beat_push ? avail_left + 1'b1 : avail_left;
      if (end_pop) begin
        fresh_r  <= 1'b1;
        issued_r <= '0;
        bursts_r <= '0;
      end else if (data_issue) begin
        fresh_r  <= 1'b0;
        addr_r   <= cur_addr + BEAT_ADDR_W'(data_beats);
        issued_r <= issued_r + FRAME_BEATS_W'(data_beats);
        bursts_r <= bursts_r + 1'b1;
      end

      if (aw_free) begin
        o_aw_valid <= wb_issue || data_issue;
      end
      if (wb_issue || data_issue) begin
        aw_order_r <= order_in;
      end
      if (wb_issue) begin
        o_aw.id   <= '0;
        o_aw.addr <= {wb_head.slot, DESC_OFF_W'(0)};
        o_aw.len  <= 8'(DESC_BEATS - 1);
      end else if (data_issue) begin
        o_aw.id   <= '0;
        o_aw.addr <= {cur_addr, BEAT_OFF_W'(0)};
        o_aw.len  <= 8'(data_beats - 1'b1);
      end
    end
  end

  // ==========================================================================
  // Write data
  // ==========================================================================

  logic                               order_valid;
  worder_t                            order_head;
  logic                               order_pop;
  logic                               wbdata_valid;
  logic    [        1:0][CHUNK_W-1:0] wbdata_head;
  logic    [        1:0][CHUNK_W-1:0] wbdata_in;
  logic                               wbdata_pop;
  logic    [BURST_W-1:0]              wcount_r;
  logic                               w_free;
  logic                               w_load;
  logic                               w_last;
  // The write-back rewrites the whole descriptor, with zero in every bit
  // that holds no field
  always_comb begin
    wbdata_in                    = '0;
    wbdata_in[0][AXI_ADDR_W-1:0] = wb_head.addr;
    wbdata_in[0][95:64]          = 32'(wb_head.len);
    wbdata_in[0][127:96]         = {4'd0, wb_head.vl, 4'd0, wb_head.in_port, 7'd0, 1'b1};
    wbdata_in[1][79:0]           = wb_head.ts;
  end

  // Beats of a burst follow once its address has been taken. The order FIFO
  // holds no more entries than the tag FIFO, so it has room.
  assign order_in = '{wb: wb_issue, beats: wb_issue ? BURST_W'(DESC_BEATS) : data_beats};

  nk_fifo #(
      .WIDTH($bits(worder_t)),
      .DEPTH(TAG_DEPTH)
  ) u_order_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(o_aw_valid && i_aw_ready),
      .i_wr_data (aw_order_r),
      .o_wr_ready(order_room),
      .o_rd_valid(order_valid),
      .o_rd_data (order_head),
      .i_rd_ready(order_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  nk_fifo #(
      .WIDTH(2 * CHUNK_W),
      .DEPTH(4)
  ) u_wbdata_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(wb_issue),
      .i_wr_data (wbdata_in),
      .o_wr_ready(wbdata_room),
      .o_rd_valid(wbdata_valid),
      .o_rd_data (wbdata_head),
      .i_rd_ready(wbdata_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign w_free     = !o_w_valid || i_w_ready;
  assign w_last     = (wcount_r == order_head.beats - 1'b1);
  assign w_load     = w_free && order_valid && (order_head.wb ? wbdata_valid : beat_valid);
  assign order_pop  = w_load && w_last;
  assign beat_pop   = w_load && !order_head.wb;
  assign wbdata_pop = w_load && order_head.wb && w_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_w_valid <= 1'b0;
      o_w_data  <= '0;
      o_w_strb  <= '0;
      o_w_last  <= 1'b0;
      wcount_r  <= '0;
    end else begin
      if (w_free) begin
        o_w_valid <= w_load;
      end
      if (w_load) begin
        wcount_r <= w_last ? '0 : wcount_r + 1'b1;
        o_w_last <= w_last;
        if (order_head.wb) begin
          o_w_data <= wbdata_head[wcount_r[0]];
          o_w_strb <= '1;
        end else begin
          o_w_data <= beat_head.data;
          o_w_strb <= beat_head.strb;
        end
      end
    end
  end

  // ==========================================================================
  // Write responses and completion
  // ==========================================================================

  btag_t               tag_in;
  logic                tag_valid;
  logic                count_valid;
  logic  [BURST_W-1:0] count_head;
  logic  [BURST_W-1:0] answered_r;
  logic  [  BURST_W:0] answered;
  logic                answered_all;
  logic                data_b;
  btag_t               tag;
  logic                b_take;
  logic                b_bad;
  logic                err_acc_r;
  logic                wb_room;
  logic                frame_now;
  logic                frame_fail;
  logic                frame_wb;

  assign tag_in = '{wb: wb_issue, ring: wb_head.ring, len: wb_head.len};

  nk_fifo #(
      .WIDTH($bits(btag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(wb_issue || data_issue),
      .i_wr_data (tag_in),
      .o_wr_ready(tag_room),
      .o_rd_valid(tag_valid),
      .o_rd_data (tag),
      .i_rd_ready(b_take),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  nk_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(TAG_DEPTH)
  ) u_wb_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(frame_wb),
      .i_wr_data (frame),
      .o_wr_ready(wb_room),
      .o_rd_valid(wb_valid),
      .o_rd_data (wb_head),
      .i_rd_ready(wb_issue),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Write-backs go ahead of data bursts, so no more frames can finish than
  // there are bursts outstanding and the write-back FIFO never fills.
  // Responses with no burst outstanding predate a core reset and are dropped.
  assign o_b_ready = 1'b1;
  assign b_take    = i_b_valid && tag_valid;
  assign b_bad     = (i_b_resp != AXI_OKAY);

  nk_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(FRAME_DEPTH)
  ) u_count_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(end_pop && bursts_r != '0),
      .i_wr_data (bursts_r),
      .o_wr_ready(count_room),
      .o_rd_valid(count_valid),
      .o_rd_data (count_head),
      .i_rd_ready(frame_now && frame.has_data),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // A frame is settled once every one of its data bursts is answered, which
  // can be before its burst count is known, or at once when none of it was
  // written. Only one frame settles per cycle.
  assign data_b = b_take && !tag.wb;
  assign answered = (BURST_W + 1)'(answered_r) + (BURST_W + 1)'(data_b);

  // Both sums are compared before the response is known, so that a response
  // input passes through a select only on its way to the write-back FIFO
  assign answered_all = data_b ? ((BURST_W + 1)'(answered_r) + 1'b1 >= (BURST_W + 1)'(count_head))
                               : ((BURST_W + 1)'(answered_r) >= (BURST_W + 1)'(count_head));
  assign frame_now  = frame_valid && (data_b || !b_take)
                      && (!frame.has_data || (count_valid && answered_all));
  assign frame_fail = (frame.has_data && (err_acc_r || (data_b && b_bad))) || drain[frame.ring];
  assign frame_wb = frame_now && frame.keep && !frame_fail;
  assign frame_pop = frame_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_acc_r    <= 1'b0;
      answered_r   <= '0;
      o_done       <= '0;
      o_cons_inc   <= '0;
      o_stop       <= '0;
      o_axi_error  <= 1'b0;
      o_drop       <= 1'b0;
      o_drain_drop <= 1'b0;
      o_tx_len_ev  <= '0;
    end else begin
      o_done       <= '0;
      o_cons_inc   <= '0;
      o_stop       <= '0;
      o_axi_error  <= 1'b0;
      o_drop       <= 1'b0;
      o_drain_drop <= 1'b0;
      o_tx_len_ev  <= '0;

      if (frame_now && frame.has_data) begin
        err_acc_r  <= 1'b0;
        answered_r <= BURST_W'(answered - (BURST_W + 1)'(count_head));
      end else if (data_b) begin
        err_acc_r  <= err_acc_r || b_bad;
        answered_r <= BURST_W'(answered);
      end

      if (frame_now) begin
        if (frame.has_data && (err_acc_r || (data_b && b_bad))) begin
          o_stop[frame.ring] <= 1'b1;
          o_axi_error        <= 1'b1;
        end
        if (!frame_wb) begin
          o_done[frame.ring] <= frame.keep;
          o_drop             <= frame.count_drop || frame.keep;
          o_drain_drop       <= frame.count_cut;
        end
      end

      if (b_take && tag.wb) begin
        o_done[tag.ring] <= 1'b1;
        if (b_bad) begin
          o_stop[tag.ring] <= 1'b1;
          o_axi_error      <= 1'b1;
        end
        if (b_bad || drain[tag.ring]) begin
          o_drop <= 1'b1;
        end else begin
          o_cons_inc[tag.ring] <= 1'b1;
          o_tx_len_ev.valid    <= 1'b1;
          o_tx_len_ev.len      <= tag.len + LEN_W'(FCS_BYTES);
        end
      end
    end
  end

  // Frames holding a descriptor, from their first chunk to their write-back
  // answer or their release. Eight at most, so that no more than eight
  // frames complete after a link down.
  logic claim_take;
  logic claim_done_frame;
  logic claim_done_wb;

  assign claim_take       = step && sof_now && keep;
  assign claim_done_frame = frame_now && frame.claimed && !frame_wb;
  assign claim_done_wb    = b_take && tag.wb;
  assign claims_full      = (claims_r == CLAIM_W'(FRAME_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claims_r <= '0;
    end else begin
      claims_r <= claims_r + CLAIM_W'(claim_take) - CLAIM_W'(claim_done_frame)
                  - CLAIM_W'(claim_done_wb);
    end
  end

  // The copy for the descriptor unit meets no logic on its way
  assign o_desc_stop = o_stop;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ))
  else $error("nk_host_rx: write request changed before it was taken");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      {o_w_data, o_w_strb, o_w_last}
  ))
  else $error("nk_host_rx: write beat changed before it was taken");

  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_aw_valid |-> 32'(o_aw.addr[11:0]) + BEAT_BYTES * (32'(o_aw.len) + 1) <= 4096)
  else $error("nk_host_rx: write burst crosses a 4 KiB page");

  a_shown_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   step && sof_now && keep |-> shown_r[sof_ring] == i_head[sof_ring])
  else $error("nk_host_rx: frame started on a stale copy of its ring head");

  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> beat_room)
  else $error("nk_host_rx: beat FIFO overflows");

  a_frame_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   count_valid |-> frame_valid && frame.has_data)
  else $error("nk_host_rx: burst count with no frame waiting");

  a_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   data_issue |-> avail_r >= (FRAME_BEATS_W + 1)'(data_beats))
  else $error("nk_host_rx: burst issued before its beats arrived");

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aw_valid && i_aw_ready |-> order_room)
  else $error("nk_host_rx: write order FIFO overflows");

  a_wb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_wb |-> wb_room)
  else $error("nk_host_rx: write-back FIFO overflows");

  a_claims :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(claims_r) <= FRAME_DEPTH)
  else $error("nk_host_rx: more than %0d frames hold a descriptor", FRAME_DEPTH);

  // The next descriptor to take, as counted here, is the head that the
  // descriptor unit shows once the pops under way have reached it
  for (genvar c = 0; c < NUM_HOST_RINGS; c++) begin : g_check
    a_take_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     head_valid[c] && !o_pop[c] |-> i_head[c].idx == g_take[c].take_r)
    else $error("nk_host_rx: ring %0d head is not the next descriptor to take", c);
  end
`endif

endmodule
