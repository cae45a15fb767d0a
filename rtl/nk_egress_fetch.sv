// ============================================================================
// nk_egress_fetch.sv : cell fetch and untimed transmit stream
// ============================================================================

module nk_egress_fetch
  import nk_pkg::*;
  import nk_queue_pkg::*;
#(
    parameter int TX_DEPTH  = 8,
    parameter int REL_DEPTH = 4,
    parameter bit WITH_META = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_link_up,
    output logic o_abort,
    output logic o_idle,

    input  logic      i_pick_valid,
    input  nk_qhead_t i_pick,
    output logic      o_pick_ready,

    output logic       o_rd_req_valid,
    output nk_rd_req_t o_rd_req,
    input  logic       i_rd_req_ready,
    input  logic       i_rd_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The queue supplies the length, so only the descriptor's length is checked
    input  nk_rd_rsp_t i_rd_rsp,
    // verilator lint_on UNUSEDSIGNAL

    output logic                  o_rel_valid,
    output logic [CELL_IDX_W-1:0] o_rel_head,
    output logic                  o_rel_drain,
    input  logic                  i_rel_ready,

    output logic          o_tx_valid,
    output nk_word_t      o_tx_word,
    output nk_host_meta_t o_tx_meta,
    input  logic          i_tx_ready,

    output logic o_ecc_abort,
    output logic o_abort_eof
);

  localparam int TXC_W = $clog2(TX_DEPTH + 1);
  localparam int OUTST_W = 3;
  localparam int MAX_OUTSTANDING = 3;

  typedef struct packed {
    logic [CELL_IDX_W-1:0] head;
    logic [LEN_W-1:0]      len;
    logic                  first;
    logic                  last;
    logic [CELL_NB_W-1:0]  last_bytes;
  } tag_t;

  typedef struct packed {
    nk_word_t      word;
    nk_host_meta_t meta;
    logic          ecc;
  } tx_entry_t;

  typedef struct packed {
    logic [CELL_IDX_W-1:0] head;
    logic                  drain;
  } rel_entry_t;

  // ==========================================================================
  // Abort state
  // ==========================================================================

  logic abort_r;
  logic idle;
  logic link_up_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= 1'b0;
      abort_r   <= 1'b1;
    end else begin
      link_up_r <= i_link_up;
      if (!link_up_r) begin
        abort_r <= 1'b1;
      end else if (idle) begin
        abort_r <= 1'b0;
      end
    end
  end

  assign o_abort = abort_r;

  // ==========================================================================
  // Current frame
  // ==========================================================================

  logic                                 cur_valid_r;
  logic       [         CELL_IDX_W-1:0] cur_head_r;
  logic       [              LEN_W-1:0] cur_len_r;
  logic       [         CELL_IDX_W-1:0] cur_next_r;
  logic                                 cur_next_known_r;
  logic       [            CELLS_W-1:0] cur_cells_left_r;
  logic                                 cur_started_r;
  logic                                 req_valid_r;
  nk_rd_req_t                           req_r;
  logic                                 req_last_r;
  logic                                 grant;
  logic                                 req_set;
  logic                                 take;
  logic                                 kill;
  logic                                 kill_eof;
  logic       [            OUTST_W-1:0] outstanding_r;
  logic       [              TXC_W-1:0] committed_r;
  logic                                 rsp_done;
  logic                                 rsp_next;
  logic       [         CELL_IDX_W-1:0] rsp_next_cell;
  logic                                 relq_push_done;
  logic                                 relq_ready;
  logic       [$clog2(REL_DEPTH+1)-1:0] relq_count;
  logic                                 tx_push_synth;
  logic                                 drop_room;
  logic       [         CELL_IDX_W-1:0] req_head_r;
  logic       [              LEN_W-1:0] req_len_r;

  // Picks are dropped while the link is down, and wait while the abort ends
  assign take = i_pick_valid && !cur_valid_r && (!abort_r || (!link_up_r && drop_room));
  assign drop_room = !relq_push_done && (32'(relq_count) + 32'(outstanding_r) < REL_DEPTH);
  assign o_pick_ready = take;

  assign grant = req_valid_r && i_rd_req_ready;
  assign req_set = !req_valid_r && cur_valid_r && cur_next_known_r && !abort_r
                 && (cur_cells_left_r != '0)
                 && (32'(committed_r) + 2 <= TX_DEPTH)
                 && (32'(outstanding_r) < MAX_OUTSTANDING)
                 && (32'(relq_count) + 32'(outstanding_r) < REL_DEPTH);

  // A frame cut short by link down is closed once its reads have returned
  assign kill     = cur_valid_r && abort_r && !req_valid_r && (outstanding_r == '0)
                  && !relq_push_done && relq_ready
                  && (!cur_started_r || (32'(committed_r) < TX_DEPTH));
  assign kill_eof = kill && cur_started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r      <= 1'b0;
      cur_next_known_r <= 1'b0;
      req_valid_r      <= 1'b0;
    end else begin
      if (take) begin
        cur_valid_r      <= !abort_r;
        cur_next_known_r <= 1'b1;
      end else if (kill) begin
        cur_valid_r <= 1'b0;
      end else if (req_set) begin
        cur_next_known_r <= 1'b0;
        if (cur_cells_left_r == CELLS_W'(1)) begin
          cur_valid_r <= 1'b0;
        end
      end else if (rsp_next) begin
        cur_next_known_r <= 1'b1;
      end

      if (req_set) begin
        req_valid_r <= 1'b1;
      end else if (grant) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      cur_head_r       <= i_pick.head;
      cur_len_r        <= i_pick.len;
      cur_next_r       <= i_pick.head;
      cur_cells_left_r <= CELLS_W'((i_pick.len + LEN_W'(CELL_BYTES - 1)) >> $clog2(CELL_BYTES));
      cur_started_r    <= 1'b0;
    end else begin
      if (req_set) begin
        cur_cells_left_r <= cur_cells_left_r - 1'b1;
        cur_started_r    <= 1'b1;
      end
      if (rsp_next) begin
        cur_next_r <= rsp_next_cell;
      end
    end
    if (req_set) begin
      req_r      <= '{cell_idx: cur_next_r, first: !cur_started_r};
      req_last_r <= (cur_cells_left_r == CELLS_W'(1));
      req_head_r <= cur_head_r;
      req_len_r  <= cur_len_r;
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req       = req_r;

  // ==========================================================================
  // Requests in flight
  // ==========================================================================

  tag_t tag_in;
  tag_t tag;
  logic tag_valid;
  logic tag_ready;

  assign tag_in = '{
          head: req_head_r,
          len: req_len_r,
          first: req_r.first,
          last: req_last_r,
          last_bytes: CELL_NB_W'(((req_len_r - 1'b1) & LEN_W'(CELL_BYTES - 1)) + 1'b1)
      };

  nk_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(4)
  ) u_tag_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(grant),
      .i_wr_data (tag_in),
      .o_wr_ready(tag_ready),
      .o_rd_valid(tag_valid),
      .o_rd_data (tag),
      .i_rd_ready(rsp_done),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else if (req_set != rsp_done) begin
      outstanding_r <= req_set ? outstanding_r + 1'b1 : outstanding_r - 1'b1;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic                      short_last;
  logic                      word_keep;
  logic                      word_sof;
  logic                      word_eof;
  logic      [WORD_NB_W-1:0] word_nbytes;
  logic                      ecc_r;
  logic                      push_valid_r;
  tx_entry_t                 push_r;
  logic                      tx_pop;
  logic                      tx_drop;
  logic                      tx_valid;
  tx_entry_t                 tx_head;
  logic                      tx_wr_ready;

  assign short_last    = tag.last && (tag.last_bytes <= CELL_NB_W'(WORD_BYTES));
  assign rsp_done      = i_rd_rsp_valid && i_rd_rsp.word_idx;
  assign rsp_next      = i_rd_rsp_valid && !i_rd_rsp.word_idx && !tag.last;
  assign rsp_next_cell = i_rd_rsp.next;

  always_comb begin
    word_sof    = 1'b0;
    word_eof    = 1'b0;
    word_keep   = 1'b1;
    word_nbytes = WORD_NB_W'(WORD_BYTES);
    if (!i_rd_rsp.word_idx) begin
      word_sof = tag.first;
      if (short_last) begin
        word_eof    = 1'b1;
        word_nbytes = WORD_NB_W'(tag.last_bytes);
      end
    end else if (tag.last) begin
      word_keep   = !short_last;
      word_eof    = 1'b1;
      word_nbytes = WORD_NB_W'(tag.last_bytes - CELL_NB_W'(WORD_BYTES));
    end
  end

  // The unused half of a short last cell carries no data, so its ECC
  // status is ignored
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
      ecc_r        <= 1'b0;
    end else begin
      push_valid_r <= (i_rd_rsp_valid && word_keep) || kill_eof;
      if (kill_eof) begin
        ecc_r <= 1'b0;
      end else if (i_rd_rsp_valid && word_keep) begin
        ecc_r <= word_eof ? 1'b0 : (ecc_r || i_rd_rsp.dbl_err);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (kill_eof) begin
      push_r.word <= '{
          data: '0,
          nbytes: WORD_NB_W'(1),
          sof: 1'b0,
          eof: 1'b1,
          err: 1'b1,
          err_code: RXERR_FCS
      };
      push_r.meta <= '0;
      push_r.ecc <= ecc_r;
    end else begin
      push_r.word <= '{
          data: i_rd_rsp.data,
          nbytes: word_nbytes,
          sof: word_sof,
          eof: word_eof,
          err: word_eof && (ecc_r || i_rd_rsp.dbl_err),
          err_code: RXERR_FCS
      };
      push_r.meta <= WITH_META ?
      '{
          cls: i_rd_rsp.desc.cls,
          in_port: i_rd_rsp.desc.in_port,
          vl: i_rd_rsp.desc.vl,
          ts: i_rd_rsp.desc.ts
      }
      : '0;
      push_r.ecc <= ecc_r || i_rd_rsp.dbl_err;
    end
  end

  assign tx_push_synth = kill_eof;
  assign tx_drop       = i_rd_rsp_valid && !word_keep;

  // Words in the FIFO plus words reserved by requests in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r <= '0;
    end else begin
      committed_r <= committed_r + (req_set ? TXC_W'(2) : '0) + TXC_W'(tx_push_synth)
                   - TXC_W'(tx_pop) - TXC_W'(tx_drop);
    end
  end

  nk_fifo #(
      .WIDTH($bits(tx_entry_t)),
      .DEPTH(TX_DEPTH)
  ) u_tx_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(push_valid_r),
      .i_wr_data (push_r),
      .o_wr_ready(tx_wr_ready),
      .o_rd_valid(tx_valid),
      .o_rd_data (tx_head),
      .i_rd_ready(i_tx_ready),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ==========================================================================
  // Transmit stream
  // ==========================================================================

  assign tx_pop     = tx_valid && i_tx_ready;
  assign o_tx_valid = tx_valid;

  // The host port marks every word of an aborted frame, so that it can tell
  // at a frame's first word that the frame was committed before a link down
  always_comb begin
    o_tx_word     = tx_head.word;
    o_tx_word.err = tx_head.word.err || (abort_r && (tx_head.word.eof || WITH_META));
  end

  assign o_tx_meta = tx_head.meta;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_abort <= 1'b0;
      o_abort_eof <= 1'b0;
    end else begin
      o_ecc_abort <= tx_pop && tx_head.word.eof && !abort_r && tx_head.ecc;
      o_abort_eof <= tx_pop && tx_head.word.eof && abort_r;
    end
  end

  // ==========================================================================
  // Releases
  // ==========================================================================

  rel_entry_t relq_in;
  rel_entry_t relq_head;
  logic       relq_push;

  // Frames are released once their last cell is read
  assign relq_push_done = rsp_done && tag.last;
  assign relq_push      = relq_push_done || kill || (take && abort_r);

  always_comb begin
    relq_in = '{head: tag.head, drain: 1'b0};
    if (kill) begin
      relq_in = '{head: cur_head_r, drain: !cur_started_r};
    end else if (take && abort_r) begin
      relq_in = '{head: i_pick.head, drain: 1'b1};
    end
    if (relq_push_done) begin
      relq_in = '{head: tag.head, drain: 1'b0};
    end
  end

  nk_fifo #(
      .WIDTH($bits(rel_entry_t)),
      .DEPTH(REL_DEPTH)
  ) u_rel_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(relq_push),
      .i_wr_data (relq_in),
      .o_wr_ready(relq_ready),
      .o_rd_valid(o_rel_valid),
      .o_rd_data (relq_head),
      .i_rd_ready(i_rel_ready),
      .o_count   (relq_count)
  );

  assign o_rel_head = relq_head.head;
  assign o_rel_drain = relq_head.drain;

  assign idle = !cur_valid_r && !req_valid_r && (outstanding_r == '0) && !push_valid_r && !tx_valid;
  assign o_idle = idle;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rd_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ))
  else $error("nk_egress_fetch: read request withdrawn");

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_rsp_valid || tag_valid)
  else $error("nk_egress_fetch: read response with no request in flight");

  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !grant || tag_ready)
  else $error("nk_egress_fetch: request tag FIFO overflow");

  a_tx_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !push_valid_r || tx_wr_ready)
  else $error("nk_egress_fetch: transmit FIFO overflow");

  a_committed_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(committed_r) <= TX_DEPTH)
  else $error("nk_egress_fetch: more words reserved than the FIFO holds");

  a_rel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !relq_push || relq_ready)
  else $error("nk_egress_fetch: release FIFO overflow");

  a_one_release_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(relq_push_done && (kill || (take && abort_r))))
  else $error("nk_egress_fetch: two releases in one cycle");

  a_tx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_valid && !i_tx_ready |=> o_tx_valid)
  else $error("nk_egress_fetch: transmit word withdrawn");

  a_desc_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_rd_rsp_valid && tag.first) || (i_rd_rsp.desc.len == tag.len))
  else $error("nk_egress_fetch: queued length %0d, descriptor %0d", tag.len, i_rd_rsp.desc.len);

  a_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !take || ((i_pick.len >= LEN_W'(1)) && (i_pick.len <= LEN_W'(MAX_STORED_BYTES))))
  else $error("nk_egress_fetch: frame length %0d out of range", i_pick.len);
`endif

endmodule
