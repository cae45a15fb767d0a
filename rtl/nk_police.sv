// ============================================================================
// nk_police.sv : RC policing state per VL
// ============================================================================

module nk_police
  import nk_pkg::*;
#(
    parameter  int NUM_VLS        = DEFAULT_NUM_VLS,
    parameter  bit EN_RC_POLICING = 1'b1,
    localparam int VL_IDX_W       = $clog2(NUM_VLS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pipeline read, data three cycles later
    input  logic                 i_read_valid,
    input  logic [ VL_IDX_W-1:0] i_read_vl,
    output logic                 o_read_data_valid,
    output logic [TIME_NS_W-1:0] o_read_next,

    // Host read in cycles without a pipeline read
    input  logic                 i_host_valid,
    input  logic [ VL_IDX_W-1:0] i_host_vl,
    output logic                 o_host_ready,
    output logic                 o_host_data_valid,
    output logic [TIME_NS_W-1:0] o_host_next,

    // Update after a good frame end
    input logic                 i_write_valid,
    input logic [ VL_IDX_W-1:0] i_write_vl,
    input logic [TIME_NS_W-1:0] i_write_next,

    output logic o_init_done
);

  if (EN_RC_POLICING) begin : g_police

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
    // State RAM
    // ========================================================================

    logic                 ram_we;
    logic [ VL_IDX_W-1:0] ram_waddr;
    logic [TIME_NS_W-1:0] ram_wdata;
    logic                 ram_re;
    logic [ VL_IDX_W-1:0] ram_raddr;
    logic [TIME_NS_W-1:0] ram_rdata;

    assign o_host_ready = !i_read_valid && !init_active_r;
    assign ram_re       = i_read_valid || (i_host_valid && o_host_ready);
    assign ram_raddr    = i_read_valid ? i_read_vl : i_host_vl;
    assign ram_we       = init_active_r || i_write_valid;
    assign ram_waddr    = init_active_r ? init_vl_r : i_write_vl;
    assign ram_wdata    = init_active_r ? '0 : i_write_next;

    // Reads are issued one cycle ahead of the RAM read, so the macro address
    // and the write forwarding compare come from flops
    nk_ram_1r1w #(
        .DEPTH     (NUM_VLS),
        .WIDTH     (TIME_NS_W),
        .EARLY_READ(1'b1)
    ) u_state (
        .i_clk  (i_clk),
        .i_we   (ram_we),
        .i_waddr(ram_waddr),
        .i_wdata(ram_wdata),
        .i_re   (ram_re),
        .i_raddr(ram_raddr),
        .o_rdata(ram_rdata)
    );

    // ========================================================================
    // Forwarding
    // ========================================================================

    // The RAM forwards a write in the cycle that issues the read. It returns
    // old data for a write in the read cycle, and a write in the following
    // cycle lands after the read, so both are forwarded here.
    logic                 issue_pipe_r;
    logic                 issue_host_r;
    logic [ VL_IDX_W-1:0] issue_vl_r;
    logic                 rd_pipe_r;
    logic                 rd_host_r;
    logic [ VL_IDX_W-1:0] rd_vl_r;
    logic                 wr_prev_r;
    logic [ VL_IDX_W-1:0] wr_prev_vl_r;
    logic [TIME_NS_W-1:0] wr_prev_next_r;
    logic [TIME_NS_W-1:0] current;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        issue_pipe_r      <= 1'b0;
        issue_host_r      <= 1'b0;
        rd_pipe_r         <= 1'b0;
        rd_host_r         <= 1'b0;
        wr_prev_r         <= 1'b0;
        o_read_data_valid <= 1'b0;
        o_host_data_valid <= 1'b0;
      end else begin
        issue_pipe_r      <= i_read_valid;
        issue_host_r      <= i_host_valid && o_host_ready;
        rd_pipe_r         <= issue_pipe_r;
        rd_host_r         <= issue_host_r;
        wr_prev_r         <= i_write_valid && !init_active_r;
        o_read_data_valid <= rd_pipe_r;
        o_host_data_valid <= rd_host_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (ram_re) begin
        issue_vl_r <= ram_raddr;
      end
      rd_vl_r        <= issue_vl_r;
      wr_prev_vl_r   <= i_write_vl;
      wr_prev_next_r <= i_write_next;
    end

    always_comb begin
      if (i_write_valid && i_write_vl == rd_vl_r) begin
        current = i_write_next;
      end else if (wr_prev_r && wr_prev_vl_r == rd_vl_r) begin
        current = wr_prev_next_r;
      end else begin
        current = ram_rdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd_pipe_r) begin
        o_read_next <= current;
      end
      if (rd_host_r) begin
        o_host_next <= current;
      end
    end

    // ========================================================================
    // Assertions
    // ========================================================================

`ifndef SYNTHESIS
    a_no_write_in_init :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(init_active_r && i_write_valid));

    a_no_read_in_init :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(init_active_r && i_read_valid));
`endif

  end else begin : g_no_police

    logic host_pending_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        host_pending_r    <= 1'b0;
        o_read_data_valid <= 1'b0;
        o_host_data_valid <= 1'b0;
      end else begin
        host_pending_r    <= i_host_valid;
        o_read_data_valid <= 1'b0;
        o_host_data_valid <= host_pending_r;
      end
    end

    assign o_init_done  = 1'b1;
    assign o_host_ready = 1'b1;
    assign o_read_next  = '0;
    assign o_host_next  = '0;

    // The update and read ports are unused without policing
    logic unused;
    assign unused = ^{i_read_valid, i_read_vl, i_host_vl, i_write_valid, i_write_vl, i_write_next};

  end

endmodule
