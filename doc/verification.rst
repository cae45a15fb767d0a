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

Only the units with the hardest internal rules have testbenches of their own:
nk_buffer, nk_queue (with nk_egress selection) and nk_lookup. Each compares
the unit with its own independent model. The other units are verified at the
top level.

2 Tests
=======

The tests below run in ``make test``. Each top-level test also runs on the
build with all five features left out, as ``test-top-<name>-min``.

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
========================= ==================================================================

``scripts/pcap_check.py`` decodes the capture of every port with tshark after
each top-level test and fails if a frame cannot be decoded or if the count
differs from the scoreboard.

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

The tests below wait for units that are not built yet. The nk_sync cases come
from the counterexamples of the protocol model.

=========================== ================================================================
Test                        Case
=========================== ================================================================
test-dispatch               first word of 10,000 TT frames within one port clock of the
                            scheduled time plus the fixed latency, every port under full BE
                            and RC load
test-precision              three switches in a line and five end systems, drifting
                            oscillators, cable delays from 5 to 500 ns, worst pairwise
                            difference over 200 rounds
test-top-sched_swap         swap whose first entry falls in the first nanosecond of the new
                            cycle; swap request too close to the boundary
test-top-guard_long_be      9,216-byte BE frame on a GMII port ready just before a TT window
test-top-window_edge        TT frame 1 ns outside its acceptance window, on both sides
test-top-slew_dispatch      offset correction that moves local time across a dispatch
                            instant, with no missed or doubled frame
test-nk_sync cs_threshold   CS frames of the faulty master alone never start a cluster, and
                            a cold-start threshold register write of 1 is refused
test-nk_sync int_threshold  IN frames of the faulty master alone never make the compression
                            master integrate, and an integration threshold of 1 is refused
test-nk_sync cs_window      masters whose listen timers are out of phase meet in one
                            cold-start window, and a window shorter than the listen time
                            plus one cycle is refused
test-nk_sync two_cliques    a clique that sees a larger clique's CP outside its window
                            reintegrates to it
test-nk_sync payload        a CA or CP on a master's VL, or a payload whose master index
                            disagrees with its VL, is dropped and logged
=========================== ================================================================
