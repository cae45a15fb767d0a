// ============================================================================
// nk_sched_gap.sv : longest gap of each schedule bank
// ============================================================================

module nk_sched_gap
  import nk_pkg::*;
  import nk_sched_pkg::*;
#(
    parameter  int SCHED_DEPTH = DEFAULT_SCHED_DEPTH,
    localparam int IDX_W       = $clog2(SCHED_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Bank contents and the writes that change them
    input logic [SCHED_BANKS-1:0]                  i_changed,
    input logic [SCHED_BANKS-1:0][SCHED_CNT_W-1:0] i_entries,
    input logic [SCHED_BANKS-1:0][           31:0] i_cycle_len,

    // Entry reads, data two cycles after the grant
    output logic                        o_rd_valid,
    output logic                        o_rd_bank,
    output logic            [IDX_W-1:0] o_rd_idx,
    input  logic                        i_rd_grant,
    // verilator lint_off UNUSEDSIGNAL
    // The VL and SYNC bit play no part in a gap
    input  nk_sched_entry_t             i_rd_data,
    // verilator lint_on UNUSEDSIGNAL

    // Longest gap per bank, all ones for a bank without a usable entry, and
    // whether every entry lies above the one before it
    output logic [SCHED_BANKS-1:0][31:0] o_gap,
    output logic [SCHED_BANKS-1:0]       o_sorted,
    output logic                         o_busy
);

  localparam logic [31:0] NO_LIMIT = '1;

  function automatic logic [31:0] saturate_gap(input logic [33:0] value);
    if (value[33]) begin
      return '0;
    end else if (value[32]) begin
      return NO_LIMIT;
    end
    return value[31:0];
  endfunction

  // ==========================================================================
  // Scan control
  // ==========================================================================

  // A change to a bank marks it, and a scan of a bank that changes under it
  // is abandoned and started again
  logic [SCHED_BANKS-1:0] pend_r;
  logic                   active_r;
  logic                   bank_r;
  logic [SCHED_CNT_W-1:0] idx_r;
  logic [SCHED_CNT_W-1:0] count_r;
  logic [           31:0] len_r;
  logic                   abort;
  logic                   start;
  logic                   start_bank;
  logic                   issued;
  logic                   read_r;
  logic                   data_r;
  logic                   fold_r;
  logic [            1:0] final_r;
  logic                   close;

  assign abort      = active_r && i_changed[bank_r];
  assign start_bank = !pend_r[0];
  assign start      = !active_r && (pend_r != '0) && (final_r == '0);
  assign issued     = (idx_r == count_r);
  assign close      = active_r && issued && !read_r && !data_r && !fold_r && !abort;

  assign o_rd_valid = active_r && !issued && !abort;
  assign o_rd_bank  = bank_r;
  assign o_rd_idx   = idx_r[IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r   <= '0;
      active_r <= 1'b0;
      bank_r   <= 1'b0;
      idx_r    <= '0;
      count_r  <= '0;
      len_r    <= CYCLE_LEN_RESET;
      read_r   <= 1'b0;
      data_r   <= 1'b0;
      final_r  <= '0;
    end else begin
      read_r <= o_rd_valid && i_rd_grant;
      data_r <= read_r;

      if (o_rd_valid && i_rd_grant) begin
        idx_r <= idx_r + 1'b1;
      end

      if (start) begin
        active_r <= 1'b1;
        bank_r   <= start_bank;
        idx_r    <= '0;
        count_r  <= i_entries[start_bank];
        len_r    <= i_cycle_len[start_bank];
      end

      if (close) begin
        active_r <= 1'b0;
        final_r  <= 2'd1;
      end else if (final_r != '0) begin
        final_r <= final_r + 1'b1;
      end
      if (final_r == 2'd2) begin
        final_r <= '0;
      end

      if (abort) begin
        active_r <= 1'b0;
        read_r   <= 1'b0;
        data_r   <= 1'b0;
      end
      pend_r <= (start ? (pend_r & ~(SCHED_BANKS'(1) << start_bank)) : pend_r) | i_changed;
    end
  end

  // A bank changed during its final two cycles is scanned again
  assign o_busy = active_r || (pend_r != '0) || (final_r != '0);

  // ==========================================================================
  // Order check and gaps
  // ==========================================================================

  // The order rule is the walk's: an entry counts when it lies above the last
  // counted one and inside the cycle
  logic        first_r;
  logic        any_r;
  logic [31:0] last_off_r;
  logic [32:0] prev_end_r;
  logic [32:0] wrap_base_r;
  logic [33:0] diff_r;
  logic [31:0] max_r;
  logic [33:0] wrap_r;
  logic [31:0] wrap_sat;
  logic [31:0] diff_sat;
  logic        in_order;

  assign in_order = data_r && (first_r || (i_rd_data.offset > last_off_r))
                 && (i_rd_data.offset < len_r);
  assign diff_sat = saturate_gap(diff_r);
  assign wrap_sat = saturate_gap(wrap_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
      any_r   <= 1'b0;
      fold_r  <= 1'b0;
      max_r   <= '0;
    end else begin
      fold_r <= in_order && !first_r && !abort;
      if (fold_r && (diff_sat > max_r)) begin
        max_r <= diff_sat;
      end
      if (in_order) begin
        first_r <= 1'b0;
        any_r   <= 1'b1;
      end
      if (start) begin
        first_r <= 1'b1;
        any_r   <= 1'b0;
        max_r   <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_order) begin
      last_off_r <= i_rd_data.offset;
      prev_end_r <= {1'b0, i_rd_data.offset} + {1'b0, i_rd_data.len};
      diff_r     <= {2'b0, i_rd_data.offset} - {1'b0, prev_end_r};
      if (first_r) begin
        wrap_base_r <= {1'b0, len_r} + {1'b0, i_rd_data.offset};
      end
    end
    if (close) begin
      wrap_r <= {1'b0, wrap_base_r} - {1'b0, prev_end_r};
    end
  end

  // Raw order of the offsets, for the search of the walk's first entry
  logic        raw_first_r;
  logic        sorted_r;
  logic [31:0] raw_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_first_r <= 1'b1;
      sorted_r    <= 1'b1;
    end else begin
      if (data_r) begin
        raw_first_r <= 1'b0;
        if (!raw_first_r && (i_rd_data.offset <= raw_last_r)) begin
          sorted_r <= 1'b0;
        end
      end
      if (start) begin
        raw_first_r <= 1'b1;
        sorted_r    <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_r) begin
      raw_last_r <= i_rd_data.offset;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gap    <= {SCHED_BANKS{NO_LIMIT}};
      o_sorted <= '0;
    end else if ((final_r == 2'd2) && !pend_r[bank_r]) begin
      o_sorted[bank_r] <= sorted_r;
      if (!any_r) begin
        o_gap[bank_r] <= NO_LIMIT;
      end else begin
        o_gap[bank_r] <= (wrap_sat > max_r) ? wrap_sat : max_r;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> 32'(count_r) <= SCHED_DEPTH);

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> 32'(idx_r) < SCHED_DEPTH);

  a_one_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !active_r && (final_r == '0));
`endif

endmodule
