// ============================================================================
// nk_gate_seq_cells.v : ASAP7 flop models for netlist runs
// ============================================================================

`timescale 1ns / 1ps

// The flops that synthesis uses, with the function of the PDK tables. The
// UDP tables of the PDK models cannot be read by Verilator, and in Icarus a
// table is no leaner than these. A low SETN wins over a low RESETN, as in the
// PDK table, and an unknown SETN or RESETN that is not low makes the output
// unknown.

module DFFHQNx1_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output reg Q;
  input D, CLK;

  always @(posedge CLK) Q <= D;
endmodule

module DFFASRHQNx1_ASAP7_75t_R (QN, D, RESETN, SETN, CLK);
  output reg QN;
  input D, RESETN, SETN, CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (SETN === 1'b0) QN <= 1'b0;
    else if (RESETN === 1'b0) QN <= 1'b1;
    else if (SETN !== 1'b1 || RESETN !== 1'b1) QN <= 1'bx;
    else QN <= ~D;
  end
endmodule
