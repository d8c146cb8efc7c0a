# Mutation testing

We check the unit benches by planting one-line faults in the RTL and running the test that should catch each one. The faults are deliberate test bugs kept in one committed table, `mutants.tsv`. Each row is applied to a copy of `rtl/` and `dv/` under `build/mutants/<id>/`, and the product RTL is never edited.

## Running

`make mutants` runs `run.sh`, which takes every row marked for CI that is not waived, copies the tree for it, replaces the row's line with its new text (when edits have moved that line, the line nearest to it that reads as the old text, and the run says so) and runs the row's test in the copy with `dv/scripts/run_tests.py`. All rows start at once and share one GNU make job server with a slot per core (the one named by `RH_JOB_SLOTS` when it is set), so the builds and runs together keep every core busy and no more. A mutant of the top-level bench is built without C++ optimization, because that build compiles in less than half the time and the slower single run costs less than the time saved. Unit benches keep the usual optimization, because without it their runs take several times longer and can reach the wall-clock limit of 600 s. `run.sh M32 M35` runs only the rows named.

| Result | Meaning |
| --- | --- |
| killed | the test failed with the mutant in place (an assertion, a check or the cycle watchdog) |
| survived | the test passed, timed out on the wall clock, or the mutant did not build |
| gone | no line of the file reads as the row's old text |

The target fails unless every row it runs is killed.

## Table

The comment lines at the top record each draw with its commit and seed, and each row that left the table with its reason.

| Column | Contents |
| --- | --- |
| id | row name (`M01` on), never reused |
| unit | RTL folder the line belongs to |
| class | `control` or `datapath` |
| file, line | path and line number at the draw |
| operator | fault operator that made the new text |
| old, new | the line as drawn, and with the fault, without indentation |
| test | catching run as `<bench>.<run>` |
| ci | `yes` once every bench of the unit passes |
| note | waiver or retargeting reason, else empty |

The table is committed before any of its rows is run. A row leaves the table only when it does not build or its line is gone, and a later draw only adds rows. At most two rows may be waived, each with its reason in the note.

## Drawing

`draw.py` adds rows until the table holds 30. It reads the RTL of a commit (`--commit`, HEAD by default), not the working tree, and takes as candidates every statement line of a unit's RTL that a bench compiles, leaving out checkers, packages, the macro models and the top-level wiring in `rtl/top/`. The lines are shuffled once with `shuf`, fed from SHA-256 in counter mode over the seed, so a draw is reproducible. The 30 rows are shared among the units by lines of RTL, and each unit's share is split between control lines (an `if`, or a state, handshake, counter or enable signal) and datapath lines, so that the table holds 15 of each.

Each line takes its fault from this fixed list, starting at the line's place in the shuffled order and using the first operator that changes it:

- `invert_condition`: negate an `if` condition, or swap `==` and `!=`
- `swap_and_or`: swap `&&` and `||`
- `off_by_one_compare`: swap `<` and `<=`, or `>` and `>=`
- `off_by_one_constant`: add one to a decimal constant
- `drop_or_term`: drop the last term of an OR
- `enable_to_one`: tie a valid, enable or request to `1'b1`
- `swap_mux_operands`: swap the arms of a `?:`
- `stuck_at_zero`: assign `'0`

A fault is kept only when Verilator still reads its bench without an error. The row names the first run of the smallest bench that compiles the file. A unit with no bench of its own (the filter unit) is tested in the top-level bench, and its row names the first top-level run whose name starts with the unit's name (`top.filter_predicates`). A row that survives there is pointed at a run of the unit's benches that kills it, with the first run named in the note, or it gets a new test in the unit's bench.
