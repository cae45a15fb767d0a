// ============================================================================
// tb_ram_agent.sv : random access checks for one RAM wrapper
// ============================================================================

`timescale 1ns / 1ps

module tb_ram_agent #(
    parameter bit          DUAL   = 1'b1,
    parameter int          DEPTH  = 64,
    parameter int          WIDTH  = 32,
    parameter int          CYCLES = 6000,
    parameter int unsigned SEED   = 1
) (
    input  logic i_clk,
    output logic o_done
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  int                passed;
  int                failed;
  int                reads;
  int                collisions;
  logic [ WIDTH-1:0] model      [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                known;

  if (DUAL) begin : g_dual
    nk_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata)
    );
  end else begin : g_single
    // One address bus: a write cycle uses waddr, a read cycle raddr
    nk_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_en   (we || re),
        .i_we   (we),
        .i_addr (we ? waddr : raddr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %m t=%0t %s", $time, what);
    end
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Read data is the old contents on a same-cycle write, and holds until the
  // next read
  initial
    forever begin
      @(posedge i_clk);
      if (known) begin
        check(rdata == expected, $sformatf("read %h, expected %h", rdata, expected));
      end
      if (re) begin
        expected = model[raddr];
        known    = 1'b1;
        reads++;
        if (we && waddr == raddr) begin
          collisions++;
        end
      end
      if (we) begin
        model[waddr] = wdata;
      end
    end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    logic [ADDR_W-1:0] window;
    void'($urandom(SEED));
    o_done     = 1'b0;
    passed     = 0;
    failed     = 0;
    reads      = 0;
    collisions = 0;
    known      = 1'b0;
    we         = 1'b0;
    re         = 1'b0;
    waddr      = '0;
    raddr      = '0;
    wdata      = '0;

    // Fill
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge i_clk);
      we    = 1'b1;
      waddr = ADDR_W'(address);
      wdata = random_word();
    end

    // Random traffic, part of it within a few addresses to meet the
    // pending write
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      if (cycle % 64 == 0) begin
        window = ADDR_W'($urandom % DEPTH);
      end
      we    = ($urandom % 100) < 50;
      re    = ($urandom % 100) < 60;
      wdata = random_word();
      if ((cycle / 1000) % 2 == 1) begin
        waddr = ADDR_W'((32'(window) + $urandom % 3) % DEPTH);
        raddr = ADDR_W'((32'(window) + $urandom % 3) % DEPTH);
      end else begin
        waddr = ADDR_W'($urandom % DEPTH);
        raddr = ADDR_W'($urandom % DEPTH);
      end
      if (!DUAL && we) begin
        re = 1'b0;
      end
    end
    @(negedge i_clk);
    we = 1'b0;
    re = 1'b0;
    repeat (3) @(negedge i_clk);
    check(reads > CYCLES / 4, "too few reads");
    check(!DUAL || collisions > 20, "too few same-address read and write cycles");
    $display("%s DEPTH=%0d WIDTH=%0d: %0d reads, %0d same-address",
             DUAL ? "nk_ram_1r1w" : "nk_ram_sp", DEPTH, WIDTH, reads, collisions);
    o_done = 1'b1;
  end

endmodule
