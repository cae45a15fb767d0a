// ============================================================================
// nk_tb_phy_loop.sv : PHY models and scoreboard in loopback
// ============================================================================

`timescale 1ns / 1fs

module nk_tb_phy_loop
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_tb_pkg::*;
();

  localparam int XGMII_PORT = 0;
  localparam int GMII_PORT  = 6;

  logic        xgmii_clk;
  logic        gmii_clk;
  logic [63:0] xgmii_d;
  logic [7:0]  xgmii_c;
  logic [7:0]  gmii_d;
  logic        gmii_dv;
  logic        gmii_er;

  nk_tb_clock #(
    .PERIOD_NS (6.4)
  ) u_xgmii_clock (
    .o_clk (xgmii_clk)
  );

  nk_tb_clock #(
    .PERIOD_NS (8.0)
  ) u_gmii_clock (
    .o_clk (gmii_clk)
  );

  nk_tb_xgmii_phy #(
    .PORT        (XGMII_PORT),
    .SAMPLE_FALL (1'b0)
  ) u_xgmii (
    .i_rx_clk (xgmii_clk),
    .o_rxd    (xgmii_d),
    .o_rxc    (xgmii_c),
    .i_tx_clk (xgmii_clk),
    .i_txd    (xgmii_d),
    .i_txc    (xgmii_c)
  );

  nk_tb_gmii_phy #(
    .PORT        (GMII_PORT),
    .SAMPLE_FALL (1'b0)
  ) u_gmii (
    .i_rx_clk (gmii_clk),
    .o_rxd    (gmii_d),
    .o_rx_dv  (gmii_dv),
    .o_rx_er  (gmii_er),
    .i_tx_clk (gmii_clk),
    .i_txd    (gmii_d),
    .i_tx_en  (gmii_dv),
    .i_tx_er  (gmii_er)
  );

  logic [31:0] case_mem[1 << 19];

  // Frames of the full-load case on two ports, then one frame with a code error each
  initial begin
    nk_model model;
    string   path = "dv/tests/cases/full_load.hex";
    string   out = ".";
    int      index = 0;
    int      sent = 0;
    realtime started;

    void'($value$plusargs("CASES=%s", path));
    void'($value$plusargs("OUT=%s", out));
    $timeformat(-9, 1, " ns", 12);
    model = new(1, 1, 1, 1, 1, DEFAULT_PORT_GMII, DEFAULT_NUM_CELLS, DEFAULT_BE_TABLE_SETS);
    env_init(model);
    loopback = 1'b1;
    pcap_open(out);
    $readmemh(path, case_mem);

    while (case_mem[index][31:16] == 16'h4E4B) begin
      automatic nk_frame frame = new();
      automatic int      length = int'(case_mem[index+1]);
      automatic int      port = int'(case_mem[index][3:0]);
      index += 6;
      for (int i = 0; i < length; i++) frame.data.push_back(case_mem[index + i / 4][8*(i%4)+:8]);
      index += (length + 3) / 4;
      if (port != XGMII_PORT && port != GMII_PORT) continue;
      frame.id      = sent++;
      frame.in_port = port;
      frame.t_start = 0;
      send_mbx[port].put(frame);
    end
    check(sent > 20, $sformatf("%0d frames loaded", sent));

    for (int p = 0; p < 2; p++) begin
      automatic nk_frame frame = new();
      frame.in_port    = p == 0 ? XGMII_PORT : GMII_PORT;
      frame.data       = '{default: 8'h3C};
      repeat (200) frame.data.push_back(8'(frame.data.size()));
      frame.inject     = INJECT_CODE;
      frame.inject_pos = 77;
      frame.may_drop   = 1;
      send_mbx[frame.in_port].put(frame);
    end

    started = $realtime;
    while ((send_mbx[XGMII_PORT].num() != 0 || send_mbx[GMII_PORT].num() != 0) &&
           $realtime - started < 2ms) #(1us);
    #(20us);
    check(scoreboard.aborted[XGMII_PORT] == 1 && scoreboard.aborted[GMII_PORT] == 1,
          "one frame with a code error seen as aborted on each port");
    check(scoreboard.waiting(1'b1) == 0 || scoreboard.waiting(1'b1) == 2,
          $sformatf("%0d frames still expected", scoreboard.waiting(1'b1)));
    check(scoreboard.received[XGMII_PORT] + scoreboard.received[GMII_PORT] == sent,
          $sformatf("%0d of %0d frames came back", scoreboard.received[XGMII_PORT] +
                    scoreboard.received[GMII_PORT], sent));
    check(wire_errors[XGMII_PORT] == 0 && wire_errors[GMII_PORT] == 0, "no wire errors");
    pcap_close(out);
    end_run();
  end

endmodule
