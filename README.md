# Nickeline-TTE

Nickeline-TTE is a time-triggered Ethernet switch and end-system chip in
SystemVerilog, for ASAP7 with the core at 600 MHz, XGMII at 156.25 MHz and
GMII at 125 MHz. It has eight network ports at 10 Gb/s (64-bit SDR XGMII) or
1 Gb/s (GMII), a host port with AXI4 descriptor DMA, a 1 MiB shared cell
buffer with SECDED and 4,096 virtual links. The links carry time-triggered
(TT), rate-constrained (RC) and 802.1Q best-effort (BE) traffic. The core
moves frames as 256-bit words into 64-byte cells, which gives the buffer
153.6 Gb/s each way. Local time is agreed across the network by the
project's own synchronization protocol on the IEEE local experimental
EtherType (0x88B5), and no compliance with a time-triggered Ethernet
standard is claimed.

The documents in `doc/` are the Interface Specification, which gives the
behaviour at the pins and registers, the Architecture description, the Plan
Review with the test that covers each finding, and the Verification Plan.
`sw/nk_regs.h` is the register header.

## 1 Block diagram

The units and their main paths are shown below.

```
 XGMII/GMII -> nk_mac RX -> nk_ingress -> nk_buffer -> commit -> nk_queue x9 -> nk_egress x9 -> nk_mac TX -> XGMII/GMII
                 | SFD time     |  ^       (write,                               |  fetch, release  ^
                 v              v  | verdict  SECDED)                             v                  | launch
              nk_time      nk_lookup                                          nk_buffer (read)   nk_sched x8
                 ^          (VL, VLAN, BE tables)
              nk_sync

 AXI4 master <-> nk_hostport, port 8                  AXI4-Lite <-> nk_csr -> every unit, o_irq
```

## 2 Features

The table below gives what each unit does.

| Unit | Features |
|---|---|
| nk_mac (8) | XGMII or GMII per port (`PORT_GMII`), FCS check and generation, 64 to 9,216-byte frames, XGMII local and remote fault handling, SFD timestamps in local time and the monotonic count within 0.84 ns, untimed and timed transmit crossings, link-down flush |
| nk_ingress | header parsing, critical traffic by CT marker and VL, PCP-to-queue map, TT acceptance windows, sync payload checks, RC gap and jitter policing on the monotonic count, per-VL statistics |
| nk_lookup | VL table with atomic entry writes, VLAN membership, 2,048-set 4-way BE table with learning, aging and host insert and delete, all in one read-modify-write pipeline with forwarding |
| nk_buffer | 16,384 cells in SRAM macros with (72,64) SECDED, free list, multicast reference counts, class quotas and per-port backlog limits |
| nk_queue (9) | one TT queue per VL with a queue limit, 8 RC, 8 BE and a sync queue per port |
| nk_egress (9) | TT launch at the window start plus T_FIX (36.4 ns XGMII, 43.5 ns GMII), guard band from each head's wire time and rate margin, held RC heads with other heads sent in the gaps they do not fit, RC round robin, BE strict priority and deficit round robin, sync frames with the residence patch |
| nk_sched (8) | two banks of up to 4,096 entries per port, cycles from 10 us to 1 s, swaps at a cycle boundary, catch-up after a clock step with no window fired twice |
| nk_time | 64-bit ns with a 32-bit fraction, two-stage adder, rate correction of +/-500 ppm, bounded slew, steps held while a timed frame is staged |
| nk_sync | compression master and client roles, fault-tolerant midpoint of up to 8 masters with k from 0 to 2, cold start, integration and clique detection, residence time on forwarded sync frames |
| nk_hostport | TT, RC and BE descriptor rings each way, 128-bit AXI4 master with up to eight frame reads outstanding, TT frames launched in their windows, receive timestamps |
| nk_csr | AXI4-Lite slave, 24 counters per port, 16-entry fault log, interrupt cause and mask, access time-out |
| sync protocol | startup and clique resolution with one faulty master, model-checked with rumur (`make model`) |

The build options `EN_LEARNING`, `EN_HOSTPORT`, `EN_RC_POLICING`,
`EN_RESIDENCE` and `EN_STATISTICS` leave those features out. Lint, tests and
elaboration run on the default build and on the build with all five left out.

## 3 Results

The results are listed in the table below, with the make target that
measured each. Apart from the rows that say otherwise, every figure was
measured on the RTL of this tree. The rows of CI targets come from one run
of `.ci/run` on a fresh clone of this tree, which shared the machine with
the full-size and gate-level synthesis and the network runs. The run with
short cable delays was stopped on this tree (known issue 23), and its row
gives the last run that finished, on earlier RTL. The full-size and gate-level synthesis
and the network runs ran before the last edit of `nk_reset_stage.sv` and
`nk_top.sv`, which moved a declaration read only by Verilator and reworded a
comment. Yosys proves the synthesis view of the stage unchanged by it.

| Target or check | Figure | Make target |
|---|---|---|
| Whole CI run, aim 30 minutes | 142 passed, 0 failed, none listed as known issues, in 147 minutes of wall time and 644 CPU-minutes (prebuild included) on 8 cores beside the full-size and gate-level synthesis and five network runs | `bash .ci/run` (`make ci`) |
| Lint, both builds | clean | `make lint` |
| Elaboration, both builds | no latch, combinational loop, undriven or multiply driven net | `make elab` |
| Unit and top-level tests | 137 targets pass in the CI run | `make test` |
| Dispatch: first word within one port clock of window start plus T_FIX, every port under RC and BE load | 10,184 TT frames, worst 4.131 ns on XGMII (limit 6.4 ns) and 4.389 ns on GMII (limit 8.0 ns), RC and BE offered at 103.6 to 107.9% of line rate on XGMII and 304.6 to 306.9% on GMII, no TT or RC loss, no frame in another class's window, 84,652 checks | `make test-dispatch` |
| Dispatch with BE at 150% or more of line rate | the same frames and worst errors, BE at 216.8 to 221.3% on XGMII and 442.5 to 444.7% on GMII, 98,959 checks | `make test-dispatch-overload` |
| Precision: worst pairwise difference over 200 rounds, three chips in a line and five end-system masters, limit 100 ns | 10.33 ns (round 158), synchronized after 7 integration cycles, mean rate of the nodes +21.7 to +82.7 ppm, 1,615 forwarded sync frames with a worst residence error of 4.57 ns, 7,639 checks, 264 minutes on a machine shared with the CI run, the synthesis runs and the other network runs | `make test-precision` |
| Precision with every CABLE_DELAY register 20 ns short | 24.13 ns (round 66), 7,639 checks (RTL before this tree, known issue 23) | `make test-precision-short_cable` |
| Synchronization tests of the test network | 9 of 9 pass: sync_regs 203, faulty_alone 708, listen_phase 421, k_short 1,154, sync_frames 682, cliques 1,284, master_loss 698, residence_step 394 and ca_instant 555 checks | `make test-net-<name>` |
| No TT or RC loss under BE overload | passes, 4,374 checks | `make test-top-be_overload` |
| Host port at 1,518 bytes with 500 ns reads, target 10 Gb/s each way | 19.9 Gb/s to the network, 20.4 Gb/s to the host, register answers within 7 core cycles (bound 8) over 3,420 timed accesses | `make test-top-host_throughput` |
| Clock steps at random instants under full load, L_STEP rule | passes on seeds 1, 15, 17 and 20 (53,759 checks on seed 1), worst TT error 4.131 ns XGMII and 4.651 ns GMII, with the L_STEP rule applied after every forward step whatever its catch-up | `make test-top-step_load`, `-s15`, `-s17`, `-s20` |
| Receive stamps with a step near the SFD | 692 stamps, none outside 0.84 ns | `make test-top-step_stamp` |
| Held RC head beside short RC and BE traffic | every short gap while the long frame waited carried short frames (90 of 90 XGMII, 28 of 28 GMII), the long frame in 6 of 10 and 4 of 5 long gaps, 5,880 checks | `make test-top-rc_held` |
| Choice to first word under buffer read contention, bound D_START + 38 ns after the window end | 106.9 ns on XGMII, 102.0 ns on GMII after the window end (68.9 and 64.0 ns after the latest choice, D_START 190 and 200 ns) | `make test-top-dstart_load` |
| Quota drops on a 4,096-cell build | 406 drops left to timing, 406 counted, random mix passes | `make test-top-random_mix-reduced` |
| Formal proofs | 14 of 14 pass | `make formal` |
| Coverage, limit 90% | 97.8% of lines, 96.3% of branches, every cover point hit, no exclusion | `make coverage` |
| Mutants (deliberate test bugs on copies) | 30 rows, 28 killed, 2 waived, 94.8 CPU-minutes | `make mutants` |
| Sync startup model | no error in 264 states, the three variants that break a limit fail | `make model` |
| Full-size synthesis, slow corner, before placement, core at 600 MHz | every clock meets, no failing endpoint: core clock +275.30 ps (from `i_axi_bvalid` into the write-back FIFO of the host port), port clocks +1,978.08 ps or more. No timed path runs from `i_core_rst_n` to a chip output. The reset meets from the pin into the stage flops (recovery +1,007.21 ps, removal +55.09 ps), from the stage flops into the units and pins (+314.48 ps setup, +42.23 ps hold) and from the handshake stage to its nine pins (+839.38 ps, +145.09 ps). Hold at the fast corner with ideal clocks is -2.28 ps on core flops that drive register-file write data (50 ps macro hold), which no clock tree is yet there to fix. 1,550,595 cells, 257,496 flops, 5,184 macros, 3 h 33 min and 8.1 GB beside the CI run | `make synth` |
| Gate-level netlist at sizes that keep every full-size macro (`NUM_CELLS` 2,048, `NUM_VLS` 128, `BE_TABLE_SETS` 16, `SCHED_DEPTH` 64), FIFOs as in the product | 1,565,279 cells, 226,857 flops, 981 macros; Icarus compile 32 minutes and 9.5 GB beside the CI run | `make gate-synth`, `make gate-sim` |
| Gate-level netlist from unknown state | every control output known for 1,000 core cycles | `make gate-x` |
| Gate-level netlist with traffic of every class | passes, 9,850 core cycles, TT first word at 14,179.2 ns (allowed 14,169.7 to 14,188.9 ns) | `make gate-traffic` |
| Layouts alone after synthesis, slow corner, before placement | meet: nk_buf_write +255.8 ps, nk_buffer_rest +39.3 ps, nk_ingress_rest +38.5 ps, nk_host_tx +269.0 ps, nk_host_rx +58.05 ps, nk_sched_port +89.9 ps, nk_sched_rest +398.8 ps, nk_time +236.1 ps, nk_sync +82.49 ps, and on the RTL before the port 8 descriptor wait nk_egress_rest +93.5 ps, nk_host_desc +181.2 ps and nk_hostport_rest +104.7 ps. Miss: nk_egress_tt -270.0 ps, nk_egress_guard -23.4 ps and nk_mac_xgmii -69.0 ps (known issue 22), of which nk_mac_xgmii meets in its layout | `make synth-unit UNIT=<layout>` |
| Layout | see section 4 | `make pnr` |

## 4 Layout

`make pnr` lays out each unit at a size that keeps every full-size macro,
from one configuration (`syn/config.mk`) and one constraint file
(`syn/constraint.sdc`). A unit still over 40,000 cells there is laid out as
the sub-units that `syn/units.mk` lists. The core pins of a layout are split
at half the core period, so that the output delay on one side of a boundary
and the input delay on the other add up to the period. The unit reset comes
straight from the unit's stage flop in nk_top and is given a quarter of the
period. A layout meets its targets when every net is routed, no DRC
violation is left, and setup and hold slack are not negative at the slow and
fast corners. The core reset stages and the stage that holds the handshake
pins lie in nk_top itself, which no layout holds. The constraints that a
layout takes from `syn/constraint.sdc` are the same as before the stages took
their present form (written out by the timer for nk_mac_xgmii and
nk_csr_stats_rest from both versions and compared, with no difference), so no
layout was run again for them.

The layouts completed on these constraints and on the RTL of this tree are
listed in the table below, with the cells of the finished layout. The RTL of
each is that of this tree for every file of its unit, although several ran
from earlier commits of the tree. nk_sched_rest ran before the last change to
nk_sched_port, which it holds as a black box. Layouts made before, on budgets of 40% on
each side, with the reset timed as a chip pin or on earlier RTL, no longer
count. The layouts not completed on this tree are listed in known issue 1.

| Layout | Unit | Cells and macros | Setup slow/fast (ps) | Hold slow/fast (ps) | DRC | Result |
|---|---|---|---|---|---|---|
| nk_ingress_port | nk_ingress | 11,969 and 15 | +162.6/+305.8 | +83.9/+29.2 | 0 | met in 52 minutes and 6.6 GB (second attempt; the first, with the unit reset at half the period, missed by 161.2 ps from the reset to its outputs) |
| nk_mac_xgmii | nk_mac (one XGMII port) | 24,218 and 24 | +58.3/+322.4 | +51.0/+6.9 | 0 | met in 68 minutes and 10.2 GB with the flow held to four threads (`NUM_CORES=4`) beside other runs (second attempt; the first, on earlier RTL, missed by 10.8 ps from `i_tx_word` into the pending FIFO of the transmit counter) |
| nk_queue | nk_queue (`NUM_VLS` 128, `NUM_CELLS` 256) | 8,934 and 3 | +59.1/+479.1 | +53.7/+13.1 | 0 | met in 19 minutes and 5.5 GB |
| nk_host_tx | nk_hostport | 14,009 and 14 | +64.7/+335.8 | +60.8/+22.5 | 0 | met in 54 minutes and 7.4 GB |
| nk_csr_stats_port | nk_csr | 6,580 and 0 | +208.2/+512.9 | +97.9/+50.9 | 0 | met in 36 minutes and 4.2 GB |
| nk_csr_stats_rest | nk_csr | 1,069 and 0 | +545.4/+699.7 | +66.8/+33.2 | 0 | met in 9 minutes and 1.9 GB |
| nk_csr_rest | nk_csr | 25,621 and 2 | +152.5/+364.3 | +66.5/+12.4 | 0 | met in 73 minutes and 10.1 GB (second attempt; the first was stopped in detailed routing when the machine ran out of memory) |
| nk_time | nk_time | 7,196 and 0 | +172.8/+528.6 | +61.4/+40.3 | 0 | met in 9 minutes and 7.3 GB |
| nk_sched_port | nk_sched (`SCHED_DEPTH` 64, port 0) | 23,313 and 8 | +24.2/+410.3 | +56.0/+14.0 | 0 | met in 43 minutes and 9.9 GB |
| nk_sched_rest | nk_sched (`SCHED_DEPTH` 64) | 5,701 and 0 | +234.6/+555.8 | +82.7/+49.3 | 0 | met in 53 minutes and 9.3 GB |
| nk_buf_write | nk_buffer (`NUM_CELLS` 2,048) | 22,964 and 0 | +117.0/+353.1 | +77.5/+28.4 | 0 | met in 104 minutes and 11.2 GB |
| nk_host_rx | nk_hostport | 21,638 and 19 | +31.4/+426.5 | +55.0/+23.7 | 0 | met in 44 minutes and 10.3 GB |
| nk_host_desc | nk_hostport | 39,108 and 0 | +59.7/+283.5 | +60.4/+44.8 | 0 | met in 59 minutes and 13.4 GB |
| nk_hostport_rest | nk_hostport | 5,170 and 0 | +215.1/+196.3 | +50.6/+50.5 | 0 | met in 9 minutes and 3.9 GB |

## 5 Building and testing

The test command is `make -j$(nproc) ci`, which `.ci/run` calls after it
installs tshark, make, g++, ccache and scapy and checks that every tool and
the ASAP7 platform under `FLOW_HOME` are present. It runs lint,
elaboration, the formal proofs, every unit and top-level test, coverage and
the mutants, and ends with one `N passed, M failed` line. A target listed in
`dv/known_issues.tsv` still runs, and its failure is reported apart from
that count. The tools are Verilator 5.052, Icarus Verilog 13, slang, Yosys
with read_slang, Verible, rumur 2025.02.02, scapy, tshark and the OpenROAD
flow with ASAP7. The main make targets are listed in the table below.

| Target | Runs |
|---|---|
| `make lint`, `make elab` | Verilator and slang lint, and Yosys elaboration checks, on both builds |
| `make test`, `make <test target>` | every unit and top-level test, or one (`make test-top` runs the top-level tests alone) |
| `make formal`, `make coverage`, `make mutants` | SymbiYosys proofs, coverage merged from the test runs, the mutant table |
| `make test-net`, `make test-precision` | the three-switch test network, outside CI |
| `make model` | rumur check of the sync startup protocol, outside CI |
| `make synth`, `make synth-unit UNIT=<module>` | ASAP7 synthesis of the full-size design or of one unit, outside CI |
| `make pnr`, `make pnr-<layout>`, `make pnr-report` | layout of every unit, or of one layout, and the report, outside CI |
| `make gate` | gate-level netlist at sizes that keep every full-size macro, run from unknown state in Icarus, outside CI |

## 6 Known issues

Each known issue is listed in the table below with its reason or best
figure. A failing test is also listed in `dv/known_issues.tsv`.

| # | Issue | Reason or best figure |
|---|---|---|
| 1 | `make pnr` has not passed. Of the 22 layouts of `syn/units.mk`, 14 meet every target on this tree (section 4). nk_buffer_rest, nk_ingress_rest and nk_lookup did not finish, nk_egress_rest was stopped at clock tree synthesis to give the machine to the precision run, and nk_mac_gmii, nk_egress_guard, nk_egress_tt and nk_sync were not laid out on the RTL of this tree. | nk_buffer_rest was stopped in the timing repair after clock tree synthesis, at -1,438.8 ps over 1,683 endpoints (from -1,544.3 ps), on the paths from the cell bank macros through the SECDED decoders of the read unit, which met by 39.3 ps after synthesis alone, in its first attempt on this tree. nk_ingress_rest, its 11,699 pins on an edge sized for them, failed global routing with congestion after 131 minutes, in its first attempt. nk_lookup was killed by the out-of-memory killer at 19.8 GB with detailed routing 20% done, and has not finished in any attempt. Detailed routing needs 2 to 20 GB a layout, so at most two run at once on the 23 GB machine, and the RTL of nk_mac, nk_sync and nk_egress changed in this tree before the others ran. nk_mac_gmii takes about 11 GB and an hour, as nk_mac_xgmii did. nk_egress_tt and nk_egress_guard miss after synthesis alone (known issue 22), so their layouts cannot meet. On earlier RTL of this tree, nk_sync was killed in detailed routing at 13.3 GB when the machine ran out of memory. |
| 2 | The gate-level test maps the netlist flat in one ABC pass instead of the flow's synth step, and simulates it at zero delay with each combinational cell as its liberty function. `make gate-vl` does not build. | The flow's synth step needed 9.8 GB on the flat top. The flat map drops 24 macro columns whose read data no logic uses. Verilator reached its 9 GB address-space cap. |
| 3 | CI has not been timed on two cores or on a quiet machine on this tree, and its CPU time suggests that it would not finish on two cores within the 120-minute limit. | 147 minutes and 644 CPU-minutes (prebuild 58 CPU-minutes, targets 586) on 8 cores with the machine loaded to about twice its cores by the full-size and gate-level synthesis and five network runs, which raised the CPU time (the run before, beside lighter loads, took 326 CPU-minutes). Half of 326 CPU-minutes is 163 minutes. An earlier tree took 113 minutes on two cores. |
| 4 | The mutant rows take about a seventh of the CPU time of CI, and waived rows M09 and M21 are not proved. | 94.8 CPU-minutes on the loaded machine of known issue 3. M09 changes an order that the specification leaves free, and M21 would need a proof across two clocks. |
| 5 | `test-top-dstart_load` does not reach the worst count of D_START. | The host port is not loaded. The worst first word came 106.9 ns (XGMII) and 102.0 ns (GMII) after the window end, against 228 and 238 ns. |
| 6 | On GMII the next untimed frame may be chosen up to 3.7 us before the wire is free (D_AHEAD). | A bound from the FIFO depths, not measured. |
| 7 | A constant error on the CP path of a node leaves it at a fixed offset from the compression master. | About 20 ns for each CABLE_DELAY register 20 ns short (`make test-precision-short_cable`). |
| 8 | The lead check of a generated sync frame is exact only while COMP_DELAY plus one cycle stays below 2^31 ns. | It compares 32 bits of launch minus local time. |
| 9 | After an AXI error, receive descriptors beyond CONS may already hold a write-back with DONE set. | Completions after the error are discarded to keep CONS in order, and software posts them again before it restarts the ring. |
| 10 | The proofs on nk_queue, nk_buffer and the sync midpoint are bounded at 13 to 24 cycles, and the guard band has no proof. | The deeper runs did not finish. |
| 11 | A fault start or frame end that waits at the port for the core side of its pulse crossing, which runs a few port and core cycles after a core reset ends, is dropped by a port reset in that time. Once sent, such an event reaches every core flop that reads it whatever port reset follows, because the core side of the pulse crossings from a port takes the core reset alone. The core side of the launch crossing takes a transmit reset only from the core side of the timed transmit crossing, and a launch sent before the core sees that reset is dropped or delivered once. | No frame ends on the pins while the core side is not yet running, and a fault start then is the only event that can wait. The edge checkers of `test-top-reset` and `test-top-reset_phase` watch the delivery gate and output of every pulse crossing into the core and the source of the launch crossing, and `make formal` proves the synchronizer with the source's view of the destination reset on time, late or missing. A zero-delay simulation cannot show unequal path delays. The port side of every crossing takes the core reset, and the core's hold on a port reset, with asynchronous assertion, because a stopped port clock must still be cleared, and the port logic that reads that side is held in reset with it. |
| 12 | The register ports of nk_time and nk_sync are ready while their logic is in reset. | The AXI4-Lite slave holds its ready signals low during a core reset. |
| 13 | A write of SCHED_CTRL or SCHED_SWAP can wait up to about 6.8 us for the gap scan of a bank. | No test walks a bank with thousands of skipped entries. |
| 14 | The register time-out is tested only in the unit testbench of nk_csr. | No unit of the chip can be made to hang. |
| 15 | The end-system masters of the network testbench correct their rate without the chips' 73 ppm per-cycle limit. | A testbench simplification. |
| 16 | `test-top-rx_overflow` drives the receive clocks at three times their rate and turns every assertion off for about 5 us. | The crossings do not fill at line rate, and `$assertoff` cannot be limited to one block. |
| 17 | A GMII frame's end is reported about 110 core cycles after link down, within the 192 cycles that the port stays down. | A margin worked out by hand and guarded by an assertion, not measured. |
| 18 | At the test network's sizes INIT_DONE comes after the 4,096-entry VLAN sweep. | Section 12.1 of the Interface Specification gives max(2 x NUM_CELLS, 4,096) + 1,024 core cycles. |
| 19 | The reference model checks a frame whose SFD lies within 0.84 ns of a step against one stamp outcome, where the chip may give either. | No test places an SFD that close to a step, so a random run can still fail there. |
| 20 | The reference model stages a TT head whose quota verdict is still open before the staleness and length checks, and keeps such a window staged until a TT frame of another VL launches. | No present test brings a TT head to staging with its quota verdict open, so neither path is exercised. |
| 22 | Under unit pin budgets that add up at each boundary (half the core period each side, the unit reset a quarter), a combinational path from a unit input to a unit output has no time left. After synthesis alone (`make synth-unit`, slow corner) two layouts still miss on such paths: nk_egress_tt -270.0 ps (the ready of generated and forwarded sync frames and `o_staged`, which take the offers of nk_sync and the selection and the guard band's take-near flag in the same cycle) and nk_egress_guard -23.4 ps (one AND gate from the window valid of nk_sched to the window take). nk_mac_xgmii misses by 69.0 ps inside the receive timestamp logic (`cap_lane4_r` to `ts1_r`), which the last change did not touch and which met by 84.3 ps before it with 1,179 more cells, and its layout meets every target (section 4). nk_buf_write (+255.8 ps), nk_buffer_rest (+39.3 ps), nk_ingress_rest (+38.5 ps), nk_egress_rest (+93.5 ps), nk_host_tx (+269.0 ps), nk_host_rx (+58.05 ps), nk_host_desc (+181.2 ps), nk_hostport_rest (+104.7 ps), nk_sched_port (+89.9 ps), nk_sched_rest (+398.8 ps), nk_time (+236.1 ps) and nk_sync (+82.49 ps) meet after synthesis alone, those of nk_egress_rest, nk_host_desc and nk_hostport_rest on the RTL before the port 8 descriptor wait. | Removing the two egress paths needs a change of the handshakes between the egress, nk_sched and nk_sync: the schedule can withdraw its head in any cycle, and the guard band keeps sync frames out of the job FIFO in a cycle when a window may be taken. This is the second attempt on these paths. The nk_mac_xgmii figure changes with the mapping of the whole flat unit. |
| 23 | `make test-precision-short_cable` did not finish on this tree. | It was stopped at round 63 of 200, with a worst difference of 23.65 ns (round 14), to give its core to the other runs on the RTL of this tree. Its row in section 3 gives the last complete run, on earlier RTL. |
| 24 | The bound L_CATCH on the first TT window after a step holds only for a bank whose offsets increase from entry to entry and that has no entry at or past the cycle length, and each table read of the port during a catch-up adds a cycle. | Section 10.4 of the Interface Specification states these limits. A bank that breaks the first rule is walked from its first entry, as before. |
| 29 | The fault-time check of the top-level tests bounds a record above by the latest local time the chip has reached, so a late record logged before a backward step passes, and the faults of the schedule model and the host tests have no lower bound. | `test-top-fault_time` shows the check failing the old false case and catching early records and records in the monotonic count, but a record 30 us late was caught only near the peak local time. |
| 30 | `test-top-drain_host` rests on two allowances that the specification does not give: a frame reaches the host port within 36 core cycles per cell plus 1 us, and port 8 takes TT before RC before BE. The specification does not say how much of a frame port 8 holds while the write address channel is held. | The test expects exactly eight frames completed at the link down. A design that took fewer frames behind a held channel could meet the specification and fail the test. |
| 31 | No top-level test checks that the wire stays reserved to the end of a window whose start a forward step passed (sections 6.4 and 10.4 of the Interface Specification). | The reference model leaves such a window unchecked. `test-nk_sched` checks that the window is offered once the catch-up ends. |
| 32 | The handshake-pin checker of the top-level testbench sees only AWREADY, WREADY and ARREADY high when a core reset falls, so a missing hold on BVALID, RVALID, `o_irq` or the AXI4 AWVALID, WVALID and ARVALID would not be caught in simulation. The fall of `i_core_rst_n` reaches the units and the handshake pins through the clear pins of the stage flops, which the timer does not follow, and no test holds the core reset across exactly two core edges or lets it fall close to an edge. | Measured by listing the pins at each core reset fall of `test-top-reset`, `-min`, `test-top-host_reset`, `test-top-csr_sweep` and `-min`. A copy with ARVALID not held passed `test-top-host_reset`, and a copy with ARREADY held low in reset neither in nk_top nor in the register slave failed `test-top-clock_start-min`. Each of the nine pins is one AND gate with the handshake stage in nk_top. A zero-delay simulation cannot show a fall close to an edge. |
