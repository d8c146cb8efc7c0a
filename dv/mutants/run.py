#!/usr/bin/env python3
"""Run the rows of dv/mutants/mutants.tsv, one build per bench for all of its rows.

In one copy of rtl/ and dv/ under build/mutants/tree/, the line of every row applies the row's
new text only while the row is selected, on the smallest bracketed group of the statement that
holds every changed character, else the right-hand side of its assignment:

    old:      if (!rst_n) begin
    new:      if (!(!rst_n)) begin
    in copy:  if ((rh_mutant_pkg::selected == 6) ? (!(!rst_n)) : (!rst_n)) begin

Each bench that a row names is built once in the copy, without coverage, and runs each row's
test with no row selected (the control, which must pass), then as <run>__M<id> with +mutant=<id>
and a watchdog of WATCHDOG_FACTOR times the control's clock cycles plus WATCHDOG_MARGIN.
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
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import known_failures  # noqa: E402
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
TREE = WORK / "tree"
WATCHDOG_FACTOR = 3
WATCHDOG_MARGIN = 10_000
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

// Counts the bench's clock cycles, and stops the run at +mutant_cycles=<limit>.
module rh_mutant_watchdog (
    input logic clk
);
  longint unsigned cycles = 0;
  longint unsigned limit = 0;
  initial void'($value$plusargs("mutant_cycles=%d", limit));
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (limit != 0 && cycles == limit) begin
      $display("TEST FAILED: mutant watchdog expired after %0d cycles", cycles);
      $finish;
    end
  end
  final $display("mutant watchdog: %0d cycles", cycles);
endmodule

bind tb rh_mutant_watchdog u_mutant_watchdog (.clk(clk));
"""


def read_table():
    rows = []
    for text in TABLE.read_text().splitlines():
        if text.strip() and not text.startswith(("#", "id\t")):
            fields = text.split("\t")
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def statement_end(lines, start):
    """Index of the last line of the statement that starts at lines[start]."""
    head = lines[start].strip()
    endings = ((",", ")") if head.startswith(".") else
               ("begin", ";") if re.match(r"(end\s+else\s+)?if\b", head) else (";",))
    depth = 0
    for end in range(start, min(start + 20, len(lines))):
        code = re.sub(r"//.*", "", lines[end]).rstrip()
        depth += code.count("(") - code.count(")")
        if depth <= 0 and code.endswith(endings):
            return end
    return start


def depths(text):
    """Bracket depth before each character of text."""
    depth, found = 0, []
    for char in text:
        depth -= char in ")]}"
        found.append(depth)
        depth += char in "([{"
    return found


def wrap(old, new, selector):
    """The statement with the row's change applied only under selector."""
    prefix = len(os.path.commonprefix([old, new]))
    suffix = len(os.path.commonprefix([old[prefix:][::-1], new[prefix:][::-1]]))
    first, last, shift = prefix, len(old) - suffix, len(new) - len(old)

    # The smallest round-bracketed group of both texts that holds the change
    def groups(text):
        found, stack = [], []
        for index, char in enumerate(text):
            if char in "([{":
                stack.append(index)
            elif char in ")]}" and stack:
                found.append((stack.pop(), index))
        return found

    def plain(inner):
        level = depths(inner)
        return not any(char == "," and level[index] == 0 for index, char in enumerate(inner))

    new_groups = {(a, b - shift) for a, b in groups(new)
                  if new[a] == "(" and a < first and b >= len(new) - suffix}
    for a, b in sorted(groups(old), key=lambda group: group[1] - group[0]):
        if old[a] == "(" and a < first and b >= last and plain(old[a + 1:b]) and \
                (a, b) in new_groups:
            arm = new[a:b + 1 + shift].replace("\n", " ")
            return old[:a] + f"(({selector}) ? " + arm + " : " + old[a:b + 1] + ")" + old[b + 1:]

    # Else the whole right-hand side of the assignment, at bracket depth 0
    level = depths(old)
    at = next((index + 1 + (old[index] == "<") for index in range(len(old)) if level[index] == 0
               and (old[index:index + 2] == "<=" or (old[index] == "=" and
                    old[index + 1:index + 2] != "=" and old[index - 1:index] not in "=!<>"))),
              None)
    end, new_end = old.rstrip().rstrip(";"), new.rstrip().rstrip(";")
    if at is not None and old[:at] == new[:at] and at <= first and \
            new[len(new_end):] == old[len(end):]:
        arm = new_end[at:].strip().replace("\n", " ")
        return old[:at] + f" ({selector}) ? ({arm}) : ({end[at:].strip()})" + old[len(end):]
    raise ValueError(f"no bracketed group or assignment holds the change of '{old.strip()}'")


def apply_rows(rows):
    """Copy the tree and rewrite every row's line; rows that cannot be applied are returned."""
    shutil.rmtree(TREE, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", TREE / "rtl")
    shutil.copytree(ROOT / "dv", TREE / "dv")
    (TREE / "dv" / "mutants" / "rh_mutant_pkg.sv").write_text(PACKAGE)
    problems = {}
    by_file = collections.defaultdict(list)
    for row in rows:
        by_file[row["file"]].append(row)
    for name, file_rows in by_file.items():
        lines = (TREE / name).read_text().split("\n")
        for row in file_rows:
            # The line nearest to the drawn one that reads as the old text
            near = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
            if not near:
                problems[row["id"]] = "gone"
                continue
            at = min(near, key=lambda index: abs(index + 1 - int(row["line"])))
            if at + 1 != int(row["line"]):
                print(f"moved    {row['id']} {name}:{row['line']} is now line {at + 1}")
            end = statement_end(lines, at)
            indent = re.match(r"\s*", lines[at])[0]
            try:
                text = wrap("\n".join(lines[at:end + 1]),
                            "\n".join([indent + row["new"]] + lines[at + 1:end + 1]),
                            f"rh_mutant_pkg::selected == {int(row['id'][1:])}")
            except ValueError as error:
                problems[row["id"]] = f"not applied: {error}"
                continue
            lines[at:end + 1] = text.split("\n")
            print(f"applied  {row['id']} {name}:{at + 1}: {text.strip()}")
        (TREE / name).write_text("\n".join(lines))
    for listing in TREE.glob("dv/**/files.f"):
        listing.write_text("dv/mutants/rh_mutant_pkg.sv\n" + listing.read_text())
    return problems


def run_tests(names, timeout, log_name, options):
    """Results of the named runs in the copy, by the copy's test runner."""
    if not names:
        return {}
    log = WORK / log_name
    with open(log, "w") as handle:
        subprocess.run([sys.executable, str(TREE / "dv" / "scripts" / "run_tests.py"),
                        "--timeout", str(timeout), *options, *names], cwd=TREE,
                       env=dict(os.environ, RH_COVERAGE="0", RH_BUILD_DIR="build"),
                       stdout=handle, stderr=subprocess.STDOUT)
    results = {}
    for text in log.read_text().splitlines():
        found = re.match(r"(PASS|FAIL|KNOWN) (\S+?)(:| |$)(.*)", text)
        if found:
            results[found[2]] = (found[1], found[4].strip())
        elif text.startswith("TIME "):
            print(text)
    return results


def control_cycles(test):
    """Clock cycles of a control run, from the watchdog's line in its log."""
    log = TREE / "build" / "sim" / test.split(".")[0] / f"{test}.log"
    found = re.findall(r"^mutant watchdog: (\d+) cycles", log.read_text(errors="replace"), re.M)
    return int(found[-1]) if found else None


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
            if row["note"].startswith("waived") or row["ci"] != "yes":
                print(f"{row['id']} " + (row["note"] if row["note"].startswith("waived") else
                                         f"not run: unit {row['unit']} is not in CI"))
        rows = [row for row in rows if row["ci"] == "yes" and not row["note"].startswith("waived")]
    if not rows:
        print("no row selected")
        return 1

    problems = apply_rows(rows)
    if opts.apply_only:
        for key, value in problems.items():
            print(f"{key}: {value}")
        return 0

    # The controls first: each row's test with no row selected, in the runs files of the copy
    tests = {}
    for row in rows:
        bench, run = row["test"].split(".", 1)
        runs = TREE / "dv" / ("top" if bench == "top" else f"unit/{bench}") / "runs"
        arguments = {words[0]: words[1:] for words in
                     (text.split("#", 1)[0].split() for text in runs.read_text().splitlines())
                     if words}
        if row["id"] in problems:
            continue
        if run not in arguments:
            problems[row["id"]] = f"no run {row['test']} in the runs file"
            continue
        tests[row["test"]] = (runs, arguments[run])
    results = run_tests(sorted(tests), opts.timeout, "control.log", [])

    # Then each row whose control passed, stopped at a watchdog sized from the control's cycles
    selected, limits = [], {}
    for row in rows:
        if row["test"] not in tests or results.get(row["test"], ("",))[0] != "PASS":
            continue
        cycles = control_cycles(row["test"])
        if cycles is None:
            results[row["test"]] = ("FAIL", "no cycle count in its log")
            continue
        limits[row["id"]] = (WATCHDOG_FACTOR * cycles + WATCHDOG_MARGIN, cycles)
        runs, arguments = tests[row["test"]]
        with open(runs, "a") as handle:
            handle.write(f"\n{row['test'].split('.', 1)[1]}__{row['id']} {' '.join(arguments)} "
                         f"+mutant={int(row['id'][1:])} +mutant_cycles={limits[row['id']][0]}\n")
        print(f"watchdog {row['id']}: {limits[row['id']][0]} cycles, control {row['test']} "
              f"ran {cycles}")
        selected.append(f"{row['test']}__{row['id']}")
    if selected:
        results.update(run_tests(selected, opts.timeout, "run.log", ["--built"]))

    # The copy's build and run seconds go into the main record as mutants:<step>
    times = TREE / "build" / "sim" / "times.txt"
    if times.exists():
        (ROOT / "build" / "sim").mkdir(parents=True, exist_ok=True)
        with open(ROOT / "build" / "sim" / "times.txt", "a") as handle:
            handle.writelines(f"mutants:{line}\n" for line in times.read_text().splitlines())

    # A row listed in dv/known_failures.txt as mutant.<id> is reported but does not fail, while
    # its result line matches the listed expression
    known = {name.split(".", 1)[1]: entry for name, entry in known_failures.read().items()
             if name.startswith("mutant.")}
    lines, killed, listed = [], 0, 0
    for row in rows:
        build = results.get(f"{row['test'].split('.')[0]}.build")
        control = results.get(row["test"]) or build
        mutant = results.get(f"{row['test']}__{row['id']}") or build
        if row["id"] in problems:
            line = f"{problems[row['id']].split(':')[0]:<8} {row['id']}: {problems[row['id']]}"
        elif control is None or control[0] != "PASS":
            line = (f"control  {row['id']}: the control run {row['test']} did not pass "
                    f"({control[1] if control else 'no result'}), so no kill can count")
        elif mutant is None:
            line = f"survived {row['id']}: no result from {row['test']}"
        elif mutant[0] == "FAIL" and "exit" in mutant[1]:
            line = f"killed   {row['id']} by {row['test']}"
            log = TREE / "build" / "sim" / row["test"].split(".")[0] / \
                f"{row['test']}__{row['id']}.log"
            if "mutant watchdog expired" in log.read_text(errors="replace"):
                line += (f" (watchdog at {limits[row['id']][0]} cycles, control ran "
                         f"{limits[row['id']][1]})")
        elif mutant[0] == "PASS":
            line = f"survived {row['id']}: {row['test']} passes with the mutant"
        else:
            line = f"survived {row['id']}: no kill from {row['test']} ({mutant[1]})"
        killed += line.startswith("killed")
        if row["id"] in known and not line.startswith("killed") and \
                known[row["id"]][0].search(line):
            listed += 1
            line += f"; known issue: {known[row['id']][1]}"
        elif row["id"] in known:
            line += "  (listed as a known failure, now killed)"
        lines.append(line)
    (WORK / "results.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"{killed} killed, {len(rows) - killed} not killed, {listed} of them listed in "
          f"dv/known_failures.txt")
    return 0 if killed + listed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
