# Nickeline-TTE

Nickeline-TTE is a time-triggered Ethernet switch and end-system chip in
SystemVerilog, for ASAP7 with the core at 600 MHz, XGMII at 156.25 MHz
and GMII at 125 MHz. It has eight network ports at 10 Gb/s (64-bit SDR XGMII)
or 1 Gb/s (GMII), a host port, a 1 MiB shared cell buffer with SECDED and 4,096
virtual links carrying time-triggered (TT), rate-constrained (RC) and 802.1Q
best-effort (BE) traffic. The core moves frames as 256-bit words into 64-byte
cells, which gives the buffer 153.6 Gb/s each way. Local time is agreed across
the network by the project's own synchronization protocol on the IEEE local
experimental EtherType (0x88B5), and no compliance with a time-triggered
Ethernet standard is claimed.

Every unit is built: MACs, classification, learning, buffer, queues, the
egress with TT dispatch and guard band, the schedules, the time base, the
synchronization unit, the host DMA port and the registers. The dispatch target
is met over 10,184 TT frames in `make test-dispatch`, with RC and BE offered
over every port's line rate, and again with BE at over twice the line rate.
The precision target was met with a worst difference of 7.66 ns over 200
rounds, with the network's mean rate held within the oscillators' range, on
the RTL before the fixes of section 2. Clock
steps at random instants under full load leave no frame in another class's TT
window, and a step applied after an SFD is left out of its receive stamp. On that
RTL, the full-size synthesis met the core clock at 600 MHz before placement,
and the netlist of the top at the test network's sizes passed the gate-level
test in Icarus from unknown state, with traffic of every class. Four of the
twelve layout units met every target, six are over the layout size, and
`make pnr` has not passed. The known issues list the checks not yet met or
run and the weaknesses found. The documents in `doc/` are the
Interface Specification, which specifies the behaviour at the pins and
registers, the Architecture description of the units, the Plan Review with the
test that covers each finding, and the Verification Plan.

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

## 2 Status

This block is not yet release 1.0. It has every unit and build option of
section 2.1, and every test of `make test` passes. The top-level tests run on
further seeds found three faults of the design, which are fixed in the RTL: a
clock step whose low 16 ns bits are all ones was applied 65,536 ns short, a
frame that arrived in an empty queue in the cell of the queue's stale head
could be chosen on the guard band margin of the stale length and sent across
a TT window, and the host port queue read its table RAM out of range in
reset. They also found two faults of the reference model, one of which is
fixed. The layouts not yet made and the runs not yet repeated on this RTL are
the known issues of section 4 that keep the block from release.

This release's RTL is the RTL with those fixes, and every figure of the CI run
was measured on it. The fixes changed nk_time, nk_egress (its guard band),
nk_queue and the RAM wrappers after the full-size synthesis, the precision and
network runs, the gate-level test and the layouts of nk_mac, nk_queue and
nk_sync were made, so these figures are on the RTL before the fixes, and
they say so. The previous release's RTL differs from the RTL before the fixes
in nk_mac, nk_time, nk_sync, nk_egress and nk_hostport, and in the two port
connections of nk_top that carry clock steps to the MACs.

### 2.1 Features

The table below gives what each unit does in this release.

| Unit | What works |
|---|---|
| nk_mac (8) | XGMII or GMII per port by `PORT_GMII`; lane-0 and lane-4 starts; preamble, SFD and FCS check and generation; 64 to 9,216-byte frames; /E/ and RX_ER; received local and remote fault handled as a 10G reconciliation sublayer does (link down, a frame on the wire cut with a column of /E/, remote fault or idle sent back, both counted); SFD timestamps (local and monotonic) centred on local time with the crossing compensated and scaled by the rate of local time, and a step applied after the SFD taken off the local stamp; untimed and timed transmit crossings; timed frames started in lane 0 on each launch, a launch held until its frame has crossed; deficit idle count for full line rate; frames counted as sent when they leave the pins; link-down flush with every held frame counted as drained |
| nk_ingress | nine port parsers (DA, SA, 802.1Q, EtherType), CT marker and VL classification, PCP-to-queue map, cell FIFOs, shared request pipeline (one request every two cycles, round robin), TT acceptance windows in the current or previous cycle of the ingress port at whole-ns edges, sync payload checks against the VL and one record per good sync frame to nk_sync, RC gap and jitter policing on the monotonic count (port 8 included), updates held until the frame ends good, per-VL statistics |
| nk_sched (8) | two banks of up to 4,096 entries (`SCHED_DEPTH`) per port in a 1R1W RAM with staged entry writes, cycle lengths from 10 us to 1 s, start, stop, swap at the first boundary the swap rule allows (at once while stopped), window stream in start order with look-ahead across the boundary and into the next bank, entries walked one per cycle, out-of-order entries skipped and logged once per swap or start, catch-up of one cycle per core cycle after a step or a past START (forward and backward), the current cycle kept across a backward step, no window offered at or before the latest local time reached before a step, nor one taken by the egress before a backward step, so that no window fires twice, longest gap of each bank found by a scan after every write so that it is known before the bank runs, current and previous cycle for the ingress, SLVERR for refused writes |
| nk_lookup | VL table with atomic 8-word writes, so that a lookup sees the whole old or the whole new entry, VLAN membership, 2,048-set 4-way BE table with hash, flooding, host insert and delete, learning and aging, all through one serialized read-modify-write pipeline with forwarding; table addresses taken from registered request fields and host addresses decoded a cycle ahead; a learn takes effect before the same port's next lookup, and a request that waits for its own port's learn is held aside while other ports' requests pass it; a learn lost to a full 16-deep queue is counted in LEARN_LOST |
| nk_buffer | 16,384 cells in two single-port banks driven from register copies at the RAM tiles, (72,64) SECDED, linked free list with prefetch, multicast reference counts with forwarding, class quotas, per-port backlog limits, round-robin write and read arbiters |
| nk_queue (9) | one TT queue per VL, 8 RC, 8 BE and a sync queue per port, exact results when enqueue and dequeue meet, per-VL TT queue limit |
| nk_egress (9) | windows taken L_TT ahead; TT heads staged with stale and length drops and launched at the window start (T_FIX 36.4 ns on XGMII, 43.5 ns on GMII); guard band with each head's wire time and rate margin (a head is judged only once its own margin has settled, counted from the first cycle of a frame in an empty queue, so that the length left in the head register of an empty queue is never used), window reservation to the window end plus T_FIX, taken windows that have not opened dropped at a forward step and offered again, and kept reserved across a backward step, the wire-free instant moved at each timed launch and by each step, untimed choices held after a step until the schedule shows its next window, a forward step held until every port's wire is clear of its next window (heads chosen while it waits are checked with the step added), every held instant moved with a step, the next untimed frame chosen only once the frame ahead has been passed to the MAC, a drop of heads longer than the usable part of the longest gap, and RC heads skipped for a cycle served first; sync frames as timed frames with the residence patch; generated sync frames launched T_FIX and 7 byte times ahead so that their SFD leaves at the protocol's instant; port 8 frame details and ring drops; RC round robin, BE strict priority and deficit round robin (several frames a visit, held while the round waits for a head's guard-band margin), cell fetch, release, double-error abort, link-down drain; TT queues drained one read a cycle after a TT stop, within 7 us on an idle port |
| nk_hostport | three transmit and three receive descriptor rings (TT, RC, BE) in host memory, descriptor prefetch per ring, 128-bit AXI4 master with up to eight frame reads outstanding under their own IDs and an eight-slot reorder buffer, frames at any byte alignment with byte strobes, bursts of up to 32 beats that never cross 4 KiB, TT frames of the TT transmit ring launched in their VL's windows at the window start plus T_FIX, write-back after the write responses, AXI error stop and restart, length check of transmit descriptors, entry timestamps in local time and the monotonic count |
| nk_time | 64-bit ns with 32-bit fraction, two-stage adder, rate correction (+/-500 ppm), bounded slew, step held while a timed frame is staged or a port's wire is not clear of a forward step, steps applied at least 16 core cycles apart, a request that arrives in the cycle the waiting one would be applied replacing it, atomic read, monotonic count; rate, slew and step commands from nk_sync |
| nk_sync | compression master and client roles; integration cycles derived from local time; permanence points with cable delay; collection of the first frame of up to 8 masters per cycle into a sorted register array; fault-tolerant midpoint with k from 0 to 2; largest agreeing group for integration and clique joining; INTEGRATE, COLDSTART, TENTATIVE and SYNC with the model's timers; a collection counts toward SYNCED and the clique rules only when it can form a fault-tolerant midpoint, and SYNC_THRESH is kept at least 2 x SYNC_K + 1; the compression master makes no correction at all in SYNC, so its oscillator sets the network's time and rate, sends its CP at E + COMP_DELAY and keeps SYNC_BIAS as a running mean of its midpoint; slewed offset and shift-gain rate correction on clients, at a quarter of the previous release's gain; CA and CP offered to the egress with their launch instants; SYNC_* registers with the setting rules |
| common wrappers | single-port, 1R1W and two-clock RAM wrappers over the ASAP7 macros, every table of nk_lookup, nk_queue, nk_sched, the per-VL statistics, the policing state and the host transmit reorder buffer read through the early-read form (read address, enable and forwarding compare from flops a cycle ahead); FIFOs of 1,024 bits or more keep their words in register-file macros with the same port behaviour as flop storage; pulse and level synchronizers |
| nk_csr | AXI4-Lite slave, register map, 24 counters per port and byte counters (two events of one counter in one cycle both count), 16-entry fault log, interrupt cause and mask, SLVERR and a fault record for a unit access not answered in 65,536 cycles; its own registers and the host port's answered within 8 core cycles under any traffic |
| sync protocol | startup, integration and clique resolution, with one faulty master, model-checked with rumur (`make model`) |

The build options `EN_LEARNING`, `EN_HOSTPORT`, `EN_RC_POLICING`,
`EN_RESIDENCE` and `EN_STATISTICS` leave those features out. Lint, tests and
elaboration run on the default build and on the build with all five left out.
`sw/nk_regs.h` is the register header, checked against the RTL package by
`make test-regs`.

### 2.2 Measured results

The results below were measured on the default build unless stated, with the
make target named beside each. "The CI run" is one `.ci/run` on a fresh clone
of this release's RTL, started on 2026-12-22 on all 8 cores of the machine,
while a layout ran on three threads for its first 11 minutes and other builds
ran beside it. It took 36 minutes of wall time and 170 CPU-minutes, and it
counted 112 passed and 1 failed, with `test-top-step_load-s17` failing as a
listed known issue. The failed target, `test-common-ram-s11`, did not build:
it and `test-common-ram` built the same binary at the same time, and
`make prebuild` now builds it first. The clone was taken before that change,
before the fix of the reference model that `test-top-step_load-s17` found,
and before the last changes of the documents. Every test of `make test` was
run again on the final tree after them (`make test`, below), and none failed. On the previous
release's RTL, a run held to two cores (`taskset -c 0,1`) while other work ran
on the other six took 113 minutes and 207 CPU-minutes, and a run on all 8
cores with nothing else running took 21 minutes and 140 CPU-minutes.

| Result | Target | Value |
|---|---|---|
| Lint, default build and build with all five features left out | `make lint` | clean in the CI run (Verilator `-Wall`, slang `-Wextra -Werror`) |
| Elaboration | `make elab` | no latch, combinational loop, undriven or multiply driven net, both builds, in the CI run |
| Unit and top-level tests | `make test` | 109 passed, 0 failed, on a fresh clone of the final tree (after the reference model and prebuild fixes), in 20 minutes and 133 CPU-minutes on 8 cores. In the CI run every unit and top-level target passed except the two named above. `test-nk_sched` passes its nine runs |
| Dispatch target: first word within one port clock of window start plus T_FIX (36.4 ns XGMII, 43.5 ns GMII), every port under RC and BE load over its line rate | `make test-dispatch` | met in the CI run: 10,184 TT frames (9,648 XGMII, 536 GMII); worst error 4.130 ns on XGMII (limit 6.4 ns) and 4.384 ns on GMII (limit 8.0 ns); no frame on the wire in another class's TT window; no TT or RC loss; 75,030 checks, 0 failed. RC and BE were offered at 103.6 to 107.9% of line rate on every XGMII port (RC 2.0 to 2.3 Gb/s, BE 8.3 to 8.5 Gb/s) and 304.6 and 306.9% on the GMII ports, from two or more network ports and the host port each |
| Dispatch with BE offered at 150% or more of every egress port's line rate | `make test-dispatch-overload` | met in the CI run: the same 10,184 TT frames and worst errors (4.130 ns XGMII, 4.384 ns GMII), no window violation, no TT or RC loss, 89,922 checks, 0 failed. BE was offered at 216.8 to 221.3% of line rate on the XGMII ports and 442.5 and 444.7% on the GMII ports |
| Precision target: worst pairwise difference of local time over 200 rounds after integration, three chips in a line and five end-system masters, cables of 5 to 500 ns, oscillators from -97 to +99 ppm drifting by 2 to 3 ppm, 20 us integration cycle (limit 100 ns) | `make test-precision` | met on the RTL before the fixes, 7.66 ns worst (round 66 of 200), synchronized after 7 integration cycles (149.4 us), mean rate of the nodes against true time +14.1 to +77.0 ppm (limit +/-100 ppm), drift of the mean local time +28.0 to +49.0 ppm, no rate value at its limit, 1,615 forwarded sync frames with a worst residence error of 4.58 ns, 7,639 checks, 0 failed, in 3,130 s on the shared machine after a network build of 18 minutes. Every figure equals that of the run on the previous release's RTL |
| Precision with every CABLE_DELAY register 20 ns short | `make test-precision-short_cable` | passes on the RTL before the fixes, 24.13 ns worst over 200 rounds, mean rate of the nodes +14.1 to +77.2 ppm (limit +/-100 ppm), SYNC_BIAS of the CM up to 51.2 ns, 7,639 checks, 0 failed (3,115 s) |
| Synchronization tests of the test network | `make test-net-<name>` | all nine pass on the RTL before the fixes: `k_short` (1,154 checks, 1,325 s, the CM with two masters and k = 1 stays out of SYNCED), `faulty_alone` (708, 1,120 s), `cliques` (1,284, 552 s), `master_loss` (698, 422 s), `sync_frames` (682, 200 s), `residence_step` (394, 174 s), `ca_instant` (555, 161 s), `listen_phase` (421, 121 s) and `sync_regs` (203, 7 s), none failed |
| Gate-level netlist of the top at the test network's sizes (flat, ASAP7 slow-corner cells, macros as black boxes, FIFOs from 64 bits in register-file macros) | `make gate-synth` | on the RTL before the fixes: 1,529,407 cells (225,107 flops, 205,895 um2 without macros) and 818 macros, in 22 minutes (1,543 CPU-s), at most 6.3 GB for Yosys and 6.2 GB for ABC |
| Netlist from unknown state in Icarus: out of reset with every control output known for 1,000 core cycles | `make gate-x` | PASS on the RTL before the fixes, 2 min 32 s (150 CPU-s) and 3.3 GB, after a compile of 7 min 23 s (436 CPU-s) and 9.2 GB. On the previous release's netlist, a copy whose o_axil_bvalid flop is never reset failed with 999 errors |
| Netlist from unknown state in Icarus: traffic of every class, the host port included, with the control outputs checked throughout | `make gate-traffic` | PASS on the RTL before the fixes, 9,846 core cycles (16.4 us), TT first word 5.1 ns after the earliest allowed instant, 16 min 33 s (980 CPU-s) and 3.3 GB |
| Combinational cells of a mapped FIFO netlist inlined as for the Icarus runs, against the netlist | `make gate-sim-check` | equivalence proven (2,297 points) |
| The same test on the RTL at the same sizes | `make gate-rtl` | PASS on the RTL before the fixes, 9,846 core cycles (16.4 us), 1.1 CPU-s of simulation |
| The same test on the RTL with the RAM wrappers tiled and the FIFOs of the netlist in macros | `make gate-rtl-macros` | PASS on the RTL before the fixes, 9,846 core cycles, 1.5 CPU-s of simulation |
| The traffic test of the netlist in Verilator | `make gate-vl` | not built: Verilator failed at its 9 GB address-space cap after 78 s (known issue 2) |
| Host port, 1,518-byte frames both ways with 500 ns memory reads (target 10 Gb/s each way), and the register answer time under that load (bound 8 core cycles, section 3.3 of the Interface Specification) | `make test-top-host_throughput` | passes in the CI run: 19.9 Gb/s host to network and 20.4 Gb/s network to host, the whole load offered; worst register answer 7 core cycles over 3,420 timed accesses, 3,095 of them with DMA reads open. The same monitor runs in every test that starts the host port |
| Critical traffic under BE overload (no TT or RC loss, no window violation) | `make test-top-be_overload` | passes in the CI run, 4,113 checks, 0 failed |
| Full load: every port offered line rate, 64 to 9,216-byte frames, unicast, multicast and flooded BE and RC, no schedule | `make test-top-full_load` | passes in the CI run (also seed 2), every frame matches the model, no loss |
| Sustained load: every port and the host port offering 65 and 69-byte frames back to back, BE with every fourth frame of most ports RC, no egress port oversubscribed | `make test-top-sustained` | passes in the CI run, also on the build with the five features left out: no loss, and every port fed by a network port sent at over 99% of its line rate |
| Random mix, 2,000 frames per 10G port | `make test-top-random_mix`, `-s2` | both pass in the CI run |
| Look-ahead: RC behind 9,216-byte BE on XGMII port 1 and GMII port 7 | `make test-top-lookahead` | passes in the CI run, 1,635 checks, 0 failed |
| Clock steps at random instants under full load, wire monitor on | `make test-top-step_load` | passes in the CI run, 96,457 checks, 0 failed, including the TT frames whose SFD came 6 ns before the step of -33,149 ns, which the previous release stamped with the step |
| Host steps of 16 sizes on an idle chip, among them every size whose low 16 ns bits are all ones, against the monotonic count | `make test-top-step_sizes` | passes on this release's RTL, 847 checks, 0 failed |
| Receive stamps with a step applied from 40 ns before to 40 ns after the SFD, in every 2 ns bin, on XGMII port 0 and GMII port 6, for steps of +/-24 ns and +/-20 us (stamp seen by the host within 0.84 ns of local time at the SFD, either reading allowed for a step within 0.84 ns of the SFD), and across steps of +/-20 us the egress sending or dropping each frame as its stamp decides | `make test-top-step_stamp` | passes in the CI run, 9,085 checks, 0 failed, 177 CPU-s: of 692 stamps none is outside 0.84 ns of the rule, and 17 had the step within 0.84 ns of the SFD. On the previous release's RTL it failed with 141 stamps carrying a step applied 2.0 to 19.0 ns after the SFD |
| Formal proofs | `make formal` | 13 of 13 pass in the CI run: FIFO and pulse synchronizer unbounded, nk_queue, nk_buffer (8 cells, and 4 cells for the empty free list) and the midpoint bounded at 13 to 24 cycles, and unbounded proofs that mutant rows M25 and M29 change nothing at their units' outputs |
| Coverage of the RTL from every test run | `make coverage` | passes in the CI run: 97.6% of lines (6,177 of 6,327) and 96.1% of branches (2,563 of 2,668) from 144 runs, with every cover point hit and no exclusion; the lowest unit is nk_time's branches at 89.0% |
| Mutants (deliberate test bugs), each on its own copy and build | `make mutants` | 30 live rows, all judged in the CI run: 28 killed, and M09 and M21 survived as waived, so the target passed. The rows took 34.0 CPU-minutes and 6.0 minutes of wall time, and no row compiled the whole chip model |
| Sync startup model with one faulty master | `make model` | passes with rumur 2025.02.02, run on the model of this release: no error in 264 states (1,098 rules fired), and the three variants that break a limit (cold-start threshold 1, integration threshold 1, short cold-start window) fail as expected, 4 passed, 0 failed, 9 s (8.7 CPU-s) |
| Synthesis of each unit alone, slow corner, before placement, at the layout sizes of `syn/units.mk` (full size where it gives none) | `make synth-unit UNIT=<module>` | every unit meets every clock: nk_csr +474.70 ps, nk_lookup +451.48 ps, nk_hostport +295.30 ps (with +650.10 ps from the descriptor ring FIFO read pointers and +499.66 ps into the ring and in-flight counts, after its receive pop was registered), nk_sync +272.58 ps, nk_ingress +265.27 ps, nk_buffer +205.27 ps, nk_queue +199.51 ps, nk_egress +138.50 ps (71,027 cells, worst path from the queue state input through the class order to the picked head register), nk_mac +140.18 ps with its port clocks at +3,742 ps or more, nk_time +121.16 ps with the time base adder at +671.38 ps, and nk_sched +71.67 ps. Worst hold before placement -2.28 ps. nk_mac, nk_time, nk_egress, nk_sync and nk_hostport were run on this release's RTL, the others on the previous release's RTL |
| Full-size synthesis, slow corner, before placement | `make synth` | met on the RTL before the fixes: the core clock with +209.90 ps (worst path from a schedule register request to the gap scan index of port 7), no failing endpoint, the time base adder +539.7 ps, the host descriptor ring paths +674.04 ps from the FIFO read pointers and +455.89 ps into the counts, every port clock +3,742 ps or more. 1,494,218 cells, 246,948 flops and 5,184 macros. The worst core hold slack is -2.28 ps, left to the hold repair after clock tree synthesis. The run took 62 minutes and 7.4 GB. nk_time, nk_egress and nk_queue have changed since this run, and only nk_time and nk_egress were synthesized again, alone. The previous release's RTL missed by 87.60 ps in the host port's descriptor ring FIFO counts |
| Layout at reduced sizes, unit by unit | `make pnr` | nk_mac (XGMII and GMII), nk_queue and nk_time met every target; nk_sync left 2 DRC violations on the pin spacing before this release's, nk_lookup was stopped in detailed routing, and six units are over the layout size (section 2.3, known issue 1) |

### 2.3 Layout

`make pnr` lays out each unit of `syn/units.mk` alone, at the reduced sizes
given there, from one configuration (`syn/config.mk`) and one constraint file
(`syn/constraint.sdc`), because the full-size chip is far over the
40,000-cell layout size. A unit meets its targets when every net is routed,
the router leaves no DRC violation, and the worst setup and hold slack are not
negative at the slow and fast corners. `make pnr-<unit>` lays out one unit,
and `make pnr-report` prints one row per unit from the flow's reports. The
latest layout of each unit is listed in the table below.

| Unit | RTL and constraints | Cells | Setup slow/fast (ps) | Hold slow/fast (ps) | DRC | Run | Result |
|---|---|---|---|---|---|---|---|
| nk_mac_xgmii | RTL before the fixes | 25,191 and 24 macros | +56.4/+275.9 | +53.2/+21.2 | 0 | 57 min, 9.7 GB | met |
| nk_mac_gmii | RTL before the fixes | 22,129 and 24 macros | +10.6/+217.9 | +47.4/+16.3 | 0 | 89 min, of which 30 held after global routing for memory, 8.9 GB | met |
| nk_ingress | RTL before the fixes, `NUM_VLS` 64 | 138,929 after synthesis | | | | not started | over the layout size |
| nk_lookup | RTL before the fixes, `NUM_VLS` 64, `BE_TABLE_SETS` 16 | 28,236 after synthesis | | | 7,084 halfway through the first repair pass | stopped by hand in detailed routing after 83 min, 16.0 GB | not finished |
| nk_buffer | RTL before the fixes, `NUM_CELLS` 256 | 55,271 after synthesis | | | | not started | over the layout size |
| nk_queue | this release | 20,522 and 2 macros | +126.9/+248.3 | +53.6/+1.7 | 0 | 34 min, 7.5 GB | met |
| nk_egress | RTL before the fixes, `NUM_VLS` 64 | 70,593 after synthesis (71,027 on this release's RTL) | | | | stopped in the floorplan (PDN-0179) | over the layout size |
| nk_sched | RTL before the fixes, `SCHED_DEPTH` 16 | 254,557 after synthesis | | | | stopped by hand at clock tree synthesis | over the layout size |
| nk_time | this release | 6,678 | +54.5/+570.6 | +39.2/+41.8 | 0 | 16 min, 4.5 GB | met |
| nk_sync | RTL before the fixes, pins one track apart | 41,067 | +77.6/+351.0 | +51.8/+9.6 | 2 | 108 min, 13.4 GB | missed |
| nk_hostport | RTL before the fixes | 63,040 after synthesis | | | | not started on the current constraints | over the layout size |
| nk_csr | RTL before the fixes | 81,376 after synthesis | | | | stopped by hand at global routing | over the layout size |

Both DRC violations of nk_sync are metal spacing on M5 at the die edge,
between the `i_clk` pin and the pins `i_cfg[924]` and `i_cfg[925]`, which the
one-track pin spacing of the pin-heavy units placed next to it. The
configuration now keeps the pins of those units two tracks apart on M4 to M7.
nk_sync was started again with that spacing and stopped by hand in global
routing, to leave memory to the fixes and the CI run, so it has not been laid
out with it. nk_lookup was stopped in the same way, in the first repair pass
of detailed routing. The nk_mac_gmii run includes 30 minutes for which its flow
was held after global routing, to leave memory to the gate-level compile.

Six units are over the 40,000-cell layout size at the sizes of
`syn/units.mk`, by their cell counts after synthesis (`make synth-unit
UNIT=<unit>`). They have not been laid out. They need smaller layout sizes
than their parameters give, or a layout of their sub-units, which the
configuration does not set up, and detailed routing of nk_lookup already
needed 16 GB at 28,236 cells. The floorplan of nk_egress also stopped in the
power grid step, which could not connect a 1.1 um channel between a macro and
the top edge of the core (PDN-0179).

The pins of a unit alone that meet a neighbour's core logic are timed from the
clock pin of one flop of the unit's own clock tree, because the neighbour
hangs on the same tree. Pins that are pins of the chip keep the ideal edge of
the whole-chip constraints. Hold is repaired to a 20 ps margin
(`HOLD_SLACK_MARGIN`).

## 3 Building and testing

The test command is `make -j$(nproc) ci`, which `.ci/run` calls after it
installs tshark, make, g++, ccache and scapy and checks that every tool and
the ASAP7 platform under `FLOW_HOME` are present. A missing one ends the run
with `0 passed, 1 failed`. `make ci` runs lint, every unit and top-level test
on both builds, elaboration, the formal proofs, coverage and every mutant row,
in parallel once the shared simulation binaries are built, and ends with one
`N passed, M failed` line. A target listed in `dv/known_issues.tsv` still
runs, and its failure is reported on a line of its own and left out of that
count.

The make targets are listed in the table below.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both builds (`make lint-verilator-<build>` and `make lint-slang-<build>` with `default` or `min` run one); waivers with reasons in `lint/` |
| `make test` | unit tests (`test-common*`, `test-nk_buffer`, `test-nk_queue`, `test-nk_lookup`, `test-nk_sync`, `test-nk_sched`, `test-nk_csr`, `test-nk_time`, `test-regs`), the dispatch targets (`test-dispatch`, `test-dispatch-overload`) and top-level tests (`test-top-*`, most also as `-min` on a build with all five features left out, and three also as `-s2` on seed 2); each runs alone as `make <target>`, `make test-top` runs the top-level tests and `make test-top-host` the host tests |
| `make elab` | Yosys with read_slang on both builds (`make elab-<build>` runs one); fails on a latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the FIFO and synchronizer wrappers, nk_queue, nk_buffer and the sync midpoint at small sizes, and the proofs that mutant rows M25 and M29 change nothing at their units' outputs (`formal/`; `make formal-equiv` runs the latter alone, `make formal-buffer-tail` the two proofs of the empty free list, and `make formal-mutants` writes the mutated copies that the equivalence proofs read) |
| `make coverage` | line and branch coverage of the RTL and the cover points, merged from the test runs, which the shared top-level binaries record; fails below 90% |
| `make mutants` | the deliberate one-line faults (test bugs planted on purpose) of `dv/mutants/mutants.tsv`, each on its own copy of the tree, built on the objects of the build that its test uses (`TOP_CONFIG_<target>` for a top-level test), each against its named test; a row is killed only by its test's own failure, and a build error, a crash or the wall-clock limit of 3,600 s is no verdict and fails the target; waived survivors and their reasons in `dv/mutants/waivers.tsv`; `make mutants-draw` draws rows until 30 are live, and `make mutant-builds` lists the build of each top-level target |
| `make model` | rumur check of the sync startup protocol (outside CI) |
| `make test-net` | the three-switch test network at reduced sizes (`NUM_CELLS` 256, `NUM_VLS` 64, `BE_TABLE_SETS` 16, `SCHED_DEPTH` 16, learning, host port and RC policing left out): `test-precision` (200 rounds after integration, figures in `build/net/precision/results.txt`), `test-precision-short_cable` and the `test-net-*` synchronization tests, one at a time (outside CI); `make test-net-ci` runs three short ones (`test-net-sync_regs`, `test-net-listen_phase`, `test-net-residence_step`) |
| `make synth`, `make synth-unit UNIT=<module>` | ASAP7 synthesis of the full-size design, or of one unit alone with its own clocks, through the OpenROAD flow, with a report of the worst slack per clock and the worst failing endpoints (outside CI) |
| `make pnr`, `make pnr UNIT=<unit>`, `make pnr-<unit>`, `make pnr-report` | layout of every unit in turn, or of one, at the reduced sizes of `syn/units.mk`, from one configuration (`syn/config.mk`) and one constraint file (`syn/constraint.sdc`), then `scripts/pnr_report.py` (`make pnr-report`) prints one row per unit and fails on a missing report or an unmet target (outside CI) |
| `make gate-synth`, `make gate-sim`, `make gate`, `make gate-x`, `make gate-traffic`, `make gate-sim-check`, `make gate-rtl`, `make gate-rtl-macros`, `make gate-vl` | flat ASAP7 netlist of the top at the test network's sizes, made from the flow's own front end (`syn/gate_synth.tcl`, `syn/gate_map.tcl`), then two Icarus runs from unknown state of the netlist with its combinational cells inlined from their liberty functions (`scripts/gate_sim_netlist.py`) and the project's flop and macro models (`dv/gate/`): `gate-x` checks every control output for 1,000 core cycles after reset, and `gate-traffic` runs traffic of every class with the same check throughout. `make gate` runs both, and `make gate-sim` only compiles the netlist with the testbench. `gate-sim-check` proves the inlining on a small netlist, `gate-rtl` and `gate-rtl-macros` run the test on the RTL, and `gate-vl` builds the netlist in Verilator. Outside CI. The Icarus compile needs about 9 GB |
| `make test-precision-short_cable` | the precision run with every CABLE_DELAY register 20 ns below the real cable (outside CI) |
| `make prebuild`, `make clean` | build the shared simulation binaries that `make ci` starts from, or remove `build/` |
| `make top-frames` | rewrite the committed frame files of `dv/tests/cases` with `scripts/gen_frames.py` |

The top-level tests run on the builds of the chip testbench below, which
`mk/top.mk` defines. Each top-level target's build is given by the make
variable `TOP_CONFIG_<target>`, and `TOP_FULL_BUILD`, `TOP_MIN_BUILD`,
`TOP_REDUCED_BUILD` and `TOP_REDUCED_MIN_BUILD` on the command line move a
fragment's list to another build (for example `make test-top-smoke-min
TOP_MIN_BUILD=reduced-min`). A run costs about the same at any table size,
because every clock edge evaluates the whole chip, and only its start (the
free list is linked one cell per core cycle) is shorter on a reduced build.
A reduced build would therefore pay only in place of a full-size one, so CI
runs every test at shipped sizes. The reduced builds keep every VL that the
tests send frames on (all below 0x800), and the BE and schedule tables keep
their shipped sizes.

| Build | Parameters | Tests |
|---|---|---|
| default | shipped sizes | `test-dispatch`, `test-dispatch-overload` and every `test-top-*` target without `-min`, seed 2 runs included |
| min | shipped sizes, the five features left out | every `test-top-*-min` target |
| reduced | `NUM_CELLS` 4,096, `NUM_VLS` 2,048 | none: `test-top-smoke` took 19 CPU-s there against 27 on the default build and `test-top-lookahead` 568 against 597, while a build takes about 700 CPU-s (known issue 3) |
| reduced-min | `NUM_CELLS` 4,096, `NUM_VLS` 2,048, the five features left out | none: it could take the place of the min build, but CI keeps the `-min` tests at shipped sizes |

The tools are Verilator 5.052, Icarus Verilog 13, slang, Yosys with
read_slang, Verible, rumur 2025.02.02, scapy and tshark, and the OpenROAD flow with ASAP7.
Test frames are built by `scripts/gen_frames.py` (scapy) into
`dv/tests/cases`, and `scripts/pcap_check.py` decodes the captures that the
testbench writes with tshark. The folders of the repository are listed below.

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `rtl/nk_rtl.f` lists it in compile order; `rtl/common/` holds the RAM, FIFO and synchronizer wrappers |
| `dv/` | top-level testbench (`tb/`), reference model (`model/`), tests and frame files (`tests/`), three-switch network (`net/`), unit testbenches (`unit/`), mutant table (`mutants/`), known failing tests (`known_issues.tsv`) |
| `doc/` | specification, architecture, plan review, verification plan |
| `model/` | Murphi model of the sync startup protocol |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | C register header |

## 4 Known issues

Each line below is a target not met, a test that fails, a check not run or a
weakness found, with its reason. A test that fails is listed with its issue
in `dv/known_issues.tsv`, which is empty because no test fails. Items 1 and 2,
and the runs that section 2 names as made on the RTL before the fixes, keep
the block from release 1.0.

| # | Issue | Reason or figure |
|---|---|---|
| 1 | `make pnr` has not passed. Of the twelve layout units, nk_mac (XGMII and GMII), nk_queue and nk_time met every target, nk_sync left 2 DRC violations with its pins one track apart and was not finished with two tracks, nk_lookup was stopped in detailed routing, and nk_ingress, nk_buffer, nk_egress, nk_sched, nk_hostport and nk_csr are over the 40,000-cell layout size at the sizes of `syn/units.mk` and have not been laid out (section 2.3). The layouts of nk_mac and nk_sync were made on the RTL before the fixes. These are the best figures after layout runs in three sessions | detailed routing needed 8.9 to 9.7 GB for nk_mac, 7.2 GB for nk_queue, 13.4 GB for nk_sync and over 16 GB for nk_lookup, so at most two layouts run at once on the 23 GB machine beside other work, and the first repair pass of nk_lookup's detailed routing was half done after 36 minutes. The six large units need smaller layout sizes or a layout of their sub-units |
| 2 | The gate-level test passed on the RTL before the fixes and has not been run on this release's RTL. It passes on a netlist that differs from the product's own in three ways. Its FIFOs of 64 bits or more keep their words in register-file macros (`NK_GATE_FIFO_RAM`), where the product keeps FIFOs under 1,024 bits in flops. It is mapped flat with one ABC pass instead of the flow's synth step. It is simulated at zero delay with each combinational cell replaced by its liberty function instead of the PDK's models. `make gate-vl` does not build, because Verilator failed at its 9 GB address-space cap after 78 s, so the traffic runs in Icarus only | the earlier netlist, with FIFOs under 1,024 bits in flops, had 1,626,680 cells, and neither simulator could read it in the memory of the shared machine. The macro FIFOs have the same port behaviour by construction and pass `make gate-rtl-macros`, and the inlining is proved on a small netlist (`make gate-sim-check`), not on the whole top. The flow's synth step started ABC once for each of the 1,839 instances, and its area script needed 9.8 GB on the flat top. The Icarus compile needs about 9 GB |
| 3 | Held to two cores, CI took 113 minutes (207 CPU-minutes) on the previous release's RTL, inside the 120-minute limit but not well inside it. On this release's RTL it took 36 minutes and 170 CPU-minutes on 8 cores with a layout and other builds beside it for part of the run, over the half-hour aim, and the two-core run has not been repeated. These are the best figures after two attempts | a top-level run costs about the same at any table size, because every core and port clock edge evaluates the whole chip model, copies the sampled values of its assertions and counts coverage. At 4,096 cells and 2,048 VLs `test-top-smoke` took 19 CPU-s against 27 and `test-top-lookahead` 568 against 597, while a top-level build takes about 700 CPU-s on the shared machine, so no test moved to a reduced build. nk_queue's packed count of every TT queue (61,440 bits per port) takes about 5% of every full-size run. Gcc at `-O2` ran no faster than at `-O1`. The two-core run shared the machine's caches with other work, which raised its CPU time against the quiet 8-core run |
| 4 | The mutant rows took 34.0 CPU-minutes in the CI run (6.0 minutes on 8 cores), a fifth of the run's CPU time, and 40.3 in the two-core run on the previous release's RTL | every top-level row verilates the whole chip model on one thread (about 35 CPU-s, 18 rows), rows whose test fails only at a wait limit run that far (M24, M36, M43 and M45), and the waived rows run their tests whole. M09 changes an order the specification leaves free, and M21's reasoning (the receive crossing never fills) is not proved |
| 5 | By count, D_START (100 ns) does not bound the delay from a choice to the first word on the pins when all eight other ports are ahead of the frame in the buffer read arbiter for both of its first two cells. From the local time that the guard band reads, the count gives up to 132 ns on XGMII and 141 ns on GMII, against the 109 ns that S allows for. With no other reads, `make test-top-guard_drr` measured the first word of a weighted BE head 79.6 ns (XGMII) and 88.1 ns (GMII) after the end of the window on the pins | the excess (at most 23 ns and 32 ns) is less than the earliest first word of a TT frame after its window start (32.4 ns and 38.8 ns), so no frame reaches a TT window, but no test loads the read arbiter this way. The MAC part of the count is taken as one port cycle more than the 4 to 5 of the timed path. The deficit round robin, which compares the deficit with the head length a cycle ahead, was checked against the choice allowance of 32 ns. A weighted head is taken only in a cycle in which its own fit bit passes, so S is never older than the 5 cycles that the guard band allows for, and a head at the edge of the longest gap passes for at least 19 core cycles. When one quantum brings its deficit up to its length, the round takes it within 5 of them, or within 13 while the 8-cycle hold after a choice runs |
| 6 | On GMII the next untimed frame may be chosen up to 3.7 us before the wire is free (D_AHEAD in section 6.1 of the Interface Specification), because the MAC's transmit FIFOs hold that much wire time ahead of any choice | a bound from the FIFO depths, not measured |
| 7 | A constant error on the CP path of a node leaves that node at a fixed offset from the compression master, which makes no correction: about 20 ns for each CABLE_DELAY register 20 ns short, and about 0.4 ns for each relay from the mean launch latency (36.02 ns against T_FIX 36.4 ns on XGMII, 43.81 ns against 43.5 ns on GMII in `test-dispatch`). The common rate of the network is that of the compression master's oscillator | by the rule of section 9.3 of the Interface Specification; the oscillators are specified within +/-100 ppm |
| 8 | The lead check of a generated sync frame compares 32 bits of launch minus local time, which is exact only while COMP_DELAY plus one cycle stays below 2^31 ns | |
| 9 | Built with a 1,024-cell buffer (`NUM_CELLS` 1,024, not a shipped size, and not run in CI), `test-top-rc_long_gap` reports 116 frames of port 1 as sent before earlier frames of their stream (2,733 checks passed, 145 failed). None of those earlier frames left port 1, and the 580 frames that it sent keep the order of every stream. They were dropped at the ingress for the RC quota (NUM_CELLS/4, 256 cells), which the backlog of port 1 exceeds (CNT_DROP_QUOTA 32, 29, 31 and 26 at ports 2 to 5) | the reference model drops a frame for its quota only when the quota is zero, and the test is sized for the shipped buffer. No frame is sent out of order. In the same way `test-top-random_mix` and `test-top-step_load` fail on every seed of the reduced build (`NUM_CELLS` 4,096), where the frames missing from the scoreboard equal the chip's CNT_DROP_QUOTA |
| 10 | After an AXI error, receive descriptors beyond CONS may already hold a write-back with DONE set | completions after the error are discarded so that CONS stays in order; software posts them again before it restarts the ring |
| 11 | The proofs of `make formal` on nk_queue, nk_buffer and the sync midpoint are bounded at depths of 13 to 24 cycles with at most 4 frames or 8 cells, and the guard band has no proof | the deeper runs did not finish |
| 12 | nk_reset_sync and the asynchronous FIFO pointers use asynchronous reset assertion | either side's reset must clear both sides even when the other clock is slow or stopped |
| 13 | The register ports of nk_time and nk_sync are ready while their logic is in reset | the AXI4-Lite slave holds its ready signals low during a core reset, so no access reaches them then |
| 14 | A write of SCHED_CTRL or SCHED_SWAP can wait up to about 6.8 us for the gap scan of a bank; no test walks a bank with thousands of skipped entries | |
| 15 | The register time-out is tested only in the unit testbench of nk_csr | no unit of the chip can be made to hang |
| 16 | Top-level tests run on seed 1. The random mix, full load and drop tests also run on seed 2, and the smoke, step load, guard margin and long-gap tests also run on seeds 11, 17, 12 and 14, and the guard step test of the build without the five features on seed 15, the seeds on which the runs of section 2.1 of the Verification Plan found faults. The `+SEED` plusarg of the testbench has no effect, so every draw follows `+verilator+seed`, which the targets set to the same value | |
| 17 | The network testbench's end-system masters correct their rate without the 73 ppm per-cycle limit of the chips | a testbench simplification |
| 18 | `test-top-rx_overflow` drives every receive clock at three times its rate to fill the receive crossings, outside the operating range, and turns every assertion of the design and testbench off for about 5 us meanwhile | the crossings do not fill at line rate, holding the core clock instead trips the pulse synchronizer's spacing assertion, and Verilator's `$assertoff` cannot be limited to one block |
| 19 | After link down a port stays down to the core for at least 192 core cycles while its MAC reports the frames it held; a GMII frame's end is reported about 110 core cycles after the link falls, a margin worked out by hand and guarded by an assertion, not measured | |
| 20 | At the reduced sizes of the test network INIT_DONE comes after the 4,096-entry VLAN sweep; section 12.1 of the Interface Specification now gives the bound as max(2 x NUM_CELLS, 4,096) + 1,024 core cycles | |
| 21 | While an RC head that the guard band has skipped through a whole schedule cycle waits for a gap long enough for it, every other RC and BE head of its port is held back (section 6.1 of the Interface Specification), so the port can send no untimed frame for up to a schedule cycle, and in `test-top-rc_long_gap` a long RC frame leaves in every second long gap | found in the analysis of the long-gap test on the reduced builds, after the fix that restarts the skip count of a held head. The hold keeps the long frame's gap free; a rule that lets shorter heads pass meanwhile has not been made |
| 22 | The reference model converts a receive SFD instant into local time at the first core edge at or after it, so a step on that edge is in the model's timestamp only when the SFD came after the edge. The chip may include or leave out a step applied within 0.84 ns of the SFD (section 6.5 of the Interface Specification), and the model checks such a frame against one outcome only | no test places an SFD that close to a step on purpose, so a random run can still fail there |
| 23 | On seeds 15 and 20 `test-top-step_load` fails because the chip sends a TT frame committed after a forward step passed its window's staging instant, less than L_TT before the window start, which section 6.2 of the Interface Specification allows. On seed 20 the counter sums of ports 0 to 5 are also short by 1 to 4, which was not analysed | a fault of the reference model, which stages such a window in the core cycle of the step and accepts no frame committed after it. The specification does not say when a window whose staging instant a step has passed is taken. Not run in CI |
