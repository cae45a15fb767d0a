// ============================================================================
// nk_sched_seek.sv : binary search for the first walked entry
// ============================================================================

module nk_sched_seek
  import nk_pkg::*;
  import nk_sched_pkg::*;
#(
    parameter  int SCHED_DEPTH = DEFAULT_SCHED_DEPTH,
    localparam int IDX_W       = $clog2(SCHED_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Search of the reached cycle
    input  logic                   i_start,
    input  logic                   i_abort,
    input  logic                   i_sorted,
    input  logic                   i_bank,
    input  logic [SCHED_CNT_W-1:0] i_count,
    input  logic [           31:0] i_cycle_len,
    input  logic [  TIME_NS_W-1:0] i_base,
    input  logic [  TIME_NS_W-1:0] i_floor,
    input  logic                   i_now_valid,
    input  logic [           31:0] i_now_offset,
    input  logic                   i_host_read,
    output logic                   o_busy,
    output logic                   o_done,
    output logic [SCHED_CNT_W-1:0] o_first,

    // Entry reads, data two cycles after the read
    output logic             o_rd_valid,
    output logic             o_rd_bank,
    output logic [IDX_W-1:0] o_rd_idx,
    input  logic [     31:0] i_rd_offset
);

  typedef enum logic [2:0] {
    SEEK_IDLE,
    SEEK_FLOOR,
    SEEK_PROBE,
    SEEK_WAIT,
    SEEK_TEST,
    SEEK_END
  } seek_state_e;

  // ==========================================================================
  // Search key
  // ==========================================================================

  // An entry is passed when its offset is at or before the floor or the
  // measured local time, both taken relative to the cycle start. The floor
  // can lie before the cycle or beyond it.
  seek_state_e                   state_r;
  logic                          bank_r;
  logic        [SCHED_CNT_W-1:0] count_r;
  logic        [           31:0] len_r;
  logic                          now_valid_r;
  logic        [           31:0] now_offset_r;
  logic        [           32:0] floor_lo_r;
  logic        [           31:0] floor_hi_r;
  logic        [           31:0] floor_hi_m1_r;
  logic        [           31:0] floor_hi;
  logic                          floor_before_r;
  logic                          floor_beyond_r;
  logic        [           31:0] floor_offset_r;

  assign floor_hi = floor_lo_r[32] ? floor_hi_m1_r : floor_hi_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      bank_r        <= i_bank;
      count_r       <= i_count;
      len_r         <= i_cycle_len;
      now_valid_r   <= i_now_valid;
      now_offset_r  <= i_now_offset;
      floor_lo_r    <= {1'b0, i_floor[31:0]} - {1'b0, i_base[31:0]};
      floor_hi_r    <= i_floor[63:32] - i_base[63:32];
      floor_hi_m1_r <= i_floor[63:32] - i_base[63:32] - 32'd1;
    end
    if (state_r == SEEK_FLOOR) begin
      floor_before_r <= floor_hi[31];
      floor_beyond_r <= !floor_hi[31] && (floor_hi != '0);
      floor_offset_r <= floor_lo_r[31:0];
    end
  end

  // ==========================================================================
  // Search
  // ==========================================================================

  // The result is the last passed entry, or entry 0 when none has passed.
  // Index bits are decided from the top, one RAM read each, and a probe past
  // the entry count needs no read.
  logic [IDX_W-1:0] mask_r;
  logic [IDX_W-1:0] pos_r;
  logic [IDX_W-1:0] probe_r;
  logic             passed_r;
  logic [IDX_W-1:0] pos;
  logic [IDX_W-1:0] probe;
  logic             probe_in;
  logic             last_bit;
  logic             passed;

  assign pos = passed_r ? probe_r : pos_r;
  assign probe = pos | mask_r;
  assign probe_in = {1'b0, probe} < count_r;
  assign last_bit = mask_r[0];

  assign passed = (i_rd_offset < len_r)
               && (floor_beyond_r || (!floor_before_r && (i_rd_offset <= floor_offset_r))
                   || (now_valid_r && (i_rd_offset <= now_offset_r)));

  assign o_rd_valid = (state_r == SEEK_PROBE) && probe_in && !i_host_read && !i_abort;
  assign o_rd_bank = bank_r;
  assign o_rd_idx = probe;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= SEEK_IDLE;
      passed_r <= 1'b0;
    end else begin
      case (state_r)
        SEEK_IDLE: ;

        SEEK_FLOOR: begin
          state_r <= SEEK_PROBE;
        end

        SEEK_PROBE: begin
          pos_r    <= pos;
          passed_r <= 1'b0;
          if (!probe_in) begin
            mask_r <= mask_r >> 1;
            if (last_bit) begin
              state_r <= SEEK_END;
            end
          end else if (o_rd_valid) begin
            probe_r <= probe;
            state_r <= SEEK_WAIT;
          end
        end

        SEEK_WAIT: state_r <= SEEK_TEST;

        SEEK_END: state_r <= SEEK_IDLE;

        SEEK_TEST: begin
          passed_r <= passed;
          mask_r   <= mask_r >> 1;
          state_r  <= last_bit ? SEEK_END : SEEK_PROBE;
        end

        default: state_r <= SEEK_IDLE;
      endcase

      // An unsorted bank is walked from its first entry
      if (i_start) begin
        pos_r    <= '0;
        passed_r <= 1'b0;
        mask_r   <= {1'b1, {(IDX_W - 1) {1'b0}}};
        state_r  <= (i_sorted && (i_count != '0)) ? SEEK_FLOOR : SEEK_END;
      end
      if (i_abort) begin
        state_r <= SEEK_IDLE;
      end
    end
  end

  assign o_busy  = state_r != SEEK_IDLE;
  assign o_done  = (state_r == SEEK_END) && !i_abort;
  assign o_first = SCHED_CNT_W'(pos);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_first_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done && count_r != '0 |-> SCHED_CNT_W'(pos) < count_r);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy || i_abort);
`endif

endmodule
