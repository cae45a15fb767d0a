# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line faults planted in
the RTL to show that the named test catches them. They are never part of the
product. Each row is applied to its own copy of the tree, built on the build
that its test uses and run against that test. The verdict rules, the draw and
the builds of the copies are given in section 3 of the Verification Plan.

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

The table below gives each row of the last run of the whole table, made on
this release's RTL outside CI, with the script that came before the present
one, three rows at a time and one compile job per copy. The named tests had
passed on the unmodified tree in separate runs of the same tree. The CPU time
runs from the copy to the verdict. The files compiled are the generated C++
files of the chip model or of the unit bench that the fault changed, compiled
unoptimized (-O0) above 4 MB. The build lines of the nk_lookup bench were not
recorded in that run.

| Row | Test | Build | Verdict | CPU s | Files compiled | Cause |
|---|---|---|---|---|---|---|
| M04 | `test-top-full_load` | default | killed | 114 | 15 (28.6 MB, -O0, 1 static members) | assertion in nk_mac_rx_core |
| M05 | `test-nk_buffer` | unit bench | killed | 39 | 1 | check |
| M06 | `test-nk_buffer` | unit bench | killed | 74 | 1 | check |
| M07 | `test-nk_buffer` | unit bench | killed | 37 | 1 | check |
| M08 | `test-nk_csr` | unit bench | killed | 24 | 3 (1.6 MB) | check |
| M09 | `test-top-drops` | default | waived | 125 | 1 (1.4 MB) |  |
| M10 | `test-nk_csr` | unit bench | killed | 22 | 2 (0.9 MB) | cycle watchdog |
| M11 | `test-top-full_load` | default | killed | 73 | 2 (3.5 MB) | assertion in nk_ingress_port |
| M12 | `test-top-smoke` | default | killed | 112 | 3 (2.9 MB) | check |
| M17 | `test-nk_queue` | unit bench | killed | 40 | 2 (0.8 MB) | check |
| M18 | `test-top-drops` | default | killed | 88 | 4 (9.4 MB, -O0) | assertion in nk_ingress_port |
| M19 | `test-nk_lookup` | unit bench | killed | 37 | not recorded | check |
| M20 | `test-top-drops` | default | killed | 66 | 1 (1.4 MB) | check |
| M21 | `test-top-full_load` | default | waived | 147 | 3 (5.6 MB, -O0) |  |
| M23 | `test-top-mac_tx_short` | default | killed | 141 | 3 (4.5 MB, -O0) | check |
| M24 | `test-top-smoke` | default | killed | 285 | 29 (42.1 MB, -O0, 123 static members) | check |
| M26 | `test-top-policing` | default | killed | 175 | 20 (38.1 MB, -O0) | check |
| M31 | `test-top-full_load` | default | killed | 75 | 4 (5.3 MB, -O0) | check |
| M35 | `test-nk_sync` | unit bench | killed | 61 | 1 | check |
| M36 | `test-top-slew_dispatch` | default | killed | 203 | 1 (1.4 MB) | check |
| M39 | `test-top-host_rings` | default | killed | 95 | 4 (9.0 MB, -O0) | assertion in nk_host_tx |
| M40 | `test-top-sched_readback` | default | killed | 172 | 29 (46.8 MB, -O0, 98 static members) | check |
| M42 | `test-nk_sync` | unit bench | killed | 23 | 1 | check |
| M43 | `test-top-host_rings` | default | killed | 288 | 1 (1.4 MB) | check |
| M45 | `test-top-rc_long_gap` | default | killed | 187 | 1 (2.5 MB) | check |
| M46 | `test-nk_sync` | unit bench | killed | 19 | 1 | assertion in nk_sync_regs |
| M47 | `test-nk_csr` | unit bench | killed | 9 | 1 (0.8 MB) | check |
| M48 | `test-nk_lookup` | unit bench | killed | 15 | not recorded | check |
| M49 | `test-top-window_edge` | default | killed | 135 | 1 (1.4 MB) | check |
| M50 | `test-top-sched_swap` | default | killed | 82 | 5 (8.5 MB, -O0) | check |
