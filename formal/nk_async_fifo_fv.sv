// ============================================================================
// nk_async_fifo_fv.sv : dual-clock FIFO proof harness
// ============================================================================

module nk_async_fifo_fv #(
    parameter  int WIDTH  = 4,
    parameter  int ADDR_W = 2,
    localparam int PTR_W  = ADDR_W + 1,
    localparam int DEPTH  = 1 << ADDR_W
) (
    input logic             i_wr_clk,
    input logic             i_rd_clk,
    input logic             i_wr_rst_n,
    input logic             i_rd_rst_n,
    input logic             i_wr_valid,
    input logic [WIDTH-1:0] i_wr_data,
    input logic             i_rd_ready
);

  logic             wr_ready;
  logic [PTR_W-1:0] wr_count;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic [PTR_W-1:0] rd_count;
  logic             wr_alive;
  logic             rd_alive;

  nk_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(i_wr_rst_n),
      .i_wr_valid(i_wr_valid),
      .i_wr_data (i_wr_data),
      .o_wr_ready(wr_ready),
      .o_wr_count(wr_count),
      .o_wr_alive(wr_alive),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(i_rd_rst_n),
      .o_rd_valid(rd_valid),
      .o_rd_data (rd_data),
      .i_rd_ready(i_rd_ready),
      .o_rd_count(rd_count),
      .o_rd_alive(rd_alive)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic both_rst_n;
  logic start_r;

  assign both_rst_n = i_wr_rst_n && i_rd_rst_n;

  // Both resets are low in the first step, as at power-up. Either may fall
  // again at any time, so a reset of one side alone in mid-traffic is
  // covered.
  initial start_r = 1'b1;

  always_ff @(posedge i_wr_clk) begin
    start_r <= 1'b0;
  end

  always_comb begin
    if (start_r) begin
      assume (!i_wr_rst_n && !i_rd_rst_n);
    end
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

  // The unit's own properties are checked at its clock edges. These hold in
  // every step, and each synchronized pointer is a value that the other side
  // held, never ahead of it and at most DEPTH entries behind.
  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  logic [PTR_W-1:0] pushed;
  logic [PTR_W-1:0] popped;
  logic [PTR_W-1:0] wr_in_rd_meta;
  logic [PTR_W-1:0] wr_in_rd_sync;
  logic [PTR_W-1:0] rd_in_wr_meta;
  logic [PTR_W-1:0] rd_in_wr_sync;
  logic [PTR_W-1:0] wr_last;
  logic [PTR_W-1:0] rd_last;

  assign pushed        = u_fifo.pushed_r;
  assign popped        = u_fifo.popped_r;
  assign wr_in_rd_meta = gray_to_bin(u_fifo.wr_gray_meta_r);
  assign wr_in_rd_sync = gray_to_bin(u_fifo.wr_gray_sync_r);
  assign rd_in_wr_meta = gray_to_bin(u_fifo.rd_gray_meta_r);
  assign rd_in_wr_sync = gray_to_bin(u_fifo.rd_gray_sync_r);
  assign wr_last       = gray_to_bin(u_fifo.wr_gray_last_r);
  assign rd_last       = gray_to_bin(u_fifo.rd_gray_last_r);

  always_comb begin
    // Each pointer is cleared with its shadow count, from the first edge on
    if (!start_r) begin
      a_clear_release_step :
      assert (!u_fifo.u_free_clear_sync.sync_r || u_fifo.u_free_clear_sync.meta_r);
      a_wr_pointer_step : assert (u_fifo.wr_bin_r == pushed);
      a_rd_pointer_step : assert (u_fifo.rd_bin_r == popped);
      a_wr_gray_step : assert (u_fifo.wr_gray_r == (pushed ^ (pushed >> 1)));
      a_rd_gray_step : assert (u_fifo.rd_gray_r == (popped ^ (popped >> 1)));
    end

    // A read stalled at the last edge was not cleared since
    if (!start_r && u_fifo.free_clear_n && u_fifo.rd_stall_last_r) begin
      a_stall_run_step : assert (u_fifo.rd_run_r && (wr_in_rd_sync != popped));
      a_stall_data_step :
      assert (u_fifo.rd_data_last_r == u_fifo.g_flop.mem_r[u_fifo.rd_bin_r[ADDR_W-1:0]]);
    end

    // The free side is cleared in the first cycle of a hold, and the FIFO
    // stays empty until the hold ends, because the write side is held
    if (!start_r && u_fifo.run_clear_r) begin
      a_free_clear_step : assert (!u_fifo.free_clear_n && (popped == '0) && u_fifo.run_hold_r);
    end
    if (!start_r && u_fifo.run_hold_r && !u_fifo.run_clear_r) begin
      a_hold_empty_step : assert ((pushed == '0) && (popped == '0));
    end

    // A running reset that spans no running edge changes nothing, so the
    // invariants need only the clear, unlike the unit's own checks
    if (!start_r && !u_fifo.run_clear_r) begin
      a_held_step : assert (u_fifo.held <= PTR_W'(DEPTH));

      a_rd_meta_step : assert ((popped - rd_in_wr_meta) <= (popped - rd_in_wr_sync));
      a_rd_sync_step : assert ((popped - rd_in_wr_sync) <= (pushed - rd_in_wr_sync));
      a_rd_room_step : assert ((pushed - rd_in_wr_sync) <= PTR_W'(DEPTH));
      a_wr_meta_step : assert ((pushed - wr_in_rd_meta) <= (pushed - wr_in_rd_sync));
      a_wr_sync_step : assert ((pushed - wr_in_rd_sync) <= u_fifo.held);

      if (u_fifo.track_held) begin
        a_track_step : assert ((u_fifo.track_index_r - popped) < u_fifo.held);
        a_stored_step :
        assert (u_fifo.g_flop.mem_r[u_fifo.track_index_r[ADDR_W-1:0]] == u_fifo.track_data_r);
      end
    end

    // The running side's last value is stale for an edge after its hold,
    // the free side's until its clear is released
    if (!start_r && !u_fifo.run_clear_r && !u_fifo.run_clear_last_r) begin
      a_wr_last_step : assert ((wr_last == pushed) || (wr_last == pushed - 1'b1));
    end

    if (!start_r && !u_fifo.run_clear_r && u_fifo.free_clear_n) begin
      a_rd_last_step : assert ((rd_last == popped) || (rd_last == popped - 1'b1));
      if (u_fifo.rd_stall_last_r && u_fifo.rd_open) begin
        a_stall_step : assert (u_fifo.o_rd_valid && (u_fifo.held != '0));
      end
    end
  end

endmodule
