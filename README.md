# Nickeline-TTE

Nickeline-TTE is a time-triggered Ethernet switch and end-system chip in
SystemVerilog, for ASAP7 with the core at 600 MHz. It has eight network ports
at 10 Gb/s (64-bit SDR XGMII) or 1 Gb/s (GMII), a host port, a 1 MiB shared
cell buffer with SECDED and 4,096 virtual links carrying time-triggered (TT),
rate-constrained (RC) and 802.1Q best-effort (BE) traffic.

Every unit is built: MACs, classification, learning, buffer, queues, the
egress with TT dispatch and guard band, the schedules, the time base, the
synchronization unit, the host DMA port and the registers. The dispatch target
is met over 10,184 TT frames in `make test-dispatch`, which still fails two
frame-count checks. The precision target is not yet measured, and the known
issues list the faults that the tests still find. The documents in
`doc/` are the Interface Specification, which specifies the behaviour at the
pins and registers, the Architecture description of the units, the Plan Review
with the test that covers each finding, and the Verification Plan.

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
| nk_mac (8) | XGMII or GMII per port by `PORT_GMII`; lane-0 and lane-4 starts; preamble, SFD and FCS check and generation; 64 to 9,216-byte frames; /E/ and RX_ER; a received local fault takes the link down and sends remote fault; SFD timestamps (local and monotonic) with the crossing compensated; untimed and timed transmit crossings; timed frames started in lane 0 on each launch, a launch held until its frame has crossed; deficit idle count for full line rate; link-down flush |
| nk_ingress | nine port parsers (DA, SA, 802.1Q, EtherType), CT marker and VL classification, PCP-to-queue map, cell FIFOs, shared request pipeline (one request every two cycles, round robin), TT acceptance windows in the current or previous cycle of the ingress port at whole-ns edges, sync payload checks against the VL and one record per good sync frame to nk_sync, RC gap and jitter policing on the monotonic count (port 8 included), updates held until the frame ends good, per-VL statistics |
| nk_sched (8) | two banks per port in a 1R1W RAM with staged entry writes, cycle lengths from 10 us to 1 s, start, stop, swap at the first boundary the swap rule allows (at once while stopped), window stream in start order with look-ahead across the boundary and into the next bank, out-of-order entries skipped and logged once per swap or start, catch-up of one cycle per core cycle after a step or a past START (forward and backward), longest gap per bank, current and previous cycle for the ingress, SLVERR for refused writes |
| nk_lookup | VL table with atomic 8-word writes, VLAN membership, 2,048-set 4-way BE table with hash, flooding, host insert and delete, learning and aging, all through one serialized read-modify-write pipeline with forwarding |
| nk_buffer | 16,384 cells in two single-port banks, (72,64) SECDED, linked free list with prefetch, multicast reference counts with forwarding, class quotas, per-port backlog limits, round-robin write and read arbiters |
| nk_queue (9) | one TT queue per VL, 8 RC, 8 BE and a sync queue per port, exact results when enqueue and dequeue meet, per-VL TT queue limit |
| nk_egress (9) | windows taken L_TT ahead; TT heads staged with stale and length drops and launched at the window start (T_FIX 36.4 ns on XGMII, 43.5 ns on GMII); guard band with each head's wire time and rate margin, window reservation, longest-gap drop and RC heads skipped for a cycle served first; sync frames as timed frames with the residence patch; generated sync frames; port 8 frame details and ring drops; RC round robin, BE strict priority and deficit round robin, cell fetch, release, double-error abort, link-down drain |
| nk_hostport | three transmit and three receive descriptor rings (TT, RC, BE) in host memory, descriptor prefetch per ring, 128-bit AXI4 master with up to eight frame reads outstanding under their own IDs and an eight-slot reorder buffer, frames at any byte alignment with byte strobes, bursts of up to 32 beats that never cross 4 KiB, write-back after the write responses, AXI error stop and restart, length check of transmit descriptors, entry timestamps in local time and the monotonic count |
| nk_time | 64-bit ns with 32-bit fraction, two-stage adder, rate correction (+/-500 ppm), bounded slew, step held while a timed frame is staged, atomic read, monotonic count; rate, slew and step commands from nk_sync |
| nk_sync | compression master and client roles; integration cycles derived from local time; permanence points with cable delay; collection of the first frame of up to 8 masters per cycle into a sorted register array; fault-tolerant midpoint with k from 0 to 2; largest agreeing group for integration and clique joining; INTEGRATE, COLDSTART, TENTATIVE and SYNC with the model's timers; slewed offset and shift-gain rate correction; CA and CP offered to the egress with their launch instants; SYNC_* registers with the setting rules |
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
| Unit and top-level tests | `make test` | 47 of 58 targets pass; the 11 that fail are listed in known issues 2 to 8 |
| Dispatch target: first word within one port clock of window start plus T_FIX (36.4 ns XGMII, 43.5 ns GMII), every port under full BE and RC load | `make test-dispatch` | met: 10,184 TT frames (9,648 XGMII, 536 GMII); worst error 4.13 ns on XGMII (limit 6.4 ns) and 4.41 ns on GMII (limit 8.0 ns); no frame on the wire in another class's TT window; the run fails two frame-count checks (known issue 2) |
| Critical traffic under BE overload (no TT or RC loss, no window violation) | `make test-top-be_overload` | passes |
| Full load: every port offered line rate, 64 to 9,216-byte frames, unicast, multicast and flooded BE and RC, no schedule | `make test-top-full_load` | every frame matches the model, no loss, no egress stall; each 10G port sends at 10.00 Gb/s and each 1G port at 1.00 Gb/s while it has frames waiting |
| BE loss when not oversubscribed (target 0) | `make test-top-full_load` | 0 |
| Host port, 1,518-byte frames both ways at once with 500 ns memory reads (target 10 Gb/s each way) | `make test-top-host_throughput` | 19.9 Gb/s host to network and 20.4 Gb/s network to host, the whole load offered |
| Buffer unit test, 256 and 16,384 cells | `make test-nk_buffer` | 7,461,587 checks, 0 failed |
| Queue and egress unit test | `make test-nk_queue` | 3,981,421 checks, 0 failed |
| Lookup unit test | `make test-nk_lookup` | 32,628 checks, 0 failed |
| Synchronization unit test | `make test-nk_sync` | 23,993 checks, 13 failed (known issue 8) |
| Mutants of the units with their own testbench | `make mutants` | 7 of 7 rows of nk_buffer, nk_queue and nk_lookup killed; the 4 rows of nk_sync wait for `test-nk_sync` to pass (known issue 8); 31 top-level rows run only in `make mutants-top` (known issue 14) |
| Sync startup model | `make model` | no error in 264 states; the three variants that break a limit fail as expected (not rerun in this release) |
| Precision target (100 ns) | `make test-precision` | not measured, see known issue 1 |
| Full-size synthesis, slow corner, before placement, of the design before the schedules, synchronization and host port were added | `make synth` | finished in 49.5 minutes: 1,002,561 cells; worst setup slack -17.5 ns on the core clock, +3.7 to +4.8 ns on every port clock; worst hold slack -1.9 ps |
| Full CI run (`.ci/run`) on 8 cores | `make ci` | 50 targets pass and the 11 listed known issues fail, in 11.8 minutes and 62 CPU-minutes on a fresh clone (a synthesis run shared the machine) |

## Building and testing

The test command is `make ci`. It runs lint, every unit and top-level test on
both builds, elaboration and the mutants of the units that have their own
testbench, in parallel once the shared simulation binaries are built, and ends
with one `N passed, M failed` line. A target listed in `dv/known_issues.tsv`
still runs, and its failure is reported on a line of its own and left out of
that count. CI calls it through `.ci/run`, which installs tshark and scapy
first.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both builds; waivers with reasons in `lint/` |
| `make test` | unit tests (`test-common*`, `test-nk_buffer`, `test-nk_queue`, `test-nk_lookup`, `test-nk_sync`, `test-regs`), the dispatch target (`test-dispatch`) and top-level tests (`test-top-*`, most also as `-min` on the build with all five features left out) |
| `make elab` | Yosys with read_slang on both builds; fails on a latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` in units with their own testbench, each on a copy of the tree |
| `make mutants-top` | the same, with the rows of units tested only at the top level, each needing a top-level build (outside CI) |
| `make model` | rumur check of the sync startup protocol (outside CI) |
| `make test-net` | the three-switch test network at reduced sizes (`NUM_CELLS` 256, `NUM_VLS` 64, `BE_TABLE_SETS` 16, `SCHED_DEPTH` 16, learning, host port and RC policing left out): `test-precision` (200 rounds after integration, figures in `build/net/precision/results.txt`) and the `test-net-*` synchronization tests (outside CI) |
| `make synth`, `make pnr` | ASAP7 synthesis and layout through the OpenROAD flow (outside CI) |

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
| 1 | The precision target and the synchronization tests of the three-switch network are not measured, and `make test-net` is outside CI | the network simulates about 0.3 us per second on a loaded machine, so 4.3 ms of a precision run takes hours; only `test-net-sync_regs` has passed; a shorter run stopped before the network integrated |
| 2 | `make test-dispatch` meets the dispatch target but fails two checks: GMII ports 6 and 7 end the run 10 and 11 frames short of the frames committed to them | the frames are neither sent nor counted as dropped when the run ends; not yet traced |
| 3 | Receive timestamps are about one core cycle early: a TT frame 0.95 ns inside its acceptance window is dropped and one 1.06 ns after it is accepted (`test-top-window_edge`), and host write-backs span 1.69 ns (`test-top-host_throughput`) | the MAC's crossing compensation against local time as the time base registers it; the window arithmetic itself is exact |
| 4 | An untimed head longer than the longest gap is sent into a window instead of being dropped (`test-top-guard_never_fits`), and untimed frames run into TT windows after a swap with a long frame in flight (`test-top-sched_swap_long_frame`) | guard band of nk_egress; the longest gap is 0, which drops nothing, until a whole cycle of the bank has been walked |
| 5 | A short BE frame does not pass a staged TT frame (`test-top-tt_sync_loss`, plan review R1) | either the untimed path waits for the staged frame or the commit takes longer than the test allows, which the specification does not bound |
| 6 | A TT frame refused by its queue limit at its only port is not counted CNT_DROP_NO_DEST (`test-top-tt_limit`) | the commit counts the refusal at the port only |
| 7 | A frame dropped by the host port and one released by the port 8 egress in the same cycle count CNT_DROP_HOST_RING once | both units drive the one event bit of port 8 |
| 8 | `make test-nk_sync` fails on random seed 50 | the unit model slews on the collection that returns a client to INTEGRATE, which section 9.5 of the specification now forbids; the model is to follow |
| 9 | Common rate of the network: every node corrects its rate, and nothing holds the network's mean rate; a scratch run with a 0.8 ns timestamp bias walked it to -265 ppm | a concern for the precision run, not yet measured |
| 10 | Full-size synthesis before placement misses 600 MHz on the core clock by 17.5 ns, and the run on the design with the new units was stopped after 84 minutes, still in technology mapping on a loaded machine | the worst paths are RAM-tile address and enable nets with fan-outs of hundreds (for example the buffer's bank phase to every cell-data macro), which the flow buffers only at placement; the fix, replicated or registered drivers per tile, is not made; the likely tight paths of the new units are the sync group scan, the stale compare of the TT stager and the host receive chunk stage |
| 11 | Time base adder slack in the full design is not reported | the full-size report gives the worst path per clock, which is a RAM-tile net; nk_time alone met 600 MHz with +900 ps in an earlier unit run |
| 12 | `make pnr` and the gate-level test from unknown state have not been run | |
| 13 | `make coverage` and `make formal` do not exist yet | the buffer and queue invariants are written as one-expression assertions for SymbiYosys but not yet proved |
| 14 | The mutant rows of nk_mac, nk_ingress, nk_egress, nk_csr, nk_sched, nk_time and nk_hostport are not run in CI (`make mutants-top` runs them); a `make mutants-top` run on the landed tree had, when this release was cut, 19 rows killed, 14 still running and 5 whose lines have changed since the draw (M01, M02, M03, M14, M27), and no survivor yet | each row needs a top-level build, which would take CI past its time limit on two cores; the 5 rows leave the table when a finished run finds their lines gone |
| 15 | Receive timestamp error bound is +/-0.843 ns at the +/-500 ppm rate limit, over the +/-0.84 ns the plan review asks for | +/-0.834 ns at the nominal rate |
| 16 | A frame whose SFD arrives while the receive crossing holds more than half its words is dropped without a counter | the ingress never holds its ready low on a network port (asserted), so this is not reached |
| 17 | A learn request that finds the 8-entry learn queue of nk_lookup full is lost without a count, and a learn can take effect after the port's next lookup | the specification asks for it before the next lookup |
| 18 | After an AXI error, receive descriptors beyond CONS may already hold a write-back with DONE set | completions after the error are discarded so that CONS stays in order; software posts them again before it restarts the ring |
| 19 | A timed frame counts CNT_TX_FRAMES when its last word reaches the MAC, so a staged frame lost to link down counts as sent | counting point of nk_egress |
| 20 | Received remote-fault sequences are ignored | |
| 21 | nk_csr has no time-out for a unit that never answers a register access | every built unit answers |
| 22 | Top-level tests check RC-before-BE and strict BE order only against loose time bounds; deficit round robin weights and learning are checked only in the unit testbenches; the full-load run is about 50 frames per port | |
| 23 | Two faults placed by hand in nk_buffer survive its testbench: the pointer write on an append to an empty free list, and the prefetch room margin | the design keeps the safe form of both |
| 24 | nk_reset_sync and the asynchronous FIFO pointers use asynchronous reset assertion | either side's reset must clear both sides even when the other clock is slow or stopped |
| 25 | The register ports of nk_time and nk_sync are ready while their logic is in reset | the AXI4-Lite slave holds its ready signals low during a core reset, so no access reaches them then |
| 26 | The schedule walk reads an entry about every four cycles, and nk_sched_port, nk_egress and nk_egress_tt are over the 600-line split guide | a bank with thousands of skipped entries in a 10 us cycle can fall behind and is restarted at each boundary |
| 27 | Only seed 1 of each top-level test was run | |
