// ============================================================================
// nk_tb_gmii_phy.sv : behavioral GMII link partner
// ============================================================================

module nk_tb_gmii_phy
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_tb_pkg::*;
#(
  parameter int PORT        = 0,
  parameter bit SAMPLE_FALL = 1'b1
) (
  input  logic       i_rx_clk,
  output logic [7:0] o_rxd,
  output logic       o_rx_dv,
  output logic       o_rx_er,
  input  logic       i_tx_clk,
  input  logic [7:0] i_txd,
  input  logic       i_tx_en,
  input  logic       i_tx_er
);

  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam logic [7:0] SFD      = 8'hD5;
  localparam int         MIN_IPG  = 12;

  // ==========================================================================
  // Receive side of the chip
  // ==========================================================================

  // Bytes change at the falling edge, half a cycle from the sampling edge
  initial begin
    o_rxd   = '0;
    o_rx_dv = 1'b0;
    o_rx_er = 1'b0;
    forever begin
      nk_frame   frame;
      nk_bytes_t bytes;

      @(negedge i_rx_clk);
      if (send_mbx[PORT] == null || !link_cmd[PORT] || send_mbx[PORT].try_peek(frame) == 0 ||
          $realtime < frame.t_start + cable_delay_ns[PORT] * 1ns) begin
        continue;
      end
      void'(send_mbx[PORT].try_get(frame));
      frames_taken[PORT]++;
      repeat (frame.idle_before) @(negedge i_rx_clk);
      frame.seq      = next_seq++;
      frame.t_start  = $realtime;
      frame.ts_local = ($realtime - time_origin) / 1ns + 4.0 + 8.0 * 7.0;
      frame_started(frame);
      bytes          = frame.wire_bytes();

      // Preamble and SFD
      for (int i = 0; i < 8; i++) begin
        o_rxd   = (i == 7) ? SFD : PREAMBLE;
        o_rx_dv = 1'b1;
        o_rx_er = 1'b0;
        @(negedge i_rx_clk);
      end

      foreach (bytes[i]) begin
        o_rxd   = bytes[i];
        o_rx_dv = 1'b1;
        o_rx_er = (frame.inject == INJECT_CODE && i == frame.inject_pos);
        if (i != bytes.size() - 1) @(negedge i_rx_clk);
      end
      frame.t_end = $realtime;
      frame_sent(frame);

      // Gap of 12 byte times
      for (int i = 0; i < MIN_IPG; i++) begin
        @(negedge i_rx_clk);
        o_rxd   = '0;
        o_rx_dv = 1'b0;
        o_rx_er = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Transmit side of the chip
  // ==========================================================================

  nk_bytes_t tx_bytes;
  bit        tx_active;
  bit        tx_error;
  bit        tx_link_lost;
  int        tx_preamble_count;
  int        tx_gap;
  bit        tx_seen_frame;
  realtime   tx_start;
  int        trace_bytes;

  // GMII has no end delimiter, so a frame cut by idle is told from a whole
  // one by its length and FCS
  function automatic bit whole();
    nk_bytes_t   data;
    logic [31:0] fcs;
    if (tx_bytes.size() < MIN_FRAME_BYTES) return 0;
    data = tx_bytes[0:tx_bytes.size()-5];
    fcs  = {tx_bytes[tx_bytes.size()-1], tx_bytes[tx_bytes.size()-2], tx_bytes[tx_bytes.size()-3],
            tx_bytes[tx_bytes.size()-4]};
    return fcs == crc32(data);
  endfunction

  initial begin
    tx_active     = 0;
    tx_gap        = 0;
    tx_seen_frame = 0;
    trace_bytes = 0;
    if ($value$plusargs($sformatf("TRACE_PORT%0d=%%d", PORT), trace_bytes)) ;
    forever begin
      if (SAMPLE_FALL) @(negedge i_tx_clk);
      else @(posedge i_tx_clk);
      if (trace_bytes > 0 && (i_tx_en || i_tx_er)) begin
        $display("[%t] port %0d tx %02h en %0d er %0d", $realtime, PORT, i_txd, i_tx_en, i_tx_er);
        trace_bytes--;
      end
      if (i_tx_en) begin
        if (!tx_active) begin
          if (tx_seen_frame && link_cmd[PORT] && !tx_lossy[PORT] && tx_gap < MIN_IPG) begin
            wire_error(PORT, $sformatf("gap of %0d bytes", tx_gap));
          end
          tx_active         = 1;
          tx_error          = 0;
          tx_link_lost      = !link_cmd[PORT];
          tx_preamble_count = 0;
          tx_start          = $realtime;
          tx_bytes.delete();
        end
        if (!link_cmd[PORT] || tx_lossy[PORT]) tx_link_lost = 1;
        if (i_tx_er) tx_error = 1;
        if (tx_preamble_count < 8) begin
          if (tx_preamble_count < 7 && i_txd != PREAMBLE) wire_error(PORT, "bad preamble");
          if (tx_preamble_count == 7 && i_txd != SFD) wire_error(PORT, "bad SFD");
          tx_preamble_count++;
        end else begin
          tx_bytes.push_back(i_txd);
        end
      end else begin
        if (tx_active) begin
          tx_active     = 0;
          tx_seen_frame = 1;
          tx_gap        = 0;
          if (tx_error) error_marked[PORT]++;
          frame_seen(PORT, tx_bytes, tx_error || tx_link_lost || (tx_cut_ok[PORT] && !whole()),
                     tx_start, $realtime);
        end
        if (i_tx_er && link_cmd[PORT] && !tx_lossy[PORT]) wire_error(PORT, "TX_ER outside a frame");
        tx_gap++;
      end
    end
  end

endmodule
