#!/usr/bin/env python3
"""Merge the coverage of every bench run of `make test` and report it against the targets.

Points are merged by source point over every instance and bench. Lines are the source lines of
every coverage block, and branches each arm of an if (also without an else), case item and ?:
arm. Checkers and macro models are left out, and so are the exclusions of
dv/coverage_exclusions.txt, each with its reason. The targets are 90% of lines and of branches
over the whole RTL and every covergroup bin and cover property of the top-level bench hit; a
target missed fails unless dv/known_failures.txt lists it (coverage.lines, coverage.branches,
coverage.bins) and its line of the report matches the listed expression. Missing or unreadable
data, a bench without data, a bad exclusion and a list that cannot be read fail too.
"""
import argparse
import collections
import pathlib
import re
import sys

import known_failures

ROOT = pathlib.Path(__file__).resolve().parents[2]
SIM = ROOT / "build" / "sim"
OUT = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
TARGETS = {"coverage.lines": 90.0, "coverage.branches": 90.0}
TOP_BENCH = "top"
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def read_dat(path):
    """The points of one Verilator coverage file as (fields, count)."""
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path.relative_to(ROOT)}: not a Verilator coverage file")
    points = []
    for number, line in enumerate(lines[1:], start=2):
        found = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not found:
            raise ValueError(f"{path.relative_to(ROOT)}:{number}: cannot parse '{line[:60]}'")
        fields = dict(item.partition("\x02")[::2] for item in found[1].split("\x01") if item)
        if "f" not in fields or "l" not in fields:
            raise ValueError(f"{path.relative_to(ROOT)}:{number}: a point without file or line")
        points.append((fields, int(found[2])))
    return points


def read_exclusions(problems):
    """file -> [first, last, reason, line of the exclusion, points under it]."""
    ranges = collections.defaultdict(list)
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        found = re.fullmatch(r"\s*(rtl/\S+\.sv):(\d+)(?:-(\d+))?(?:\s+(.*))?", line)
        where = f"{EXCLUSIONS.name}:{number}"
        if not found:
            problems.append(f"{where}: not 'rtl/<file>.sv:<line>[-<line>] <reason>'")
        elif len((found[4] or "").split()) < 3:
            problems.append(f"{where}: exclusion of {found[1]}:{found[2]} has no reason")
        elif not (ROOT / found[1]).is_file():
            problems.append(f"{where}: {found[1]} does not exist")
        else:
            ranges[found[1]].append([int(found[2]), int(found[3] or found[2]),
                                     found[4].strip(), number, 0])
    return ranges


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
    problems, notes = [], []
    try:
        known = known_failures.read()
    except (OSError, ValueError) as error:
        known = {}
        problems.append(f"known failures list: {error}")

    # DATA: every run of every bench, a missing file allowed only for a listed failing run
    lines = collections.defaultdict(int)      # (file, line)
    branches = collections.defaultdict(int)   # (file, line, column, kind)
    bins = collections.defaultdict(int)       # (group, point, bin) of the top bench
    user = collections.defaultdict(int)       # other user points of the top bench
    files_read = 0
    for listing in sorted(ROOT.glob("dv/**/files.f")):
        bench, have = listing.parent.name, 0
        for text in (listing.parent / "runs").read_text().splitlines():
            words = text.split("#", 1)[0].split()
            if not words:
                continue
            name = f"{bench}.{words[0]}"
            path = SIM / bench / "coverage" / f"{name}.dat"
            if not path.exists():
                if name in known:
                    notes.append(f"{name}: no coverage data, a listed failing run")
                else:
                    problems.append(f"{name}: coverage file {path.relative_to(ROOT)} is missing")
                continue
            try:
                points = read_dat(path)
            except (UnicodeDecodeError, ValueError) as error:
                problems.append(f"{name}: {error}")
                continue
            files_read += 1
            have += 1
            for fields, count in points:
                kind, source = fields.get("t", ""), fields["f"]
                if kind == "covergroup" or kind not in ("line", "branch"):
                    if bench != TOP_BENCH:
                        continue
                    if kind == "covergroup":
                        bins[(fields.get("page", "").split("/", 1)[-1], fields.get("h", ""),
                              fields.get("bin", ""))] += count
                    else:
                        user[(fields.get("page", ""), fields.get("h", ""), source,
                              fields["l"])] += count
                    continue
                if not source.startswith("rtl/") or source.startswith("rtl/macros/") or \
                        source.endswith("_checker.sv"):
                    continue
                at = int(fields["l"])
                spans = [part.partition("-") for part in fields.get("S", "").split(",") if part]
                for number in {n for low, _, high in spans
                               for n in range(int(low), int(high or low) + 1)} or {at}:
                    lines[(source, number)] += count
                if fields.get("o") in BRANCH_KINDS:
                    branches[(source, at, fields.get("n", ""), fields["o"])] += count
        if have == 0:
            problems.append(f"bench {bench}: no coverage data in "
                            f"{(SIM / bench / 'coverage').relative_to(ROOT)}")

    ranges = read_exclusions(problems)
    lines = {key: count for key, count in lines.items() if not excluded(ranges, *key)}
    branches = {key: count for key, count in branches.items()
                if not excluded(ranges, key[0], key[1])}
    for path, entries in ranges.items():
        for first, last, _, number, used in entries:
            if not used:
                problems.append(f"{EXCLUSIONS.name}:{number}: {path}:{first}-{last} holds no "
                                f"coverage point")

    # FIGURES per unit (folder of rtl/) and for the whole RTL
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = collections.defaultdict(lambda: ([], []))
    for (path, number), count in lines.items():
        unit = units[path.split("/")[1]]
        unit[0] += count > 0
        unit[1] += 1
        if not count:
            missed[path][0].append(number)
    for (path, number, _, kind), count in branches.items():
        unit = units[path.split("/")[1]]
        unit[2] += count > 0
        unit[3] += 1
        if not count:
            missed[path][1].append(f"{number}:{kind}")
    total = [sum(values[i] for values in units.values()) for i in range(4)]

    report = ["Coverage of the RTL over every run of make test "
              f"({files_read} coverage files; checkers and macro models left out)", "",
              f"{'unit':<12}{'lines':>18}{'':>8}{'branches':>18}{'':>8}"]
    for unit, (hit_l, all_l, hit_b, all_b) in sorted(units.items()) + [("all RTL", total)]:
        report.append(f"{unit:<12}{hit_l:>8} of {all_l:<7}{percent(hit_l, all_l):6.1f}%"
                      f"{hit_b:>8} of {all_b:<7}{percent(hit_b, all_b):6.1f}%")
    report += ["", f"Exclusions: {sum(len(e) for e in ranges.values())} ranges in "
               f"{EXCLUSIONS.relative_to(ROOT)}"]
    report += [f"  {path}:{first}-{last}: {reason}" for path, entries in sorted(ranges.items())
               for first, last, reason, _, _ in entries]

    if not bins:
        notes.append(f"the {TOP_BENCH} bench has no covergroup")
    report += ["", f"Covergroup bins of the {TOP_BENCH} bench: "
               f"{sum(1 for count in bins.values() if count)} of {len(bins)} hit"]
    report += [f"  {'hit   ' if count else 'MISSED'} {count:>9}  {point}"
               for (_, point, _), count in sorted(bins.items())]
    if user:
        report += ["", f"Cover properties of the {TOP_BENCH} bench: "
                   f"{sum(1 for count in user.values() if count)} of {len(user)} hit"]
        report += [f"  {'hit   ' if count else 'missed'} {count:>9}  {point} ({path}:{number})"
                   for (_, point, path, number), count in sorted(user.items())]

    ranked = sorted(missed.items(), key=lambda item: -(len(item[1][0]) + len(item[1][1])))
    report += ["", "Files with the most uncovered lines and branches (all in "
               f"{(OUT / 'uncovered.txt').relative_to(ROOT)})"]
    report += [f"  {path}: {len(lost[0])} lines, {len(lost[1])} branches"
               for path, lost in ranked[:opts.list]]
    (OUT / "uncovered.txt").write_text("".join(
        f"{path}\n  lines: {' '.join(map(str, sorted(lost[0])))}\n  branches: "
        f"{' '.join(sorted(lost[1], key=lambda text: int(text.split(':')[0])))}\n"
        for path, lost in sorted(missed.items())))

    # TARGETS
    figures = {"coverage.lines": percent(total[0], total[1]),
               "coverage.branches": percent(total[2], total[3])}
    checks = [(name, figures[name] >= target,
               f"{name.split('.')[1]} {figures[name]:.1f}% (target {target:.0f}%)")
              for name, target in TARGETS.items()]
    missed_points = sorted({point for (_, point, _), count in bins.items() if not count} |
                           {point for (_, point, _, _), count in user.items() if not count})
    checks.append(("coverage.bins", all(bins.values()) and all(user.values()),
                   f"covergroup bins {sum(1 for c in bins.values() if c)} of {len(bins)} and "
                   f"cover properties {sum(1 for c in user.values() if c)} of {len(user)} hit "
                   f"(target all), missed: {', '.join(missed_points) or 'none'}"))
    report.append("")
    failed = 0
    for name, met, text in checks:
        if met:
            report.append(f"PASS {name}: {text}" + ("  (listed as a known failure, now met)"
                                                   if name in known else ""))
        elif name in known and known[name][0].search(text):
            report.append(f"KNOWN {name}: {text}; known issue: {known[name][1]}")
        elif name in known:
            failed += 1
            report.append(f"FAIL {name}: {text}; not the listed shortfall")
        else:
            failed += 1
            report.append(f"FAIL {name}: {text}")
    report += [f"note: {note}" for note in notes] + [f"ERROR {problem}" for problem in problems]
    text = "\n".join(report) + "\n"
    (OUT / "report.txt").write_text(text)
    print(text, end="")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
