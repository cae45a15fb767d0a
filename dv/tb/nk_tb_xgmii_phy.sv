// ============================================================================
// nk_tb_xgmii_phy.sv : behavioral XGMII link partner
// ============================================================================

module nk_tb_xgmii_phy
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_tb_pkg::*;
#(
  parameter int PORT        = 0,
  parameter bit SAMPLE_FALL = 1'b1
) (
  input  logic        i_rx_clk,
  output logic [63:0] o_rxd,
  output logic [7:0]  o_rxc,
  input  logic        i_tx_clk,
  input  logic [63:0] i_txd,
  input  logic [7:0]  i_txc
);

  localparam logic [7:0] XG_IDLE  = 8'h07;
  localparam logic [7:0] XG_START = 8'hFB;
  localparam logic [7:0] XG_TERM  = 8'hFD;
  localparam logic [7:0] XG_ERROR = 8'hFE;
  localparam logic [7:0] XG_SEQ   = 8'h9C;
  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam logic [7:0] SFD      = 8'hD5;
  localparam int         MIN_IPG  = 12;

  // ==========================================================================
  // Receive side of the chip
  // ==========================================================================

  byte unsigned lane_data[$];
  bit           lane_ctrl[$];
  nk_frame      lane_frame[$];
  bit           lane_start[$];
  bit           lane_seq[$];
  int           deficit;

  // A frame handle on a lane marks its start (/S/) or its end (/T/)
  function automatic void push(byte unsigned value, bit ctrl, nk_frame frame = null,
                               bit start = 1'b0, bit seq = 1'b0);
    lane_data.push_back(value);
    lane_ctrl.push_back(ctrl);
    lane_frame.push_back(frame);
    lane_start.push_back(start);
    lane_seq.push_back(seq);
  endfunction

  // The queue always ends on lane 0 or lane 4, so an ordered set lands there
  function automatic void push_fault_set();
    push(XG_SEQ, 1'b1, null, 1'b0, 1'b1);
    push(8'h00, 1'b0);
    push(8'h00, 1'b0);
    push(fault_code[PORT], 1'b0);
    if (fault_sets[PORT] > 0) fault_sets[PORT]--;
  endfunction

  function automatic void push_frame(nk_frame frame);
    nk_bytes_t bytes = frame.wire_bytes();
    int        idles;
    int        over;

    repeat ((frame.idle_before + 3) / 4 * 4) push(XG_IDLE, 1'b1);
    push(XG_START, 1'b1, frame, 1'b1);
    repeat (6) push(PREAMBLE, 1'b0);
    push(SFD, 1'b0);
    foreach (bytes[i]) begin
      if (frame.inject == INJECT_CODE && i == frame.inject_pos) push(XG_ERROR, 1'b1);
      else push(bytes[i], 1'b0);
    end
    push(XG_TERM, 1'b1, frame);

    // Deficit idle count keeps the average gap at 12 bytes with lane 0/4 starts
    idles = MIN_IPG - 1;
    over  = (lane_data.size() + idles) % 4;
    if (over != 0) begin
      if (deficit + over <= 3) begin
        idles   -= over;
        deficit += over;
      end else begin
        idles   += 4 - over;
        deficit  = (deficit > 4 - over) ? deficit - (4 - over) : 0;
      end
    end
    repeat (idles) push(XG_IDLE, 1'b1);
  endfunction

  initial begin
    o_rxd   = {8{XG_IDLE}};
    o_rxc   = 8'hFF;
    deficit = 0;
    // Words change at the falling edge, half a cycle from the sampling edge
    forever begin
      @(negedge i_rx_clk);

      while (lane_data.size() < 8) begin
        nk_frame frame;
        if (fault_sets[PORT] != 0) begin
          push_fault_set();
          deficit = 0;
        end else if (send_mbx[PORT] != null && link_cmd[PORT] && send_mbx[PORT].try_peek(frame) != 0 &&
            $realtime >= frame.t_start + cable_delay_ns[PORT] * 1ns) begin
          void'(send_mbx[PORT].try_get(frame));
          frames_taken[PORT]++;
          frame.seq = next_seq++;
          push_frame(frame);
        end else begin
          repeat (4) push(XG_IDLE, 1'b1);
          deficit = 0;
        end
      end

      // The SFD timestamp counts from the sampling edge of the /S/ word
      for (int lane = 0; lane < 8; lane++) begin
        automatic nk_frame frame = lane_frame.pop_front();
        automatic bit      start = lane_start.pop_front();
        o_rxd[8*lane+:8] = lane_data.pop_front();
        o_rxc[lane]      = lane_ctrl.pop_front();
        if (lane_seq.pop_front()) fault_last[PORT] = $realtime;
        if (frame != null && start) begin
          frame.t_start  = $realtime;
          frame.ts_local = ($realtime - time_origin) / 1ns + 3.2 + 0.8 * (lane + 7);
          frame_started(frame);
        end else if (frame != null) begin
          frame.t_end = $realtime;
          frame_sent(frame);
        end
      end
    end
  end

  // ==========================================================================
  // Transmit side of the chip
  // ==========================================================================

  nk_bytes_t tx_bytes;
  bit        tx_active;
  bit        tx_preamble;
  int        tx_preamble_count;
  bit        tx_error;
  bit        tx_link_lost;
  int        tx_gap;
  int        tx_deficit;
  realtime   tx_start;
  bit        tx_seen_frame;
  bit        tx_after_error;

  function automatic void end_frame(bit aborted);
    if (aborted && tx_error) error_marked[PORT]++;
    tx_after_error = aborted && tx_error;
    tx_active     = 0;
    tx_gap        = 1;
    tx_seen_frame = 1;
    frame_seen(PORT, tx_bytes, aborted, tx_start, $realtime);
  endfunction

  int trace_words;
  int seq_lanes;

  initial begin
    tx_active     = 0;
    tx_gap        = 0;
    tx_deficit    = 0;
    tx_seen_frame = 0;
    tx_after_error = 0;
    trace_words   = 0;
    if ($value$plusargs($sformatf("TRACE_PORT%0d=%%d", PORT), trace_words)) ;
    forever begin
      if (SAMPLE_FALL) @(negedge i_tx_clk);
      else @(posedge i_tx_clk);
      if (trace_words > 0 && !(i_txd == {8{XG_IDLE}} && i_txc == 8'hFF)) begin
        $display("[%t] port %0d tx %016h %02h", $realtime, PORT, i_txd, i_txc);
        trace_words--;
      end
      seq_lanes = 0;
      for (int lane = 0; lane < 8; lane++) begin
        automatic logic [7:0] value = i_txd[8*lane+:8];
        automatic logic       ctrl = i_txc[lane];

        // Fault ordered sets between frames, in lane 0 or lane 4
        if (seq_lanes > 0) begin
          seq_lanes--;
          continue;
        end
        if (!tx_active && ctrl && value == XG_SEQ && (lane == 0 || lane == 4)) begin
          automatic logic [7:0] code = i_txd[8*lane+24+:8];
          seq_lanes = 3;
          if (i_txc[lane+1+:3] != 3'b000 || i_txd[8*lane+8+:16] != 16'h0000 ||
              (code != SEQ_LOCAL_FAULT && code != SEQ_REMOTE_FAULT)) begin
            wire_error(PORT, $sformatf("ordered set %08h (control %04b)", i_txd[8*lane+:32],
                                       i_txc[lane+:4]));
          end else if (code == SEQ_LOCAL_FAULT) begin
            local_seen[PORT]++;
          end else begin
            remote_seen[PORT]++;
          end
          continue;
        end

        if (!tx_active) begin
          if (ctrl && value == XG_START) begin
            if (lane != 0 && lane != 4) wire_error(PORT, $sformatf("start in lane %0d", lane));
            if (tx_seen_frame && link_cmd[PORT] && !tx_lossy[PORT]) begin
              if (tx_gap < MIN_IPG - 3) wire_error(PORT, $sformatf("gap of %0d bytes", tx_gap));
              tx_deficit = (tx_gap < MIN_IPG) ? tx_deficit + MIN_IPG - tx_gap :
                           (tx_deficit > tx_gap - MIN_IPG) ? tx_deficit - (tx_gap - MIN_IPG) : 0;
              if (tx_deficit > 3) begin
                wire_error(PORT, $sformatf("average gap below 12 bytes (deficit %0d)", tx_deficit));
                tx_deficit = 0;
              end
            end else begin
              // A gap across link down or a port reset is not checked, and
              // the transmitter starts its deficit afresh after it
              tx_deficit = 0;
            end
            tx_active         = 1;
            tx_preamble       = 1;
            tx_preamble_count = 0;
            tx_error          = 0;
            tx_link_lost      = !link_cmd[PORT];
            tx_bytes.delete();
            tx_start          = $realtime;
          end else if (ctrl && value == XG_ERROR && tx_after_error) begin
            // Rest of the /E/ column that ended the frame, a gap byte as any
            tx_gap++;
          end else if (!(ctrl && value == XG_IDLE) && link_cmd[PORT] && !tx_lossy[PORT]) begin
            wire_error(PORT, $sformatf("character %02h (control %0d) between frames", value, ctrl));
          end else begin
            tx_after_error = 0;
            tx_gap++;
          end
        end else if (tx_preamble && ctrl && value == XG_ERROR) begin
          tx_error = 1;
          end_frame(1'b1);
        end else if (tx_preamble && ctrl && (tx_lossy[PORT] || tx_cut_ok[PORT] || !link_cmd[PORT])) begin
          end_frame(1'b1);
        end else if (tx_preamble) begin
          tx_preamble_count++;
          if (tx_preamble_count < 7) begin
            if (ctrl || value != PREAMBLE) wire_error(PORT, "bad preamble");
          end else begin
            if (ctrl || value != SFD) wire_error(PORT, "bad SFD");
            tx_preamble = 0;
          end
        end else if (ctrl) begin
          if (!link_cmd[PORT] || tx_lossy[PORT]) tx_link_lost = 1;
          if (value == XG_TERM) begin
            end_frame(tx_link_lost || tx_error);
          end else if (value == XG_ERROR) begin
            tx_error = 1;
          end else if (tx_error || tx_link_lost || tx_cut_ok[PORT]) begin
            end_frame(1'b1);
          end else begin
            wire_error(PORT, $sformatf("control %02h inside a frame", value));
            end_frame(1'b1);
          end
        end else begin
          if (!link_cmd[PORT]) tx_link_lost = 1;
          tx_bytes.push_back(value);
          if (tx_bytes.size() > MAX_FRAME_BYTES + 64) begin
            wire_error(PORT, "frame without end");
            tx_active = 0;
          end
        end
      end
    end
  end

endmodule
