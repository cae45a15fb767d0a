// ============================================================================
// nk_ingress_port.sv : per-port header parser and cell FIFO
// ============================================================================

module nk_ingress_port
  import nk_pkg::*;
  import nk_classify_pkg::*;
#(
    parameter int PORT_ID    = 0,
    parameter int WORD_DEPTH = 32
) (
    input logic                i_clk,
    input logic                i_rst_n,
    // The port uses its PCP and VLAN defaults only
    // verilator lint_off UNUSEDSIGNAL
    input nk_port_cfg_t        i_port_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [31:0] i_ct_marker,
    input logic                i_ready,

    // Receive words
    input  logic        i_rx_valid,
    // The receive error code is the MAC's to count
    // verilator lint_off UNUSEDSIGNAL
    input  nk_word_t    i_rx_word,
    // verilator lint_on UNUSEDSIGNAL
    input  nk_rx_meta_t i_rx_meta,
    output logic        o_rx_ready,

    // Classification request, one frame in flight
    output logic         o_req_valid,
    output nk_lkup_req_t o_req,
    input  logic         i_req_grant,
    output nk_flight_t   o_flight,

    // Verdict and retirement
    input  logic        i_verdict_valid,
    input  nk_verdict_t i_verdict,
    output logic        o_retire_valid,
    output nk_retire_t  o_retire,
    input  logic        i_retire_ready,

    // Cells to the buffer
    output logic           o_cell_valid,
    output nk_cell_t       o_cell,
    output nk_frame_info_t o_cell_info,
    input  logic           i_cell_ready,

    output logic o_drop_not_ready
);

  localparam int HDR_DEPTH = 4;
  localparam int VERDICT_DEPTH = 4;
  localparam int END_DEPTH = 8;
  localparam int STORED_W = $bits(nk_word_t);

  // Sync payload fields ride with every header, as the VL is not known yet
  typedef struct packed {
    logic [7:0]  ftype;
    logic [7:0]  master;
    logic [15:0] cycle;
    logic [7:0]  membership;
    logic [63:0] tc;
    logic        format;
  } sync_fields_t;

  typedef struct packed {
    nk_lkup_req_t req;
    nk_ts_t       ts;
    nk_ts_t       ts_mono;
    sync_fields_t sync;
  } header_t;

  // Verdict fields that travel with the words
  typedef struct packed {
    logic                 forward;
    nk_class_e            cls;
    logic [NUM_PORTS-1:0] mask;
    logic [QUEUE_W-1:0]   queue;
    logic [VL_W-1:0]      vl;
    logic [3:0]           tt_limit;
    nk_ts_t               ts;
  } stream_t;

  localparam int HDR_W = $bits(header_t);
  localparam int STREAM_W = $bits(stream_t);

  // ==========================================================================
  // Header parse
  // ==========================================================================

  logic    [47:0] da;
  logic    [47:0] sa;
  logic    [15:0] type_outer;
  // DEI is not used
  // verilator lint_off UNUSEDSIGNAL
  logic    [15:0] tci;
  // verilator lint_on UNUSEDSIGNAL
  logic    [15:0] type_inner;
  logic           has_tag;
  header_t        header;

  function automatic logic [7:0] frame_byte(input logic [WORD_W-1:0] data, input int index);
    return data[8*index+:8];
  endfunction

  assign da = {
    frame_byte(i_rx_word.data, 0),
    frame_byte(i_rx_word.data, 1),
    frame_byte(i_rx_word.data, 2),
    frame_byte(i_rx_word.data, 3),
    frame_byte(i_rx_word.data, 4),
    frame_byte(i_rx_word.data, 5)
  };
  assign sa = {
    frame_byte(i_rx_word.data, 6),
    frame_byte(i_rx_word.data, 7),
    frame_byte(i_rx_word.data, 8),
    frame_byte(i_rx_word.data, 9),
    frame_byte(i_rx_word.data, 10),
    frame_byte(i_rx_word.data, 11)
  };
  assign type_outer = {frame_byte(i_rx_word.data, 12), frame_byte(i_rx_word.data, 13)};
  assign tci = {frame_byte(i_rx_word.data, 14), frame_byte(i_rx_word.data, 15)};
  assign type_inner = {frame_byte(i_rx_word.data, 16), frame_byte(i_rx_word.data, 17)};
  assign has_tag = (type_outer == 16'h8100);

  always_comb begin
    header = '0;
    header.req.port = PORT_ID[PORT_W-1:0];
    header.req.da = da;
    header.req.sa = sa;
    header.req.has_tag = has_tag;
    header.req.pcp = has_tag ? tci[15:13] : i_port_cfg.default_pcp;
    header.req.vid = (has_tag && tci[11:0] != '0) ? tci[11:0] : i_port_cfg.pvid;
    header.req.ethertype = has_tag ? type_inner : type_outer;
    header.req.critical = (da[47:16] == i_ct_marker);
    header.req.vl = da[VL_W-1:0];
    header.ts = i_rx_meta.ts;
    header.ts_mono = i_rx_meta.ts_mono;

    // Sync payload, big-endian fields of the first word
    header.sync.ftype = frame_byte(i_rx_word.data, SYNC_OFF_TYPE);
    header.sync.master = frame_byte(i_rx_word.data, SYNC_OFF_MASTER);
    header.sync.cycle = {
      frame_byte(i_rx_word.data, SYNC_OFF_CYCLE), frame_byte(i_rx_word.data, SYNC_OFF_CYCLE + 1)
    };
    header.sync.membership = frame_byte(i_rx_word.data, SYNC_OFF_MEMBER);
    for (int i = 0; i < 8; i++) begin
      header.sync.tc[63-8*i-:8] = frame_byte(i_rx_word.data, SYNC_OFF_TC + i);
    end
    header.sync.format = !has_tag && (type_outer == SYNC_ETHERTYPE);
  end

  // ==========================================================================
  // Receive side
  // ==========================================================================

  logic    in_frame_r;
  logic    discard_r;
  logic    rx_take;
  logic    rx_discard;
  logic    rx_store;

  logic    hdr_push;
  logic    hdr_space;
  logic    hdr_valid;
  header_t hdr_head;
  logic    word_push;
  logic    word_space;
  logic    end_push;
  logic    end_space;

  // Ready does not look at the word, so the MAC sees a plain FIFO
  assign o_rx_ready = hdr_space && word_space && end_space;
  assign rx_take    = i_rx_valid && o_rx_ready;

  // A frame that starts before the tables are ready is discarded whole, and
  // so is a stray word outside any frame
  assign rx_discard = i_rx_word.sof ? !i_ready : (!in_frame_r || discard_r);
  assign rx_store   = rx_take && !rx_discard;

  assign hdr_push  = rx_store && i_rx_word.sof;
  assign word_push = rx_store;
  assign end_push  = rx_store && i_rx_word.eof;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r       <= 1'b0;
      discard_r        <= 1'b0;
      o_drop_not_ready <= 1'b0;
    end else begin
      o_drop_not_ready <= rx_take && i_rx_word.sof && !i_ready;
      if (rx_take) begin
        if (i_rx_word.sof) begin
          discard_r <= !i_ready;
        end
        in_frame_r <= !i_rx_word.eof && (i_rx_word.sof || in_frame_r);
      end
    end
  end

  // Header, end and verdict FIFOs refuse pushes when full, so their
  // occupancy is not needed
  // verilator lint_off PINCONNECTEMPTY
  nk_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(HDR_DEPTH)
  ) u_hdr_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(hdr_push),
      .i_wr_data (header),
      .o_wr_ready(hdr_space),
      .o_rd_valid(hdr_valid),
      .o_rd_data (hdr_head),
      .i_rd_ready(i_req_grant),
      .o_count   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  logic                                word_valid;
  // The receive error code is the MAC's to count
  // verilator lint_off UNUSEDSIGNAL
  nk_word_t                            word_head;
  // verilator lint_on UNUSEDSIGNAL
  logic                                word_pop;
  // Occupancy is only checked by an assertion
  // verilator lint_off UNUSEDSIGNAL
  logic     [$clog2(WORD_DEPTH+1)-1:0] word_count;
  // verilator lint_on UNUSEDSIGNAL

  nk_fifo #(
      .WIDTH(STORED_W),
      .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(word_push),
      .i_wr_data (i_rx_word),
      .o_wr_ready(word_space),
      .o_rd_valid(word_valid),
      .o_rd_data (word_head),
      .i_rd_ready(word_pop),
      .o_count   (word_count)
  );

  // End status of every stored frame, in arrival order
  logic end_valid;
  logic end_good;
  logic end_pop;

  // verilator lint_off PINCONNECTEMPTY
  nk_fifo #(
      .WIDTH(1),
      .DEPTH(END_DEPTH)
  ) u_end_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(end_push),
      .i_wr_data (!i_rx_word.err),
      .o_wr_ready(end_space),
      .o_rd_valid(end_valid),
      .o_rd_data (end_good),
      .i_rd_ready(end_pop),
      .o_count   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ==========================================================================
  // Frame in flight
  // ==========================================================================

  // A port has one frame between its request and its retirement, so a
  // policing update is written before the next frame of the port is looked up
  logic        flight_r;
  logic        flight_back_r;
  header_t     flight_hdr_r;
  // Only the retirement fields are kept past the verdict
  // verilator lint_off UNUSEDSIGNAL
  nk_verdict_t flight_verdict_r;
  // verilator lint_on UNUSEDSIGNAL
  logic        stream_space;
  logic        stream_push;
  stream_t     stream_entry;
  logic        retire_work;

  assign o_req_valid = hdr_valid && !flight_r && stream_space;
  assign o_req       = hdr_head.req;
  always_comb begin
    o_flight             = '0;
    o_flight.arrival     = flight_hdr_r.ts_mono[TS_W-1:TS_FRAC_W];
    o_flight.ts_ns       = flight_hdr_r.ts[TS_W-1:TS_FRAC_W];
    o_flight.sync_type   = flight_hdr_r.sync.ftype;
    o_flight.sync_master = flight_hdr_r.sync.master;
    o_flight.sync_format = flight_hdr_r.sync.format;
  end

  assign stream_push = i_verdict_valid;

  always_comb begin
    stream_entry          = '0;
    stream_entry.forward  = i_verdict.forward;
    stream_entry.cls      = i_verdict.cls;
    stream_entry.mask     = i_verdict.mask;
    stream_entry.queue    = i_verdict.queue;
    stream_entry.vl       = i_verdict.vl;
    stream_entry.tt_limit = i_verdict.tt_limit;
    // Residence time of a sync frame is taken on the monotonic count
    stream_entry.ts       = (i_verdict.cls == CLASS_SYNC) ? flight_hdr_r.ts_mono : flight_hdr_r.ts;
  end

  // Retire once the verdict is back and the frame has ended
  assign retire_work = flight_verdict_r.police || flight_verdict_r.learn
                    || flight_verdict_r.sync_rec;
  assign end_pop = flight_back_r && end_valid && (!end_good || !retire_work || i_retire_ready);
  assign o_retire_valid = flight_back_r && end_valid && end_good && retire_work;

  always_comb begin
    o_retire                     = '0;
    o_retire.police              = flight_verdict_r.police;
    o_retire.vl                  = flight_verdict_r.vl;
    o_retire.police_next         = flight_verdict_r.police_next;
    o_retire.learn               = flight_verdict_r.learn;
    o_retire.learn_req.port      = PORT_ID[PORT_W-1:0];
    o_retire.learn_req.sa        = flight_hdr_r.req.sa;
    o_retire.learn_req.vid       = flight_hdr_r.req.vid;

    o_retire.sync                = flight_verdict_r.sync_rec;
    o_retire.sync_rec.port       = PORT_ID[PORT_W-1:0];
    o_retire.sync_rec.vl         = flight_verdict_r.vl;
    o_retire.sync_rec.ftype      = nk_sync_type_e'(flight_hdr_r.sync.ftype);
    o_retire.sync_rec.master     = flight_hdr_r.sync.master[2:0];
    o_retire.sync_rec.cycle      = flight_hdr_r.sync.cycle;
    o_retire.sync_rec.membership = flight_hdr_r.sync.membership;
    o_retire.sync_rec.tc         = flight_hdr_r.sync.tc;
    o_retire.sync_rec.ts         = flight_hdr_r.ts;
    o_retire.sync_rec.ts_mono    = flight_hdr_r.ts_mono;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r      <= 1'b0;
      flight_back_r <= 1'b0;
    end else begin
      if (i_req_grant) begin
        flight_r <= 1'b1;
      end
      if (i_verdict_valid) begin
        flight_back_r <= 1'b1;
      end
      if (end_pop) begin
        flight_r      <= 1'b0;
        flight_back_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_grant) begin
      flight_hdr_r <= hdr_head;
    end
    if (i_verdict_valid) begin
      flight_verdict_r <= i_verdict;
    end
  end

  // ==========================================================================
  // Cell assembly
  // ==========================================================================

  logic                stream_valid;
  stream_t             stream_head;
  logic                stream_pop;
  logic                half_r;
  logic                first_cell_r;
  logic    [LEN_W-1:0] len_r;
  logic    [LEN_W-1:0] len_next;
  logic                take_word;
  logic                drop_word;

  // verilator lint_off PINCONNECTEMPTY
  nk_fifo #(
      .WIDTH(STREAM_W),
      .DEPTH(VERDICT_DEPTH)
  ) u_stream_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(stream_push),
      .i_wr_data (stream_entry),
      .o_wr_ready(stream_space),
      .o_rd_valid(stream_valid),
      .o_rd_data (stream_head),
      .i_rd_ready(stream_pop),
      .o_count   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Dropped frames are read out a word per cycle and never reach the buffer
  assign drop_word  = stream_valid && !stream_head.forward && word_valid;
  assign take_word  = stream_valid && stream_head.forward && word_valid && !o_cell_valid;
  assign word_pop   = drop_word || take_word;
  assign stream_pop = word_pop && word_head.eof;
  assign len_next   = len_r + LEN_W'(word_head.nbytes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cell_valid <= 1'b0;
      half_r       <= 1'b0;
      first_cell_r <= 1'b1;
      len_r        <= '0;
    end else begin
      if (o_cell_valid && i_cell_ready) begin
        o_cell_valid <= 1'b0;
      end
      if (drop_word && word_head.eof) begin
        len_r        <= '0;
        first_cell_r <= 1'b1;
      end
      if (take_word) begin
        len_r  <= word_head.eof ? '0 : len_next;
        half_r <= !half_r && !word_head.eof;
        if (half_r || word_head.eof) begin
          o_cell_valid <= 1'b1;
          first_cell_r <= word_head.eof;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_word) begin
      if (!half_r) begin
        o_cell.data[0] <= word_head.data;
        o_cell.data[1] <= '0;
        o_cell.nbytes  <= CELL_NB_W'(word_head.nbytes);
        o_cell.sof     <= first_cell_r;
      end else begin
        o_cell.data[1] <= word_head.data;
        o_cell.nbytes  <= o_cell.nbytes + CELL_NB_W'(word_head.nbytes);
      end
      o_cell.eof           <= word_head.eof;
      o_cell.err           <= word_head.eof && word_head.err;

      o_cell_info.cls      <= stream_head.cls;
      o_cell_info.mask     <= stream_head.mask;
      o_cell_info.queue    <= stream_head.queue;
      o_cell_info.vl       <= stream_head.vl;
      o_cell_info.in_port  <= PORT_ID[PORT_W-1:0];
      o_cell_info.ts       <= stream_head.ts;
      o_cell_info.len      <= len_next;
      o_cell_info.tt_limit <= stream_head.tt_limit;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_cell_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cell_valid && !i_cell_ready |=> o_cell_valid && $stable(
      o_cell
  ) && $stable(
      o_cell_info
  ));

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_req_grant || o_req_valid);

  a_verdict_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_verdict_valid || (flight_r && !flight_back_r));

  a_stream_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stream_push || stream_space);

  a_retire_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_retire_ready || o_retire_valid);

  // A network port is sized never to push back on its MAC
  if (PORT_ID != HOST_PORT) begin : g_no_backpressure
    a_word_fifo_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(word_count) < WORD_DEPTH)
    else $error("nk_ingress_port %0d: word FIFO full", PORT_ID);

    a_rx_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_ready)
    else $error("nk_ingress_port %0d: receive stream held", PORT_ID);
  end

  // The sender closes every frame, a cut-off one with an error word
  a_frame_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(rx_take && i_rx_word.sof && in_frame_r));
`endif

endmodule
