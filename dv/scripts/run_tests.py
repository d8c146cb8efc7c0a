#!/usr/bin/env python3
"""Build every Verilator bench under dv/ and run each line of its runs file."""
import argparse
import concurrent.futures as cf
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / os.environ.get("RH_BUILD_DIR", "build") / "sim"
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2",
    "-CFLAGS", "-O1", "--top-module", "tb",
]


def benches(selected):
    found = sorted(p.parent for p in ROOT.glob("dv/**/files.f"))
    if selected:
        found = [b for b in found if b.name in selected]
    return found


def read_runs(bench):
    runs = []
    for line in (bench / "runs").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, *args = line.split()
            runs.append((f"{bench.name}.{name}", args))
    return runs


def build(bench, jobs):
    out = BUILD / bench.name
    out.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "--Mdir", str(out), "-j", str(jobs),
           "-f", str(bench / "files.f")]
    extra = bench / "verilator.args"
    if extra.exists():
        cmd += extra.read_text().split()
    log = out / "build.log"
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def run(bench, name, args, timeout):
    out = BUILD / bench.name
    log = out / f"{name}.log"
    cmd = [str(out / "Vtb"), "+verilator+rand+reset+2", "+verilator+seed+7", *args]
    try:
        with open(log, "w") as handle:
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        text = log.read_text(errors="replace")
        ok = result.returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
        reason = "" if ok else f"exit {result.returncode}, see {log.relative_to(ROOT)}"
    except subprocess.TimeoutExpired:
        ok, reason = False, f"wall-clock time-out after {timeout} s"
    return name, ok, reason


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("bench", nargs="*")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    opts = parser.parse_args()

    known = {}
    known_file = ROOT / "dv" / "known_failures.txt"
    for line in known_file.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, why = line.partition(" ")
            known[name] = why.strip()

    selected = benches(opts.bench)
    if not selected:
        print("no bench found")
        return 1

    results = []
    with cf.ThreadPoolExecutor(max_workers=max(1, opts.jobs // 2)) as pool:
        built = dict(zip(selected, pool.map(lambda b: build(b, 2), selected)))
    tasks = []
    with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for bench in selected:
            ok, log = built[bench]
            if not ok:
                results.append((bench.name + ".build", False, f"build failed, see {log.relative_to(ROOT)}"))
                continue
            for name, args in read_runs(bench):
                tasks.append(pool.submit(run, bench, name, args, opts.timeout))
        results += [task.result() for task in tasks]

    passed = failed = expected = 0
    for name, ok, reason in sorted(results):
        if ok:
            passed += 1
            note = "  (listed as a known failure, now passing)" if name in known else ""
            print(f"PASS {name}{note}")
        elif name in known:
            expected += 1
            print(f"KNOWN {name}: {reason}; known issue: {known[name]}")
        else:
            failed += 1
            print(f"FAIL {name}: {reason}")
    print(f"known failures not counted: {expected}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
