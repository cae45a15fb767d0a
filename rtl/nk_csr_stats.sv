// ============================================================================
// nk_csr_stats.sv : per-port frame, drop and byte counters
// ============================================================================

module nk_csr_stats
  import nk_pkg::*;
  import nk_csr_pkg::*;
#(
    parameter bit EN_STATISTICS = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic               i_access_valid,
    input  nk_csr_access_t     i_access,
    output nk_csr_access_rsp_t o_access_rsp,

    // Events of the core units and of the port's own MAC or host port,
    // which can meet on one counter
    input nk_cnt_ev_t [NUM_PORTS-1:0] i_cnt_ev,
    input nk_cnt_ev_t [NUM_PORTS-1:0] i_port_cnt_ev,
    input nk_len_ev_t [NUM_PORTS-1:0] i_rx_len_ev,
    input nk_len_ev_t [NUM_PORTS-1:0] i_tx_len_ev
);

  localparam int STAT_IDX_W = $clog2(PORT_STATS_WORDS);

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic                  stats_hit;
  logic                  clear_hit;
  logic [STAT_IDX_W-1:0] stats_idx;

  assign stats_idx = i_access.addr[STAT_IDX_W+1:2];

  assign stats_hit = (i_access.addr[CSR_ADDR_W-1:12] == BLK_PORT[CSR_ADDR_W-1:12])
                  && (i_access.addr[11:8] < PORT_W'(NUM_PORTS))
                  && (i_access.addr[7:0] >= 8'(PORT_STATS_OFFSET))
                  && ((stats_idx < STAT_IDX_W'(NUM_CNT))
                      || (stats_idx >= STAT_IDX_W'(STAT_RX_BYTES_LO)
                          && stats_idx <= STAT_IDX_W'(STAT_TX_BYTES_HI)));

  assign clear_hit = {i_access.addr[CSR_ADDR_W-1:2], 2'b00} == REG_STATS_CLEAR;

  logic                  access_d1;
  logic                  access_d2;
  logic                  write_d1;
  logic                  hit_d1;
  logic                  hit_d2;
  logic                  stats_hit_d1;
  logic                  stats_hit_d2;
  logic                  clear_d1;
  logic [    PORT_W-1:0] port_d1;
  logic [    PORT_W-1:0] port_d2;
  logic [STAT_IDX_W-1:0] idx_d1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_d1 <= 1'b0;
      access_d2 <= 1'b0;
      clear_d1  <= 1'b0;
    end else begin
      access_d1 <= i_access_valid;
      access_d2 <= access_d1;
      clear_d1 <= i_access_valid && clear_hit && i_access.write && i_access.wstrb[0] && i_access.wdata[0];
    end
  end

  always_ff @(posedge i_clk) begin
    write_d1     <= i_access.write;
    hit_d1       <= stats_hit || clear_hit;
    hit_d2       <= hit_d1;
    stats_hit_d1 <= stats_hit;
    stats_hit_d2 <= stats_hit_d1;
    port_d1      <= i_access.addr[11:8];
    port_d2      <= port_d1;
    idx_d1       <= stats_idx;
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [NUM_PORTS-1:0][31:0] port_word_d2;

  if (EN_STATISTICS) begin : g_counters
    logic read_d1;

    assign read_d1 = access_d1 && stats_hit_d1 && !write_d1;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      nk_csr_stats_port u_port (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_read     (read_d1 && (port_d1 == PORT_W'(p))),
          .i_clear    (clear_d1),
          .i_idx      (idx_d1),
          .i_cnt_ev   (i_cnt_ev[p]),
          .i_port_ev  (i_port_cnt_ev[p]),
          .i_rx_len_ev(i_rx_len_ev[p]),
          .i_tx_len_ev(i_tx_len_ev[p]),
          .o_word     (port_word_d2[p])
      );
    end
  end else begin : g_no_counters
    logic unused_events;
    logic unused_access;

    assign port_word_d2  = '0;
    assign unused_events = ^{i_cnt_ev, i_port_cnt_ev, i_rx_len_ev, i_tx_len_ev};
    assign unused_access = ^{write_d1, clear_d1, idx_d1};
  end

  // ==========================================================================
  // Read response
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    o_access_rsp.hit   <= access_d2 && hit_d2;
    o_access_rsp.err   <= 1'b0;
    o_access_rsp.rdata <= stats_hit_d2 ? port_word_d2[port_d2] : '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_decode_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stats_hit && clear_hit));
  a_port_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !stats_hit_d2 || port_d2 < PORT_W'(NUM_PORTS));
`endif

endmodule
