# Mutation testing

We check the benches by planting one-line faults in the RTL and running the test that should catch each one. The faults are deliberate test bugs kept in one committed table, `mutants.tsv`. They are applied to a copy of `rtl/` and `dv/` under `build/mutants/tree/`, and the product RTL is never edited.

## Running

`make mutants` runs `run.sh`, which runs `run.py` on every row marked for CI that is not waived (`make mutants MUTANTS="M32 M35"` or `run.sh M32 M35` runs only the rows named). It builds each bench once for all of its rows:

1. One copy of the tree is made, and the line of every row is rewritten so that the row's new text applies only while that row is selected at run time. The smallest bracketed group of the statement that holds every changed character (else the right-hand side of its assignment) becomes `((rh_mutant_pkg::selected == N) ? <new group> : <old group>)`, so the new text keeps the meaning it has on its own. `rh_mutant_pkg::selected` is the plusarg `+mutant=N`, with N the number of the row's id, and 0 without it. When edits have moved the line, the line nearest to it that reads as the old text is taken, and the run says so.
2. `dv/scripts/run_tests.py` builds, in the copy, each bench that a row names, once and without coverage, and runs in the job slots it shares with the rest of the test command:
   - the control runs: each row's test with no row selected, which must pass, so that a kill can only come from the fault;
   - then one run `<run>__M<id>` per row whose control passed, with `+mutant=<id>` and `+mutant_cycles=<limit>`, where the limit is three times the control's clock cycles plus 10,000.

The copy binds a watchdog into every bench's `tb`. It counts the bench's clock, prints the count at the end of every run (`mutant watchdog: N cycles`), and fails the run when the count reaches `+mutant_cycles`. A fault that stalls a unit is then stopped at a few times its control's length rather than at the bench's own watchdog, which is sized for the slowest run of the bench. The limit and the control's cycles are printed for each row and beside each kill by the watchdog.

Only the benches that a row's test names are built: today the top-level bench, for the recovery controller's rows (the controller has no bench of its own) and the rows of the partitioner and the filter unit, and ten unit benches.

| Result | Meaning |
| --- | --- |
| killed | the row's run failed through the test (a check, an assertion, the bench's watchdog or the mutant watchdog) and its control passed |
| survived | the row's run passed, or reached the wall-clock limit |
| control | the control run failed or printed no cycle count, so no kill can count |
| gone | no line of the file reads as the row's old text |
| not applied | no bracketed group or assignment holds the change |

The target fails unless every row it runs is killed. The results are in `build/mutants/results.txt`.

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
| test | catching run as `<bench>.<run>`, the one that costs the least CPU: a run of the smallest bench that catches the row, or a short top-level run where that saves building a unit bench for mutants at all, because the top-level bench is built for the recovery controller's rows anyway |
| ci | `yes` once every bench of the unit passes |
| note | waiver or retargeting reason, else empty |

The table is committed before any of its rows is run. A row leaves the table only when it does not build or its line is gone, and a later draw only adds rows. At most two rows may be waived, each with its reason in the note.

## Drawing

`draw.py` adds rows until the table holds 30. It reads the RTL of a commit (`--commit`, HEAD by default), not the working tree, and takes as candidates every statement line of a unit's RTL that a bench compiles, leaving out checkers, packages, the macro models and the top-level wiring in `rtl/top/`. The lines are shuffled once with `shuf`, fed from SHA-256 in counter mode over the seed, so a draw is reproducible. The 30 rows are shared among the units by lines of RTL, and each unit's share is split between control lines (an `if`, or a state, handshake, counter or enable signal) and datapath lines, so that the table holds 15 of each.

`draw.py --unit <unit>` adds one unit's share of the 30 (as computed over every unit) on top of the table, for a unit that had none when the table was drawn: the recovery controller's rows came this way.

Each line takes its fault from this fixed list, starting at the line's place in the shuffled order and using the first operator that changes it:

- `invert_condition`: negate an `if` condition, or swap `==` and `!=`
- `swap_and_or`: swap `&&` and `||`
- `off_by_one_compare`: swap `<` and `<=`, or `>` and `>=`
- `off_by_one_constant`: add one to a decimal constant
- `drop_or_term`: drop the last term of an OR
- `enable_to_one`: tie a valid, enable or request to `1'b1`
- `swap_mux_operands`: swap the arms of a `?:`
- `stuck_at_zero`: assign `'0`

A fault is kept only when Verilator still reads its bench without an error. The row names the first run of the smallest bench that compiles the file, and for a unit with no bench of its own (the recovery controller) the first top-level run whose name starts with the unit's name. A row that survives there is pointed at a run that kills it, with the first run named in the note, or it gets a new test.
