# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line faults planted in
the RTL to show that the named test catches them. They are never part of the
product. `make mutants` applies each row to its own copy of the tree, builds
the copy on the build that the row's test uses and runs that test there.

## 1 Verdicts

Each row's verdict comes from its test's own result in the copy. The test is
stopped at its first reported failure, because every `FAIL` line of the
testbenches is also counted in the test's closing count. The verdicts are
listed in the table below.

| Verdict | Meaning |
|---|---|
| killed | the test failed after its simulation ran: a failed check, an assertion, the testbench's cycle watchdog or its final count |
| survived | the test passed; the row needs a killing test or an equivalence proof |
| waived | a survivor listed in `waivers.tsv` with its reason (at most two) |
| not judged | the row's test fails on the unmodified tree |
| known issue | the row's test is listed in `dv/known_issues.tsv` |
| no build | Verilator rejected the copy's source, with its error |
| gone | the row's text is no longer in its file; the row moves to `removed.tsv` |
| timeout | the row reached the fixed wall-clock limit of `scripts/mutants.py` (3,600 s) |
| no verdict | the simulation ended on a signal, or the build failed without a Verilator error (for example in gcc) |

The target fails on any row that is not killed, waived or gone. A build error,
a crash and a time-out are never a kill and never a pass. The lint at the draw
refuses a fault that does not build, so a copy that does not build fails the
target with its error, and the row stays in the table. A row
is judged only when its test passes on the unmodified tree. Inside `make ci`
that result comes from the same run. Alone, the target first runs the needed
tests in the tree itself. Rows proved equivalent or harmless (`make
formal-equiv`, `make formal-buffer-tail`) stay in `removed.tsv` with the proof
that settles them.

## 2 Builds

A row runs on the smallest build that holds its test. A unit test builds its
own bench. A top-level test runs on the chip build that `TOP_CONFIG_<target>`
names in the make files, which `make mutant-builds` lists, so a test that
moves to a reduced build takes its rows along. A chip build that the tree does
not hold yet is built there once, before the rows.

A copy builds on the objects that the tree's own build left. In the copy
`VERILATOR` points to `scripts/mutants.py verilate`, which runs Verilator
without its build step on one thread (which gives the same files as the
tree's build) and compares the generated files with those of the same build
folder in the tree. Every object whose C++ file (and every file it includes)
is unchanged is copied from there, so only the files that hold the changed
logic are compiled. Changed C++ above 4 MB, which only the chip model reaches,
is compiled unoptimized, because gcc takes about four times as long at `-O1`
and the run to the first failure is short.

Every file of the chip model includes its class header, so a change there
would compile the whole model. A one-line fault changes that header in three
ways. Signals that Verilator can now drop leave it, new temporaries join it,
and its numbered temporaries (`__VdfgRegularize_...`) are numbered afresh, so
that a name can return with another type. The copy is therefore compiled
against the header of the tree's build, changed as follows:

- A member that the fault removed stays, as unused storage.
- A member that the fault added is declared static and defined in a file of
  its own (`<class>__Mutant__Slow.cpp`).
- A member whose name the tree's build gives another type is renamed in the
  copy's C++ (suffix `__Vmutant`), so every file that uses it compiles again.

The class layout thus stays that of the tree's build, so the copied objects
still fit, and every name in the copy refers to storage of its own type. A
static member is the same storage as a member here, because the testbench
holds exactly one model. A header that changed in any other way (a new
structure type, a new class handle) compiles the whole model with the build's
flags, because an unoptimized model runs several times slower. A copy also
builds from scratch when the tree holds no build of that folder, or when its
generated makefiles differ.

The merged header was checked on row M40, whose copy compiles 29 files and
makes 98 members static. Run against `test-top-smoke`, which never reads the
schedule back, that copy wrote the same simulation log as the tree's build
(731 checks passed, 0 failed).

## 3 Drawing

`make mutants-draw` first moves rows whose text is gone to `removed.tsv`, then
draws new lines with shuf from a fixed seed until the table holds 30 live rows,
half of them in control logic. A drawn fault that fails the lint of either
shipped build goes to `removed.tsv` as not building, and another line is drawn.
Draws only ever add rows. After RTL changes are merged, the draw is run again,
the table is committed, and the new rows are then run with `make mutants`.
A row's test is changed to a shorter one only after a run of the row against
that test killed it (`scripts/mutants.py run --only <id> --target <test>`).

## 4 Last run

The table below gives each row of the last run of the whole table, made with
`scripts/mutants.py run --jobs 3 --build-jobs 1` (the command of `make
mutants` with its jobs limited) on this release's RTL, outside CI. The named
tests had passed on the unmodified tree in separate runs of the same tree.
The CPU time runs from the copy to the verdict, and the files compiled are
the chip model's or the unit bench's generated C++ files that the fault
changed, unoptimized (-O0) above 4 MB. The build lines of the nk_lookup bench
were not recorded in that run.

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
