#!/usr/bin/env python3
"""Run the rows of dv/mutants/mutants.tsv, one build per bench for all of its rows.

One copy of rtl/ and dv/ is made under build/mutants/tree/. In it, the line of every row run is
rewritten so that the row's new text applies only while that row is selected:

    old:      if (!rst_n) begin
    new:      if (!(!rst_n)) begin
    in copy:  if ((rh_mutant_pkg::selected == 6) ? (!(!rst_n)) : (!rst_n)) begin

The changed part is the smallest bracketed group of the statement that holds every changed
character, else the right-hand side of its assignment, so the new text keeps the meaning it has
on its own. rh_mutant_pkg::selected is the plusarg +mutant=<number of the row>, 0 without it.

Each bench of a row is built once in the copy (without coverage) and runs, sharing the job
slots of dv/scripts/run_tests.py:
- the control: each row's test with no row selected, which must pass, so that a kill can only
  come from the fault;
- each row's test as its own run <run>__M<id> with +mutant=<id>.

A row is killed when its run fails through the test (a check, an assertion or the cycle
watchdog) and its control passed. It survived when its run passed or reached the wall-clock
limit. A row whose old text is on no line of its file is gone.
"""
import argparse
import collections
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
TREE = WORK / "tree"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "ci", "note"]
PACKAGE = """// Selects the mutant row of this copy: +mutant=<number of the row>, 0 for none.
package rh_mutant_pkg;
  function automatic int unsigned pick();
    int unsigned value = 0;
    void'($value$plusargs("mutant=%d", value));
    return value;
  endfunction
  int unsigned selected = pick();
endpackage
"""


def read_table():
    rows = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or text.startswith("id\t") or not text.strip():
            continue
        fields = text.split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def number(row):
    return int(row["id"].lstrip("M"))


def statement_end(lines, start):
    """Index of the last line of the statement that starts at lines[start]."""
    head = lines[start].strip()
    if head.startswith("."):
        endings = (",", ")")        # a port connection
    elif re.match(r"(end\s+else\s+)?if\b", head):
        endings = ("begin", ";")
    else:
        endings = (";",)            # an assignment
    depth = 0
    for end in range(start, min(start + 20, len(lines))):
        code = re.sub(r"//.*", "", lines[end]).rstrip()
        depth += code.count("(") - code.count(")")
        if depth <= 0 and code.endswith(endings):
            return end
    return start


def groups(text):
    """Every bracketed group of text as (open, close) positions, close included."""
    found, stack = [], []
    for index, char in enumerate(text):
        if char in "([{":
            stack.append(index)
        elif char in ")]}" and stack:
            found.append((stack.pop(), index))
    return found


def assignment(text):
    """Position just after the assignment operator at bracket depth 0, else None."""
    depth = 0
    index = 0
    while index < len(text):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and text[index + 1:index + 2] != "=" and \
                (index == 0 or text[index - 1] not in "=!<>"):
            return index + 1
        elif depth == 0 and text[index:index + 2] == "<=":
            return index + 2
        index += 1
    return None


def top_level_comma(text):
    depth = 0
    for char in text:
        depth += char in "([{"
        depth -= char in ")]}"
        if char == "," and depth == 0:
            return True
    return False


def wrap(old, new, selector):
    """The statement with the row's change applied only under selector."""
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix
           and old[len(old) - 1 - suffix] == new[len(new) - 1 - suffix]):
        suffix += 1
    first, last = prefix, len(old) - suffix          # changed part of old, last excluded
    shift = len(new) - len(old)
    # The smallest round-bracketed group of both texts that holds the change
    old_groups = [(a, b) for a, b in groups(old) if old[a] == "(" and a < first and b >= last
                  and not top_level_comma(old[a + 1:b])]
    new_groups = {(a, b - shift) for a, b in groups(new)
                  if new[a] == "(" and a < first and b >= len(new) - suffix}
    for a, b in sorted(old_groups, key=lambda group: group[1] - group[0]):
        if (a, b) in new_groups:
            arm = new[a:b + 1 + shift].replace("\n", " ")
            return old[:a] + f"(({selector}) ? " + arm + " : " + old[a:b + 1] + ")" + old[b + 1:]
    # Else the whole right-hand side of the assignment
    at = assignment(old)
    end = old.rstrip().rstrip(";")
    if at is not None and old[:at] == new[:at] and at <= first:
        new_end = new.rstrip().rstrip(";")
        tail = old[len(end):]
        if new[len(new_end):] == tail:
            arm = new_end[at:].strip().replace("\n", " ")
            return old[:at] + f" ({selector}) ? ({arm}) : ({end[at:].strip()})" + tail
    raise ValueError(f"no bracketed group or assignment holds the change of '{old.strip()}'")


def apply_rows(rows):
    """Copy the tree and rewrite every row's line; rows that cannot be applied are returned."""
    if TREE.exists():
        shutil.rmtree(TREE)
    TREE.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", TREE / "rtl")
    shutil.copytree(ROOT / "dv", TREE / "dv")
    (TREE / "dv" / "mutants" / "rh_mutant_pkg.sv").write_text(PACKAGE)
    problems = {}
    by_file = collections.defaultdict(list)
    for row in rows:
        by_file[row["file"]].append(row)
    for name, file_rows in by_file.items():
        path = TREE / name
        lines = path.read_text().split("\n")
        for row in file_rows:
            near = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
            if not near:
                problems[row["id"]] = "gone"
                continue
            at = min(near, key=lambda index: abs(index + 1 - int(row["line"])))
            if at + 1 != int(row["line"]):
                print(f"moved    {row['id']} {name}:{row['line']} is now line {at + 1}")
            end = statement_end(lines, at)
            old = "\n".join(lines[at:end + 1])
            indent = re.match(r"\s*", lines[at])[0]
            new = "\n".join([indent + row["new"]] + lines[at + 1:end + 1])
            try:
                text = wrap(old, new, f"rh_mutant_pkg::selected == {number(row)}")
            except ValueError as error:
                problems[row["id"]] = f"not applied: {error}"
                continue
            lines[at:end + 1] = text.split("\n")
            print(f"applied  {row['id']} {name}:{at + 1}: {text.strip()}")
        path.write_text("\n".join(lines))
    # Every bench compiles the package first
    for listing in TREE.glob("dv/**/files.f"):
        listing.write_text("dv/mutants/rh_mutant_pkg.sv\n" + listing.read_text())
    return problems


def bench_folder(bench):
    return TREE / "dv" / ("top" if bench == "top" else f"unit/{bench}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="rows to run (all rows marked for CI by default)")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--apply-only", action="store_true", help="make the copy and stop")
    opts = parser.parse_args()

    rows = read_table()
    if opts.ids:
        rows = [row for row in rows if row["id"] in opts.ids]
    else:
        for row in rows:
            if row["note"].startswith("waived"):
                print(f"{row['id']} {row['note']}")
            elif row["ci"] != "yes":
                print(f"{row['id']} not run: unit {row['unit']} is not in CI")
        rows = [row for row in rows if row["ci"] == "yes" and not row["note"].startswith("waived")]
    if not rows:
        print("no row selected")
        return 1

    problems = apply_rows(rows)
    live = [row for row in rows if row["id"] not in problems]
    if opts.apply_only:
        for key, value in problems.items():
            print(f"{key}: {value}")
        return 0

    # One run per row with its row selected, and the control runs; the runs files of the copy
    # get the new runs
    selected = set()
    by_bench = collections.defaultdict(list)
    for row in live:
        by_bench[row["test"].split(".", 1)[0]].append(row)
    for bench, bench_rows in by_bench.items():
        runs_file = bench_folder(bench) / "runs"
        arguments = {}
        for text in runs_file.read_text().splitlines():
            text = text.split("#", 1)[0].strip()
            if text:
                arguments[text.split()[0]] = text.split()[1:]
        added = []
        for row in bench_rows:
            run = row["test"].split(".", 1)[1]
            if run not in arguments:
                problems[row["id"]] = f"no run {row['test']} in the runs file"
                continue
            selected.add(row["test"])
            added.append(f"{run}__{row['id']} {' '.join(arguments[run])} +mutant={number(row)}")
            selected.add(f"{bench}.{run}__{row['id']}")
        runs_file.write_text(runs_file.read_text() + "\n" + "\n".join(added) + "\n")

    env = dict(os.environ, RH_COVERAGE="0", RH_BUILD_DIR="build")
    # The mutant builds are compiled as the test builds are, without coverage; their runs are
    # few, so the slow-path code stays at -O0
    log = WORK / "run.log"
    with open(log, "w") as handle:
        subprocess.run([sys.executable, str(TREE / "dv" / "scripts" / "run_tests.py"),
                        "--timeout", str(opts.timeout), *sorted(selected)],
                       cwd=TREE, env=env, stdout=handle, stderr=subprocess.STDOUT)
    # The mutant builds' and runs' seconds go into the main record too, as mutants:<step>
    times = TREE / "build" / "sim" / "times.txt"
    if times.exists():
        (ROOT / "build" / "sim").mkdir(parents=True, exist_ok=True)
        with open(ROOT / "build" / "sim" / "times.txt", "a") as handle:
            handle.write("".join(f"mutants:{line}\n" for line in times.read_text().splitlines()))
    results = {}
    for text in log.read_text().splitlines():
        found = re.match(r"(PASS|FAIL|KNOWN) (\S+?)(:| |$)(.*)", text)
        if found:
            results[found[2]] = (found[1], found[4].strip())
        elif text.startswith("TIME "):
            print(text)

    # A row listed in dv/known_failures.txt as mutant.<id> is reported but does not fail the
    # target, as a listed run does not fail make test
    known = {}
    for text in (ROOT / "dv" / "known_failures.txt").read_text().splitlines():
        if text.startswith("mutant."):
            name, _, why = text.partition(" ")
            known[name.split(".", 1)[1]] = why.strip()
    lines = []
    killed = 0
    for row in rows:
        bench = row["test"].split(".", 1)[0]
        if row["id"] in problems:
            lines.append(f"{problems[row['id']].split(':')[0]:<8} {row['id']}: "
                         f"{problems[row['id']]}")
            continue
        control = results.get(row["test"]) or results.get(f"{bench}.build")
        mutant = results.get(f"{row['test']}__{row['id']}") or results.get(f"{bench}.build")
        if control is None or control[0] != "PASS":
            lines.append(f"control  {row['id']}: the control run {row['test']} did not pass "
                         f"({control[1] if control else 'no result'}), so no kill can count")
        elif mutant is None:
            lines.append(f"survived {row['id']}: no result from {row['test']}")
        elif mutant[0] == "FAIL" and "exit" in mutant[1]:
            killed += 1
            lines.append(f"killed   {row['id']} by {row['test']}")
        elif mutant[0] == "PASS":
            lines.append(f"survived {row['id']}: {row['test']} passes with the mutant")
        else:
            lines.append(f"survived {row['id']}: no kill from {row['test']} ({mutant[1]})")
    listed = 0
    for index, line in enumerate(lines):
        row_id = line.split()[1].rstrip(":")
        if row_id in known and not line.startswith("killed"):
            listed += 1
            lines[index] = f"{line}; known issue: {known[row_id]}"
        elif row_id in known:
            lines[index] = f"{line}  (listed as a known failure, now killed)"
    (WORK / "results.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"{killed} killed, {len(rows) - killed} not killed, {listed} of them listed in "
          f"dv/known_failures.txt")
    return 0 if killed + listed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
