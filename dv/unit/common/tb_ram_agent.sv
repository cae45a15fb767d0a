// ============================================================================
// tb_ram_agent.sv : random access checks for one RAM wrapper
// ============================================================================

`timescale 1ns / 1ps

module tb_ram_agent #(
    parameter bit          DUAL   = 1'b1,
    // Read controls (1R1W) or all controls (single port) are given a cycle early
    parameter bit          EARLY  = 1'b0,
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

  // Controls of the next cycle, for the early views
  logic              we_next;
  logic [ADDR_W-1:0] waddr_next;
  logic              re_next;
  logic [ADDR_W-1:0] raddr_next;

  int                passed;
  int                failed;
  int                reads;
  int                collisions;
  logic [ WIDTH-1:0] model      [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                known;

  if (DUAL) begin : g_dual
    nk_ram_1r1w #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .EARLY_READ(EARLY)
    ) u_dut (
        .i_clk  (i_clk),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (EARLY ? re_next : re),
        .i_raddr(EARLY ? raddr_next : raddr),
        .o_rdata(rdata)
    );
  end else begin : g_single
    // One address bus: a write cycle uses waddr, a read cycle raddr
    nk_ram_sp #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .EARLY_CTRL(EARLY)
    ) u_dut (
        .i_clk  (i_clk),
        .i_en   (EARLY ? (we_next || re_next) : (we || re)),
        .i_we   (EARLY ? we_next : we),
        .i_addr (EARLY ? (we_next ? waddr_next : raddr_next) : (we ? waddr : raddr)),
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

  // Each cycle's controls are drawn a cycle ahead into the next set, so the
  // early views see them in time. The write data is never early.
  task automatic advance(input logic next_we, input logic [ADDR_W-1:0] next_waddr,
                         input logic next_re, input logic [ADDR_W-1:0] next_raddr,
                         input logic [WIDTH-1:0] data);
    @(negedge i_clk);
    we         = we_next;
    waddr      = waddr_next;
    re         = re_next;
    raddr      = raddr_next;
    we_next    = next_we;
    waddr_next = next_waddr;
    re_next    = next_re;
    raddr_next = next_raddr;
    wdata      = data;
  endtask

  initial begin
    logic [ADDR_W-1:0] window;
    logic [ WIDTH-1:0] data_next;
    logic              draw_we;
    logic              draw_re;
    logic [ADDR_W-1:0] draw_waddr;
    logic [ADDR_W-1:0] draw_raddr;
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
    we_next    = 1'b0;
    re_next    = 1'b0;
    waddr_next = '0;
    raddr_next = '0;
    data_next  = '0;

    // Fill
    for (int address = 0; address < DEPTH; address++) begin
      advance(1'b1, ADDR_W'(address), 1'b0, '0, data_next);
      data_next = random_word();
    end

    // Random traffic, part of it within a few addresses to meet the
    // pending write
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 64 == 0) begin
        window = ADDR_W'($urandom % DEPTH);
      end
      draw_we = ($urandom % 100) < 50;
      draw_re = ($urandom % 100) < 60;
      if ((cycle / 1000) % 2 == 1) begin
        draw_waddr = ADDR_W'((32'(window) + $urandom % 3) % DEPTH);
        draw_raddr = ADDR_W'((32'(window) + $urandom % 3) % DEPTH);
      end else begin
        draw_waddr = ADDR_W'($urandom % DEPTH);
        draw_raddr = ADDR_W'($urandom % DEPTH);
      end
      if (!DUAL && draw_we) begin
        draw_re = 1'b0;
      end
      advance(draw_we, draw_waddr, draw_re, draw_raddr, data_next);
      data_next = random_word();
    end
    advance(1'b0, '0, 1'b0, '0, data_next);
    advance(1'b0, '0, 1'b0, '0, data_next);
    repeat (3) @(negedge i_clk);
    check(reads > CYCLES / 4, "too few reads");
    check(!DUAL || collisions > 20, "too few same-address read and write cycles");
    $display("%s%s DEPTH=%0d WIDTH=%0d: %0d reads, %0d same-address",
             DUAL ? "nk_ram_1r1w" : "nk_ram_sp", EARLY ? " early" : "", DEPTH, WIDTH, reads,
             collisions);
    o_done = 1'b1;
  end

endmodule
