# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line faults planted in
the RTL to show that the named test catches them. They are never part of the
product. `make mutants` applies each row to its own copy of the tree, builds
the copy and runs the row's test there.

## Verdicts

Each row's verdict comes from its test's own result in the copy.

| Verdict | Meaning |
|---|---|
| killed | the test failed after its simulation ran: a failed check, an assertion, the testbench's cycle watchdog or its final count |
| survived | the test passed; the row needs a killing test or an equivalence proof |
| waived | a survivor listed in `waivers.tsv` with its reason (at most two) |
| not judged | the row's test fails on the unmodified tree |
| known issue | the row's test is listed in `dv/known_issues.tsv` |
| no build | the copy did not build; the row moves to `removed.tsv` |
| gone | the row's text is no longer in its file; the row moves to `removed.tsv` |
| timeout | the row reached the fixed wall-clock limit of `scripts/mutants.py` (3,600 s) |
| no verdict | the simulation ended on a signal or crashed |

The target fails on any row that is not killed, waived, gone or removed for
not building. A row is judged only when its test passes on the unmodified
tree. Inside `make ci` that result comes from the same run. Alone, the target
first runs the needed tests in the tree itself. The test stops at its first
reported failure. Rows proved equivalent or harmless (`make formal-equiv`,
`make formal-buffer-tail`) stay in `removed.tsv` with the proof that settles
them.

## Builds

A copy builds on the objects that the prebuild left in this tree. In the copy
`VERILATOR` points to `scripts/mutants.py verilate`, which runs Verilator
without its build step and compares the generated files with those of the
same build folder in this tree. Every object whose C++ file (and every file
it includes) is unchanged is copied from there, so only the files that hold
the changed logic are compiled. Changed C++ above 4 MB, which only the chip
model reaches, is compiled unoptimized, because gcc takes about four times as
long at `-O1` and the run to the first failure is short.

A fault that lets Verilator drop a signal also removes it from the model's
header, which every file includes. When the header of the copy differs from
the prebuild's only by such removed members, the prebuild's header is used
instead, so the unchanged objects still fit. A header with other changes (for
example renumbered temporaries) compiles the whole model with the prebuild's
flags, because an unoptimized model runs several times slower. The
copy builds from scratch when the tree holds no prebuild of that folder, or
when its generated makefiles differ.

A row runs on the build that its named target uses, so a test that moves to
a smaller build takes its rows along. The build with the five features left
out holds 69 MB of model C++ against 73 MB, which saves too little for rows to
name its `-min` targets.

## Drawing

`make mutants-draw` first moves rows whose text is gone to `removed.tsv`, then
draws new lines with shuf from a fixed seed until the table holds 30 live rows,
half of them in control logic. A drawn fault that fails the lint of either
shipped build goes to `removed.tsv` as not building, and another line is drawn.
Draws only ever add rows. After RTL changes are merged, the draw is run again,
the table is committed, and the new rows are then run with `make mutants`.
A row's test is changed to a shorter one only after a run of the row against
that test killed it (`scripts/mutants.py run --only <id> --target <test>`).
