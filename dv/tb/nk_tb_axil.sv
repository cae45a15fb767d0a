// ============================================================================
// nk_tb_axil.sv : AXI4-Lite register access driver
// ============================================================================

module nk_tb_axil
  import nk_pkg::*;
  import nk_model_pkg::*;
(
  input  logic                  i_clk,
  output logic                  o_awvalid,
  input  logic                  i_awready,
  output logic [CSR_ADDR_W-1:0] o_awaddr,
  output logic [2:0]            o_awprot,
  output logic                  o_wvalid,
  input  logic                  i_wready,
  output logic [31:0]           o_wdata,
  output logic [3:0]            o_wstrb,
  input  logic                  i_bvalid,
  output logic                  o_bready,
  input  logic [1:0]            i_bresp,
  output logic                  o_arvalid,
  input  logic                  i_arready,
  output logic [CSR_ADDR_W-1:0] o_araddr,
  output logic [2:0]            o_arprot,
  input  logic                  i_rvalid,
  output logic                  o_rready,
  input  logic [31:0]           i_rdata,
  input  logic [1:0]            i_rresp
);

  // Longer than the register slave's own limit of 65,536 core cycles, so
  // that its SLVERR decides. A handshake past this limit fails the test and
  // is still held until it completes, so that a late answer is never taken
  // for the next access.
  localparam int TIMEOUT_CYCLES = 70000;

  int unsigned max_delay = 3;
  int unsigned address_wait;
  bit          busy;
  int unsigned timeouts;

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_awprot  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_arprot  = '0;
    o_rready  = 1'b0;
    busy      = 1'b0;
    timeouts  = 0;
  end

  // Inputs are driven at the falling edge and sampled just before the rising
  // edge, so a combinational ready is seen correctly.
  task automatic settle();
    #10ps;
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) @(negedge i_clk);
  endtask

  task automatic send_aw(logic [CSR_ADDR_W-1:0] addr, int unsigned delay);
    int unsigned cycles = 0;
    idle_cycles(delay);
    @(negedge i_clk);
    o_awvalid = 1'b1;
    o_awaddr  = addr;
    o_awprot  = 3'($urandom_range(0, 7));
    forever begin
      settle();
      if (i_awready) break;
      @(negedge i_clk);
      if (++cycles == TIMEOUT_CYCLES + 1) overdue("write address", addr);
    end
    @(negedge i_clk);
    o_awvalid = 1'b0;
    o_awaddr  = CSR_ADDR_W'($urandom);
  endtask

  task automatic send_w(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data, int unsigned delay);
    int unsigned cycles = 0;
    idle_cycles(delay);
    @(negedge i_clk);
    o_wvalid = 1'b1;
    o_wdata  = data;
    o_wstrb  = 4'hF;
    forever begin
      settle();
      if (i_wready) break;
      @(negedge i_clk);
      if (++cycles == TIMEOUT_CYCLES + 1) overdue("write data", addr);
    end
    @(negedge i_clk);
    o_wvalid = 1'b0;
    o_wdata  = $urandom;
  endtask

  function automatic void overdue(string phase, logic [CSR_ADDR_W-1:0] addr);
    timeouts++;
    check(0, $sformatf("AXI4-Lite %s of %06h not answered in %0d core cycles", phase, addr,
                       TIMEOUT_CYCLES));
  endfunction

  task automatic acquire();
    while (busy) @(negedge i_clk);
    busy = 1'b1;
  endtask

  // ==========================================================================
  // Accesses
  // ==========================================================================

  task automatic write(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data, output logic [1:0] resp);
    acquire();
    write_held(addr, data, resp);
  endtask

  // Kept apart from write() so that a caller parked in acquire() never
  // enters it. In this Verilator version a second call of a task whose body
  // holds a fork can reset the locals of the call in progress.
  task automatic write_held(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data,
                            output logic [1:0] resp);
    int unsigned aw_delay = $urandom_range(0, max_delay);
    int unsigned w_delay = $urandom_range(0, max_delay);
    int unsigned cycles = 0;

    fork
      send_aw(addr, aw_delay);
      send_w(addr, data, w_delay);
    join
    idle_cycles($urandom_range(0, max_delay));
    o_bready = 1'b1;
    forever begin
      settle();
      if (i_bvalid) break;
      @(negedge i_clk);
      if (++cycles == TIMEOUT_CYCLES + 1) overdue("write response", addr);
    end
    resp = i_bresp;
    @(negedge i_clk);
    o_bready = 1'b0;
    busy = 1'b0;
  endtask

  task automatic read(logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    acquire();
    idle_cycles($urandom_range(0, max_delay));
    @(negedge i_clk);
    read_now(addr, data, resp);
  endtask

  // Read whose address is presented at the next rising edge, called at a
  // falling edge (the first cycle after a reset)
  task automatic read_first(logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data,
                            output logic [1:0] resp);
    acquire();
    read_now(addr, data, resp);
  endtask

  task automatic read_now(logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int unsigned cycles = 0;

    o_arvalid = 1'b1;
    o_araddr  = addr;
    o_arprot  = 3'($urandom_range(0, 7));
    forever begin
      settle();
      if (i_arready) break;
      @(negedge i_clk);
      if (++cycles == TIMEOUT_CYCLES + 1) overdue("read address", addr);
    end
    address_wait = cycles;
    @(negedge i_clk);
    o_arvalid = 1'b0;
    o_araddr  = CSR_ADDR_W'($urandom);
    idle_cycles($urandom_range(0, max_delay));
    o_rready = 1'b1;
    cycles   = 0;
    forever begin
      settle();
      if (i_rvalid) break;
      @(negedge i_clk);
      if (++cycles == TIMEOUT_CYCLES + 1) overdue("read data", addr);
    end
    data = i_rdata;
    resp = i_rresp;
    @(negedge i_clk);
    o_rready = 1'b0;
    busy = 1'b0;
  endtask

  // Write that is expected to succeed
  task automatic write_ok(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    check(resp == 2'b00, $sformatf("write of %08h to %06h answered %0d", data, addr, resp));
  endtask

  task automatic read_ok(logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    check(resp == 2'b00, $sformatf("read of %06h answered %0d", addr, resp));
  endtask

  task automatic read_expect(logic [CSR_ADDR_W-1:0] addr, logic [31:0] expected,
                             logic [31:0] care, string name);
    logic [31:0] data;
    logic [1:0]  resp;
    read(addr, data, resp);
    check(resp == 2'b00 && ((data ^ expected) & care) == 0,
          $sformatf("%s at %06h read %08h (resp %0d), expected %08h under mask %08h", name, addr,
                    data, resp, expected, care));
  endtask

endmodule
