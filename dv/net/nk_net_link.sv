// ============================================================================
// nk_net_link.sv : XGMII cable between two switch ports
// ============================================================================

`timescale 1ns / 1fs

module nk_net_link #(
  parameter int DELAY_NS = 100
) (
  input  logic        i_tx_clk,
  input  logic [63:0] i_txd,
  input  logic [7:0]  i_txc,
  output logic        o_rx_clk,
  output logic [63:0] o_rxd,
  output logic [7:0]  o_rxc
);

  // The receiver's clock edge for a column lies exactly DELAY_NS after the
  // sender's edge that put it on the pins, so the SFD arrives DELAY_NS after
  // it left. The column is taken at the falling edge, where it is stable, and
  // shown half a cycle before that receive edge.
  realtime     clock_time[$];
  logic        clock_level[$];
  realtime     data_time[$];
  logic [71:0] data_word[$];
  event        clock_pushed;
  event        data_pushed;
  realtime     last_rise;

  initial begin
    if (DELAY_NS < 7) $fatal(1, "cable of %0d ns is shorter than the link model allows", DELAY_NS);
    o_rx_clk  = 1'b0;
    o_rxd     = {8{8'h07}};
    o_rxc     = 8'hFF;
    last_rise = 0;
  end

  always @(i_tx_clk) begin
    clock_time.push_back($realtime + DELAY_NS * 1ns);
    clock_level.push_back(i_tx_clk);
    if (i_tx_clk) begin
      last_rise = $realtime;
    end else begin
      data_time.push_back(last_rise + DELAY_NS * 1ns - ($realtime - last_rise));
      data_word.push_back({i_txc, i_txd});
      ->data_pushed;
    end
    ->clock_pushed;
  end

  initial begin
    forever begin
      if (clock_time.size() == 0) @(clock_pushed);
      else begin
        if (clock_time[0] > $realtime) #(clock_time[0] - $realtime);
        o_rx_clk = clock_level.pop_front();
        void'(clock_time.pop_front());
      end
    end
  end

  initial begin
    forever begin
      if (data_time.size() == 0) @(data_pushed);
      else begin
        if (data_time[0] > $realtime) #(data_time[0] - $realtime);
        {o_rxc, o_rxd} = data_word.pop_front();
        void'(data_time.pop_front());
      end
    end
  end

endmodule
