# Mutation testing

We check the unit benches by planting one-line faults in the RTL and running the test that should catch each one. The faults live in one committed table, `dv/mutants/mutants.tsv`. Every row is applied to a private copy of the repository under `build/mutants/<id>/`, and the product RTL is never edited.

## Running

```
python3 dv/mutants/run_mutants.py
```

This copies `rtl/`, `dv/` and the Makefile of the working tree, applies each row in CI to its own copy, builds the row's bench there once and runs the named run. The builds use the copy's own `dv/scripts/run_tests.py`, so the Verilator flags and the pass rule are the same as in `make test`. With `--baseline` each catching test is also run once on an unmutated copy, and a row whose test fails there is reported as failed, since its kill would mean nothing. CI leaves this to `make test` to save the extra builds.

| Option | Effect |
| --- | --- |
| `M07 M12` | Run only these rows, in CI or not |
| `--all` | Also run the rows of units not yet in CI |
| `--commit REV` | Copy a commit instead of the working tree |
| `--jobs N` | Parallel builds and runs, `os.cpu_count()` by default |
| `--timeout S` | Wall-clock limit of one run, 600 s by default |
| `--baseline` | Also run each catching test without its mutant |

The script prints one line per row and ends with `N passed, N failed`. It exits non-zero when anything failed.

| Result | Meaning | Counted as |
| --- | --- | --- |
| killed | The run failed: non-zero exit, `TEST FAILED`, an assertion or the cycle watchdog | passed |
| survived | The run passed with the mutant in place, or it timed out, or the mutant did not build | failed |
| skipped, waived | The row carries a waiver in its note | neither |
| skipped, not in CI | The unit's benches do not all pass yet | neither |
| skipped, line gone | The row's line no longer holds its old text | failed |

A mutant that does not build or times out is never a kill.

## Table

The first line of the table says that the rows are deliberate test bugs. Comment lines after it record each draw with its commit and seed.

| Column | Contents |
| --- | --- |
| id | Row name (`M01` on), never reused |
| unit | Unit the line belongs to |
| class | `control` or `datapath` |
| file, line | Repository path and line number at the draw |
| operator | Fault operator that made the new text |
| old | The line as drawn, without its indentation |
| new | The line with the fault, which replaces it in the copy |
| test | Catching run as `<bench>.<run>` |
| ci | `yes` once every bench of the unit passes |
| note | Waiver or equivalence reason, else empty |

A row is matched by its old text on its own line number. If the line has moved or changed, the row is reported as gone and must then be removed from the table.

## Drawing

```
python3 dv/mutants/draw_mutants.py
```

The draw reads the files of a commit (HEAD by default), never the working tree. It runs every bench of that commit to find the units in CI, then lists every line of unit RTL that at least one operator applies to. Checkers, packages, comments, declarations and generate headers are left out, and so is any file that no bench of its unit instantiates. The list is shuffled once with GNU `shuf`, fed from a random source that is SHA-256 in counter mode over the seed, so a draw at the same commit with the same seed gives the same table.

The 30 rows are shared among the units by their lines of RTL with the largest remainder, and each unit's share is split between control and datapath lines, so the whole draw is 15 and 15. A line is control when it is an `if` condition or when the signal it drives is a state, handshake, counter, enable or reset. The draw walks the shuffled list and takes a line when its unit and class still have room.

Each line's fault comes from this fixed list of operators, starting at the line's place in the shuffled order and taking the first one that applies:

- `invert_condition`: negate an `if` condition, or turn `==` into `!=` and back
- `swap_and_or`: swap `&&` and `||`
- `off_by_one_compare`: `<` to `<=`, `>` to `>=` and back
- `off_by_one_constant`: add one to a decimal or hex constant
- `drop_or_term`: drop one term of an `||` or `|`
- `enable_to_one`: replace an enable, valid or request with `1'b1`
- `swap_mux_operands`: swap the two arms of a `?:`
- `stuck_at_zero`: assign `'0`

Every drawn mutant is verilated with its bench before it goes into the table. One that does not build is dropped and the next line of its unit and class is taken instead. A later draw only adds rows, filling the places left by removed rows or by units that had no RTL before. It keeps the rows already there and skips their lines.

## Survivors

The catching run is chosen before any run, from scenario words on the line (abort, reset, error and the like) or else the bench's default run, so it can miss. When another run of the unit's own benches kills a survivor, the row is pointed at that run and its note records the run it first named.

Otherwise a survivor gets a new test in a bench of its own, `dv/unit/mutant_<unit>/`, and its row then names that test, or it is shown to be equivalent with eqy or mcy and the note says how. At most two rows may be waived, each with its reason in the note.
