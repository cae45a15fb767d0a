// ============================================================================
// nk_async_fifo.sv : dual-clock FIFO with Gray-coded pointers
// ============================================================================

module nk_async_fifo
  import nk_ram_pkg::*;
#(
    parameter  int WIDTH  = 32,
    parameter  int ADDR_W = 4,
    localparam int PTR_W  = ADDR_W + 1
) (
    // Write side
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_ready,
    output logic [PTR_W-1:0] o_wr_count,

    // Read side
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    output logic [WIDTH-1:0] o_rd_data,
    input  logic             i_rd_ready,
    output logic [PTR_W-1:0] o_rd_count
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

  // Either reset clears both sides. Pointers and their synchronizers use the
  // asynchronous assertion of the local reset synchronizer, so a reset on one
  // side clears the other side at once even if that clock is slow or stopped,
  // and neither side can come out of reset against a stale pointer.
  logic both_rst_n;
  logic wr_rst_n;
  logic rd_rst_n;

  assign both_rst_n = i_wr_rst_n && i_rd_rst_n;

  nk_reset_sync u_wr_rst_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(both_rst_n),
      .o_rst_n(wr_rst_n)
  );

  nk_reset_sync u_rd_rst_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(both_rst_n),
      .o_rst_n(rd_rst_n)
  );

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

  always_ff @(posedge i_wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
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

  // Writes open once the read pointer seen here agrees with the reset value
  always_ff @(posedge i_wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_run_r <= 1'b0;
    end else if (rd_gray_sync_r == wr_gray_r) begin
      wr_run_r <= 1'b1;
    end
  end

  assign full = (wr_gray_r == {~rd_gray_sync_r[PTR_W-1-:2], rd_gray_sync_r[PTR_W-3:0]});

  assign o_wr_ready = wr_run_r && !full;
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

  always_ff @(posedge i_rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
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

  always_ff @(posedge i_rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_run_r <= 1'b0;
    end else if (wr_gray_sync_r == rd_gray_r) begin
      rd_run_r <= 1'b1;
    end
  end

  assign empty = (wr_gray_sync_r == rd_gray_r);

  assign o_rd_valid = rd_run_r && !empty;
  assign wr_bin_in_rd = gray_to_bin(wr_gray_sync_r);
  assign o_rd_count = wr_bin_in_rd - rd_bin_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The raw resets also disable the checks, because an edge-triggered model of
  // the reset synchronizer is not cleared before its first clock edge when the
  // reset is low from time zero
  logic wr_active;
  logic rd_active;

  assign wr_active = wr_rst_n && both_rst_n;
  assign rd_active = rd_rst_n && both_rst_n;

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

  always_ff @(posedge i_wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      track_lfsr_r <= 16'hACE1;
    end else begin
      track_lfsr_r <= {track_lfsr_r[14:0], ^(track_lfsr_r & 16'hB400)};
    end
  end

  assign track_pick = (track_lfsr_r[2:0] == '0);
`endif

  assign held = pushed_r - popped_r;

  always_ff @(posedge i_wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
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

  always_ff @(posedge i_rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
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
  assert property (@(posedge i_rd_clk) disable iff (!rd_active)
                   !rd_stall_last_r || (o_rd_valid && (o_rd_data == rd_data_last_r)))
  else $error("nk_async_fifo: read data changed while stalled");

  a_wr_gray_one_bit :
  assert property (@(posedge i_wr_clk) disable iff (!wr_active)
                   ((wr_gray_r ^ wr_gray_last_r) & ((wr_gray_r ^ wr_gray_last_r) - 1'b1)) == '0)
  else $error("nk_async_fifo: write Gray pointer moved more than one bit");

  a_rd_gray_one_bit :
  assert property (@(posedge i_rd_clk) disable iff (!rd_active)
                   ((rd_gray_r ^ rd_gray_last_r) & ((rd_gray_r ^ rd_gray_last_r) - 1'b1)) == '0)
  else $error("nk_async_fifo: read Gray pointer moved more than one bit");
`endif

endmodule
