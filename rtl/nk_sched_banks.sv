// ============================================================================
// nk_sched_banks.sv : schedule bank RAMs, read ports and gap scan
// ============================================================================

module nk_sched_banks
  import nk_pkg::*;
  import nk_sched_pkg::*;
#(
    parameter  int SCHED_DEPTH = DEFAULT_SCHED_DEPTH,
    localparam int IDX_W       = $clog2(SCHED_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host table access
    input  logic                        i_tbl_we,
    input  logic                        i_tbl_wbank,
    input  logic            [IDX_W-1:0] i_tbl_widx,
    input  nk_sched_entry_t             i_tbl_wdata,
    input  logic                        i_tbl_re,
    input  logic                        i_tbl_rbank,
    input  logic            [IDX_W-1:0] i_tbl_ridx,
    output nk_sched_entry_t             o_tbl_rdata,

    // Window walk reads, data two cycles after the read, and the banks that
    // the walk may read in this cycle
    input  logic                              i_walk_re,
    input  logic                              i_walk_bank,
    input  logic            [      IDX_W-1:0] i_walk_idx,
    output nk_sched_entry_t                   o_walk_rdata,
    input  logic            [SCHED_BANKS-1:0] i_walk_banks,

    // Bank settings and the register writes that change them
    input logic [SCHED_BANKS-1:0]                  i_changed,
    input logic [SCHED_BANKS-1:0][SCHED_CNT_W-1:0] i_entries,
    input logic [SCHED_BANKS-1:0][           31:0] i_cycle_len,

    // Longest gap and order per bank, and the bank being scanned
    output logic [SCHED_BANKS-1:0][31:0] o_gap,
    output logic [SCHED_BANKS-1:0]       o_sorted,
    output logic                         o_gap_busy,
    output logic                         o_scan_valid,
    output logic                         o_scan_bank
);

  // ==========================================================================
  // Entry RAMs
  // ==========================================================================

  // One RAM per bank, so that the gap scan of the inactive bank never meets
  // the walk. Host reads go first, then the walk, then the scan. The scan
  // yields to a walk that may read its bank rather than to the read itself,
  // which would put the walk's flush in front of the scan's index add.
  logic            [      IDX_W-1:0]            scan_idx;
  logic                                         scan_grant;
  logic            [                1:0]       host_bank_r;
  logic            [                1:0]       walk_bank_r;
  logic            [                1:0]       scan_bank_r;
  logic            [SCHED_BANKS-1:0]            ram_re;
  logic            [SCHED_BANKS-1:0]            ram_we;
  logic            [SCHED_BANKS-1:0][IDX_W-1:0] ram_raddr;
  nk_sched_entry_t [SCHED_BANKS-1:0]            bank_rdata;
  nk_sched_entry_t                              scan_rdata;
  logic            [SCHED_BANKS-1:0]            gap_changed;

  assign scan_grant = o_scan_valid && !(i_tbl_re && (i_tbl_rbank == o_scan_bank))
                   && !i_walk_banks[o_scan_bank];

  always_comb begin
    for (int b = 0; b < SCHED_BANKS; b++) begin
      ram_we[b] = i_tbl_we && (i_tbl_wbank == 1'(b));
      if (i_tbl_re && (i_tbl_rbank == 1'(b))) begin
        ram_re[b]    = 1'b1;
        ram_raddr[b] = i_tbl_ridx;
      end else if (i_walk_re && (i_walk_bank == 1'(b))) begin
        ram_re[b]    = 1'b1;
        ram_raddr[b] = i_walk_idx;
      end else begin
        ram_re[b]    = scan_grant && (o_scan_bank == 1'(b));
        ram_raddr[b] = scan_idx;
      end
    end
  end

  // Reads are issued one cycle ahead of the RAM read, so the macro address
  // and the write forwarding compare come from flops
  for (genvar b = 0; b < SCHED_BANKS; b++) begin : g_bank
    nk_ram_1r1w #(
        .DEPTH     (SCHED_DEPTH),
        .WIDTH     ($bits(nk_sched_entry_t)),
        .EARLY_READ(1'b1)
    ) u_entries (
        .i_clk  (i_clk),
        .i_we   (ram_we[b]),
        .i_waddr(i_tbl_widx),
        .i_wdata(i_tbl_wdata),
        .i_re   (ram_re[b]),
        .i_raddr(ram_raddr[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // Bank of each reader's last read, then one cycle older for its data
  always_ff @(posedge i_clk) begin
    if (i_tbl_re) begin
      host_bank_r[0] <= i_tbl_rbank;
    end
    if (i_walk_re) begin
      walk_bank_r[0] <= i_walk_bank;
    end
    if (scan_grant) begin
      scan_bank_r[0] <= o_scan_bank;
    end
    host_bank_r[1] <= host_bank_r[0];
    walk_bank_r[1] <= walk_bank_r[0];
    scan_bank_r[1] <= scan_bank_r[0];
  end

  assign o_tbl_rdata  = bank_rdata[host_bank_r[1]];
  assign o_walk_rdata = bank_rdata[walk_bank_r[1]];
  assign scan_rdata   = bank_rdata[scan_bank_r[1]];

  // ==========================================================================
  // Longest gap
  // ==========================================================================

  // Every accepted write to a bank scans it again
  always_comb begin
    gap_changed = i_changed;
    if (i_tbl_we) begin
      gap_changed[i_tbl_wbank] = 1'b1;
    end
  end

  nk_sched_gap #(
      .SCHED_DEPTH(SCHED_DEPTH)
  ) u_gap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_changed  (gap_changed),
      .i_entries  (i_entries),
      .i_cycle_len(i_cycle_len),
      .o_rd_valid (o_scan_valid),
      .o_rd_bank  (o_scan_bank),
      .o_rd_idx   (scan_idx),
      .i_rd_grant (scan_grant),
      .i_rd_data  (scan_rdata),
      .o_gap      (o_gap),
      .o_sorted   (o_sorted),
      .o_busy     (o_gap_busy)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_tbl_re && i_walk_re));

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ram_we));

  a_walk_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_re |-> i_walk_banks[i_walk_bank]);
`endif

endmodule
