// ============================================================================
// nk_gate_macros.v : ASAP7 memory macro models for gate-level runs
// ============================================================================

`timescale 1ns / 1ps

// Undefined macro outputs are X here, so that the netlist shows whether it
// ever takes them: after a write, while the macro is disabled, and on a read
// of the address written on the same edge. The contents start at X.

module nk_gate_sp_model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  parameter DEPTH = 64;
  parameter WIDTH = 32;
  parameter ADDR_W = 6;

  input              clk;
  input              ce_in;
  input              we_in;
  input [ADDR_W-1:0] addr_in;
  input [ WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      // Unknown write enable or address spoils the whole memory
      mem_spoil;
    end
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

  task mem_spoil;
    integer row;
    begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        mem[row] <= {WIDTH{1'bx}};
      end
    end
  endtask

endmodule

module nk_gate_rf_model (wclk, wen_in, waddr_in, wdata_in, wmask_in, rclk, ren_in, raddr_in,
                         rdata_out);
  parameter DEPTH = 64;
  parameter WIDTH = 32;
  parameter ADDR_W = 6;

  input              wclk;
  input              wen_in;
  input [ADDR_W-1:0] waddr_in;
  input [ WIDTH-1:0] wdata_in;
  input [ WIDTH-1:0] wmask_in;
  input              rclk;
  input              ren_in;
  input [ADDR_W-1:0] raddr_in;
  output reg [WIDTH-1:0] rdata_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer row;

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        mem[row] <= {WIDTH{1'bx}};
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in !== 1'b0 && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule

module fakeram7_64x21 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input           clk;
  input           ce_in;
  input           we_in;
  input  [ 5:0]    addr_in;
  input  [ 20:0]   wd_in;
  output [ 20:0]   rd_out;

  nk_gate_sp_model #(
      .DEPTH (64),
      .WIDTH (21),
      .ADDR_W(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x25 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input           clk;
  input           ce_in;
  input           we_in;
  input  [ 5:0]    addr_in;
  input  [ 24:0]   wd_in;
  output [ 24:0]   rd_out;

  nk_gate_sp_model #(
      .DEPTH (64),
      .WIDTH (25),
      .ADDR_W(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x28 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input           clk;
  input           ce_in;
  input           we_in;
  input  [ 5:0]    addr_in;
  input  [ 27:0]   wd_in;
  output [ 27:0]   rd_out;

  nk_gate_sp_model #(
      .DEPTH (64),
      .WIDTH (28),
      .ADDR_W(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x256 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input           clk;
  input           ce_in;
  input           we_in;
  input  [ 5:0]    addr_in;
  input  [255:0]   wd_in;
  output [255:0]   rd_out;

  nk_gate_sp_model #(
      .DEPTH (64),
      .WIDTH (256),
      .ADDR_W(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_128x64 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input           clk;
  input           ce_in;
  input           we_in;
  input  [ 6:0]    addr_in;
  input  [ 63:0]   wd_in;
  output [ 63:0]   rd_out;

  nk_gate_sp_model #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x32 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input           clk;
  input           ce_in;
  input           we_in;
  input  [ 7:0]    addr_in;
  input  [ 31:0]   wd_in;
  output [ 31:0]   rd_out;

  nk_gate_sp_model #(
      .DEPTH (256),
      .WIDTH (32),
      .ADDR_W(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x34 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input           clk;
  input           ce_in;
  input           we_in;
  input  [ 7:0]    addr_in;
  input  [ 33:0]   wd_in;
  output [ 33:0]   rd_out;

  nk_gate_sp_model #(
      .DEPTH (256),
      .WIDTH (34),
      .ADDR_W(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x256 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input           clk;
  input           ce_in;
  input           we_in;
  input  [ 7:0]    addr_in;
  input  [255:0]   wd_in;
  output [255:0]   rd_out;

  nk_gate_sp_model #(
      .DEPTH (256),
      .WIDTH (256),
      .ADDR_W(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_2048x39 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input           clk;
  input           ce_in;
  input           we_in;
  input  [10:0]    addr_in;
  input  [ 38:0]   wd_in;
  output [ 38:0]   rd_out;

  nk_gate_sp_model #(
      .DEPTH (2048),
      .WIDTH (39),
      .ADDR_W(11)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeregfile_32x46 (wclk, wen_in, waddr_in, wdata_in, wmask_in, rclk, ren_in, raddr_in,
                          rdata_out);
  input           wclk;
  input           wen_in;
  input  [ 4:0]    waddr_in;
  input  [ 45:0]   wdata_in;
  input  [ 45:0]   wmask_in;
  input           rclk;
  input           ren_in;
  input  [ 4:0]    raddr_in;
  output [ 45:0]   rdata_out;

  nk_gate_rf_model #(
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_64x64 (wclk, wen_in, waddr_in, wdata_in, wmask_in, rclk, ren_in, raddr_in,
                          rdata_out);
  input           wclk;
  input           wen_in;
  input  [ 5:0]    waddr_in;
  input  [ 63:0]   wdata_in;
  input  [ 63:0]   wmask_in;
  input           rclk;
  input           ren_in;
  input  [ 5:0]    raddr_in;
  output [ 63:0]   rdata_out;

  nk_gate_rf_model #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_128x64 (wclk, wen_in, waddr_in, wdata_in, wmask_in, rclk, ren_in, raddr_in,
                          rdata_out);
  input           wclk;
  input           wen_in;
  input  [ 6:0]    waddr_in;
  input  [ 63:0]   wdata_in;
  input  [ 63:0]   wmask_in;
  input           rclk;
  input           ren_in;
  input  [ 6:0]    raddr_in;
  output [ 63:0]   rdata_out;

  nk_gate_rf_model #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule
