// ============================================================================
// nk_ram_rf_macro.sv : one 1R1W fakeregfile macro by table index
// ============================================================================

module nk_ram_rf_macro
  import nk_ram_pkg::*;
#(
    parameter int MACRO = 0,
    localparam int DEPTH = RF_DEPTH[MACRO],
    localparam int WIDTH = RF_WIDTH[MACRO],
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_wr_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_rd_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  case (MACRO)
    0: begin : g_m0
      fakeregfile_32x46 u_macro (
          .wclk     (i_wr_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .rclk     (i_rd_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata)
      );
    end
    1: begin : g_m1
      fakeregfile_64x64 u_macro (
          .wclk     (i_wr_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .rclk     (i_rd_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata)
      );
    end
    2: begin : g_m2
      fakeregfile_128x64 u_macro (
          .wclk     (i_wr_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .rclk     (i_rd_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata)
      );
    end
    default:
    begin : g_bad
      $error("nk_ram_rf_macro: no macro %0d", MACRO);
    end
  endcase

endmodule
