// ============================================================================
// nk_mac_tx_count.sv : sent and lost frame counts of the transmit MAC
// ============================================================================

module nk_mac_tx_count
  import nk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tx_clk,
    input logic i_tx_rst_n,
    // Core reset as seen at the transmit clock
    input logic i_core_alive,

    // Frame ends on the pins, in the transmit domain
    input logic i_end,
    input logic i_end_good,
    input logic i_end_timed,

    // Words taken into the two crossings
    input logic     i_untimed_take,
    input logic     i_timed_take,
    input nk_word_t i_untimed_word,
    input nk_word_t i_timed_word,
    // Last good word of a frame offered while the port is down
    input logic     i_lost_eof,

    input  logic i_link,
    output logic o_link_up,
    output logic o_untimed_room,
    output logic o_timed_room,

    output logic       o_sent,
    output logic       o_drain,
    output nk_len_ev_t o_tx_len_ev
);

  localparam int PEND_DEPTH = 8;
  localparam int SETTLE_CYCLES = 192;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int DRAIN_PEND_W = 3;

  typedef enum logic [1:0] {
    LINK_FLUSH  = 2'd0,
    LINK_UP     = 2'd1,
    LINK_SETTLE = 2'd2
  } link_state_e;

  typedef struct packed {
    logic [LEN_W-1:0] len;
    logic             poisoned;
  } pend_t;

  // ==========================================================================
  // Frame ends into the core
  // ==========================================================================

  logic [1:0][1:0] end_tx;
  logic [1:0][1:0] end_core;

  // Indexed by stream (1 timed) and result (1 good)
  always_comb begin
    for (int stream = 0; stream < 2; stream++) begin
      for (int result = 0; result < 2; result++) begin
        end_tx[stream][result] = i_end && (i_end_timed == stream[0]) && (i_end_good == result[0]);
      end
    end
  end

  // The core side takes the core reset alone, so a transmit reset never cuts
  // a report on its way, and a frame whose end left the pins counts as sent
  for (genvar stream = 0; stream < 2; stream++) begin : g_stream_sync
    for (genvar result = 0; result < 2; result++) begin : g_result_sync
      nk_sync_pulse u_end_sync (
          .i_src_clk  (i_tx_clk),
          .i_src_rst_n(i_tx_rst_n),
          .i_dst_alive(i_core_alive),
          .i_pulse    (end_tx[stream][result]),
          .i_dst_clk  (i_clk),
          .i_dst_rst_n(i_rst_n),
          .o_pulse    (end_core[stream][result])
      );
    end
  end

  // ==========================================================================
  // Frames in the MAC, per stream
  // ==========================================================================

  logic     [1:0]            take;
  nk_word_t [1:0]            word;
  logic     [1:0][LEN_W-1:0] len_acc_r;
  logic     [1:0][LEN_W-1:0] len_frame;
  logic     [1:0]            push;
  pend_t    [1:0]            pend_in;
  logic     [1:0]            room;
  logic     [1:0]            pend_valid;
  pend_t    [1:0]            pend_head;
  logic     [1:0]            pop;

  assign take = {i_timed_take, i_untimed_take};
  assign word = {i_timed_word, i_untimed_word};

  for (genvar stream = 0; stream < 2; stream++) begin : g_pend
    // The count starts at the FCS length, so one adder lies between the
    // word input and the pending FIFO.
    assign len_frame[stream] = (word[stream].sof ? LEN_W'(FCS_BYTES) : len_acc_r[stream])
                             + LEN_W'(word[stream].nbytes);
    assign push[stream] = take[stream] && word[stream].eof;
    assign pend_in[stream] = '{
            len: len_frame[stream],
            poisoned: word[stream].err
        };

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        len_acc_r[stream] <= LEN_W'(FCS_BYTES);
      end else if (take[stream]) begin
        len_acc_r[stream] <= len_frame[stream];
      end
    end

    nk_fifo #(
        .WIDTH($bits(pend_t)),
        .DEPTH(PEND_DEPTH)
    ) u_pend_fifo (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_wr_valid(push[stream]),
        .i_wr_data (pend_in[stream]),
        .o_wr_ready(room[stream]),
        .o_rd_valid(pend_valid[stream]),
        .o_rd_data (pend_head[stream]),
        .i_rd_ready(pop[stream]),
        // verilator lint_off PINCONNECTEMPTY
        .o_count   ()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  assign o_untimed_room = room[0];
  assign o_timed_room   = room[1];

  // ==========================================================================
  // Link and flush
  // ==========================================================================

  // The core sees the link down until every frame ended on the pins before
  // the link fell has been reported, and the frames still held are then
  // counted as drained. The settle covers the longest report delay, a GMII
  // frame that ends in an error column two columns after the link falls,
  // about 110 core cycles.
  link_state_e                state_r;
  logic        [SETTLE_W-1:0] settle_r;
  logic                       flushing;

  assign flushing = (state_r == LINK_FLUSH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= LINK_FLUSH;
      settle_r  <= '0;
      o_link_up <= 1'b0;
    end else begin
      case (state_r)
        LINK_UP: begin
          if (!i_link) begin
            state_r  <= LINK_SETTLE;
            settle_r <= '0;
          end
        end
        LINK_SETTLE: begin
          settle_r <= settle_r + 1'b1;
          if (settle_r == SETTLE_W'(SETTLE_CYCLES - 1)) begin
            state_r <= LINK_FLUSH;
          end
        end
        default: begin
          if (i_link && !pend_valid[0] && !pend_valid[1]) begin
            state_r <= LINK_UP;
          end
        end
      endcase
      o_link_up <= (state_r == LINK_UP) ? i_link
                 : (flushing && i_link && !pend_valid[0] && !pend_valid[1]);
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  // Each stream holds one report, because its frames end at least eight port
  // cycles apart, and the untimed stream is served first
  logic  [1:0] held_r;
  logic  [1:0] held_good_r;
  logic  [1:0] serve;
  logic        serve_good;
  logic        serve_stream;
  logic        serve_valid;
  pend_t       served;

  always_comb begin
    serve = '0;
    if (held_r[0]) begin
      serve[0] = 1'b1;
    end else if (held_r[1]) begin
      serve[1] = 1'b1;
    end else if (flushing) begin
      serve[0] = pend_valid[0];
      serve[1] = !pend_valid[0] && pend_valid[1];
    end
  end

  assign serve_valid  = serve != '0;
  assign serve_stream = serve[1];
  assign serve_good   = held_r[serve_stream] && held_good_r[serve_stream];
  assign served       = pend_head[serve_stream];

  // A report that finds no frame held is of a frame cut before its last
  // word was taken, which the egress counts itself
  assign pop          = serve & pend_valid;

  for (genvar stream = 0; stream < 2; stream++) begin : g_held
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r[stream]      <= 1'b0;
        held_good_r[stream] <= 1'b0;
      end else if (end_core[stream] != '0) begin
        held_r[stream]      <= 1'b1;
        held_good_r[stream] <= end_core[stream][1];
      end else if (serve[stream]) begin
        held_r[stream] <= 1'b0;
      end
    end
  end

  // A poisoned frame was counted by the egress when it was handed over
  logic                    counted;
  logic                    drain_now;
  logic [DRAIN_PEND_W-1:0] drain_pend_r;

  assign counted   = serve_valid && pend_valid[serve_stream] && !served.poisoned;
  assign drain_now = counted && !serve_good;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_pend_r <= '0;
    end else begin
      drain_pend_r <= drain_pend_r + DRAIN_PEND_W'(drain_now) + DRAIN_PEND_W'(i_lost_eof)
                    - DRAIN_PEND_W'(drain_pend_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sent            <= 1'b0;
      o_drain           <= 1'b0;
      o_tx_len_ev.valid <= 1'b0;
    end else begin
      o_sent            <= counted && serve_good;
      o_drain           <= drain_pend_r != '0;
      o_tx_len_ev.valid <= counted && serve_good;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tx_len_ev.len <= served.len;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push & ~room) == '0)
  else $error("nk_mac_tx_count: frame taken without room for its count");

  a_report_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((end_core[0] != '0) -> !held_r[0] || serve[0])
                   && ((end_core[1] != '0) -> !held_r[1] || serve[1]))
  else $error("nk_mac_tx_count: frame end reported before the last one was served");

  a_good_end_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   serve_valid && serve_good |-> pend_valid[serve_stream])
  else $error("nk_mac_tx_count: good frame end with no frame held");

  a_no_report_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flushing |-> end_core == '0)
  else $error("nk_mac_tx_count: frame end reported after the settle");

  a_drain_pend_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_pend_r != '1);
`endif

endmodule
