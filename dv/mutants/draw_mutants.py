#!/usr/bin/env python3
"""Draw one-line RTL faults across the units and add them to the mutant table."""
import argparse
import concurrent.futures as cf
import hashlib
import os
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import mutants_lib as lib  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = "railhead-mutants-1"
COUNT = 30

# The verilation front end is enough to catch a mutant that does not build, and
# it takes seconds where the C++ compile takes a minute.
CHECK_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "--top-module", "tb",
]


def random_source(seed, path, size=1 << 20):
    """Write a byte stream for shuf from SHA-256 in counter mode, so the draw is reproducible."""
    with open(path, "wb") as handle:
        counter = 0
        while counter * 32 < size:
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
            counter += 1


def unit_files(tree, unit):
    folder = tree / lib.UNITS[unit]["rtl"]
    files = []
    for path in sorted(folder.glob("*.sv")):
        name = path.name
        if name.endswith("_checker.sv") or name.endswith("_pkg.sv"):
            continue
        files.append(str(path.relative_to(tree)))
    return files


def logic_lines(tree, path):
    lines = (tree / path).read_text().splitlines()
    return sum(1 for code in lib.strip_comments(lines) if code.strip())


def bench_for_file(tree, unit, path, bench_lists):
    for bench in lib.UNITS[unit]["benches"]:
        files = bench_lists.get(bench)
        if files and path in files and lib.is_instantiated(tree, files, path):
            return bench
    return None


def classify(code, statement_lhs):
    if lib.condition_span(code) or re.match(r"^\s*(end\s+)?(else\s+)?if\b", code):
        return "control"
    port = re.match(r"^\s*\.(\w+)\s*\(", code)
    name = lib.base_name(statement_lhs) if statement_lhs else ""
    if port and not name:
        name = port.group(1)
    return "control" if name and lib.is_control_name(name) else "datapath"


def candidates(tree, path):
    """Yield (line number, old text, class, mutations) for every line an operator applies to."""
    raw = (tree / path).read_text().splitlines()
    code_lines = lib.strip_comments(raw)
    statement_lhs, open_statement, in_declaration, in_header = "", False, False, False
    for number, (line, code) in enumerate(zip(raw, code_lines), start=1):
        stripped = code.strip()
        if not stripped:
            continue
        split = lib.split_assignment(code)
        if split and not open_statement:
            statement_lhs = split[1]
        elif not open_statement:
            statement_lhs = ""
        bare = re.sub(r"\b(begin|end)\s*:\s*\w+$", r"\1", stripped)
        ends = bare.endswith((";", "begin", "end", ")", ",")) or bare.startswith(("end", "else", "begin"))
        continuing = open_statement
        open_statement = not ends
        if re.match(r"^\s*module\b", code):
            in_header = True
        if lib.DECLARATION.match(code):
            in_declaration = True
        declaration = in_declaration or in_header
        in_declaration = in_declaration and not bare.endswith(";")
        in_header = in_header and not re.search(r"\)\s*;$", bare)
        if declaration or "\t" in line or lib.SKIPPED_STATEMENT.search(code):
            continue
        if re.search(r":\s*g_\w+", code) or "genvar" in code:
            continue
        if re.match(r"^\s*\)", code) or re.match(r"^\s*\w+\s*#?\s*\(\s*$", code):
            continue
        found = lib.mutations(code)
        if not found:
            continue
        lhs = statement_lhs if (split or continuing) else ""
        yield number, line.strip(), classify(code, lhs), found


def choose_run(tree, bench, text):
    """Name the run whose scenario matches the line best, else the bench's default run."""
    runs = lib.read_runs(tree, bench)
    line_words = lib.scenario_words(text)
    best = lib.DEFAULT_RUN.get(bench)
    if best not in dict(runs):
        best = runs[0][0]
    best_score = 0
    for name, args in runs:
        run_text = " ".join([name] + [arg.split("=", 1)[1] for arg in args
                                      if arg.startswith(("+mode=", "+test="))])
        score = len(lib.scenario_words(run_text) & line_words)
        if score > best_score:
            best, best_score = name, score
    return f"{bench}.{best}"


def quotas(shares, count):
    """Split count over the units by share with the largest remainder, then halve each."""
    total = sum(shares.values())
    exact = {unit: count * share / total for unit, share in shares.items()}
    whole = {unit: int(value) for unit, value in exact.items()}
    left = count - sum(whole.values())
    for unit in sorted(exact, key=lambda u: (whole[u] - exact[u], u))[:left]:
        whole[unit] += 1
    buckets, control_first = {}, True
    for unit in sorted(whole):
        half, odd = divmod(whole[unit], 2)
        control = half + (odd if control_first else 0)
        if odd:
            control_first = not control_first
        buckets[(unit, "control")] = control
        buckets[(unit, "datapath")] = whole[unit] - control
    return whole, buckets


def check_build(tree, work, row, bench):
    """Verilate the bench with the mutant in a private copy. Returns (ok, log tail)."""
    copy = work / "check" / row["id"]
    lib.export_tree(tree, None, copy)
    error = lib.apply_row(copy, row)
    if error:
        return False, error
    out = copy / "obj"
    cmd = ["verilator", *CHECK_FLAGS, "--Mdir", str(out), "-f", f"dv/unit/{bench}/files.f"]
    extra = copy / "dv" / "unit" / bench / "verilator.args"
    if extra.exists():
        cmd += extra.read_text().split()
    result = subprocess.run(cmd, cwd=copy, capture_output=True, text=True)
    tail = (result.stdout + result.stderr).strip().splitlines()[-3:]
    return result.returncode == 0, " / ".join(tail)


def bench_status(tree, work, jobs):
    """Run every bench of the exported tree and return the set of benches that pass in full."""
    script = tree / "dv" / "scripts" / "run_tests.py"
    result = subprocess.run([sys.executable, str(script), "--jobs", str(jobs)], cwd=tree,
                            capture_output=True, text=True)
    (work / "bench_status.txt").write_text(result.stdout + result.stderr)
    return parse_status(result.stdout)


def parse_status(text):
    failing, seen = set(), set()
    for line in text.splitlines():
        match = re.match(r"^(PASS|FAIL|KNOWN) (\w+)\.", line)
        if match:
            seen.add(match.group(2))
            if match.group(1) != "PASS":
                failing.add(match.group(2))
    return seen - failing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--commit", default="HEAD", help="commit to draw from")
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--count", type=int, default=COUNT)
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants" / "draw"))
    parser.add_argument("--status", help="run_tests.py output to read bench results from")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    opts = parser.parse_args()

    work = pathlib.Path(opts.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    commit = lib.run(["git", "rev-parse", opts.commit], cwd=ROOT).stdout.strip()
    tree = lib.export_tree(ROOT, commit, work / "tree")

    # BENCH RESULTS
    if opts.status:
        passing = parse_status(pathlib.Path(opts.status).read_text())
    else:
        print("running every bench to find the units in CI")
        passing = bench_status(tree, work, opts.jobs)
    bench_lists = {}
    for unit in lib.UNITS.values():
        for bench in unit["benches"]:
            if (tree / "dv" / "unit" / bench / "files.f").exists():
                bench_lists[bench] = lib.bench_files(tree, bench)
    in_ci = {}
    for unit, spec in lib.UNITS.items():
        present = [bench for bench in spec["benches"] if (tree / "dv" / "unit" / bench).exists()]
        in_ci[unit] = bool(present) and all(bench in passing for bench in present)

    # CANDIDATE LINES
    shares, pool, untested = {}, {}, []
    for unit in lib.UNITS:
        files = unit_files(tree, unit)
        shares[unit] = sum(logic_lines(tree, path) for path in files)
        for path in files:
            bench = bench_for_file(tree, unit, path, bench_lists)
            if not bench:
                untested.append(path)
                continue
            for number, old, kind, found in candidates(tree, path):
                pool[f"{unit}\t{kind}\t{path}\t{number}"] = (unit, kind, path, number, old, found, bench)
    shares = {unit: share for unit, share in shares.items() if share}
    whole, buckets = quotas(shares, opts.count)

    # EXISTING ROWS
    rows, comments = lib.read_table(opts.table)
    if not comments:
        comments = [lib.TABLE_HEADER]
    comments.append(f"# Draw from commit {commit} with seed {opts.seed} (dv/mutants/draw_mutants.py).")
    taken = {(row["file"], row["line"]) for row in rows}
    need = dict(buckets)
    for row in rows:
        key = (row["unit"], row["class"])
        if key in need:
            need[key] -= 1
    used = [int(row["id"][1:]) for row in rows]
    used += [int(number) for line in comments for number in re.findall(r"\bM(\d+)\b", line)]
    next_id = max(used + [0]) + 1
    # Only rows in the table count against the total, so removed rows are replaced
    # and a shift in the unit shares never pushes the table past it.
    room = opts.count - len(rows)

    # SHUFFLE
    listing = work / "candidates.txt"
    listing.write_text("\n".join(sorted(pool)) + "\n")
    source = work / "random_source.bin"
    random_source(opts.seed, source)
    order = lib.run(["shuf", f"--random-source={source}", str(listing)]).stdout.splitlines()

    # WALK THE ORDER
    position, added, rejected = 0, [], []
    while room > len(added) and any(value > 0 for value in need.values()) and position < len(order):
        batch = []
        wanted = dict(need)
        while (position < len(order) and len(batch) < room - len(added)
               and any(value > 0 for value in wanted.values())):
            unit, kind, path, number, old, found, bench = pool[order[position]]
            position += 1
            if wanted.get((unit, kind), 0) <= 0 or (path, number) in taken:
                continue
            wanted[(unit, kind)] -= 1
            operator = lib.pick(position, found)
            row = {
                "id": f"M{next_id + len(batch):02d}", "unit": unit, "class": kind, "file": path,
                "line": number, "operator": operator, "old": old, "new": found[operator],
                "test": choose_run(tree, bench, old),
                "ci": "yes" if in_ci[unit] else "no", "note": "",
            }
            batch.append((row, bench))
        with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool_exec:
            results = list(pool_exec.map(lambda item: check_build(tree, work, *item), batch))
        for (row, _), (ok, tail) in zip(batch, results):
            taken.add((row["file"], row["line"]))
            if ok:
                row["id"] = f"M{next_id:02d}"
                next_id += 1
                need[(row["unit"], row["class"])] -= 1
                added.append(row)
            else:
                rejected.append((row, tail))

    # REPORT
    for row, tail in rejected:
        print(f"rejected {row['file']}:{row['line']} {row['operator']}: does not build ({tail})")
    for path in untested:
        print(f"not drawn from {path}: no bench of its unit instantiates it")
    for (unit, kind), value in sorted(need.items()):
        if value > 0:
            print(f"short by {value} {kind} rows in {unit}")
    print("unit share: " + ", ".join(f"{unit} {whole[unit]}" for unit in sorted(whole)))
    for unit in sorted(in_ci):
        print(f"{unit}: {'in CI' if in_ci[unit] else 'not yet in CI'}")
    if not added:
        print("no rows added")
        return 0
    lib.write_table(opts.table, rows + added, comments)
    print(f"{len(added)} rows added to {opts.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
