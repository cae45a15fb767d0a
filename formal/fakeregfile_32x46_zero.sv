// ============================================================================
// fakeregfile_32x46_zero.sv : register file macro reading zero
// ============================================================================

// The ingress cell FIFOs map to this macro in a synthesis read. Their data
// lies outside every property of the proofs that read it, so the macro
// stores nothing and reads zero.
module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  assign rdata_out = '0;

endmodule
