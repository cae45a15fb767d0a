// ============================================================================
// nk_csr_stats_port.sv : frame, drop and byte counters of one port
// ============================================================================

module nk_csr_stats_port
  import nk_pkg::*;
  import nk_csr_pkg::*;
#(
    localparam int STAT_IDX_W = $clog2(PORT_STATS_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decoded access, one cycle after the request
    input logic                  i_read,
    input logic                  i_clear,
    input logic [STAT_IDX_W-1:0] i_idx,

    // Events of the core units and of the port's own MAC or host port
    input nk_cnt_ev_t i_cnt_ev,
    input nk_cnt_ev_t i_port_ev,
    input nk_len_ev_t i_rx_len_ev,
    input nk_len_ev_t i_tx_len_ev,

    // Selected word, two cycles after the request
    output logic [31:0] o_word
);

  nk_cnt_ev_t                    cnt_ev_r;
  nk_cnt_ev_t                    port_ev_r;
  nk_len_ev_t                    rx_len_r;
  nk_len_ev_t                    tx_len_r;
  logic       [NUM_CNT-1:0][31:0] count_r;
  logic       [        31:0]      rx_lo_r;
  logic                           rx_carry_r;
  logic       [        31:0]      rx_hi_r;
  logic       [        31:0]      rx_hi_snap_r;
  logic       [        31:0]      tx_lo_r;
  logic                           tx_carry_r;
  logic       [        31:0]      tx_hi_r;
  logic       [        31:0]      tx_hi_snap_r;

  // ==========================================================================
  // Event inputs
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_ev_r  <= '0;
      port_ev_r <= '0;
      rx_len_r  <= '0;
      tx_len_r  <= '0;
    end else begin
      cnt_ev_r  <= i_cnt_ev;
      port_ev_r <= i_port_ev;
      rx_len_r  <= i_rx_len_ev;
      tx_len_r  <= i_tx_len_ev;
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================

  for (genvar c = 0; c < NUM_CNT; c++) begin : g_cnt
    logic [1:0] events;

    assign events = 2'(cnt_ev_r[c]) + 2'(port_ev_r[c]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[c] <= '0;
      end else if (i_clear) begin
        count_r[c] <= 32'(events);
      end else begin
        count_r[c] <= count_r[c] + 32'(events);
      end
    end
  end

  // ==========================================================================
  // Byte counters
  // ==========================================================================

  // The high word takes the carry one cycle later, so that each stage holds
  // a single 32-bit add
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_lo_r      <= '0;
      rx_carry_r   <= 1'b0;
      rx_hi_r      <= '0;
      rx_hi_snap_r <= '0;
      tx_lo_r      <= '0;
      tx_carry_r   <= 1'b0;
      tx_hi_r      <= '0;
      tx_hi_snap_r <= '0;
    end else if (i_clear) begin
      rx_lo_r      <= rx_len_r.valid ? 32'(rx_len_r.len) : '0;
      rx_carry_r   <= 1'b0;
      rx_hi_r      <= '0;
      rx_hi_snap_r <= '0;
      tx_lo_r      <= tx_len_r.valid ? 32'(tx_len_r.len) : '0;
      tx_carry_r   <= 1'b0;
      tx_hi_r      <= '0;
      tx_hi_snap_r <= '0;
    end else begin
      if (rx_len_r.valid) begin
        {rx_carry_r, rx_lo_r} <= {1'b0, rx_lo_r} + 33'(rx_len_r.len);
      end else begin
        rx_carry_r <= 1'b0;
      end
      rx_hi_r <= rx_hi_r + 32'(rx_carry_r);

      if (tx_len_r.valid) begin
        {tx_carry_r, tx_lo_r} <= {1'b0, tx_lo_r} + 33'(tx_len_r.len);
      end else begin
        tx_carry_r <= 1'b0;
      end
      tx_hi_r <= tx_hi_r + 32'(tx_carry_r);

      if (i_read && i_idx == STAT_IDX_W'(STAT_RX_BYTES_LO)) begin
        rx_hi_snap_r <= rx_hi_r + 32'(rx_carry_r);
      end
      if (i_read && i_idx == STAT_IDX_W'(STAT_TX_BYTES_LO)) begin
        tx_hi_snap_r <= tx_hi_r + 32'(tx_carry_r);
      end
    end
  end

  // ==========================================================================
  // Word select
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    o_word <= '0;
    if (i_idx < STAT_IDX_W'(NUM_CNT)) begin
      o_word <= count_r[i_idx];
    end else begin
      case (i_idx)
        STAT_IDX_W'(STAT_RX_BYTES_LO): o_word <= rx_lo_r;
        STAT_IDX_W'(STAT_RX_BYTES_HI): o_word <= rx_hi_snap_r;
        STAT_IDX_W'(STAT_TX_BYTES_LO): o_word <= tx_lo_r;
        STAT_IDX_W'(STAT_TX_BYTES_HI): o_word <= tx_hi_snap_r;
        default:                       o_word <= '0;
      endcase
    end
  end

endmodule
