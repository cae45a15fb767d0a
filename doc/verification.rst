.. ==========================================================================
.. verification.rst : test plan and verification status
.. ==========================================================================

================================
Nickeline-TTE Verification Plan
================================

1 Approach
==========

The chip is verified against the Interface Specification. One
transaction-level reference model (``dv/model``), written from the
specification without reference to the RTL, predicts every forward and drop of
the chip, the frames each port sends and the statistics counters. The
top-level testbench (``dv/tb``) surrounds the chip with XGMII and GMII link
partners on their own clocks with offsets within +/-100 ppm, an AXI4-Lite
driver and an AXI4 host memory. Every simulation starts from random initial
state with assertions on, and every random test uses a fixed seed.

The host memory answers the DMA master with a set read and write latency,
random ready and valid on every channel, and read data and write responses
reordered across IDs (in order within an ID). Chosen address ranges answer
SLVERR or DECERR. Its assertions check that every burst is INCR of 16-byte
beats and stays within 4 KiB, that a valid and its payload are held until
accepted, that WLAST marks the last beat, that no strobe lies below the
start address, and that every valid is low while the core is in reset. The
host driver keeps the rings of the host port in that memory, posts and
recycles descriptors, answers the interrupt, and checks every written-back
descriptor (length, ingress port, VL and SFD timestamp against the model).
The specification does not fix the core cycle in which local time starts
after a reset, so timestamps are checked to lie within one window of
2 x 0.84 ns around a common offset, and the offset within 10 ns. Guard bytes
around each receive buffer catch writes outside the frame.

Only the units with the hardest internal rules have testbenches of their own:
nk_buffer, nk_queue (with nk_egress selection), nk_lookup and nk_sync. Each
compares the unit with its own independent model. The other units are
verified at the top level.

The nk_sync testbench closes the loop through a model of nk_time, which
applies the unit's rate, slew and step commands as the time base section
states, with each step delayed by 0 to 12 cycles as if a timed frame were
staged. Virtual masters on clocks up to +/-100 ppm apart send IN and CS
frames through chosen cable delays and transparent clocks, and either follow
the master rules of the startup section or send on a fixed time base. A
virtual CM sends CP frames to a client. Each generated frame is taken by
every port in SYNC_PORTS with random ready per port, and reaches the masters
at its launch instant. After every collection the model predicts the state,
SYNCED, the frames sent (type, cycle, membership, VL, SA and launch to the
ns), the slew, step and rate commands and the window faults, and the status
registers are read back against it. Frames are held back for 250 cycles after
each close and for 110 cycles after each step, and groups that the unit steps
to are placed ahead of it, so every step moves local time forward.

2 Tests
=======

The tests below run in ``make test``. Each top-level test of the first table
also runs on the build with all five features left out, as
``test-top-<name>-min``. There the host tests check only that port 8 is down,
BLK_HOST reads as zero and the DMA master stays idle with BREADY and RREADY
high.

========================= ==================================================================
Target                    Covers
========================= ==================================================================
test-common               FIFO and asynchronous FIFO on unrelated clocks, each side reset
                          alone in mid-traffic, pulse and level synchronizers
test-common-ram           RAM wrappers, array view
test-common-ram-tiled     RAM wrappers, tiled macro view with macro models
test-nk_buffer            cell data and SECDED (injected single and double errors), free
                          list, commit and pruning, quotas and backlog limits, reference
                          counts with releases in adjacent cycles, reset in mid-traffic,
                          conservation of cells, no output before initialization;
                          256 and 16,384 cells
test-nk_queue             every queue type, enqueue and dequeue meeting on one queue, TT
                          limits, egress class order (sync, RC round robin, BE strict and
                          deficit round robin), release exactly once, link flaps, double
                          errors, reset in mid-traffic
test-nk_lookup            VL, VLAN and BE tables, host writes racing lookups, BE insert and
                          delete with full sets, learning and aging, reset in mid-traffic
test-nk_sync              register rules and refusals (SYNC_K of 3, thresholds of 1, a
                          cold-start window not above the listen time), CS or IN frames of
                          one master alone, masters with out-of-phase listen timers meeting
                          in one window, a master on a wrong time base, two cliques merging
                          at the CM and at a client, loss of every master and reintegration,
                          k of 0, 1 and 2 with 2k + 1 masters and one fewer, the midpoint over
                          random deviations with rate correction, reset in mid-operation with
                          a frame held by backpressure and a register access in the first
                          cycle after reset, SYNC_CTRL writes that disable the unit or
                          change its role, a TENTATIVE CM with one IN frame per collection,
                          a host step at the CM and at a client, and a random mix; 24 runs
                          on fixed seeds
test-regs                 register header against the RTL package
test-top-loop             link-partner models and scoreboard in loopback, without the chip
test-top-smoke            one BE and one RC frame through the chip
test-top-full_load        every port offered line rate, 64 to 9,216-byte frames with 69-byte
                          frames among them, unicast, multicast and flooded traffic, order
                          per class, no loss, send rate while frames wait
test-top-drops            every drop reason built so far, with counters and fault log
test-top-link_mc          link down in the middle of a multicast frame
test-top-reset            core, port receive and port transmit resets alone in
                          mid-traffic, and an access in the first cycle after each
test-top-regmap           reset values, access types, SLVERR, quota refusal, table windows
test-top-policing         RC policing across backward and forward clock steps, and a frame
                          with a bad FCS between two good ones
test-top-port_enable      a disabled port neither sends nor forwards
test-top-axi_loop         host memory against a behavioral AXI4 master without the chip,
                          with data, strobes, error responses, responses reordered across
                          IDs and beats of different IDs interleaved
test-top-host_rings       host port on all six rings with ring wrap, a full transmit ring in
                          one producer write, empty rings, stored lengths 60 to 9,212 with
                          short frames at all 16 buffer alignments, TX rings served TT, then
                          RC, then BE, receive timestamps and write-back against the model,
                          host RC frames policed on their time of entry, each interrupt cause
test-top-host_rx_drop     starved receive ring, too few descriptors, buffers too small and
                          exactly large enough, CNT_DROP_HOST_RING
test-top-host_ring_stop   receive ring stopped by an AXI write error and a starved ring while
                          RC and BE run between network ports with a small RC quota, with no
                          loss elsewhere, every cell returned, and the ring restarted
test-top-host_axi_error   read SLVERR and DECERR (frame data, descriptor) and write DECERR
                          and SLVERR (frame data, write-back), each stopping its own ring
                          only, with fault record, interrupt and restart
test-top-host_reset       core reset with DMA reads and writes open, host block read in the
                          first cycle after it, no request until HOST_CTRL.ENABLE
test-top-host_throughput  1,518-byte frames each way at once with 500 ns reads, at least
                          10 Gb/s each way, written to results.txt in the run folder
test-top-host_tt          host TT frames leave port 0 at their window start plus the fixed
                          latency, with a spread of at most one core and one port cycle
========================= ==================================================================

The schedule tests below drive the chip with the schedule model attached to
the reference model. It predicts the acceptance window verdict of every TT
frame, the window in which each TT frame is launched or the counter and fault
with which it is dropped, and the untimed heads dropped by the guard band. A
monitor on every port takes local time from the time base at each core clock
edge and fails the test when any frame other than the window's own TT frame is
on the pins between a window's start plus T_FIX and its end plus T_FIX, both as
a check of every frame and as a concurrent assertion. Tests marked min also run
on the build with all five features left out.

=================================== ==========================================================
Target                              Covers
=================================== ==========================================================
test-dispatch                       first word of at least 10,000 TT frames on all eight ports
                                    against window start plus T_FIX, every port receiving at
                                    full load and every egress port under full RC and BE load;
                                    writes ``results.txt`` in its output folder
test-top-window_edge (min)          TT frames 1 ns before and after their acceptance window
                                    dropped and logged, frames in its first and last
                                    nanosecond forwarded
test-top-sched_swap                 swaps whose first window is at offset 0 and at offset 1 of
                                    the new cycle, requested too close to the nearer boundary
test-top-sched_swap_long_frame      swap requested while a 9,216-byte BE frame is on the wire,
                                    on an XGMII and a GMII port
test-top-guard_long_be              9,216-byte BE frame on GMII ready just before a TT window
test-top-guard_never_fits (min)     RC and BE heads longer than the longest gap dropped and
                                    counted, later frames sent
test-top-guard_start_delay          BE frames ready 450 to 70 ns before a window on an idle
                                    wire
test-top-tt_stale (min)             TT heads over a cycle old and longer than their window
                                    dropped at staging
test-top-tt_limit (min)             TT queue limits of 0 and 2 at commit
test-top-tt_sync_loss (min)         FREE_RUN cleared and SCHED_CTRL cleared with a frame staged,
                                    drain, pruning while inactive, BE passing a staged frame
test-top-slew_dispatch              slews of +30 and -30 ns across many windows, steps of
                                    +1,500 and -1,500 ns requested while a frame is staged
test-top-tt_link_mc                 link down in the middle of a multicast RC frame while TT
                                    runs on three ports
test-top-be_overload                BE at three times line rate into one port with TT and RC,
                                    BE at half line rate into another with no loss
=================================== ==========================================================

``scripts/pcap_check.py`` decodes the capture of every port with tshark after
each top-level test and fails if a frame cannot be decoded or if the count
differs from the scoreboard.

The synchronization tests run in the test network (``dv/net``), which joins
three chips in a line by XGMII cables, SW0 to SW1 (500 ns) and SW1 to SW2
(37 ns). Five end systems act as sync masters, two on SW0 (5 and 230 ns), one
on SW1 (120 ns) and two on SW2 (480 and 60 ns). SW1 is the compression master
and the other switches are clients. Every chip and every end system runs on
its own oscillator, between -97 and +99 ppm and drifting sinusoidally by 2 to
3 ppm with periods of 0.65 to 1.2 ms. The chips are built with NUM_CELLS 256,
NUM_VLS 64, BE_TABLE_SETS 16, SCHED_DEPTH 16, and with learning, the host port
and RC policing left out. Every used port has two sync windows per 20 us
cycle, and MAX_TX_DELAY, ACC_WINDOW and COMP_DELAY are 4,000, 1,000 and 5,000
ns.

The end-system model implements the master role of the specification from
its own clock, and its rate correction adds half of each offset divided by
the cycle to its rate. In every test, every sync frame on a cable between or
out of the switches is checked against its VL's types and master index, and
every forwarded sync frame's transparent clock is checked against the cable
delay and the residence measured on the pins, within 6 ns. The tests are
listed in the table below. They run through ``make test-net`` and are not
part of ``make test`` or CI, because the three chips simulate too slowly for
either: ``test-net-sync_regs`` has passed, and no other network run has
finished.

========================= ==================================================================
Target                    Covers
========================= ==================================================================
test-precision            cold start with the masters powered up across five cycles, then
                          local time of all eight nodes sampled once per cycle for 200
                          cycles; worst pairwise difference at most 100 ns, no
                          reintegration; figures in results.txt of the run folder
test-net-sync_regs        SYNC_THRESH with a cold-start or integration threshold below 2,
                          SYNC_TIMERS with CS_WINDOW not above LISTEN_TIMEOUT and a k of 3
                          refused with SLVERR and the register kept; legal values taken
test-net-faulty_alone     one master sending CS frames every cycle, then IN frames every
                          cycle, then behaving correctly, alone: no CA or CP, no node in
                          TENTATIVE or SYNC
test-net-listen_phase     two masters powered up one cycle and 7 us apart meet in one
                          cold-start window and synchronize
test-net-k_short          k of 1 with two masters and k of 2 with four: the compression
                          master never reports itself synchronized and leaves RATE at 0
test-net-sync_frames      in a synchronized network, a CA, a CP with membership 0xFF, an IN
                          and a CS with another master index and a type of 5 on a master's
                          VL are dropped with FAULT_SYNC_PAYLOAD; an IN with a bad FCS counts
                          CNT_RX_FCS_ERR; a master's VL on another port is dropped with
                          FAULT_VL_PORT; no node reintegrates
test-net-cliques          a client and then the compression master stepped away by the
                          host rejoin the cluster within seven cycles without leaving SYNC
test-net-master_loss      every master silent: every switch leaves SYNC and counts
                          REINTEGRATIONS; the masters return and the network synchronizes
                          again within 100 ns
test-net-residence_step   a CS frame held behind a 9,216-byte BE frame on SW0 while the
                          host steps SW0 by +2,500, -3,700 and +1,200 ns leaves with its
                          residence time correct
========================= ==================================================================

3 Mutants
=========

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line faults drawn once
across the unit RTL files, half in control logic, each with the test that must
catch it. ``make mutants`` applies each row to a copy of the tree and runs its
test. A build error is not a kill. The rows of units that have their own
testbench run in CI. The rows of units tested only at the top level need a
full top-level build each and do not run yet.

4 Protocol model
================

``make model`` checks the synchronization startup and clique protocol
(``model/nk_sync_startup.m``) with rumur, and checks that each of the three
limits it found is needed by running a variant of the model that breaks the
limit and must fail. The rules and limits are in the specification's
synchronization section.

5 Planned tests
===============

The tests below wait for units or benches that are not built yet.

=========================== ================================================================
Test                        Case
=========================== ================================================================
test-top-sync_payload       a CA or CP on a master's VL, or a payload whose master index
                            disagrees with its VL, is dropped and logged
=========================== ================================================================
