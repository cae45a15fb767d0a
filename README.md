# Nickeline-TTE

Nickeline-TTE is a time-triggered Ethernet switch and end-system chip in
SystemVerilog, for ASAP7 with the core at 600 MHz. It has eight network ports
at 10 Gb/s (64-bit SDR XGMII) or 1 Gb/s (GMII), a host port, a 1 MiB shared
cell buffer with SECDED and 4,096 virtual links carrying time-triggered (TT),
rate-constrained (RC) and 802.1Q best-effort (BE) traffic.

This release is the switch core: MACs, classification, learning, buffer,
queues, priority egress, time base and registers, all working end to end.
Schedules, TT dispatch, the synchronization unit and the host DMA port are not
built yet (see the known issues). The documents in `doc/` are the Interface
Specification, which specifies the behaviour at the pins and registers, the
Architecture description of the units, the Plan Review with the test that
covers each finding, and the Verification Plan.

## Block diagram

```
 XGMII/GMII -> nk_mac RX -> nk_ingress -> nk_buffer -> commit -> nk_queue x9 -> nk_egress x9 -> nk_mac TX -> XGMII/GMII
                 | SFD time     |  ^       (write,                               |  fetch, release  ^
                 v              v  | verdict  SECDED)                             v                  | launch
              nk_time      nk_lookup                                          nk_buffer (read)   nk_sched x8 (not built)
                 ^          (VL, VLAN, BE tables)
              nk_sync (not built)

 AXI4 master <-> nk_hostport, port 8 (not built)      AXI4-Lite <-> nk_csr -> every unit, o_irq
```

## Features in this release

| Unit | What works |
|---|---|
| nk_mac (8) | XGMII or GMII per port by `PORT_GMII`; lane-0 and lane-4 starts; preamble, SFD and FCS check and generation; 64 to 9,216-byte frames; /E/ and RX_ER; a received local fault takes the link down and sends remote fault; SFD timestamps (local and monotonic) with the crossing compensated; untimed and timed transmit crossings; deficit idle count for full line rate; link-down flush |
| nk_ingress | nine port parsers (DA, SA, 802.1Q, EtherType), CT marker and VL classification, PCP-to-queue map, cell FIFOs, shared request pipeline (one request every two cycles, round robin), RC gap and jitter policing on the monotonic count, updates held until the frame ends good, per-VL statistics |
| nk_lookup | VL table with atomic 8-word writes, VLAN membership, 2,048-set 4-way BE table with hash, flooding, host insert and delete, learning and aging, all through one serialized read-modify-write pipeline with forwarding |
| nk_buffer | 16,384 cells in two single-port banks, (72,64) SECDED, linked free list with prefetch, multicast reference counts with forwarding, class quotas, per-port backlog limits, round-robin write and read arbiters |
| nk_queue (9) | one TT queue per VL, 8 RC, 8 BE and a sync queue per port, exact results when enqueue and dequeue meet, per-VL TT queue limit |
| nk_egress (9) | sync frames first, RC round robin, BE strict priority and deficit round robin, cell fetch, release, double-error abort, link-down drain |
| nk_time | 64-bit ns with 32-bit fraction, two-stage adder, rate correction (+/-500 ppm), bounded slew, step, atomic read, monotonic count |
| nk_csr | AXI4-Lite slave, register map, 22 counters per port and byte counters, 16-entry fault log, interrupt cause and mask |
| sync protocol | startup, integration and clique resolution model-checked with rumur (`make model`) |

The build options `EN_LEARNING`, `EN_HOSTPORT`, `EN_RC_POLICING`,
`EN_RESIDENCE` and `EN_STATISTICS` leave those features out. Lint, tests and
elaboration run on the default build and on the build with all five left out.
`sw/nk_regs.h` is the register header, checked against the RTL package by
`make test-regs`.

## Measured results

The results below were measured on the default build unless stated, with the
make target named beside each.

| Result | Target | Value |
|---|---|---|
| Lint, default build and build with all five features left out | `make lint` | clean (Verilator `-Wall`, slang `-Wextra -Werror`) |
| Elaboration | `make elab` | no latch, combinational loop, undriven or multiply driven net, both builds |
| Unit and top-level tests | `make test` | 24 of 24 targets pass |
| Full load: every port offered line rate, 64 to 9,216-byte frames, unicast, multicast and flooded BE and RC | `make test-top-full_load` | every frame matches the model, no loss, no egress stall; each 10G port sends at 10.00 Gb/s and each 1G port at 1.00 Gb/s while it has frames waiting |
| BE loss when not oversubscribed (target 0) | `make test-top-full_load` | 0 |
| Buffer unit test, 256 and 16,384 cells | `make test-nk_buffer` | 7,461,587 checks, 0 failed |
| Queue and egress unit test | `make test-nk_queue` | 3,285,832 checks, 0 failed |
| Lookup unit test | `make test-nk_lookup` | 32,628 checks, 0 failed |
| Mutants of the units with their own testbench | `make mutants` | 7 of 7 killed (23 rows not run, see the known issues) |
| Sync startup model | `make model` | no error in 264 states; the three variants that break a limit fail as expected |
| Synthesis, slow corner, each unit alone at full size | the ORFS synthesis step run on each unit (no make target yet) | see known issues 7 to 9 |
| Dispatch target (within 6.4 ns XGMII, 8 ns GMII) | `make test-dispatch` | not measured, see the known issues |
| Precision target (100 ns) | `make test-precision` | not measured, see the known issues |
| Full CI run (`.ci/run`) on 8 cores | `make ci` | 27 of 27 targets pass in 16.6 minutes, 49 CPU-minutes |

## Building and testing

The test command is `make ci`. It runs lint, every unit and top-level test on
both builds, elaboration and the mutants of the units that have their own
testbench, and ends with one `N passed, M failed` line. CI calls it through
`.ci/run`, which installs tshark and scapy first.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both builds; waivers with reasons in `lint/` |
| `make test` | unit tests (`test-common*`, `test-nk_buffer`, `test-nk_queue`, `test-nk_lookup`, `test-regs`) and top-level tests (`test-top-*`, each but the loopback check also as `-min` on the build with all five features left out) |
| `make elab` | Yosys with read_slang on both builds; fails on a latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make model` | rumur check of the sync startup protocol (outside CI) |
| `make synth`, `make pnr` | ASAP7 synthesis and layout through the OpenROAD flow (outside CI) |

The tools are Verilator 5.052, Icarus Verilog 13, slang, Yosys with
read_slang, Verible, rumur, scapy and tshark, and the OpenROAD flow with ASAP7.
Test frames are built by `scripts/gen_frames.py` (scapy) into
`dv/tests/cases`, and `scripts/pcap_check.py` decodes the captures that the
testbench writes with tshark.

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `rtl/nk_rtl.f` lists it in compile order; `rtl/common/` holds the RAM, FIFO and synchronizer wrappers |
| `dv/` | top-level testbench (`tb/`), reference model (`model/`), tests and frame files (`tests/`), unit testbenches (`unit/`), mutant table (`mutants/`) |
| `doc/` | specification, architecture, plan review |
| `model/` | Murphi model of the sync startup protocol |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | C register header |

## Known issues

Each line below is a feature not yet built, a target not met or a weakness
found, with its reason.

| # | Issue | Reason or figure |
|---|---|---|
| 1 | nk_sched is not built: no schedules, TT dispatch, sync windows, guard band or acceptance-window arithmetic | TT frames to ports 0 to 7 are pruned at commit (CNT_DROP_TT_STOP); a TT frame whose VL enables a window is dropped as outside it, because no schedule runs |
| 2 | The dispatch target (first word within one port clock of its scheduled time, 10,000 TT frames under full load) is not measured | needs nk_sched; `make test-dispatch` does not exist yet |
| 3 | nk_sync is not built: a node never reports synchronized, sync frames are forwarded untimed ahead of RC and BE, residence time is not added | only the protocol is model-checked (`make model`) |
| 4 | The precision target (100 ns over 200 rounds in the three-switch network) is not measured | needs nk_sync; `make test-precision` does not exist yet |
| 5 | nk_hostport is not built: the AXI4 master is held idle and port 8 is link down, so frames to it are pruned | |
| 6 | BLK_SYNC, BLK_SCHED and BLK_HOST answer SLVERR | their units are not built |
| 7 | Full-size `make synth` did not finish | Yosys ran over 90 minutes on a loaded 8-core machine and was stopped; paths between units are not timed |
| 8 | Unit synthesis at full size, slow corner, before buffering: nk_buffer -23.0 ns, nk_queue -2.3 ns, nk_lookup -1.6 ns, nk_ingress -0.32 ns, nk_egress -0.001 ns; nk_time, nk_mac and nk_csr meet 600 MHz | the misses are RAM-tile address, enable and forwarding-compare nets with fan-outs of 35 to 578; after pre-placement buffering every unit passes except nk_egress at -93 ps (deficit round robin pick, unit alone with 40 % input delay); the fix is macro addresses and enables from replicated flops |
| 9 | Time base adder slack | +900 ps for the low 48-bit accumulation (nk_time alone, slow corner); not yet confirmed in the full design |
| 10 | `make pnr` and the gate-level test from unknown state have not been run | |
| 11 | `make coverage` and `make formal` do not exist yet | the buffer and queue invariants are written as one-expression assertions for SymbiYosys but not yet proved |
| 12 | 23 of the 30 mutants (nk_mac, nk_ingress, nk_egress, nk_csr) are not run | those units are tested only at the top level, and each mutant needs its own top-level build |
| 13 | CI time is above the ten-minute aim | 16.6 minutes on 8 cores and 49 CPU-minutes in all, so about half an hour on 2 cores; most of it is the two top-level builds and the buffer and queue unit tests |
| 14 | Receive timestamp error bound is +/-0.843 ns at the +/-500 ppm rate limit, over the +/-0.84 ns the plan review asks for | +/-0.834 ns at the nominal rate; measured -0.79 to +0.83 ns |
| 15 | A frame whose SFD arrives while the receive crossing holds more than half its words is dropped without a counter | the ingress never holds its ready low on a network port (asserted), so this is not reached |
| 16 | A learn request that finds the 8-entry learn queue of nk_lookup full is lost without a count, and a learn can take effect after the port's next lookup | the specification asks for it before the next lookup |
| 17 | Frames from the host port would be policed with local time, not the monotonic count | nk_ingress has no monotonic time input for port 8 |
| 18 | The egress wire time uses a 12-byte gap on XGMII ports; the guard band will need the largest gap (15 bytes) | the wire-free instant has no reader yet |
| 19 | Received remote-fault sequences are ignored | |
| 20 | nk_csr has no time-out for a unit that never answers a register access | every built unit answers |
| 21 | Top-level tests check RC-before-BE and strict BE order only against loose time bounds; deficit round robin weights and learning are checked only in the unit testbenches; two seeds were run | |
| 22 | Two faults placed by hand in nk_buffer survive its testbench: the pointer write on an append to an empty free list, and the prefetch room margin | the design keeps the safe form of both |
| 23 | nk_reset_sync and the asynchronous FIFO pointers use asynchronous reset assertion | either side's reset must clear both sides even when the other clock is slow or stopped |
