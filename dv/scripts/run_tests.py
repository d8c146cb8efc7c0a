#!/usr/bin/env python3
"""Build every Verilator bench under dv/ and run each line of its runs file."""
import argparse
import concurrent.futures as cf
import contextlib
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / os.environ.get("RH_BUILD_DIR", "build") / "sim"
RUNTIME = pathlib.Path(os.environ.get("RH_RUNTIME_DIR", BUILD / "runtime"))
VERSION = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
TIMES = {}


def timed(key, start):
    """Keep the seconds of one step, also in a file so that an interrupted pass keeps them."""
    TIMES[key] = time.monotonic() - start
    with open(BUILD / "times.txt", "a") as handle:
        handle.write(f"{key[0]} {key[1]} {TIMES[key]:.1f}\n")
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Wno-IMPURE",
    "--x-assign", "unique", "--x-initial", "unique", "-O2",
    "-CFLAGS", os.environ.get("RH_CXX_OPT", "-O1"), "--top-module", "tb",
]


class JobServer:
    """GNU make job slots shared by every verilation, C++ compile and run.

    A slot is taken for each step and the sub-make gets the same FIFO, so the
    benches' compiles together never run more jobs than there are slots. The
    FIFO named by RH_JOB_SLOTS (from .ci/run or the mutant runner) is joined
    instead of making a new one.
    """

    def __init__(self, jobs):
        self.path = os.environ.get("RH_JOB_SLOTS", "")
        shared = bool(self.path)
        if not shared:
            self.folder = tempfile.TemporaryDirectory()
            self.path = os.path.join(self.folder.name, "slots")
            os.mkfifo(self.path)
        self.makeflags = f"-j{jobs} --jobserver-auth=fifo:{self.path}"
        self.fd = os.open(self.path, os.O_RDWR)
        if not shared:
            os.write(self.fd, b"+" * jobs)

    @contextlib.contextmanager
    def slot(self):
        token = os.read(self.fd, 1)
        try:
            yield
        finally:
            os.write(self.fd, token)


def benches(selected):
    found = sorted(p.parent for p in ROOT.glob("dv/**/files.f"))
    names = {name.split(".", 1)[0] for name in selected}
    if names:
        found = [b for b in found if b.name in names]
    # The top-level bench takes longest to build, so it starts first
    return sorted(found, key=lambda b: b.parent.name != "dv")


def read_runs(bench, selected):
    runs = []
    for line in (bench / "runs").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, *args = line.split()
            full = f"{bench.name}.{name}"
            if bench.name in selected or full in selected or not selected:
                runs.append((full, args))
    return runs


def build(bench, server):
    out = BUILD / bench.name
    out.mkdir(parents=True, exist_ok=True)
    extra = bench / "verilator.args"
    flags = VERILATOR_FLAGS + (extra.read_text().split() if extra.exists() else [])
    cmd = ["verilator", "--Mdir", str(out), "-f", str(bench / "files.f"), *flags]
    log = out / "build.log"
    with open(log, "w") as handle:
        with server.slot():
            start = time.monotonic()
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
            timed((bench.name, "verilate"), start)
        if result.returncode != 0:
            return False, log

        # The Verilator runtime objects depend only on the model's switches and the C++
        # flags, so one build of each is copied into every bench that has the same ones.
        classes = (out / "Vtb_classes.mk").read_text()
        cflags = (out / "Vtb.mk").read_text().split("VM_USER_CFLAGS", 1)[1].split("\n\n", 1)[0]
        switches = classes.split("### Object file lists", 1)[0]
        key = hashlib.sha256("\n".join([VERSION, cflags, switches]).encode()).hexdigest()[:16]
        runtime = RUNTIME / key
        names = re.findall(r"\w+", classes.split("VM_GLOBAL_FAST +=", 1)[1].split("\n\n", 1)[0])
        for name in names:
            if (runtime / f"{name}.o").exists():
                shutil.copy(runtime / f"{name}.o", out / f"{name}.o")
        env = dict(os.environ, MAKEFLAGS=server.makeflags)
        with server.slot():
            start = time.monotonic()
            result = subprocess.run(["make", "-C", str(out), "-f", "Vtb.mk", "Vtb"], env=env,
                                    stdout=handle, stderr=subprocess.STDOUT)
            timed((bench.name, "compile"), start)
        runtime.mkdir(parents=True, exist_ok=True)
        for name in names:
            if result.returncode == 0 and not (runtime / f"{name}.o").exists():
                shutil.copy(out / f"{name}.o", out / f"{name}.o.shared")
                os.replace(out / f"{name}.o.shared", runtime / f"{name}.o")
    return result.returncode == 0, log


def run(bench, name, args, timeout, server):
    out = BUILD / bench.name
    log = out / f"{name}.log"
    cmd = [str(out / "Vtb"), "+verilator+rand+reset+2", "+verilator+seed+7",
           f"+out_dir={out}", f"+run_name={name}", *args]
    try:
        with open(log, "w") as handle, server.slot():
            start = time.monotonic()
            try:
                result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                        timeout=timeout)
            finally:
                timed((name, "run"), start)
        text = log.read_text(errors="replace")
        ok = result.returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
        reason = "" if ok else f"exit {result.returncode}, see {log.relative_to(ROOT)}"
    except subprocess.TimeoutExpired:
        ok, reason = False, f"wall-clock time-out after {timeout} s"
    return name, ok, reason


def build_and_run(bench, selected, opts, server, pool):
    ok, log = build(bench, server)
    if not ok:
        return [pool.submit(lambda: (bench.name + ".build", False,
                                     f"build failed, see {log.relative_to(ROOT)}"))]
    return [pool.submit(run, bench, name, args, opts.timeout, server)
            for name, args in read_runs(bench, selected)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="bench or bench.run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    opts = parser.parse_args()

    known = {}
    known_file = ROOT / "dv" / "known_failures.txt"
    for line in known_file.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, why = line.partition(" ")
            known[name] = why.strip()

    selected = set(opts.select)
    found = benches(selected)
    if not found:
        print("no bench found")
        return 1

    # Slots limit the work, so the pools only need enough threads to wait on them
    server = JobServer(opts.jobs)
    with cf.ThreadPoolExecutor(max_workers=len(found)) as builders, \
            cf.ThreadPoolExecutor(max_workers=4 * opts.jobs) as runners:
        waves = [builders.submit(build_and_run, bench, selected, opts, server, runners)
                 for bench in found]
        results = [task.result() for wave in waves for task in wave.result()]
    if not results:
        print("no run selected")
        return 1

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

    # Seconds inside a job slot for each step, to see where the time goes
    for bench in found:
        runs = {name: TIMES[(name, "run")] for name, _ in read_runs(bench, selected)
                if (name, "run") in TIMES}
        longest = max(runs, key=runs.get, default="")
        print(f"TIME {bench.name}: verilate {TIMES.get((bench.name, 'verilate'), 0):.0f} s, "
              f"compile {TIMES.get((bench.name, 'compile'), 0):.0f} s, runs {sum(runs.values()):.0f} s"
              + (f" (longest {longest} {runs[longest]:.0f} s)" if longest else ""))
    print(f"known failures not counted: {expected}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
