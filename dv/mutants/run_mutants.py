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


def run_test(tree, tag, test, build_jobs, timeout):
    """Build the bench of test in tree and run the named run. Returns (state, detail)."""
    bench_name, run_name = test.split(".", 1)
    runner = load_runner(tree, tag)
    bench = tree / "dv" / "unit" / bench_name
    if not (bench / "files.f").exists():
        return "error", f"bench {bench_name} not found"
    runs = dict(lib.read_runs(tree, bench_name))
    if run_name not in runs:
        return "error", f"run {run_name} not in {bench_name}/runs"
    started = time.monotonic()
    built, log = runner.build(bench, build_jobs)
    where = tree.relative_to(ROOT)
    if not built:
        return "build", f"build failed, see {pathlib.Path(log).relative_to(ROOT)}"
    _, ok, reason = runner.run(bench, f"{bench_name}.{run_name}", runs[run_name], timeout)
    seconds = time.monotonic() - started
    if ok:
        return "pass", f"{seconds:.0f} s"
    reason = reason.replace("see ", f"see {where}/")
    if "time-out" in reason:
        return "timeout", reason
    return "fail", reason


def mutant_job(base, work, row, build_jobs, timeout):
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for name in ["rtl", "dv"]:
        shutil.copytree(base / name, copy / name, symlinks=True)
    shutil.copy2(base / "Makefile", copy / "Makefile")
    error = lib.apply_row(copy, row)
    if error:
        return "gone", error
    return run_test(copy, row["id"], row["test"], build_jobs, timeout)


def baseline_job(base, work, test, build_jobs, timeout):
    copy = work / "baseline" / test.split(".", 1)[0]
    if not copy.exists():
        copy.mkdir(parents=True)
        for name in ["rtl", "dv"]:
            shutil.copytree(base / name, copy / name, symlinks=True)
        shutil.copy2(base / "Makefile", copy / "Makefile")
    return run_test(copy, "baseline_" + test.replace(".", "_"), test, build_jobs, timeout)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="run only these rows (e.g. M03)")
    parser.add_argument("--all", action="store_true", help="also run rows of units not yet in CI")
    parser.add_argument("--commit", help="copy this commit instead of the working tree")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit of one run")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the check that each catching test passes without its mutant")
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
    tests = sorted({row["test"] for row in selected}) if not opts.no_baseline else []
    builds = len(selected) + len(tests)
    build_jobs = max(1, (opts.jobs or 1) // max(1, builds))
    with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        baseline_tasks = {test: pool.submit(baseline_job, base, work, test, build_jobs, opts.timeout)
                          for test in tests}
        mutant_tasks = {row["id"]: pool.submit(mutant_job, base, work, row, build_jobs, opts.timeout)
                        for row in selected}
        baseline = {test: task.result() for test, task in baseline_tasks.items()}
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
