// ============================================================================
// nk_async_fifo.sv : dual-clock FIFO with Gray-coded pointers
// ============================================================================

module nk_async_fifo
  import nk_ram_pkg::*;
#(
    parameter  int WIDTH       = 32,
    parameter  int ADDR_W      = 4,
    // 1 when the write clock is known to run (the core clock), 0 when the
    // read clock is. The other clock may be slow or stopped.
    parameter  bit WR_CLK_RUNS = 1'b1,
    localparam int PTR_W       = ADDR_W + 1
) (
    // Write side
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_ready,
    output logic [PTR_W-1:0] o_wr_count,
    output logic             o_wr_alive,

    // Read side
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    output logic [WIDTH-1:0] o_rd_data,
    input  logic             i_rd_ready,
    output logic [PTR_W-1:0] o_rd_count,
    output logic             o_rd_alive
);

  localparam int DEPTH = 1 << ADDR_W;
  localparam bit IN_FLOP = (DEPTH * WIDTH < FIFO_RAM_MIN_BITS) || (DEPTH < FIFO_RAM_MIN_DEPTH);

  function automatic logic [PTR_W-1:0] bin_to_gray(input logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // ==========================================================================
  // Resets
  // ==========================================================================

  // Either reset empties both sides. The side whose clock runs (the running
  // side) takes the other reset through a two-flop synchronizer and is then
  // held, with synchronous assertion. The first cycle of its hold clears the
  // other side (the free side) through a reset synchronizer of the free
  // clock, with asynchronous assertion, so a stopped free clock is cleared
  // too. The free side's own reset therefore clears its pointer only after
  // the running side has stopped using it. A free reset too short for the
  // synchronizer is still seen through the free side's pend flag. The free
  // side opens again once it sees the running side's pointer at its reset
  // value, which it keeps until the hold ends.
  logic run_clk;
  logic free_clk;
  logic run_rst_n;
  logic free_rst_n;
  logic free_alive_run;
  logic free_pend_run;
  logic run_hold_nxt;
  logic run_hold_r;
  logic run_clear_r;
  logic free_clear_n;
  logic free_rst_last_r;
  logic free_pend_r;
  logic free_keep_n;

  assign run_clk    = WR_CLK_RUNS ? i_wr_clk : i_rd_clk;
  assign free_clk   = WR_CLK_RUNS ? i_rd_clk : i_wr_clk;
  assign run_rst_n  = WR_CLK_RUNS ? i_wr_rst_n : i_rd_rst_n;
  assign free_rst_n = WR_CLK_RUNS ? i_rd_rst_n : i_wr_rst_n;

  nk_sync_level #(
      .WIDTH(2)
  ) u_free_rst_sync (
      .i_clk  (run_clk),
      .i_rst_n(run_rst_n),
      .i_d    ({free_rst_n, free_pend_r}),
      .o_q    ({free_alive_run, free_pend_run})
  );

  assign run_hold_nxt = !free_alive_run || free_pend_run;

  always_ff @(posedge run_clk) begin
    if (!run_rst_n) begin
      run_hold_r  <= 1'b1;
      run_clear_r <= 1'b1;
    end else begin
      run_hold_r  <= run_hold_nxt;
      run_clear_r <= run_hold_nxt && !run_hold_r;
    end
  end

  assign free_keep_n = !run_clear_r;

  nk_reset_sync u_free_clear_sync (
      .i_clk  (free_clk),
      .i_rst_n(free_keep_n),
      .o_rst_n(free_clear_n)
  );

  // Set at the first free edge of each free reset, and cleared by the clear.
  // The free side opens at the edge after its own reset ends, so its ready or
  // valid changes only at its own edges.
  always_ff @(posedge free_clk or negedge free_clear_n) begin
    if (!free_clear_n) begin
      free_rst_last_r <= 1'b0;
      free_pend_r     <= 1'b0;
    end else begin
      free_rst_last_r <= free_rst_n;
      if (free_rst_last_r && !free_rst_n) begin
        free_pend_r <= 1'b1;
      end
    end
  end

  // Per side: asynchronous clear, synchronous hold, and the gate of the
  // side's ready or valid. A hold leaves ready and valid as they are for its
  // first cycle, because the free pointer it clears reaches the running side
  // a cycle later. The alive outputs fall a cycle ahead of ready and valid.
  logic wr_clear_n;
  logic rd_clear_n;
  logic wr_hold;
  logic rd_hold;
  logic wr_open;
  logic rd_open;

  assign wr_clear_n = WR_CLK_RUNS ? 1'b1 : free_clear_n;
  assign rd_clear_n = WR_CLK_RUNS ? free_clear_n : 1'b1;
  assign wr_hold    = WR_CLK_RUNS && (run_hold_r || !run_rst_n);
  assign rd_hold    = !WR_CLK_RUNS && (run_hold_r || !run_rst_n);
  assign wr_open    = i_wr_rst_n && (WR_CLK_RUNS || (free_rst_last_r && !free_pend_r));
  assign rd_open    = i_rd_rst_n && (!WR_CLK_RUNS || (free_rst_last_r && !free_pend_r));

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic [PTR_W-1:0] wr_bin_r;
  logic [PTR_W-1:0] rd_bin_r;
  logic [PTR_W-1:0] rd_bin_nxt;
  logic             push;
  logic             pop;

  if (IN_FLOP) begin : g_flop

    logic [DEPTH-1:0][WIDTH-1:0] mem_r;

    always_ff @(posedge i_wr_clk) begin
      if (push) begin
        mem_r[wr_bin_r[ADDR_W-1:0]] <= i_wr_data;
      end
    end

    assign o_rd_data = mem_r[rd_bin_r[ADDR_W-1:0]];

  end else begin : g_ram

    // The macro is read on every read edge at the pointer after this cycle's
    // pop. A word is written on the write edge that moves the write pointer,
    // at least one read period before the synchronized pointer shows it, so
    // the head is valid from the first cycle in which the read side sees it.
    nk_ram_2clk #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_wr_clk(i_wr_clk),
        .i_we    (push),
        .i_waddr (wr_bin_r[ADDR_W-1:0]),
        .i_wdata (i_wr_data),
        .i_rd_clk(i_rd_clk),
        .i_raddr (rd_bin_nxt[ADDR_W-1:0]),
        .o_rdata (o_rd_data)
    );

  end

  // ==========================================================================
  // Write side
  // ==========================================================================

  logic [PTR_W-1:0] wr_gray_r;
  logic [PTR_W-1:0] wr_bin_nxt;
  (* async_reg = "true" *)logic [PTR_W-1:0] rd_gray_meta_r;
  (* async_reg = "true" *)logic [PTR_W-1:0] rd_gray_sync_r;
  logic [PTR_W-1:0] rd_gray_r;
  logic [PTR_W-1:0] rd_bin_in_wr;
  logic             wr_run_r;
  logic             full;

  assign push       = i_wr_valid && o_wr_ready;
  assign wr_bin_nxt = wr_bin_r + PTR_W'(push);

  always_ff @(posedge i_wr_clk or negedge wr_clear_n) begin
    if (!wr_clear_n) begin
      wr_bin_r       <= '0;
      wr_gray_r      <= '0;
      rd_gray_meta_r <= '0;
      rd_gray_sync_r <= '0;
    end else if (wr_hold) begin
      wr_bin_r       <= '0;
      wr_gray_r      <= '0;
      rd_gray_meta_r <= '0;
      rd_gray_sync_r <= '0;
    end else begin
      wr_bin_r       <= wr_bin_nxt;
      wr_gray_r      <= bin_to_gray(wr_bin_nxt);
      rd_gray_meta_r <= rd_gray_r;
      rd_gray_sync_r <= rd_gray_meta_r;
    end
  end

  // The free side opens once the running pointer seen here agrees with the
  // reset value, and the running side as soon as its hold ends
  always_ff @(posedge i_wr_clk or negedge wr_clear_n) begin
    if (!wr_clear_n) begin
      wr_run_r <= 1'b0;
    end else if (wr_hold) begin
      wr_run_r <= 1'b0;
    end else if (WR_CLK_RUNS || (rd_gray_sync_r == wr_gray_r)) begin
      wr_run_r <= 1'b1;
    end
  end

  assign full = (wr_gray_r == {~rd_gray_sync_r[PTR_W-1-:2], rd_gray_sync_r[PTR_W-3:0]});

  assign o_wr_ready = wr_run_r && wr_open && !full;
  assign o_wr_alive = wr_run_r && wr_open && !wr_hold;
  assign rd_bin_in_wr = gray_to_bin(rd_gray_sync_r);
  assign o_wr_count = wr_bin_r - rd_bin_in_wr;

  // ==========================================================================
  // Read side
  // ==========================================================================

  (* async_reg = "true" *)logic [PTR_W-1:0] wr_gray_meta_r;
  (* async_reg = "true" *)logic [PTR_W-1:0] wr_gray_sync_r;
  logic [PTR_W-1:0] wr_bin_in_rd;
  logic             rd_run_r;
  logic             empty;

  assign pop        = o_rd_valid && i_rd_ready;
  assign rd_bin_nxt = rd_bin_r + PTR_W'(pop);

  always_ff @(posedge i_rd_clk or negedge rd_clear_n) begin
    if (!rd_clear_n) begin
      rd_bin_r       <= '0;
      rd_gray_r      <= '0;
      wr_gray_meta_r <= '0;
      wr_gray_sync_r <= '0;
    end else if (rd_hold) begin
      rd_bin_r       <= '0;
      rd_gray_r      <= '0;
      wr_gray_meta_r <= '0;
      wr_gray_sync_r <= '0;
    end else begin
      rd_bin_r       <= rd_bin_nxt;
      rd_gray_r      <= bin_to_gray(rd_bin_nxt);
      wr_gray_meta_r <= wr_gray_r;
      wr_gray_sync_r <= wr_gray_meta_r;
    end
  end

  always_ff @(posedge i_rd_clk or negedge rd_clear_n) begin
    if (!rd_clear_n) begin
      rd_run_r <= 1'b0;
    end else if (rd_hold) begin
      rd_run_r <= 1'b0;
    end else if (!WR_CLK_RUNS || (wr_gray_sync_r == rd_gray_r)) begin
      rd_run_r <= 1'b1;
    end
  end

  assign empty = (wr_gray_sync_r == rd_gray_r);

  assign o_rd_valid = rd_run_r && rd_open && !empty;
  assign o_rd_alive = rd_run_r && rd_open && !rd_hold;
  assign wr_bin_in_rd = gray_to_bin(wr_gray_sync_r);
  assign o_rd_count = wr_bin_in_rd - rd_bin_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The checks hold while no clear is in progress. A reset of the free side
  // alone leaves every pointer as it is until the running side holds. The
  // running side's raw reset also disables them, because its synchronously
  // reset flops keep their random initial values until the first clock edge
  // of a reset that is low from time zero.
  logic wr_active;
  logic rd_active;
  logic run_clear_last_r;

  always_ff @(posedge run_clk) begin
    run_clear_last_r <= run_clear_r || !run_rst_n;
  end

  // Values kept from the previous edge are stale for an edge after a clear
  logic last_active;

  assign wr_active   = run_rst_n && !run_clear_r;
  assign rd_active   = wr_active;
  assign last_active = wr_active && !run_clear_last_r && free_clear_n;

  // --------------------------------------------------------------------------
  // Shadow counts and the tracked word
  // --------------------------------------------------------------------------

  // Pushes and pops are counted in their own domains, so their difference is
  // the true occupancy. One word is remembered with its push number. In a
  // proof the solver picks it, and in simulation a random draw does.
  logic             track_pick;
  logic [PTR_W-1:0] pushed_r;
  logic [PTR_W-1:0] popped_r;
  logic [PTR_W-1:0] held;
  logic             track_set_r;
  logic [PTR_W-1:0] track_index_r;
  logic [WIDTH-1:0] track_data_r;
  logic             track_done_r;
  logic             track_held;
  logic             track_at_head;

`ifdef FORMAL
  (* anyseq *) logic track_choice;
  assign track_pick = track_choice;
`else
  // A local LFSR rather than $urandom, so that the testbench's random
  // sequence is not disturbed
  logic [15:0] track_lfsr_r;

  always_ff @(posedge i_wr_clk or negedge wr_clear_n) begin
    if (!wr_clear_n) begin
      track_lfsr_r <= 16'hACE1;
    end else begin
      track_lfsr_r <= {track_lfsr_r[14:0], ^(track_lfsr_r & 16'hB400)};
    end
  end

  assign track_pick = (track_lfsr_r[2:0] == '0);
`endif

  assign held = pushed_r - popped_r;

  always_ff @(posedge i_wr_clk or negedge wr_clear_n) begin
    if (!wr_clear_n) begin
      pushed_r    <= '0;
      track_set_r <= 1'b0;
    end else if (wr_hold) begin
      pushed_r    <= '0;
      track_set_r <= 1'b0;
    end else begin
      pushed_r <= pushed_r + PTR_W'(push);
      if (push && track_pick) begin
        track_set_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (push && track_pick && !track_set_r) begin
      track_index_r <= pushed_r;
      track_data_r  <= i_wr_data;
    end
  end

  always_ff @(posedge i_rd_clk or negedge rd_clear_n) begin
    if (!rd_clear_n) begin
      popped_r     <= '0;
      track_done_r <= 1'b0;
    end else if (rd_hold) begin
      popped_r     <= '0;
      track_done_r <= 1'b0;
    end else begin
      popped_r <= popped_r + PTR_W'(pop);
      if (pop && track_at_head) begin
        track_done_r <= 1'b1;
      end
    end
  end

  assign track_held    = track_set_r && !track_done_r;
  assign track_at_head = track_held && (popped_r == track_index_r);

  // --------------------------------------------------------------------------
  // Crossing
  // --------------------------------------------------------------------------

  // The tracked word leaves exactly when every earlier word has, so nothing
  // is lost, duplicated or reordered
  a_order :
  assert property (@(posedge i_rd_clk) disable iff (!rd_active)
                   !(pop && track_at_head) || (o_rd_data == track_data_r))
  else $error("nk_async_fifo: word %0d read out of order", track_index_r);

  a_track_held_rd :
  assert property (@(posedge i_rd_clk) disable iff (!rd_active)
                   !track_held || ((track_index_r - popped_r) < held))
  else $error("nk_async_fifo: tracked word lost");

  a_track_held_wr :
  assert property (@(posedge i_wr_clk) disable iff (!wr_active)
                   !track_held || ((track_index_r - popped_r) < held))
  else $error("nk_async_fifo: tracked word lost");

  if (IN_FLOP) begin : g_stored
    a_track_stored :
    assert property (@(posedge i_wr_clk) disable iff (!wr_active)
                     !track_held || (g_flop.mem_r[track_index_r[ADDR_W-1:0]] == track_data_r))
    else $error("nk_async_fifo: tracked word overwritten");
  end

  // Full and empty are never wrong
  a_held_bounded :
  assert property (@(posedge i_wr_clk) disable iff (!wr_active) held <= PTR_W'(DEPTH))
  else $error("nk_async_fifo: %0d words held", held);

  a_no_overflow :
  assert property (@(posedge i_wr_clk) disable iff (!wr_active) !push || (held < PTR_W'(DEPTH)))
  else $error("nk_async_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_rd_clk) disable iff (!rd_active) !o_rd_valid || (held != '0))
  else $error("nk_async_fifo: valid while empty");

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  a_wr_pointer :
  assert property (@(posedge i_wr_clk) disable iff (!wr_active)
                   (wr_bin_r == pushed_r) && (wr_gray_r == bin_to_gray(
      pushed_r
  )));

  a_rd_pointer :
  assert property (@(posedge i_rd_clk) disable iff (!rd_active)
                   (rd_bin_r == popped_r) && (rd_gray_r == bin_to_gray(
      popped_r
  )));

  a_wr_no_overflow :
  assert property (@(posedge i_wr_clk) disable iff (!wr_active) o_wr_count <= PTR_W'(DEPTH))
  else $error("nk_async_fifo: write side sees more than DEPTH entries");

  a_wr_full_blocks :
  assert property (@(posedge i_wr_clk) disable iff (!wr_active)
                   (o_wr_count != PTR_W'(DEPTH)) || !o_wr_ready)
  else $error("nk_async_fifo: ready while full");

  a_rd_no_underflow :
  assert property (@(posedge i_rd_clk) disable iff (!rd_active) o_rd_count <= PTR_W'(DEPTH))
  else $error("nk_async_fifo: read side count wrapped");

  a_rd_valid_count :
  assert property (@(posedge i_rd_clk) disable iff (!rd_active) !o_rd_valid || (o_rd_count != '0))
  else $error("nk_async_fifo: valid with no entry");

  // Values at the previous edge of each side. They are plain registers rather
  // than $past so that a proof can relate them to the pointers.
  logic [PTR_W-1:0] wr_gray_last_r;
  logic [PTR_W-1:0] rd_gray_last_r;
  logic             rd_stall_last_r;
  logic [WIDTH-1:0] rd_data_last_r;

  always_ff @(posedge i_wr_clk) begin
    wr_gray_last_r <= wr_gray_r;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_gray_last_r  <= rd_gray_r;
    rd_stall_last_r <= o_rd_valid && !i_rd_ready;
    rd_data_last_r  <= o_rd_data;
  end

  a_rd_stable :
  assert property (@(posedge i_rd_clk) disable iff (!last_active || !rd_open)
                   !rd_stall_last_r || (o_rd_valid && (o_rd_data == rd_data_last_r)))
  else $error("nk_async_fifo: read data changed while stalled");

  a_wr_gray_one_bit :
  assert property (@(posedge i_wr_clk) disable iff (!last_active)
                   ((wr_gray_r ^ wr_gray_last_r) & ((wr_gray_r ^ wr_gray_last_r) - 1'b1)) == '0)
  else $error("nk_async_fifo: write Gray pointer moved more than one bit");

  a_rd_gray_one_bit :
  assert property (@(posedge i_rd_clk) disable iff (!last_active)
                   ((rd_gray_r ^ rd_gray_last_r) & ((rd_gray_r ^ rd_gray_last_r) - 1'b1)) == '0)
  else $error("nk_async_fifo: read Gray pointer moved more than one bit");
`endif

endmodule
