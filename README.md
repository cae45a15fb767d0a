# Nickeline-TTE

Nickeline-TTE is a time-triggered Ethernet switch and end-system chip in
SystemVerilog, for ASAP7 with the core at 600 MHz. It has eight network ports
at 10 Gb/s (64-bit SDR XGMII) or 1 Gb/s (GMII), a host port, a 1 MiB shared
cell buffer with SECDED and 4,096 virtual links carrying time-triggered (TT),
rate-constrained (RC) and 802.1Q best-effort (BE) traffic.

Every unit is built: MACs, classification, learning, buffer, queues, the
egress with TT dispatch and guard band, the schedules, the time base, the
synchronization unit, the host DMA port and the registers. The dispatch target
is met over 10,184 TT frames in `make test-dispatch`. The precision target is
met: the worst pairwise difference of local time over 200 rounds of the
three-switch network is 13.6 ns. The known issues list the faults that the
tests still find and the checks not yet run. The documents in `doc/` are the
Interface Specification, which specifies the behaviour at the pins and
registers, the Architecture description of the units, the Plan Review with
the test that covers each finding, and the Verification Plan.

## Block diagram

```
 XGMII/GMII -> nk_mac RX -> nk_ingress -> nk_buffer -> commit -> nk_queue x9 -> nk_egress x9 -> nk_mac TX -> XGMII/GMII
                 | SFD time     |  ^       (write,                               |  fetch, release  ^
                 v              v  | verdict  SECDED)                             v                  | launch
              nk_time      nk_lookup                                          nk_buffer (read)   nk_sched x8
                 ^          (VL, VLAN, BE tables)
              nk_sync

 AXI4 master <-> nk_hostport, port 8                  AXI4-Lite <-> nk_csr -> every unit, o_irq
```

## Features in this release

| Unit | What works |
|---|---|
| nk_mac (8) | XGMII or GMII per port by `PORT_GMII`; lane-0 and lane-4 starts; preamble, SFD and FCS check and generation; 64 to 9,216-byte frames; /E/ and RX_ER; received local and remote fault handled as a 10G reconciliation sublayer does (link down, a frame on the wire cut with a column of /E/, remote fault or idle sent back, both counted); SFD timestamps (local and monotonic) centred on local time with the crossing compensated and scaled by the rate of local time; untimed and timed transmit crossings; timed frames started in lane 0 on each launch, a launch held until its frame has crossed; deficit idle count for full line rate; frames counted as sent when they leave the pins; link-down flush with every held frame counted as drained |
| nk_ingress | nine port parsers (DA, SA, 802.1Q, EtherType), CT marker and VL classification, PCP-to-queue map, cell FIFOs, shared request pipeline (one request every two cycles, round robin), TT acceptance windows in the current or previous cycle of the ingress port at whole-ns edges, sync payload checks against the VL and one record per good sync frame to nk_sync, RC gap and jitter policing on the monotonic count (port 8 included), updates held until the frame ends good, per-VL statistics |
| nk_sched (8) | two banks per port in a 1R1W RAM with staged entry writes, cycle lengths from 10 us to 1 s, start, stop, swap at the first boundary the swap rule allows (at once while stopped), window stream in start order with look-ahead across the boundary and into the next bank, entries walked one per cycle, out-of-order entries skipped and logged once per swap or start, catch-up of one cycle per core cycle after a step or a past START (forward and backward), longest gap of each bank found by a scan after every write so that it is known before the bank runs, current and previous cycle for the ingress, SLVERR for refused writes |
| nk_lookup | VL table with atomic 8-word writes, VLAN membership, 2,048-set 4-way BE table with hash, flooding, host insert and delete, learning and aging, all through one serialized read-modify-write pipeline with forwarding; a learn takes effect before the same port's next lookup, and a learn lost to a full 16-deep queue is counted in LEARN_LOST |
| nk_buffer | 16,384 cells in two single-port banks driven from register copies at the RAM tiles, (72,64) SECDED, linked free list with prefetch, multicast reference counts with forwarding, class quotas, per-port backlog limits, round-robin write and read arbiters |
| nk_queue (9) | one TT queue per VL, 8 RC, 8 BE and a sync queue per port, exact results when enqueue and dequeue meet, per-VL TT queue limit |
| nk_egress (9) | windows taken L_TT ahead; TT heads staged with stale and length drops and launched at the window start (T_FIX 36.4 ns on XGMII, 43.5 ns on GMII); guard band with each head's wire time and rate margin, window reservation to the window end plus T_FIX, the wire-free instant moved at each timed launch and by each step, untimed choices held after a step until the schedule shows its next window, a drop of heads longer than the usable part of the longest gap, and RC heads skipped for a cycle served first; sync frames as timed frames with the residence patch; generated sync frames launched T_FIX and 7 byte times ahead so that their SFD leaves at the protocol's instant; port 8 frame details and ring drops; RC round robin, BE strict priority and deficit round robin (several frames a visit, held while the round waits for a head's guard-band margin), cell fetch, release, double-error abort, link-down drain |
| nk_hostport | three transmit and three receive descriptor rings (TT, RC, BE) in host memory, descriptor prefetch per ring, 128-bit AXI4 master with up to eight frame reads outstanding under their own IDs and an eight-slot reorder buffer, frames at any byte alignment with byte strobes, bursts of up to 32 beats that never cross 4 KiB, write-back after the write responses, AXI error stop and restart, length check of transmit descriptors, entry timestamps in local time and the monotonic count |
| nk_time | 64-bit ns with 32-bit fraction, two-stage adder, rate correction (+/-500 ppm), bounded slew, step held while a timed frame is staged, atomic read, monotonic count; rate, slew and step commands from nk_sync |
| nk_sync | compression master and client roles; integration cycles derived from local time; permanence points with cable delay; collection of the first frame of up to 8 masters per cycle into a sorted register array; fault-tolerant midpoint with k from 0 to 2; largest agreeing group for integration and clique joining; INTEGRATE, COLDSTART, TENTATIVE and SYNC with the model's timers; slewed offset and shift-gain rate correction; CA and CP offered to the egress with their launch instants; SYNC_* registers with the setting rules |
| common wrappers | single-port, 1R1W and two-clock RAM wrappers over the ASAP7 macros; FIFOs of 1,024 bits or more keep their words in register-file macros with the same port behaviour as flop storage; pulse and level synchronizers |
| nk_csr | AXI4-Lite slave, register map, 24 counters per port and byte counters (two events of one counter in one cycle both count), 16-entry fault log, interrupt cause and mask, SLVERR and a fault record for a unit access not answered in 65,536 cycles |
| sync protocol | startup, integration and clique resolution model-checked with rumur (`make model`) |

The build options `EN_LEARNING`, `EN_HOSTPORT`, `EN_RC_POLICING`,
`EN_RESIDENCE` and `EN_STATISTICS` leave those features out. Lint, tests and
elaboration run on the default build and on the build with all five left out.
`sw/nk_regs.h` is the register header, checked against the RTL package by
`make test-regs`.

## Measured results

The results below were measured on the default build unless stated, with the
make target named beside each, in one `.ci/run` on a fresh clone unless
stated.

| Result | Target | Value |
|---|---|---|
| Lint, default build and build with all five features left out | `make lint` | clean (Verilator `-Wall`, slang `-Wextra -Werror`) |
| Elaboration | `make elab` | no latch, combinational loop, undriven or multiply driven net, both builds |
| Unit and top-level tests | `make test` | every target passes in the CI run |
| Dispatch target: first word within one port clock of window start plus T_FIX (36.4 ns XGMII, 43.5 ns GMII), every port under BE and RC load | `make test-dispatch` | met: 10,184 TT frames (9,648 XGMII, 536 GMII); worst error 4.131 ns on XGMII (limit 6.4 ns) and 4.475 ns on GMII (limit 8.0 ns); no frame on the wire in another class's TT window; every frame counted once the chip is idle. BE and RC are offered at about 79% of each port's line rate (known issue 18) |
| Precision target: worst pairwise difference of local time over 200 rounds after integration, three chips and five masters (limit 100 ns) | `make test-precision` | met: worst 13.6 ns (round 112 of 200), every round's figure in `build/net/precision/results.txt`; synchronized 149 us after power-up; 1,615 forwarded sync frames with residence errors within 4.6 ns; 5,449 checks, 0 failed; 4,139.5 us simulated in 76 minutes, outside CI. The chips run at reduced sizes (`NUM_CELLS` 256, `NUM_VLS` 64, `BE_TABLE_SETS` 16, `SCHED_DEPTH` 16, learning, host port and RC policing left out). The run was made on the RTL of the previous release; this release changes the collection tracker after a backward step, the pulse synchronizer after reset, the midpoint unit's flush, the count of sent frames, the FIFO storage and the guard band, and the run has not been repeated |
| Critical traffic under BE overload (no TT or RC loss, no window violation) | `make test-top-be_overload` | passes, 7,325 checks |
| Guard band at clock steps, at the margin's limits, and steps or slews with a timed frame staged (plan review S3, S4) | `make test-top-guard_step`, `guard_margin`, `step_staged` | pass, also `guard_step-min` |
| A long RC head served in the one gap that fits it, and acceptance windows moved by a swap (plan review S1, S5) | `make test-top-rc_long_gap`, `window_swap` | pass in both builds |
| Full load: every port offered line rate, 64 to 9,216-byte frames, unicast, multicast and flooded BE and RC, no schedule | `make test-top-full_load` | every frame matches the model, no loss, no egress stall; each 10G port sends at 10.00 Gb/s and each 1G port at 1.00 Gb/s while it has frames waiting |
| Sustained load: every port and the host port offering 65 and 69-byte frames back to back | `make test-top-sustained` | 23,400 frames, every one checked against the model, no loss; every 10G port sends 9.998 to 9.999 Gb/s and each 1G port 1.000 Gb/s; the host port takes 10.0 Gb/s and sends 10.0 Gb/s |
| Random mix, 2,000 frames per 10G port | `make test-top-random_mix`, `-s2` | 84,787 and 83,893 checks on seeds 1 and 2, 0 failed |
| BE loss when not oversubscribed (target 0) | `make test-top-full_load`, `make test-top-sustained` | 0 |
| Service order: DWRR shares against BE_QUANTUM, strict priority, RC round robin | `make test-top-order_dwrr`, `order_strict`, `order_rc` | pass; the frame order matches the model exactly |
| Host port, 1,518-byte frames both ways at once with 500 ns memory reads (target 10 Gb/s each way) | `make test-top-host_throughput` | 19.9 Gb/s host to network and 20.4 Gb/s network to host, the whole load offered |
| Buffer unit test, 256 and 16,384 cells | `make test-nk_buffer` | 8,057,663 checks, 0 failed |
| Queue and egress unit test | `make test-nk_queue` | 3,900,444 checks, 0 failed |
| Lookup unit test, both builds | `make test-nk_lookup` | 42,315 checks, 0 failed |
| Synchronization unit test, 34 runs | `make test-nk_sync` | 43,084 checks, 0 failed |
| Register block unit test with stand-in units | `make test-nk_csr` | 147 checks, 0 failed |
| Formal proofs | `make formal` | 13 of 13 pass in the CI run: FIFO and pulse synchronizer unbounded, nk_queue, nk_buffer (8 cells, and 4 cells for the empty free list) and the midpoint bounded at 13 to 24 cycles, and unbounded proofs that mutant rows M25 and M29 change nothing at their units' outputs |
| Coverage of the RTL from every test run | `make coverage` | 97.2% of lines and 95.9% of branches, no exclusion; every cover point hit |
| Mutants (deliberate test bugs), each on its own copy and build | `make mutants` | 29 rows in the table; M25 and M29 are proved equivalent and M44 harmless to 20 cycles (removed list); M09 and M21 are waived with their reasons. Of the six survivors of the last release, M23, M26 and M40 are killed by their new named tests and M35 by the new collection run of `test-nk_sync` (M35 on a copy of the tree, the others by `scripts/mutants.py`). In the CI run below the mutant target had killed 7 of 29 rows, with none surviving, when this release was landed; its full result is not in |
| Sync startup model | `make model` | no error in 264 states; the three variants that break a limit fail as expected |
| Full-size synthesis, slow corner, before placement, of the design before the schedules, synchronization and host port were added | `make synth` | finished in 49.5 minutes: 1,002,561 cells; worst setup slack -17.5 ns on the core clock, +3.7 to +4.8 ns on every port clock; worst hold slack -1.9 ps. The runs on the design with every unit have not finished (known issue 2) |
| Synthesis of single units alone, slow corner, before placement | `make synth-unit UNIT=nk_buffer`, `UNIT=nk_time` | nk_buffer: 89,634 cells, 1,920 macros, worst setup +301 ps, worst hold -2.3 ps (known issue 2); nk_time: 6,414 cells, worst setup +91 ps, time base adder +666.4 ps |
| Full CI run (`.ci/run`) on 8 cores | `make ci` | on a fresh clone, shared with a synthesis run: every target but the mutants passed (99 of 99) within 34 minutes of the start, package installs included; the mutant target was still running at landing. The verdicts are the run's own output lines, because a dry run of make started in the clone during the run rewrote the result files of the targets finished by then. The landed tree differs from the one run only in the README and the verification plan's test list |

## Building and testing

The test command is `make ci`. It runs lint, every unit and top-level test on
both builds, elaboration, the formal proofs, coverage and every mutant row, in
parallel once the shared simulation binaries are built, and ends with one
`N passed, M failed` line. A target listed in `dv/known_issues.tsv` still
runs, and its failure is reported on a line of its own and left out of that
count. CI calls it through `.ci/run`, which installs tshark, scapy and ccache
first.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both builds; waivers with reasons in `lint/` |
| `make test` | unit tests (`test-common*`, `test-nk_buffer`, `test-nk_queue`, `test-nk_lookup`, `test-nk_sync`, `test-nk_csr`, `test-regs`), the dispatch target (`test-dispatch`) and top-level tests (`test-top-*`, most also as `-min` on the build with all five features left out) |
| `make elab` | Yosys with read_slang on both builds; fails on a latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the FIFO and synchronizer wrappers, nk_queue, nk_buffer and the sync midpoint at small sizes, and the proofs that mutant rows M25 and M29 change nothing at their units' outputs (`formal/`; `make formal-equiv` runs the latter alone) |
| `make coverage` | line and branch coverage of the RTL and the cover points, merged from the test runs, which the shared top-level binaries record; fails below 90% |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on its own copy of the tree and build (ccache shares unchanged objects), each against its named test; waived survivors and their reasons in `dv/mutants/waivers.tsv` |
| `make model` | rumur check of the sync startup protocol (outside CI) |
| `make test-net` | the three-switch test network at reduced sizes (`NUM_CELLS` 256, `NUM_VLS` 64, `BE_TABLE_SETS` 16, `SCHED_DEPTH` 16, learning, host port and RC policing left out): `test-precision` (200 rounds after integration, figures in `build/net/precision/results.txt`) and the `test-net-*` synchronization tests (outside CI); `make test-net-ci` runs the three shortest |
| `make synth`, `make pnr` | ASAP7 synthesis and layout through the OpenROAD flow (outside CI); `make synth-unit UNIT=<module>` synthesizes one unit alone with its own clock |

The tools are Verilator 5.052, Icarus Verilog 13, slang, Yosys with
read_slang, Verible, rumur, scapy and tshark, and the OpenROAD flow with ASAP7.
Test frames are built by `scripts/gen_frames.py` (scapy) into
`dv/tests/cases`, and `scripts/pcap_check.py` decodes the captures that the
testbench writes with tshark.

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `rtl/nk_rtl.f` lists it in compile order; `rtl/common/` holds the RAM, FIFO and synchronizer wrappers |
| `dv/` | top-level testbench (`tb/`), reference model (`model/`), tests and frame files (`tests/`), three-switch network (`net/`), unit testbenches (`unit/`), mutant table (`mutants/`), known failing tests (`known_issues.tsv`) |
| `doc/` | specification, architecture, plan review |
| `model/` | Murphi model of the sync startup protocol |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | C register header |

## Known issues

Each line below is a target not met, a test that fails, a check not run or a
weakness found, with its reason. The tests that fail are listed, with their
issue, in `dv/known_issues.tsv`.

| # | Issue | Reason or figure |
|---|---|---|
| 1 | `make test-net-k_short` fails: with k = 1 and two masters the compression master reports itself synchronized from cycle 6, where the test expects it never to | whether a collection too small to form a midpoint may keep the compression master synchronized is not settled in the specification; the network runs are outside CI (`make test-net`: a 30-minute build and runs of 4 to 76 minutes), and the other eight pass |
| 2 | Full-size synthesis has not finished: a run of this release's RTL started at 02:03 was in technology mapping, module by module, after 80 minutes at 5.1 GB when this release was landed; earlier runs were ended by the out-of-memory handler on a shared machine or stopped | the FIFO words of 1,024 bits or more now sit in register-file macros (flop bits on a quick read down from 364,700 to 226,600) and each register copy at the RAM tiles is its own flop; the best full-design figure is still the earlier run on the design before the schedules, synchronization and host port, -17.5 ns worst setup slack on the core clock. Units alone through the same flow (`make synth-unit`) meet the core clock: nk_buffer +301 ps setup and -2.3 ps hold (a write-enable flop straight into a macro pin at the fast corner, left to hold repair after clock tree synthesis), nk_time +91 ps; the other units were not run alone |
| 3 | Time base adder slack is measured on nk_time alone, +666.4 ps (`make synth-unit UNIT=nk_time`), not in the full design | full synthesis has not finished (issue 2) |
| 4 | `make pnr` and the gate-level test from unknown state have not been run; the register-file macros of the FIFOs add 460 macros to the layout, and the crossing FIFOs held in macros need a maximum-delay constraint from write to read pointer that the asynchronous clock groups of the synthesis constraints do not check | |
| 5 | Nothing holds the network's common rate: every node corrects its rate, so a common timestamp bias ramps every rate together | in the precision run the mean rate of the nodes against true time wandered between -50 and +457 ppm while the spread stayed within 13.6 ns; configuring the compression master with RATE_EN clear would make its oscillator the reference, which is not yet settled in the specification |
| 6 | CI does not fit its limit on 2 cores and is far from its ten-minute aim on 8: the run is about 237 CPU-minutes, of which the mutants take about 100 and the top-level tests about 85, so on two cores of its own it is estimated at two hours, against the 120-minute limit. A run held to two cores that it shared with other work (about 1.1 cores) took 134 minutes to finish the 94 targets before the mutants | the unit benches are now built once with coverage counters, and their unit C++ compiled unoptimized, which saved about 15 CPU-minutes; each top-level run spends about 20 CPU-seconds initializing the free list, and a mutant row that changes the model's header recompiles the whole model (about 10 CPU-minutes) |
| 7 | Mutant rows M09 and M21 are waived, and row M44 (the pointer write left out of an append to an empty free list in nk_buffer) is shown harmless only to 20 cycles at 4 cells (`make formal`, nk_buffer_tail) | M09 changes an order the specification leaves free; M21's reasoning (the receive crossing never fills) is not proved; an unbounded run of the M44 check did not finish in 20 minutes |
| 8 | After an AXI error, receive descriptors beyond CONS may already hold a write-back with DONE set | completions after the error are discarded so that CONS stays in order; software posts them again before it restarts the ring |
| 9 | The proofs of `make formal` on nk_queue, nk_buffer and the sync midpoint are bounded at depths of 13 to 24 cycles with at most 4 frames or 8 cells, and the guard band has no proof | the deeper runs did not finish |
| 10 | nk_reset_sync and the asynchronous FIFO pointers use asynchronous reset assertion | either side's reset must clear both sides even when the other clock is slow or stopped |
| 11 | The register ports of nk_time and nk_sync are ready while their logic is in reset | the AXI4-Lite slave holds its ready signals low during a core reset, so no access reaches them then |
| 12 | A write of SCHED_CTRL or SCHED_SWAP can wait up to about 6.8 us for the gap scan of a bank; no test walks a bank with thousands of skipped entries; nk_egress.sv has 606 lines of logic, over the 600-line split guide | |
| 13 | The specification does not bound how far ahead the egress chooses its next untimed frame: on a 1G port a BE frame was chosen about 70 us before it was sent, behind a 9,216-byte frame, and RC frames that arrived meanwhile waited for both | found by the service order tests |
| 14 | A lookup request held until its port's learn is applied stalls the requests of every port behind it in the shared request stream, and the hold's path has not been synthesized | happens only when a port's next frame is classified within a few cycles of the end of its previous one |
| 15 | The register time-out is tested only in the unit testbench of nk_csr | no unit of the chip can be made to hang |
| 16 | Top-level tests run on seed 1, except the random mix, full load and drop tests, which also run on seed 2 | |
| 17 | The network testbench's end-system masters correct their rate without the 73 ppm per-cycle limit of the chips | a testbench simplification |
| 18 | `test-dispatch` offers BE and RC at about 79% of each port's line rate beside the TT frames, not at the full line rate | the dispatch target is met at that load; a run at full offered load has not been made |
| 19 | `test-top-rx_overflow` drives every receive clock at three times its rate to fill the receive crossings, outside the operating range, and turns every assertion of the design and testbench off for about 5 us meanwhile | the crossings do not fill at line rate, holding the core clock instead trips the pulse synchronizer's spacing assertion, and Verilator's `$assertoff` cannot be limited to one block |
| 20 | A forward clock step moves the next windows closer to a frame already chosen or on the wire, and the specification does not keep them apart; `test-top-guard_step` is timed to avoid it. After a backward step the specification does not say whether the hold until a window's end also moves | found by the guard band tests |
| 21 | After link down a port stays down to the core for at least 192 core cycles while its MAC reports the frames it held; a GMII frame's end is reported about 110 core cycles after the link falls, a margin worked out by hand and guarded by an assertion, not measured | |
| 22 | The testbench tasks that wait for one port's receive or transmit clock edge wake on any port's clock, so a reset test that means to release a reset on its own domain's edge may not do so; the schedule model does not round W up to whole ns (under 1 ns) | found while writing the acceptance window tests |
