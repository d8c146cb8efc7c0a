#!/usr/bin/env python3
"""Merge the coverage of every bench run of `make test` and report it against the targets.

Every bench is built once with Verilator's --coverage-line and --coverage-user, and each run
writes build/sim/<bench>/coverage/<run>.dat. This script merges all of them by source point
(file, line, column and kind, over every instance and every bench) and reports, per unit
(folder of rtl/) and for the whole RTL:

- lines: the source lines of every coverage block, a line covered when a block holding it ran;
- branches: each arm of an if (taken and not taken, also where no else is written), each case
  item and each arm of a ?: operator, covered when it was taken once.

The checkers (rtl/**/rh_*_checker.sv) and the macro models (rtl/macros/) are left out. The
exclusions of dv/coverage_exclusions.txt are taken off both figures, each with its reason. It
also lists every covergroup bin and cover property of the top-level bench, hit or missed.

Targets: 90% of lines and 90% of branches over the whole RTL, and every bin and cover property
of the top-level bench hit. A target
missed fails the report unless dv/known_failures.txt names it (coverage.lines,
coverage.branches, coverage.bins), with the measured figure as its reason. The report also fails
on an exclusion without a reason or with no coverage point under it, on a coverage file that is
missing or cannot be read, and on a bench with no data.
"""
import argparse
import collections
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
SIM = ROOT / "build" / "sim"
OUT = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
KNOWN = ROOT / "dv" / "known_failures.txt"
TARGET_LINES = 90.0
TARGET_BRANCHES = 90.0
TOP_BENCH = "top"
# Kinds of coverage point that are one arm of a decision
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


class Failure(Exception):
    pass


def benches():
    return {path.parent.name: path.parent for path in sorted(ROOT.glob("dv/**/files.f"))}


def runs_of(folder):
    names = []
    for line in (folder / "runs").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.append(line.split()[0])
    return names


def known_failures():
    known = {}
    for line in KNOWN.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, why = line.partition(" ")
            known[name] = why.strip()
    return known


def read_dat(path):
    """The points of one coverage file as (fields, count)."""
    text = path.read_text(errors="strict")
    lines = text.splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{path.relative_to(ROOT)}: not a Verilator coverage file")
    points = []
    for number, line in enumerate(lines[1:], start=2):
        found = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not found:
            raise Failure(f"{path.relative_to(ROOT)}:{number}: cannot parse '{line[:60]}'")
        fields = {}
        for item in found[1].split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        if "f" not in fields or "l" not in fields:
            raise Failure(f"{path.relative_to(ROOT)}:{number}: a point without file or line")
        points.append((fields, int(found[2])))
    return points


def line_set(text, default):
    lines = set()
    for part in (text or "").split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {default}


def counted(path):
    return (path.startswith("rtl/") and not path.startswith("rtl/macros/")
            and not path.endswith("_checker.sv"))


def read_exclusions():
    """file -> list of (first, last, reason) from dv/coverage_exclusions.txt."""
    ranges = collections.defaultdict(list)
    problems = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        found = re.fullmatch(r"\s*(rtl/\S+\.sv):(\d+)(?:-(\d+))?(?:\s+(.*))?", line)
        if not found:
            problems.append(f"{EXCLUSIONS.name}:{number}: not 'rtl/<file>.sv:<line>[-<line>] "
                            f"<reason>'")
            continue
        reason = (found[4] or "").strip()
        if len(reason.split()) < 3:
            problems.append(f"{EXCLUSIONS.name}:{number}: exclusion of {found[1]}:{found[2]} "
                            f"has no reason")
            continue
        if not (ROOT / found[1]).is_file():
            problems.append(f"{EXCLUSIONS.name}:{number}: {found[1]} does not exist")
            continue
        first = int(found[2])
        ranges[found[1]].append([first, int(found[3] or first), reason, number, 0])
    return ranges, problems


def excluded(ranges, path, line):
    for entry in ranges.get(path, ()):
        if entry[0] <= line <= entry[1]:
            entry[4] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", type=int, default=25,
                        help="files with the most uncovered lines and branches to print")
    opts = parser.parse_args()
    OUT.mkdir(parents=True, exist_ok=True)
    problems = []
    notes = []
    known = known_failures()

    # DATA: every run of every bench, a missing file allowed only for a listed failing run
    lines = collections.defaultdict(int)      # (file, line) -> count
    branches = collections.defaultdict(int)   # (file, line, column, kind) -> count
    bins = collections.defaultdict(int)       # (group, point, bin) -> count, top bench
    user = collections.defaultdict(int)       # other user points of the top bench
    files_read = 0
    for bench, folder in benches().items():
        have = 0
        for run in runs_of(folder):
            name = f"{bench}.{run}"
            path = SIM / bench / "coverage" / f"{name}.dat"
            if not path.exists():
                if name in known:
                    notes.append(f"{name}: no coverage data, a listed failing run")
                else:
                    problems.append(f"{name}: coverage file {path.relative_to(ROOT)} is missing")
                continue
            try:
                points = read_dat(path)
            except (Failure, UnicodeDecodeError, ValueError) as error:
                problems.append(f"{name}: {error}")
                continue
            files_read += 1
            have += 1
            for fields, count in points:
                kind = fields.get("t", "")
                if kind == "covergroup":
                    if bench == TOP_BENCH:
                        bins[(fields.get("page", "").split("/", 1)[-1], fields.get("h", ""),
                              fields.get("bin", ""))] += count
                    continue
                if kind not in ("line", "branch"):
                    if bench == TOP_BENCH:
                        user[(fields.get("page", ""), fields.get("h", ""), fields["f"],
                              fields["l"])] += count
                    continue
                path_text = fields["f"]
                if not counted(path_text):
                    continue
                at = int(fields["l"])
                for number in line_set(fields.get("S"), at):
                    lines[(path_text, number)] += count
                if fields.get("o") in BRANCH_KINDS:
                    branches[(path_text, at, fields.get("n", ""), fields["o"])] += count
        if have == 0:
            problems.append(f"bench {bench}: no coverage data in "
                            f"{(SIM / bench / 'coverage').relative_to(ROOT)}")

    ranges, exclusion_problems = read_exclusions()
    problems += exclusion_problems
    lines = {key: count for key, count in lines.items() if not excluded(ranges, *key)}
    branches = {key: count for key, count in branches.items()
                if not excluded(ranges, key[0], key[1])}
    for path, entries in ranges.items():
        for first, last, _, number, used in entries:
            if not used:
                problems.append(f"{EXCLUSIONS.name}:{number}: {path}:{first}-{last} holds no "
                                f"coverage point")

    # FIGURES per unit and for the whole RTL
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    per_file = collections.defaultdict(lambda: [[], []])
    for (path, number), count in lines.items():
        unit = path.split("/")[1]
        units[unit][1] += 1
        units[unit][0] += count > 0
        if not count:
            per_file[path][0].append(number)
    for (path, number, column, kind), count in branches.items():
        unit = path.split("/")[1]
        units[unit][3] += 1
        units[unit][2] += count > 0
        if not count:
            per_file[path][1].append(f"{number}:{kind}")
    total = [sum(values[i] for values in units.values()) for i in range(4)]

    report = ["Coverage of the RTL over every run of make test "
              f"({files_read} coverage files; checkers and macro models left out)", "",
              f"{'unit':<12}{'lines':>18}{'':>8}{'branches':>18}{'':>8}"]
    for unit in sorted(units):
        hit_l, all_l, hit_b, all_b = units[unit]
        report.append(f"{unit:<12}{hit_l:>8} of {all_l:<7}{percent(hit_l, all_l):6.1f}%"
                      f"{hit_b:>8} of {all_b:<7}{percent(hit_b, all_b):6.1f}%")
    report.append(f"{'all RTL':<12}{total[0]:>8} of {total[1]:<7}{percent(total[0], total[1]):6.1f}%"
                  f"{total[2]:>8} of {total[3]:<7}{percent(total[2], total[3]):6.1f}%")
    excluded_count = sum(len(entries) for entries in ranges.values())
    report += ["", f"Exclusions: {excluded_count} ranges in {EXCLUSIONS.relative_to(ROOT)}"]
    for path, entries in sorted(ranges.items()):
        for first, last, reason, _, _ in entries:
            report.append(f"  {path}:{first}-{last}: {reason}")

    if not bins:
        notes.append(f"the {TOP_BENCH} bench has no covergroup")
    report += ["", f"Covergroup bins of the {TOP_BENCH} bench: "
               f"{sum(1 for count in bins.values() if count)} of {len(bins)} hit"]
    for (group, point, name), count in sorted(bins.items()):
        report.append(f"  {'hit   ' if count else 'MISSED'} {count:>9}  {point}")
    if user:
        report += ["", f"Cover properties of the {TOP_BENCH} bench: "
                   f"{sum(1 for count in user.values() if count)} of {len(user)} hit"]
        for (page, point, path, number), count in sorted(user.items()):
            report.append(f"  {'hit   ' if count else 'missed'} {count:>9}  {point} "
                          f"({path}:{number})")

    ranked = sorted(per_file.items(), key=lambda item: -(len(item[1][0]) + len(item[1][1])))
    report += ["", f"Files with the most uncovered lines and branches (all in "
               f"{(OUT / 'uncovered.txt').relative_to(ROOT)})"]
    for path, (missed_lines, missed_branches) in ranked[:opts.list]:
        report.append(f"  {path}: {len(missed_lines)} lines, {len(missed_branches)} branches")
    with open(OUT / "uncovered.txt", "w") as handle:
        for path, (missed_lines, missed_branches) in sorted(per_file.items()):
            handle.write(f"{path}\n  lines: {' '.join(map(str, sorted(missed_lines)))}\n"
                         f"  branches: {' '.join(sorted(missed_branches, key=lambda t: int(t.split(':')[0])))}\n")

    # TARGETS
    report.append("")
    checks = [("coverage.lines", percent(total[0], total[1]) >= TARGET_LINES,
               f"lines {percent(total[0], total[1]):.1f}% (target {TARGET_LINES:.0f}%)"),
              ("coverage.branches", percent(total[2], total[3]) >= TARGET_BRANCHES,
               f"branches {percent(total[2], total[3]):.1f}% (target {TARGET_BRANCHES:.0f}%)"),
              ("coverage.bins", all(bins.values()) and all(user.values()),
               f"covergroup bins {sum(1 for c in bins.values() if c)} of {len(bins)} and cover "
               f"properties {sum(1 for c in user.values() if c)} of {len(user)} hit (target all)")]
    failed = 0
    for name, met, text in checks:
        if met:
            note = "  (listed as a known failure, now met)" if name in known else ""
            report.append(f"PASS {name}: {text}{note}")
        elif name in known:
            report.append(f"KNOWN {name}: {text}; known issue: {known[name]}")
        else:
            failed += 1
            report.append(f"FAIL {name}: {text}")
    for note in notes:
        report.append(f"note: {note}")
    for problem in problems:
        report.append(f"ERROR {problem}")
    text = "\n".join(report) + "\n"
    (OUT / "report.txt").write_text(text)
    print(text, end="")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
