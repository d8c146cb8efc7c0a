#!/usr/bin/env python3
"""Apply each mutant of the table to its own copy of the repository and run its catching test."""
import argparse
import concurrent.futures as cf
import importlib.util
import os
import pathlib
import shutil
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import mutants_lib as lib  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"


def load_runner(tree, tag):
    """Load the copy's own run_tests.py, so builds and runs follow its flags and pass rule."""
    spec = importlib.util.spec_from_file_location(f"run_tests_{tag}", tree / "dv" / "scripts" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def run_tests(tree, tag, bench_name, run_names, build_jobs, timeout):
    """Build one bench in tree and run the named runs. Returns {run: (state, detail)}."""
    runner = load_runner(tree, tag)
    bench = tree / "dv" / "unit" / bench_name
    if not (bench / "files.f").exists():
        return {name: ("error", f"bench {bench_name} not found") for name in run_names}
    runs = dict(lib.read_runs(tree, bench_name))
    where = tree.relative_to(ROOT)
    built, log = runner.build(bench, build_jobs)
    if not built:
        detail = f"build failed, see {pathlib.Path(log).relative_to(ROOT)}"
        return {name: ("build", detail) for name in run_names}
    results = {}
    for name in run_names:
        if name not in runs:
            results[name] = ("error", f"run {name} not in dv/unit/{bench_name}/runs")
            continue
        started = time.monotonic()
        _, ok, reason = runner.run(bench, f"{bench_name}.{name}", runs[name], timeout)
        reason = reason.replace("see ", f"see {where}/")
        if ok:
            results[name] = ("pass", f"{time.monotonic() - started:.0f} s")
        elif "time-out" in reason:
            results[name] = ("timeout", reason)
        else:
            results[name] = ("fail", reason)
    return results


def copy_tree(base, copy):
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for name in ["rtl", "dv"]:
        shutil.copytree(base / name, copy / name, symlinks=True)
    shutil.copy2(base / "Makefile", copy / "Makefile")


def mutant_job(base, work, row, build_jobs, timeout):
    copy = work / row["id"]
    copy_tree(base, copy)
    error = lib.apply_row(copy, row)
    if error:
        return "gone", error
    bench_name, run_name = row["test"].split(".", 1)
    return run_tests(copy, row["id"], bench_name, [run_name], build_jobs, timeout)[run_name]


def baseline_job(base, work, bench_name, run_names, build_jobs, timeout):
    copy = work / "baseline" / bench_name
    copy_tree(base, copy)
    return run_tests(copy, f"baseline_{bench_name}", bench_name, run_names, build_jobs, timeout)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="run only these rows (e.g. M03)")
    parser.add_argument("--all", action="store_true", help="also run rows of units not yet in CI")
    parser.add_argument("--commit", help="copy this commit instead of the working tree")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit of one run")
    parser.add_argument("--baseline", action="store_true",
                        help="first check that each catching test passes without its mutant")
    opts = parser.parse_args()

    rows, _ = lib.read_table(opts.table)
    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    base = work / "base"
    if opts.commit:
        lib.export_tree(ROOT, opts.commit, base)
    else:
        lib.export_tree(ROOT, None, base)

    # ROW SELECTION
    selected, skipped = [], []
    for row in rows:
        if opts.ids and row["id"] not in opts.ids:
            continue
        if row["note"].startswith("waived"):
            skipped.append((row, row["note"]))
        elif row["ci"] != "yes" and not opts.all and not opts.ids:
            skipped.append((row, f"unit {row['unit']} not yet in CI"))
        else:
            selected.append(row)

    # BASELINE AND MUTANT RUNS
    # Every build gets a share of the cores, and at least one.
    baseline_runs = {}
    for row in selected if opts.baseline else []:
        bench_name, run_name = row["test"].split(".", 1)
        baseline_runs.setdefault(bench_name, set()).add(run_name)
    builds = len(selected) + len(baseline_runs)
    build_jobs = max(1, (opts.jobs or 1) // max(1, builds))
    with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        baseline_tasks = {
            bench: pool.submit(baseline_job, base, work, bench, sorted(names), build_jobs, opts.timeout)
            for bench, names in baseline_runs.items()
        }
        mutant_tasks = {row["id"]: pool.submit(mutant_job, base, work, row, build_jobs, opts.timeout)
                        for row in selected}
        baseline = {}
        for bench, task in baseline_tasks.items():
            for name, result in task.result().items():
                baseline[f"{bench}.{name}"] = result
        outcome = {name: task.result() for name, task in mutant_tasks.items()}

    # REPORT
    passed = failed = 0
    for row in rows:
        label = f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}"
        skip = next((why for skipped_row, why in skipped if skipped_row is row), None)
        if skip:
            print(f"skipped  {label}: {skip}")
            continue
        if row["id"] not in outcome:
            continue
        state, detail = outcome[row["id"]]
        base_state, base_detail = baseline.get(row["test"], ("pass", ""))
        if base_state != "pass":
            failed += 1
            print(f"failed   {label}: {row['test']} does not pass without the mutant ({base_detail})")
        elif state == "fail":
            passed += 1
            print(f"killed   {label} by {row['test']} ({detail})")
        elif state == "gone":
            failed += 1
            print(f"skipped  {label}: {detail}, the row must leave the table")
        elif state == "pass":
            failed += 1
            print(f"survived {label}: {row['test']} passes with the mutant")
        else:
            failed += 1
            print(f"survived {label}: no kill, {detail}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
