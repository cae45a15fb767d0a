// ============================================================================
// nk_net_es.sv : end system acting as a sync master
// ============================================================================

`timescale 1ns / 1fs

module nk_net_es
  import nk_pkg::*;
  import nk_model_pkg::*;
  import nk_net_pkg::*;
#(
  parameter int  ES        = 0,
  parameter real PHASE_NS  = 0.0,
  parameter real BASE_PPM  = 0.0,
  parameter real DRIFT_PPM = 0.0,
  parameter real DRIFT_US  = 1000.0,
  parameter real DRIFT_RAD = 0.0
) (
  output logic        o_clk,
  output logic [63:0] o_rxd,
  output logic [7:0]  o_rxc
);

  localparam int  SWITCH   = es_switch(ES);
  localparam int  PORT     = es_port(ES);
  localparam int  DELAY_NS = cable_of_es(ES);
  localparam real P        = real'(SYNC_PERIOD_NS);
  localparam real E_CP     = real'(2 * MAX_TX_DELAY + COMP_DELAY);

  localparam real SLEW_RATE = 244.0e-6;
  localparam real RATE_GAIN = 0.125;
  localparam real RATE_MAX  = 500.0e-6;

  localparam logic [7:0] XG_IDLE  = 8'h07;
  localparam logic [7:0] XG_START = 8'hFB;
  localparam logic [7:0] XG_TERM  = 8'hFD;

  typedef enum int {
    ES_OFF,
    ES_INTEGRATE,
    ES_TENTATIVE,
    ES_SYNC
  } nk_es_state_e;

  // ==========================================================================
  // Oscillator and local clock
  // ==========================================================================

  logic osc_run;

  nk_net_osc #(
    .PERIOD_NS (6.4),
    .PHASE_NS  (PHASE_NS),
    .BASE_PPM  (BASE_PPM),
    .DRIFT_PPM (DRIFT_PPM),
    .DRIFT_US  (DRIFT_US),
    .DRIFT_RAD (DRIFT_RAD)
  ) u_osc (
    .i_run (osc_run),
    .o_clk (o_clk)
  );

  real     l_ref;
  realtime t_ref;
  real     rate_corr;
  real     slew_left;
  bit      stepped;

  function automatic real rate_now();
    return (1.0 + u_osc.ppm_at($realtime) * 1.0e-6) * (1.0 + rate_corr);
  endfunction

  function automatic void advance();
    real dt    = ($realtime - t_ref) / 1ns;
    real moved = dt * SLEW_RATE;
    l_ref += dt * (1.0 + u_osc.ppm_at(t_ref) * 1.0e-6) * (1.0 + rate_corr);
    if (slew_left > 0.0) begin
      if (moved > slew_left) moved = slew_left;
      l_ref     += moved;
      slew_left -= moved;
    end else if (slew_left < 0.0) begin
      if (moved > -slew_left) moved = -slew_left;
      l_ref     -= moved;
      slew_left += moved;
    end
    t_ref = $realtime;
  endfunction

  function automatic real local_now();
    advance();
    return l_ref;
  endfunction

  function automatic void step_by(real delta);
    advance();
    l_ref    += delta;
    slew_left = 0.0;
    stepped   = 1;
    steps++;
  endfunction

  task automatic wait_local(real target);
    forever begin
      real l = local_now();
      real dt;
      if (l >= target - 0.001 || stepped) break;
      dt = (target - l) / rate_now();
      if (dt > 500.0) dt = 500.0;
      #(dt * 1ns);
    end
  endtask

  initial begin
    l_ref     = 0.0;
    t_ref     = 0;
    rate_corr = 0.0;
    slew_left = 0.0;
    forever begin
      #500ns;
      advance();
    end
  end

  // ==========================================================================
  // Settings and state
  // ==========================================================================

  int integrate_thresh  = 2;
  int sync_thresh       = 2;
  int listen_timeout    = 2;
  int tentative_timeout = 2;
  int clique_cycles     = 2;

  nk_es_fault_e fault = ES_CORRECT;

  nk_es_state_e state;
  int           timer;
  int           fails;
  int           members;
  int           cp_members;
  bit           ca_taken;
  longint       cur_cycle;

  // Counts read by the tests
  int unsigned  steps;
  int unsigned  corrections;
  int unsigned  reintegrations;
  int unsigned  cp_received;
  int unsigned  ca_received;
  int unsigned  cs_sent;
  int unsigned  in_sent;
  real          last_offset;
  real          send_error_worst;

  initial begin
    state            = ES_OFF;
    osc_run          = 1'b1;
    steps            = 0;
    corrections      = 0;
    reintegrations   = 0;
    cp_received      = 0;
    ca_received      = 0;
    cs_sent          = 0;
    in_sent          = 0;
    last_offset      = 0.0;
    send_error_worst = 0.0;
  end

  function automatic void enter_integrate();
    if (state == ES_SYNC || state == ES_TENTATIVE) reintegrations++;
    state      = ES_INTEGRATE;
    timer      = listen_timeout;
    fails      = 0;
    members    = 0;
    rate_corr  = 0.0;
  endfunction

  task automatic power_up();
    t_ref      = $realtime;
    l_ref      = 0.0;
    rate_corr  = 0.0;
    slew_left  = 0.0;
    stepped    = 1;
    cur_cycle  = 0;
    cp_members = -1;
    ca_taken   = 0;
    state      = ES_INTEGRATE;
    enter_integrate();
  endtask

  function automatic bit synced();
    return state == ES_SYNC && members >= sync_thresh;
  endfunction

  // ==========================================================================
  // Transmit
  // ==========================================================================

  class nk_tx_item;
    nk_bytes_t bytes;
    realtime   target;
    bit        is_sync;
    bit        bad_fcs;
  endclass

  nk_tx_item tx_queue[$];

  // The SFD is placed at the lane-0 or lane-4 slot nearest to target, which
  // is the SFD instant at the switch pins
  function automatic void send_at(nk_bytes_t bytes, realtime target, bit bad_fcs = 0);
    nk_tx_item item = new();
    item.bytes   = bytes;
    item.target  = target;
    item.bad_fcs = bad_fcs;
    tx_queue.push_back(item);
  endfunction

  function automatic nk_sync_fields_t own_fields(int ftype, longint cycle);
    nk_sync_fields_t f;
    f.vl         = MASTER_VL_BASE + ES;
    f.ftype      = ftype;
    f.master     = ES;
    f.cycle      = int'(cycle & 64'hFFFF);
    f.membership = 1 << ES;
    f.tc         = 0;
    f.sa         = es_mac(ES);
    return f;
  endfunction

  function automatic void send_sync(nk_sync_fields_t f, realtime t_wire, bit bad_fcs = 0);
    send_at(sync_bytes(f, bad_fcs), t_wire + DELAY_NS * 1ns, bad_fcs);
  endfunction

  byte unsigned lane_data[$];
  bit           lane_ctrl[$];
  nk_tx_item    sending;
  int           sending_lane;

  function automatic void push_lane(byte unsigned value, bit ctrl);
    lane_data.push_back(value);
    lane_ctrl.push_back(ctrl);
  endfunction

  initial begin
    o_rxd   = {8{XG_IDLE}};
    o_rxc   = 8'hFF;
    sending = null;
    forever begin
      @(negedge o_clk);
      if (lane_data.size() == 0 && tx_queue.size() > 0) begin
        automatic realtime rise = $realtime + 3.2ns;
        automatic realtime target = tx_queue[0].target - 1.6ns;
        automatic int lane = -1;
        if (target <= rise + 5.6ns) lane = 0;
        else if (target <= rise + 8.8ns) lane = 4;
        if (lane >= 0) begin
          sending      = tx_queue.pop_front();
          sending_lane = lane;
          repeat (lane) push_lane(XG_IDLE, 1'b1);
          push_lane(XG_START, 1'b1);
          repeat (6) push_lane(8'h55, 1'b0);
          push_lane(8'hD5, 1'b0);
          foreach (sending.bytes[i]) push_lane(sending.bytes[i], 1'b0);
          push_lane(XG_TERM, 1'b1);
          repeat (12) push_lane(XG_IDLE, 1'b1);
          while (lane_data.size() % 8 != 0) push_lane(XG_IDLE, 1'b1);
        end
      end
      if (lane_data.size() == 0) begin
        o_rxd = {8{XG_IDLE}};
        o_rxc = 8'hFF;
      end else begin
        for (int lane = 0; lane < 8; lane++) begin
          o_rxd[8*lane+:8] = lane_data.pop_front();
          o_rxc[lane]      = lane_ctrl.pop_front();
        end
      end
    end
  end

  // The switch samples the start column at the next rising edge
  always @(posedge o_clk) begin
    if (sending != null) begin
      automatic nk_sync_fields_t f;
      automatic realtime t_sfd = $realtime + 0.8ns * (sending_lane + 7);
      automatic real error = (t_sfd - sending.target) / 1ns;
      if (sync_parse(sending.bytes, f)) begin
        if (error < 0) error = -error;
        if (error > send_error_worst) send_error_worst = error;
        net_arrival(SWITCH, PORT, f, t_sfd);
      end
      sending = null;
    end
  end

  // ==========================================================================
  // Integration cycles
  // ==========================================================================

  task automatic cycle_start(longint cycle, realtime t_start);
    // The cycle that ended
    case (state)
      ES_INTEGRATE: begin
        if (timer > 0) timer--;
        else timer = listen_timeout;
      end
      ES_TENTATIVE: begin
        if (!ca_taken && cp_members < 0) begin
          if (timer > 0) timer--;
          else enter_integrate();
        end
      end
      ES_SYNC: begin
        members = (cp_members > 0) ? cp_members : 0;
        if (cp_members >= sync_thresh) fails = 0;
        else fails++;
        if (fails >= clique_cycles) enter_integrate();
      end
      default: ;
    endcase
    cp_members = -1;
    ca_taken   = 0;

    // The cycle that starts
    case (fault)
      ES_CS_ALWAYS: begin
        send_sync(own_fields(TYPE_CS, cycle), t_start);
        cs_sent++;
      end
      ES_IN_ALWAYS: begin
        send_sync(own_fields(TYPE_IN, cycle), t_start);
        in_sent++;
      end
      ES_SILENT: ;
      default: begin
        if (state == ES_INTEGRATE && timer == 0) begin
          send_sync(own_fields(TYPE_CS, cycle), t_start);
          cs_sent++;
        end else if (state == ES_TENTATIVE || state == ES_SYNC) begin
          send_sync(own_fields(TYPE_IN, cycle), t_start);
          in_sent++;
        end
      end
    endcase
  endtask

  initial begin
    while (state == ES_OFF) #100ns;
    forever begin
      automatic real boundary = real'(cur_cycle + 1) * P;
      automatic real l;
      automatic realtime t_start;
      wait_local(boundary - 30.0);
      if (stepped) begin
        stepped   = 0;
        cur_cycle = longint'($floor(local_now() / P));
        continue;
      end
      l       = local_now();
      t_start = $realtime + (boundary - l) / rate_now() * 1ns;
      cur_cycle++;
      cycle_start(cur_cycle, t_start);
    end
  end

  // ==========================================================================
  // Receive
  // ==========================================================================

  // Local time and cycle of the CP VL frame's permanence point, and the step
  // that would place it where the frame's own cycle expects it
  function automatic void take_frame(nk_sync_fields_t f, real ts);
    real    p = ts - real'(f.tc) / 65536.0 - real'(DELAY_NS) + real'(MAX_TX_DELAY);
    longint near_cycle = longint'($floor((p - E_CP) / P + 0.5));
    longint frame_cycle;
    real    offset = real'(near_cycle) * P + E_CP - p;
    bit     in_window;
    int     count = popcount8(f.membership);
    int     own;
    int     diff = (f.cycle - int'(near_cycle & 64'hFFFF)) & 16'hFFFF;

    if (diff >= 32768) diff -= 65536;
    frame_cycle = near_cycle + diff;
    in_window   = diff == 0 && offset <= ACC_WINDOW && offset >= -ACC_WINDOW;
    own         = (cp_members >= 0) ? cp_members : members;

    if (f.ftype == TYPE_CA) ca_received++;
    else cp_received++;
    if (fault != ES_CORRECT) return;

    case (state)
      ES_INTEGRATE: begin
        if (f.ftype == TYPE_CP && count >= integrate_thresh) begin
          step_by(real'(frame_cycle) * P + E_CP - p);
          state      = ES_SYNC;
          fails      = 0;
          members    = count;
          cp_members = count;
        end else if (f.ftype == TYPE_CA) begin
          step_by(real'(frame_cycle) * P + E_CP - p);
          state    = ES_TENTATIVE;
          timer    = tentative_timeout;
          ca_taken = 1;
        end
      end
      ES_TENTATIVE: begin
        if (f.ftype == TYPE_CA) begin
          step_by(real'(frame_cycle) * P + E_CP - p);
          timer    = tentative_timeout;
          ca_taken = 1;
        end else if (in_window && count >= sync_thresh) begin
          state      = ES_SYNC;
          fails      = 0;
          members    = count;
          cp_members = count;
          correct(offset);
        end
      end
      ES_SYNC: begin
        if (f.ftype == TYPE_CP && in_window) begin
          cp_members = count;
          correct(offset);
        end else if (f.ftype == TYPE_CP && count > own && count >= integrate_thresh) begin
          step_by(real'(frame_cycle) * P + E_CP - p);
          fails      = 0;
          members    = count;
          cp_members = count;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void correct(real offset);
    advance();
    slew_left   = offset;
    last_offset = offset;
    rate_corr  += RATE_GAIN * offset / P;
    if (rate_corr > RATE_MAX) rate_corr = RATE_MAX;
    if (rate_corr < -RATE_MAX) rate_corr = -RATE_MAX;
    corrections++;
  endfunction

  initial begin
    forever begin
      automatic nk_rx_item item;
      automatic nk_sync_fields_t f;
      automatic real ts;
      while (es_rx_mbx[ES] == null) #1ns;
      es_rx_mbx[ES].get(item);
      if (item.t_sfd > $realtime) #(item.t_sfd - $realtime);
      if (state == ES_OFF) continue;
      ts = local_now() - ($realtime - item.t_sfd) / 1ns * rate_now();
      if (!sync_parse(item.bytes, f)) continue;
      if (f.vl != CP_VL || (f.ftype != TYPE_CA && f.ftype != TYPE_CP)) continue;
      take_frame(f, ts);
    end
  end

endmodule
