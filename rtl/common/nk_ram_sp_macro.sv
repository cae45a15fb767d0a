// ============================================================================
// nk_ram_sp_macro.sv : one single-port fakeram7 macro by table index
// ============================================================================

module nk_ram_sp_macro
  import nk_ram_pkg::*;
#(
    parameter int MACRO = 0,
    localparam int DEPTH = SP_DEPTH[MACRO],
    localparam int WIDTH = SP_WIDTH[MACRO],
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  case (MACRO)
    0: begin : g_m0
      fakeram7_64x21 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    1: begin : g_m1
      fakeram7_64x25 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    2: begin : g_m2
      fakeram7_64x28 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    3: begin : g_m3
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    4: begin : g_m4
      fakeram7_128x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    5: begin : g_m5
      fakeram7_256x32 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    6: begin : g_m6
      fakeram7_256x34 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    7: begin : g_m7
      fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    8: begin : g_m8
      fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    default:
    begin : g_bad
      $error("nk_ram_sp_macro: no macro %0d", MACRO);
    end
  endcase

endmodule
