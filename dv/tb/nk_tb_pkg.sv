// ============================================================================
// nk_tb_pkg.sv : testbench environment shared by the models
// ============================================================================

package nk_tb_pkg;
  import nk_pkg::*;
  import nk_model_pkg::*;

  // ==========================================================================
  // Environment
  // ==========================================================================

  mailbox #(nk_frame) send_mbx[NUM_NET_PORTS];
  nk_model            model;
  nk_scoreboard       scoreboard;

  bit                 link_cmd[NUM_NET_PORTS];
  real                cable_delay_ns[NUM_NET_PORTS];
  realtime            time_origin;

  // Highest whole ns of local time that the chip has reached since its core
  // reset. A backward step moves local time below a fault record stamped
  // before it, so records are bounded by this and not by local time now.
  longint unsigned    local_ns_max;

  // Core cycles from the release of i_core_rst_n to the release of the units
  localparam int unsigned CORE_RESET_CYCLES = 1;
  int unsigned        next_seq;

  // PHY self-test: every frame comes back on its own port
  bit                 loopback;

  // Frames that overlap a port reset may be lost whole in the MAC
  bit                 rx_lossy[NUM_NET_PORTS];
  bit                 tx_lossy[NUM_NET_PORTS];

  // While a port's transmit domain is in reset its pins may cut a frame with
  // idle. A frame that still ends whole is checked as usual.
  bit                 tx_cut_ok[NUM_NET_PORTS];

  // Frames that end while the core is in reset are dropped without a count
  bit                 core_in_reset;

  // Fault ordered sets: the XGMII PHY model sends fault_sets sets of
  // fault_code in place of idles and frames (a negative count until it is set
  // to 0), and counts the sets that the chip sends
  localparam byte unsigned SEQ_LOCAL_FAULT  = 8'h01;
  localparam byte unsigned SEQ_REMOTE_FAULT = 8'h02;

  byte unsigned       fault_code[NUM_NET_PORTS];
  int                 fault_sets[NUM_NET_PORTS];
  realtime            fault_last[NUM_NET_PORTS];
  int unsigned        local_seen[NUM_NET_PORTS];
  int unsigned        remote_seen[NUM_NET_PORTS];

  // Wire checks of the PHY models
  int unsigned        wire_errors[NUM_NET_PORTS];
  int unsigned        error_marked[NUM_NET_PORTS];
  int unsigned        frames_sent[NUM_NET_PORTS];
  int unsigned        frames_taken[NUM_NET_PORTS];

  int                 pcap_fd[NUM_NET_PORTS];
  int unsigned        pcap_frames[NUM_NET_PORTS];

  function automatic void env_init(nk_model new_model);
    model      = new_model;
    scoreboard = new(model);
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      if (send_mbx[p] == null) send_mbx[p] = new();
      link_cmd[p]       = 1;
      cable_delay_ns[p] = 5.0;
      rx_lossy[p]       = 0;
      tx_lossy[p]       = 0;
      tx_cut_ok[p]      = 0;
      core_in_reset     = 0;
      pcap_fd[p]        = 0;
      pcap_frames[p]    = 0;
      fault_code[p]     = 0;
      fault_sets[p]     = 0;
      fault_last[p]     = 0;
      local_seen[p]     = 0;
      remote_seen[p]    = 0;
    end
  endfunction

  // ==========================================================================
  // Frames entering and leaving the chip
  // ==========================================================================

  // Called by a PHY model when the start of a frame left it
  function automatic void frame_started(nk_frame frame);
    if (!loopback && !core_in_reset) model.rx_started(frame);
  endfunction

  // Called by a PHY model when the last byte of a frame left it
  function automatic void frame_sent(nk_frame frame);
    frames_sent[frame.in_port]++;
    if (loopback) begin
      frame.predicted = 1;
      frame.mask      = NUM_PORTS'(1) << frame.in_port;
      scoreboard.add(frame);
      return;
    end
    frame.rx_lossy = rx_lossy[frame.in_port];
    if (core_in_reset) begin
      frame.predicted = 1;
      frame.dropped   = 1;
      frame.mask      = '0;
      scoreboard.add(frame);
      return;
    end
    model.predict(frame);
    scoreboard.add(frame);
  endfunction

  // Called by a PHY model for every frame the chip sent on its port
  function automatic void frame_seen(int port, nk_bytes_t bytes, bit error,
                                     realtime t_start, realtime t_end);
    if (!error && pcap_fd[port] != 0) pcap_write(port, bytes, t_start);
    scoreboard.observe(port, bytes, error, t_start, t_end);
  endfunction

  function automatic void wire_error(int port, string what);
    wire_errors[port]++;
    check(0, $sformatf("port %0d wire: %s", port, what));
  endfunction

  // ==========================================================================
  // Capture files
  // ==========================================================================

  function automatic void put32(int fd, logic [31:0] value);
    for (int i = 0; i < 4; i++) $fwrite(fd, "%c", value[8*i+:8]);
  endfunction

  function automatic void pcap_open(string folder);
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      pcap_fd[p] = $fopen($sformatf("%s/port%0d.pcap", folder, p), "wb");
      if (pcap_fd[p] == 0) begin
        check(0, $sformatf("cannot open capture file in %s", folder));
        continue;
      end
      put32(pcap_fd[p], 32'hA1B2_C3D4);
      put32(pcap_fd[p], 32'h0004_0002);
      put32(pcap_fd[p], 32'd0);
      put32(pcap_fd[p], 32'd0);
      put32(pcap_fd[p], 32'd65535);
      put32(pcap_fd[p], 32'd1);
      pcap_frames[p] = 0;
    end
  endfunction

  function automatic void pcap_write(int port, const ref nk_bytes_t bytes, realtime t_start);
    longint unsigned usec = longint'(t_start / 1us);
    put32(pcap_fd[port], 32'(usec / 1000000));
    put32(pcap_fd[port], 32'(usec % 1000000));
    put32(pcap_fd[port], 32'(bytes.size()));
    put32(pcap_fd[port], 32'(bytes.size()));
    foreach (bytes[i]) $fwrite(pcap_fd[port], "%c", bytes[i]);
    pcap_frames[port]++;
  endfunction

  function automatic void pcap_close(string folder);
    int fd = $fopen($sformatf("%s/counts.txt", folder), "w");
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      if (pcap_fd[p] != 0) $fclose(pcap_fd[p]);
      pcap_fd[p] = 0;
      if (fd != 0) $fwrite(fd, "port%0d.pcap %0d\n", p, scoreboard.received[p]);
    end
    if (fd != 0) $fclose(fd);
  endfunction

  // ==========================================================================
  // End of run
  // ==========================================================================

  // The C library exit gives the run its status without a trailing report
  import "DPI-C" function void exit(input int code);

  function automatic void end_run();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $fflush();
    exit((checks_failed == 0 && checks_passed > 0) ? 0 : 1);
  endfunction

endpackage
