# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line faults planted in
the RTL to show that the named test catches them. A row is applied to its own
copy of the tree under `build/mutants`, never to the product, and no switch or
define in the RTL selects a fault. The copy is built on the build that its
test uses and run against that test. The verdict rules, the draw and the
builds of the copies are given in section 3 of the Verification Plan.

## 1 Files and commands

The files of this folder are listed in the table below.

| File | Contents |
|---|---|
| `mutants.tsv` | live rows: id, file, line, old text, new text, unit, test, kind (control or other) and operator |
| `removed.tsv` | rows that left the table, each with its reason (gone, no build, or the proof that settles it) |
| `waivers.tsv` | survivors that are waived, at most two, each with its reason |

The commands are listed in the table below.

| Command | Action |
|---|---|
| `make mutants` | every row, then the report; `-j` sets how many rows run at once |
| `make mutants MUTANT_IDS="M05 M09"` | the rows named, then the report |
| `make mutant-M05` | one row, with its verdict in `build/mutants/M05.json` |
| `make mutants-draw` | moves the rows that are gone and draws rows until 30 are live |
| `make mutant-builds` | the build of each top-level target |
| `scripts/mutants.py run M05 --target <test> --status <file>` | one row against another test, before the table names it |
| `scripts/mutants.py apply --out <dir> M25` | the row's file with the fault applied and its module renamed, for an equivalence proof |

## 2 Last run

A row is killed when its test fails after the simulation has run, by a
failed check, an assertion, the testbench's cycle watchdog or the test's
closing count. A build error, a crash and a wall-clock time-out are never a
kill.

The last run of the whole table was the mutant step of `.ci/run` on this
tree's RTL. The 15 tests that the rows name had passed on the unmodified
tree just before, in the same clone. The table below gives the verdict of
every live row, with the line at which the fault was applied in that run.

| Row | File | Line | Kind | Operator | Test | Verdict |
|---|---|---|---|---|---|---|
| M04 | `nk_mac_rx_core.sv` | 252 | control | stuck-at 1 | `test-top-full_load` | killed, assertion in nk_mac_rx_core |
| M05 | `nk_buf_read.sv` | 213 | control | flip constant | `test-nk_buffer` | killed, check |
| M06 | `nk_buf_refcnt.sv` | 66 | control | flip constant | `test-nk_buffer` | killed, check |
| M07 | `nk_buf_refcnt.sv` | 65 | control | invert condition | `test-nk_buffer` | killed, check |
| M08 | `nk_csr_stats.sv` | 66 | control | stuck-at 0 | `test-nk_csr` | killed, check |
| M09 | `nk_ingress_pipe.sv` | 115 | control | invert condition | `test-top-drops` | waived: The fault turns the round robin of the ingress lookup requests into a fixed order. The specification leaves the order of simultaneous requests free, and a fixed order still serves every request within nine grants, because each port holds at most one request at a time and is served once the lower ports ahead of it have been. This is reasoned from the RTL, not proved. |
| M10 | `nk_csr_axil.sv` | 109 | control | invert condition | `test-nk_csr` | killed, cycle watchdog |
| M11 | `nk_mac_rx_pack.sv` | 286 | control | && to \|\| | `test-top-full_load` | killed, assertion in nk_ingress_port |
| M12 | `nk_mac_tx_frame.sv` | 179 | control | invert condition | `test-top-smoke` | killed, check |
| M17 | `nk_queue.sv` | 501 | other | stuck-at 0 | `test-nk_queue` | killed, check |
| M18 | `nk_ingress_port.sv` | 198 | other | stuck-at 1 | `test-top-drops` | killed, assertion in nk_ingress_port |
| M19 | `nk_lookup_be.sv` | 493 | other | stuck-at 1 | `test-nk_lookup` | killed, check |
| M20 | `nk_mac_rx_gmii.sv` | 128 | other | \|\| to && | `test-top-drops` | killed, check |
| M21 | `nk_mac_rx_pack.sv` | 251 | other | stuck-at 0 | `test-top-full_load` | waived: The fault only changes the start flag of the overflow marker that closes a frame when the receive crossing is full. The ingress never holds its ready low on a network port (asserted in nk_ingress_port), and a reset of either clock domain clears both sides of the crossing, so the crossing does not fill and the marker is not written in operation. This is reasoned from the RTL, not proved. |
| M23 | `nk_mac_tx_frame.sv` | 87 | other | drop a term | `test-top-mac_tx_short` | killed, check |
| M24 | `nk_mac_tx_frame.sv` | 166 | other | stuck-at 0 | `test-top-smoke` | killed, check |
| M31 | `nk_mac_tx_frame.sv` | 272 | other | stuck-at 0 | `test-top-full_load` | killed, check |
| M35 | `nk_sync_cycle.sv` | 119 | control | swap ==/!= | `test-nk_sync` | killed, check |
| M36 | `nk_time.sv` | 148 | control | invert condition | `test-top-slew_dispatch` | killed, check |
| M39 | `nk_host_tx.sv` | 162 | other | stuck-at 0 | `test-top-host_rings` | killed, assertion in nk_host_tx |
| M40 | `nk_sched.sv` | 145 | other | stuck-at 0 | `test-top-sched_readback` | killed, check |
| M42 | `nk_sync_rx.sv` | 121 | other | stuck-at 0 | `test-nk_sync` | killed, check |
| M43 | `nk_host_rx.sv` | 393 | other | stuck-at 1 | `test-top-host_rings` | killed, check |
| M45 | `nk_sched_gap.sv` | 160 | control | invert condition | `test-top-rc_long_gap` | killed, check |
| M46 | `nk_sync_regs.sv` | 126 | control | invert condition | `test-nk_sync` | killed, assertion in nk_sync_cycle |
| M47 | `nk_csr.sv` | 366 | control | invert condition | `test-nk_csr` | killed, check |
| M48 | `nk_lookup.sv` | 346 | control | stuck-at 0 | `test-nk_lookup` | killed, check |
| M49 | `nk_ingress_pipe.sv` | 358 | other | stuck-at 1 | `test-top-window_edge` | killed, check |
| M50 | `nk_sched_port.sv` | 198 | other | stuck-at 1 | `test-top-sched_swap` | killed, check |
| M51 | `nk_sync_mid.sv` | 308 | other | stuck-at 0 | `test-nk_sync` | killed, check |

Of the 30 rows, 28 were killed. The two waived rows (M09 and M21) survived,
which their waivers allow for. The rows took 18.1 minutes of wall time and
94.8 CPU-minutes, on a machine loaded to about twice its cores.
