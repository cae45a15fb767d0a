// ============================================================================
// nk_vl_stats.sv : per-VL frame counters
// ============================================================================

module nk_vl_stats
  import nk_pkg::*;
#(
    parameter  int NUM_VLS       = DEFAULT_NUM_VLS,
    parameter  bit EN_STATISTICS = 1'b1,
    localparam int VL_IDX_W      = $clog2(NUM_VLS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Count event: 0 accepted, 1 window violation, 2 policing drop
    input logic                i_event_valid,
    input logic [VL_IDX_W-1:0] i_event_vl,
    input logic [         1:0] i_event_kind,

    // Host read in cycles without an event
    input  logic                      i_host_valid,
    input  logic [VL_IDX_W-1:0]       i_host_vl,
    output logic                      o_host_ready,
    output logic                      o_host_data_valid,
    output logic [         2:0][31:0] o_host_counts,

    output logic o_init_done
);

  if (EN_STATISTICS) begin : g_stats

    // ========================================================================
    // Init sweep
    // ========================================================================

    logic                init_active_r;
    logic [VL_IDX_W-1:0] init_vl_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        init_active_r <= 1'b1;
        init_vl_r     <= '0;
      end else if (init_active_r) begin
        init_vl_r <= init_vl_r + 1'b1;
        if (init_vl_r == VL_IDX_W'(NUM_VLS - 1)) begin
          init_active_r <= 1'b0;
        end
      end
    end

    assign o_init_done = !init_active_r;

    // ========================================================================
    // Counter RAM
    // ========================================================================

    logic                      ram_we;
    logic [VL_IDX_W-1:0]       ram_waddr;
    logic [         2:0][31:0] ram_wdata;
    logic                      ram_re;
    logic [VL_IDX_W-1:0]       ram_raddr;
    logic [         2:0][31:0] ram_rdata;

    logic                      wr_valid_r;
    logic [VL_IDX_W-1:0]       wr_vl_r;
    logic [         2:0][31:0] wr_counts_r;

    assign o_host_ready = !i_event_valid && !init_active_r;
    assign ram_re       = i_event_valid || (i_host_valid && o_host_ready);
    assign ram_raddr    = i_event_valid ? i_event_vl : i_host_vl;
    assign ram_we       = init_active_r || wr_valid_r;
    assign ram_waddr    = init_active_r ? init_vl_r : wr_vl_r;
    assign ram_wdata    = init_active_r ? '0 : wr_counts_r;

    // Reads are issued one cycle ahead of the RAM read, so the macro address
    // and the write forwarding compare come from flops
    nk_ram_1r1w #(
        .DEPTH     (NUM_VLS),
        .WIDTH     (3 * 32),
        .EARLY_READ(1'b1)
    ) u_counts (
        .i_clk  (i_clk),
        .i_we   (ram_we),
        .i_waddr(ram_waddr),
        .i_wdata(ram_wdata),
        .i_re   (ram_re),
        .i_raddr(ram_raddr),
        .o_rdata(ram_rdata)
    );

    // ========================================================================
    // Read-modify-write
    // ========================================================================

    logic                      issue_event_r;
    logic                      issue_host_r;
    logic [VL_IDX_W-1:0]       issue_vl_r;
    logic [         1:0]       issue_kind_r;
    logic                      rd_event_r;
    logic                      rd_host_r;
    logic [VL_IDX_W-1:0]       rd_vl_r;
    logic [         1:0]       rd_kind_r;
    logic                      hist_valid_r;
    logic [VL_IDX_W-1:0]       hist_vl_r;
    logic [         2:0][31:0] hist_counts_r;
    logic [         2:0][31:0] current;

    logic                      inc_valid_r;
    logic [VL_IDX_W-1:0]       inc_vl_r;
    logic [         1:0]       inc_kind_r;
    logic [         2:0][31:0] inc_counts_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        issue_event_r     <= 1'b0;
        issue_host_r      <= 1'b0;
        rd_event_r        <= 1'b0;
        rd_host_r         <= 1'b0;
        inc_valid_r       <= 1'b0;
        wr_valid_r        <= 1'b0;
        hist_valid_r      <= 1'b0;
        o_host_data_valid <= 1'b0;
      end else begin
        issue_event_r     <= i_event_valid;
        issue_host_r      <= i_host_valid && o_host_ready;
        rd_event_r        <= issue_event_r;
        rd_host_r         <= issue_host_r;
        inc_valid_r       <= rd_event_r;
        wr_valid_r        <= inc_valid_r;
        hist_valid_r      <= wr_valid_r;
        o_host_data_valid <= rd_host_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (ram_re) begin
        issue_vl_r   <= ram_raddr;
        issue_kind_r <= i_event_kind;
      end
      rd_vl_r   <= issue_vl_r;
      rd_kind_r <= issue_kind_r;
      hist_vl_r     <= wr_vl_r;
      hist_counts_r <= wr_counts_r;
    end

    // The RAM forwards a write in the cycle that issues the read. Writes of
    // the two cycles after it are taken from the write and history registers.
    always_comb begin
      if (wr_valid_r && wr_vl_r == rd_vl_r) begin
        current = wr_counts_r;
      end else if (hist_valid_r && hist_vl_r == rd_vl_r) begin
        current = hist_counts_r;
      end else begin
        current = ram_rdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd_event_r) begin
        inc_vl_r     <= rd_vl_r;
        inc_kind_r   <= rd_kind_r;
        inc_counts_r <= current;
      end
      if (rd_host_r) begin
        o_host_counts <= current;
      end
    end

    // Increment
    always_ff @(posedge i_clk) begin
      if (inc_valid_r) begin
        wr_vl_r     <= inc_vl_r;
        wr_counts_r <= inc_counts_r;
        for (int kind = 0; kind < 3; kind++) begin
          if (inc_kind_r == 2'(kind)) begin
            wr_counts_r[kind] <= inc_counts_r[kind] + 1'b1;
          end
        end
      end
    end

    // ========================================================================
    // Assertions
    // ========================================================================

`ifndef SYNTHESIS
    // Events come with verdicts, at least two cycles apart
    a_event_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_event_valid && issue_event_r));

    a_no_event_in_init :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(init_active_r && i_event_valid));

    a_kind_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_event_valid || i_event_kind != 2'd3);
`endif

  end else begin : g_no_stats

    logic host_pending_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        host_pending_r    <= 1'b0;
        o_host_data_valid <= 1'b0;
      end else begin
        host_pending_r    <= i_host_valid;
        o_host_data_valid <= host_pending_r;
      end
    end

    assign o_init_done   = 1'b1;
    assign o_host_ready  = 1'b1;
    assign o_host_counts = '0;

    // The event and read ports are unused without statistics
    logic unused;
    assign unused = ^{i_event_valid, i_event_vl, i_event_kind, i_host_vl};

  end

endmodule
