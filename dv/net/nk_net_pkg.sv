// ============================================================================
// nk_net_pkg.sv : test network plan, sync frames and wire records
// ============================================================================

package nk_net_pkg;
  import nk_pkg::*;
  import nk_model_pkg::*;

  // ==========================================================================
  // Network plan
  // ==========================================================================

  localparam int NUM_SWITCHES = 3;
  localparam int NUM_ES       = 5;
  localparam int USED_PORTS   = 3;
  localparam int CM_SWITCH    = 1;

  localparam logic [31:0] CT_MARKER      = 32'h0A4E_5300;
  localparam int          MASTER_VL_BASE = 16;
  localparam int          CP_VL          = 32;
  localparam int          BE_VID         = 1;

  // Sync settings shared by the chips and the end systems
  localparam int SYNC_PERIOD_NS = 20000;
  localparam int MAX_TX_DELAY   = 4000;
  localparam int ACC_WINDOW     = 1000;
  localparam int COMP_DELAY     = 5000;

  localparam int TYPE_IN = 1;
  localparam int TYPE_CS = 2;
  localparam int TYPE_CA = 3;
  localparam int TYPE_CP = 4;

  localparam logic [15:0] NET_ETHERTYPE = 16'h88B5;

  // Residence error allowed: T_FIX spread, receive stamp error and the rate
  // of the monotonic count, which the bench takes as the oscillator alone
  localparam real RESIDENCE_TOLERANCE_NS = 6.0;

  // Sync windows of every used port, offsets in the 20 us cycle
  localparam int IN_WINDOW_OFFSET = 0;
  localparam int IN_WINDOW_LENGTH = 5000;
  localparam int CP_WINDOW_OFFSET = 8000;
  localparam int CP_WINDOW_LENGTH = 6000;

  // Behaviour of an end system; every mode but the first is a fault
  typedef enum int {
    ES_CORRECT,
    ES_CS_ALWAYS,
    ES_IN_ALWAYS,
    ES_SILENT
  } nk_es_fault_e;

  typedef struct {
    bit is_es;
    int node;
    int port;
    int delay_ns;
  } nk_peer_t;

  // Cable of every used switch port: SW0 p2 - SW1 p0 and SW1 p2 - SW2 p0
  // join the switches, every other used port leads to one end system
  function automatic int cable_ns(int sw, int port);
    case (sw * 4 + port)
      0:       return 5;
      1:       return 230;
      2:       return 500;
      4:       return 500;
      5:       return 120;
      6:       return 37;
      8:       return 37;
      9:       return 480;
      default: return 60;
    endcase
  endfunction

  // CABLE_DELAY holds no negative value, so a register that would be short
  // of 0 is written as 0
  function automatic int cable_register_ns(int sw, int port, int short_ns);
    int value = cable_ns(sw, port) - short_ns;
    return (value < 0) ? 0 : value;
  endfunction

  function automatic nk_peer_t peer_of(int sw, int port);
    nk_peer_t peer;
    case (sw * 4 + port)
      0:       peer = '{1, 0, 0, 0};
      1:       peer = '{1, 1, 0, 0};
      2:       peer = '{0, 1, 0, 0};
      4:       peer = '{0, 0, 2, 0};
      5:       peer = '{1, 2, 0, 0};
      6:       peer = '{0, 2, 0, 0};
      8:       peer = '{0, 1, 2, 0};
      9:       peer = '{1, 3, 0, 0};
      default: peer = '{1, 4, 0, 0};
    endcase
    peer.delay_ns = cable_ns(sw, port);
    return peer;
  endfunction

  // Switch and port of every end system
  function automatic int es_switch(int es);
    return (es < 2) ? 0 : (es == 2) ? 1 : 2;
  endfunction

  function automatic int es_port(int es);
    case (es)
      0:       return 0;
      4:       return 2;
      default: return 1;
    endcase
  endfunction

  function automatic int cable_of_es(int es);
    return cable_ns(es_switch(es), es_port(es));
  endfunction

  function automatic logic [47:0] es_mac(int es);
    return 48'h02_00_00_00_E5_00 | 48'(es);
  endfunction

  // ==========================================================================
  // Sync frames
  // ==========================================================================

  typedef struct {
    int              vl;
    int              ftype;
    int              master;
    int              cycle;
    int              membership;
    longint unsigned tc;
    logic [47:0]     sa;
  } nk_sync_fields_t;

  function automatic nk_bytes_t sync_bytes(nk_sync_fields_t f, bit bad_fcs);
    nk_bytes_t   bytes;
    logic [47:0] da = {CT_MARKER, 4'h0, 12'(f.vl)};
    logic [31:0] fcs;

    for (int i = 5; i >= 0; i--) bytes.push_back(da[8*i+:8]);
    for (int i = 5; i >= 0; i--) bytes.push_back(f.sa[8*i+:8]);
    bytes.push_back(NET_ETHERTYPE[15:8]);
    bytes.push_back(NET_ETHERTYPE[7:0]);
    bytes.push_back(8'(f.ftype));
    bytes.push_back(8'(f.master));
    bytes.push_back(8'(f.cycle >> 8));
    bytes.push_back(8'(f.cycle));
    bytes.push_back(8'(f.membership));
    bytes.push_back(8'h00);
    for (int i = 7; i >= 0; i--) bytes.push_back(f.tc[8*i+:8]);
    repeat (32) bytes.push_back(8'h00);

    fcs = crc32(bytes);
    if (bad_fcs) fcs = fcs ^ 32'h0000_0100;
    for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
    return bytes;
  endfunction

  // Bytes after the SFD, FCS included; false for every other frame
  function automatic bit sync_parse(nk_bytes_t bytes, output nk_sync_fields_t f);
    nk_bytes_t   body;
    logic [31:0] fcs;
    logic [47:0] da;

    f = '{default: 0, sa: '0};
    if (bytes.size() != 64) return 0;
    body = bytes[0:59];
    fcs  = {bytes[63], bytes[62], bytes[61], bytes[60]};
    if (crc32(body) != fcs) return 0;
    da = {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]};
    if (da[47:16] != CT_MARKER || {bytes[12], bytes[13]} != NET_ETHERTYPE) return 0;
    f.vl         = int'(da[11:0]);
    f.sa         = {bytes[6], bytes[7], bytes[8], bytes[9], bytes[10], bytes[11]};
    f.ftype      = bytes[14];
    f.master     = bytes[15];
    f.cycle      = {bytes[16], bytes[17]};
    f.membership = bytes[18];
    for (int i = 0; i < 8; i++) f.tc = (f.tc << 8) | longint'(bytes[20+i]);
    return 1;
  endfunction

  function automatic string sync_text(nk_sync_fields_t f);
    return $sformatf("VL %0d type %0d master %0d cycle %0d members %02h TC %.3f ns", f.vl,
                     f.ftype, f.master, f.cycle, f.membership, real'(f.tc) / 65536.0);
  endfunction

  function automatic int popcount8(int value);
    int count = 0;
    for (int i = 0; i < 8; i++) count += value[i];
    return count;
  endfunction

  // ==========================================================================
  // Wire records
  // ==========================================================================

  // Frames leaving a switch port towards an end system
  class nk_rx_item;
    nk_bytes_t bytes;
    realtime   t_sfd;
  endclass

  class nk_arrival;
    int              sw;
    int              port;
    nk_sync_fields_t f;
    realtime         t_sfd;
  endclass

  mailbox #(nk_rx_item) es_rx_mbx[NUM_ES];

  nk_arrival   arrivals[$];
  real         switch_ppm[NUM_SWITCHES];

  // Local time of each chip, sampled with the instant of the sample
  real         switch_local_ns[NUM_SWITCHES];
  realtime     switch_local_at[NUM_SWITCHES];

  // Sync frames seen on the wires, by type, and residence checks made
  int unsigned sync_sent_by_switch[NUM_SWITCHES][5];
  int unsigned residence_checked;
  real         residence_worst_ns;
  real         residence_longest_ns;
  int unsigned frames_out[NUM_SWITCHES][USED_PORTS];

  // SFD instants of the compression master's CA frames
  bit          check_ca_instant;
  // CABLE_DELAY registers written this far below the real cable
  int          cable_register_short_ns;
  int unsigned ca_instant_checked;
  real         ca_instant_worst_ns;
  real         ca_instant_last_ns;

  function automatic void net_init();
    for (int e = 0; e < NUM_ES; e++) if (es_rx_mbx[e] == null) es_rx_mbx[e] = new();
    arrivals.delete();
    residence_checked    = 0;
    residence_worst_ns   = 0.0;
    residence_longest_ns = 0.0;
    check_ca_instant     = 0;
    ca_instant_checked   = 0;
    ca_instant_worst_ns  = 0.0;
    ca_instant_last_ns   = 0.0;
  endfunction

  // A CA leaves with its SFD at E + COMP_DELAY of its cycle in the CM's
  // local time, within the launch error of an XGMII port
  localparam real CA_INSTANT_TOLERANCE_NS = 5.0;

  function automatic void check_ca_sfd(int sw, int port, nk_sync_fields_t f, realtime t_sfd);
    real    local_sfd;
    longint cycle;
    int     diff;
    real    expected;
    real    error;

    local_sfd = switch_local_ns[sw] + (t_sfd - switch_local_at[sw]) / 1ns *
                (1.0 + switch_ppm[sw] * 1.0e-6);
    cycle     = longint'($floor(local_sfd / SYNC_PERIOD_NS));
    diff      = (f.cycle - int'(cycle & 64'hFFFF)) & 16'hFFFF;
    if (diff >= 32768) diff -= 65536;
    cycle += diff;
    expected = real'(cycle) * SYNC_PERIOD_NS + MAX_TX_DELAY + COMP_DELAY;
    error    = local_sfd - expected;
    ca_instant_checked++;
    ca_instant_last_ns = error;
    if (error < 0) error = -error;
    if (error > ca_instant_worst_ns) ca_instant_worst_ns = error;
    check(error <= CA_INSTANT_TOLERANCE_NS,
          $sformatf("switch %0d port %0d: CA SFD at local %.3f ns, expected %.3f ns: %s", sw, port,
                    local_sfd, expected, sync_text(f)));
  endfunction

  // A good sync frame whose SFD reached a switch port
  function automatic void net_arrival(int sw, int port, nk_sync_fields_t f, realtime t_sfd);
    nk_arrival record = new();
    record.sw    = sw;
    record.port  = port;
    record.f     = f;
    record.t_sfd = t_sfd;
    while (arrivals.size() > 0 && arrivals[0].t_sfd < t_sfd - 200us) void'(arrivals.pop_front());
    arrivals.push_back(record);
  endfunction

  // A sync frame sent by a switch either came in on another of its ports, or
  // the switch is the compression master and generated it
  function automatic void check_residence(int sw, int port, nk_sync_fields_t f,
                                          realtime t_sfd);
    nk_arrival match;
    real       expected;
    real       seen;
    real       residence;
    real       error;

    for (int i = arrivals.size() - 1; i >= 0; i--) begin
      nk_arrival a = arrivals[i];
      if (a.sw == sw && a.port != port && a.f.vl == f.vl && a.f.ftype == f.ftype &&
          a.f.master == f.master && a.f.cycle == f.cycle && a.f.membership == f.membership &&
          a.t_sfd < t_sfd && a.t_sfd > t_sfd - 100us) begin
        match = a;
        break;
      end
    end

    if (match == null) begin
      if (check_ca_instant && sw == CM_SWITCH && f.ftype == TYPE_CA) begin
        check_ca_sfd(sw, port, f, t_sfd);
      end
      check(sw == CM_SWITCH && f.vl == CP_VL && (f.ftype == TYPE_CA || f.ftype == TYPE_CP) &&
            f.tc == 0, $sformatf("switch %0d port %0d sent a sync frame it never received: %s",
                                 sw, port, sync_text(f)));
      return;
    end

    residence = (t_sfd - match.t_sfd) / 1ns;
    expected  = real'(match.f.tc) / 65536.0 +
                real'(cable_register_ns(sw, match.port, cable_register_short_ns)) +
                residence * (1.0 + switch_ppm[sw] * 1.0e-6);
    seen      = real'(f.tc) / 65536.0;
    error     = seen - expected;
    residence_checked++;
    if (error < 0) error = -error;
    if (error > residence_worst_ns) residence_worst_ns = error;
    if (residence > residence_longest_ns) residence_longest_ns = residence;
    check(error <= RESIDENCE_TOLERANCE_NS,
          $sformatf("switch %0d port %0d to %0d: transparent clock %.3f ns, expected %.3f ns (residence %.3f ns): %s",
                    sw, match.port, port, seen, expected, residence, sync_text(f)));
  endfunction

  // Every frame that a used switch port sends, FCS included
  function automatic void net_frame_out(int sw, int port, nk_bytes_t bytes,
                                        realtime t_sfd, bit error);
    nk_peer_t        peer = peer_of(sw, port);
    nk_sync_fields_t f;
    bit              is_sync;

    frames_out[sw][port]++;
    if (error) return;
    is_sync = sync_parse(bytes, f);
    if (is_sync) begin
      if (f.ftype >= 1 && f.ftype <= 4) sync_sent_by_switch[sw][f.ftype]++;
      check(f.vl >= MASTER_VL_BASE && f.vl < MASTER_VL_BASE + NUM_ES ?
              (f.ftype == TYPE_IN || f.ftype == TYPE_CS) && f.master == f.vl - MASTER_VL_BASE :
              f.vl == CP_VL && (f.ftype == TYPE_CA || f.ftype == TYPE_CP) && f.master == 0,
            $sformatf("switch %0d port %0d sent a sync frame that its VL forbids: %s", sw, port,
                      sync_text(f)));
      check_residence(sw, port, f, t_sfd);
    end

    if (peer.is_es) begin
      nk_rx_item item = new();
      item.bytes = bytes;
      item.t_sfd = t_sfd + peer.delay_ns * 1ns;
      void'(es_rx_mbx[peer.node].try_put(item));
    end else if (is_sync) begin
      net_arrival(peer.node, peer.port, f, t_sfd + peer.delay_ns * 1ns);
    end
  endfunction

endpackage
