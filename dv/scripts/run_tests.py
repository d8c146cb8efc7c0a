#!/usr/bin/env python3
"""Build every Verilator bench under dv/ and run each line of its runs file."""
import argparse
import collections
import concurrent.futures as cf
import fnmatch
import hashlib
import heapq
import itertools
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile
import threading
import time

import known_failures

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / os.environ.get("RH_BUILD_DIR", "build") / "sim"
RUNTIME = pathlib.Path(os.environ.get("RH_RUNTIME_DIR", BUILD / "runtime"))
VERSION = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
LOCK = threading.Lock()
RUNTIME_LOCKS = {}
TIMES = {}

# Testbench tasks carry no_inline_task, so each is one C++ function and Verilator's IMPURE
# report on them is expected. DFG is off because its per-instance temporaries stop instances
# from sharing C++ (sim.vlt keeps the large many-instance modules as classes of their own).
# Every bench is built once with line and user coverage, unless RH_COVERAGE=0.
COVERAGE = os.environ.get("RH_COVERAGE", "1") != "0"
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Wno-IMPURE", "--x-assign", "unique", "--x-initial", "unique", "-O2", "-fno-dfg",
    "--output-split-cfuncs", "4000", "--top-module", "tb", str(ROOT / "dv/scripts/sim.vlt"),
] + (["--coverage-line", "--coverage-user"] if COVERAGE else [])

# Run-time code at -O1 and the once-only settle code, a third of the top bench, at -O0
MAKE_OPT = [f"OPT_FAST={os.environ.get('RH_OPT_FAST', '-O1')}",
            f"OPT_SLOW={os.environ.get('RH_OPT_SLOW', '-O0')}",
            f"OPT_GLOBAL={os.environ.get('RH_OPT_GLOBAL', '-O1')}"]

# Runs with no time on record are ordered by their cycle limit
GUESS = {"top": 120.0, "unit": 20.0}
DEFAULT_MAX_CYCLES = 600_000


def execute(key, cmd, timeout=None, **options):
    """Run one step; its wall-clock and CPU seconds, children included, go to times.txt."""
    start = time.monotonic()
    process = subprocess.Popen(cmd, **options)
    usage = None
    try:
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode
            usage = None
            if timeout and time.monotonic() - start > timeout:
                process.kill()
                _, _, usage = os.wait4(process.pid, 0)
                process.returncode = -9
                raise subprocess.TimeoutExpired(cmd, timeout)
            time.sleep(0.05)
    finally:
        cpu = usage.ru_utime + usage.ru_stime if usage else 0.0
        with LOCK:
            TIMES[key] = (time.monotonic() - start, cpu)
            with open(BUILD / "times.txt", "a") as handle:
                handle.write(f"{key[0]} {key[1]} {TIMES[key][0]:.1f} {cpu:.1f}\n")


def recorded_times():
    record = {}
    path = BUILD / "times.txt"
    for line in path.read_text().splitlines() if path.exists() else []:
        parts = line.split()
        if len(parts) >= 3 and re.fullmatch(r"[\d.]+", parts[2]):
            record[(parts[0], parts[1])] = float(parts[2])
    return record


class Slots:
    """GNU make job slots shared by every verilation, compile and run.

    The FIFO named by RH_JOB_SLOTS (.ci/run) is joined, else one is made. A slot is taken for
    the waiting step of highest priority and kept to its end, and a compile's sub-make takes
    more from the same FIFO.
    """

    def __init__(self, jobs):
        path = os.environ.get("RH_JOB_SLOTS", "")
        if not path:
            self.folder = tempfile.TemporaryDirectory()
            path = os.path.join(self.folder.name, "slots")
            os.mkfifo(path)
        self.makeflags = f"-j{jobs} --jobserver-auth=fifo:{path}"
        self.fd = os.open(path, os.O_RDWR)
        if not os.environ.get("RH_JOB_SLOTS"):
            os.write(self.fd, b"+" * jobs)
        self.waiting = []
        self.order = itertools.count()
        self.ready = threading.Condition()
        threading.Thread(target=self.dispatch, daemon=True).start()

    def submit(self, priority, function, *args):
        future = cf.Future()
        with self.ready:
            heapq.heappush(self.waiting, (-priority, next(self.order), future, function, args))
            self.ready.notify()
        return future

    def dispatch(self):
        while True:
            with self.ready:
                self.ready.wait_for(lambda: self.waiting)
            token = os.read(self.fd, 1)
            with self.ready:
                _, _, future, function, args = heapq.heappop(self.waiting)
            threading.Thread(target=self.work, args=(token, future, function, args),
                             daemon=True).start()

    def work(self, token, future, function, args):
        try:
            future.set_result(function(*args))
        except BaseException as error:
            future.set_exception(error)
        finally:
            os.write(self.fd, token)


def source_bytes(listing, seen):
    """Bytes of every file a file list names, through nested lists, to guess build time."""
    total = 0
    for word in listing.read_text().split():
        path = ROOT / word
        if word.startswith(("+", "-")) or path in seen or not path.is_file():
            continue
        seen.add(path)
        total += source_bytes(path, seen) if path.suffix == ".f" else path.stat().st_size
    return total


def read_runs(bench, selected, seeds=1):
    """(name, arguments) of each selected run, once per seed when seeds is over 1."""
    runs = []
    for line in (bench / "runs").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        full = f"{bench.name}.{words[0]}" if words else ""
        if words and (not selected or bench.name in selected or
                      any(fnmatch.fnmatchcase(full, pattern) for pattern in selected)):
            runs.append((full, words[1:]))
    if seeds == 1:
        return runs
    spread = []
    for full, args in runs:
        base = next((int(arg.split("=", 1)[1]) for arg in args if arg.startswith("+seed=")), 1)
        for seed in range(base, base + seeds):
            spread.append((f"{full}.seed{seed}",
                           [arg for arg in args if not arg.startswith("+seed=")] +
                           [f"+seed={seed}"]))
    return spread


def run_priority(bench, name, args, record):
    if (name, "run") in record:
        return record[(name, "run")]
    cycles = [int(arg.split("=", 1)[1]) for arg in args if arg.startswith("+max_cycles=")]
    guess = GUESS["top" if bench.parent.name == "dv" else "unit"]
    return guess * (cycles or [DEFAULT_MAX_CYCLES])[0] / DEFAULT_MAX_CYCLES


def build(bench, slots):
    out = BUILD / bench.name
    out.mkdir(parents=True, exist_ok=True)
    extra = bench / "verilator.args"
    flags = VERILATOR_FLAGS + (extra.read_text().split() if extra.exists() else [])
    with open(out / "build.log", "w") as log:
        if execute((bench.name, "verilate"), ["verilator", "--Mdir", str(out), "-f",
                   str(bench / "files.f"), *flags], cwd=ROOT, stdout=log,
                   stderr=subprocess.STDOUT) != 0:
            return False

        # The runtime objects depend only on the model's switches and the C++ flags, so the
        # first bench with a new set compiles them while the others wait, and every bench
        # copies them. Whether the model's own files are built in parallel is no such switch.
        classes = (out / "Vtb_classes.mk").read_text()
        cflags = (out / "Vtb.mk").read_text().split("VM_USER_CFLAGS", 1)[1].split("\n\n")[0]
        switches = re.sub(r"(?m)^VM_PARALLEL_BUILDS .*$", "", classes.split("### Object file")[0])
        key = hashlib.sha256("\n".join([VERSION, cflags, switches,
                                        " ".join(MAKE_OPT)]).encode()).hexdigest()[:16]
        runtime = RUNTIME / key
        names = re.findall(r"\w+", classes.split("VM_GLOBAL_FAST +=", 1)[1].split("\n\n")[0])
        env = dict(os.environ, MAKEFLAGS=slots.makeflags)
        if shutil.which("ccache"):
            env["OBJCACHE"] = "ccache"
            env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
            env.setdefault("CCACHE_BASEDIR", str(ROOT))
        with LOCK:
            runtime_lock = RUNTIME_LOCKS.setdefault(key, threading.Lock())
        with runtime_lock:
            missing = [name for name in names if not (runtime / f"{name}.o").exists()]
            if missing and execute((bench.name, "runtime"), ["make", "-C", str(out), "-f",
                                   "Vtb.mk", *[f"{name}.o" for name in missing], *MAKE_OPT],
                                   env=env, stdout=log, stderr=subprocess.STDOUT) != 0:
                return False
            runtime.mkdir(parents=True, exist_ok=True)
            for name in missing:
                shutil.copy(out / f"{name}.o", out / f"{name}.o.shared")
                os.replace(out / f"{name}.o.shared", runtime / f"{name}.o")
        for name in names:
            if name not in missing:
                shutil.copy(runtime / f"{name}.o", out / f"{name}.o")

        # Verilator groups its output by dependency set, so a rebuild after a small change
        # recompiles only the files whose text changed
        status = execute((bench.name, "compile"), ["make", "-C", str(out), "-f", "Vtb.mk", "Vtb",
                         *MAKE_OPT], env=env, stdout=log, stderr=subprocess.STDOUT)
    return status == 0


def listed_as(name):
    """The run's name in the known failures list, without the seed of `--seeds`."""
    return re.sub(r"\.seed\d+$", "", name)


def run(bench, name, args, timeout, known):
    out = BUILD / bench.name
    log = out / f"{name}.log"
    coverage = out / "coverage" / f"{name}.dat"
    coverage.parent.mkdir(exist_ok=True)
    coverage.unlink(missing_ok=True)
    cmd = [str(out / "Vtb"), "+verilator+rand+reset+2", "+verilator+seed+7", f"+out_dir={out}",
           f"+run_name={name}", f"+verilator+coverage+file+{coverage}", *args]
    try:
        with open(log, "w") as handle:
            status = execute((name, "run"), cmd, timeout, cwd=ROOT, stdout=handle,
                             stderr=subprocess.STDOUT)
    except subprocess.TimeoutExpired:
        return name, "FAIL", f"wall-clock time-out after {timeout} s"
    text = log.read_text(errors="replace")
    if status == 0 and "TEST PASSED" in text and "TEST FAILED" not in text:
        return name, "PASS", ""
    where = f"exit {status}, see {log.relative_to(ROOT)}"
    if listed_as(name) not in known:
        return name, "FAIL", where
    if status != 0:
        return name, "FAIL", f"{where}; not the listed failure"
    differs = known_failures.judge_log(text, known[listed_as(name)][0])
    if differs:
        return name, "FAIL", f"{where}; not the listed failure, {differs}"
    return name, "KNOWN", where


def build_and_queue(bench, opts, slots, record, known):
    """Build one bench in its slot, then queue its runs, the longest first."""
    if opts.built and not (BUILD / bench.name / "Vtb").exists():
        future = cf.Future()
        future.set_result((bench.name + ".build", "FAIL", "not built"))
        return [future]
    if not opts.built and not build(bench, slots):
        log = (BUILD / bench.name / "build.log").relative_to(ROOT)
        future = cf.Future()
        future.set_result((bench.name + ".build", "FAIL", f"build failed, see {log}"))
        return [future]
    return [slots.submit(run_priority(bench, listed_as(name), args, record), run, bench, name,
                         args, opts.timeout, known)
            for name, args in read_runs(bench, set(opts.select), opts.seeds)]


def print_figures(results):
    """Each MEASURE figure of the runs repeated over seeds, with its lowest and highest."""
    figures = collections.defaultdict(dict)
    for name, _, _ in results:
        log = BUILD / name.split(".", 1)[0] / f"{name}.log"
        seed = int(name.rsplit(".seed", 1)[1]) if ".seed" in name else 0
        for line in log.read_text(errors="replace").splitlines() if log.exists() else []:
            found = re.match(r"MEASURE (\S+) (-?[\d.]+)\b", line)
            if found:
                figures[(listed_as(name), found[1])][seed] = float(found[2])
    for (name, figure), values in sorted(figures.items()):
        print(f"FIGURE {name} {figure}: " +
              ", ".join(f"seed {seed} {value:g}" for seed, value in sorted(values.items())) +
              f" (lowest {min(values.values()):g}, highest {max(values.values()):g})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="bench or bench.run")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("RH_JOBS", 0))
                        or os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--built", action="store_true", help="run the benches as last built")
    parser.add_argument("--seeds", type=int, default=1,
                        help="run each selected run this many times, from its own seed up")
    opts = parser.parse_args()

    try:
        known = known_failures.read()
    except (OSError, ValueError) as error:
        print(f"FAIL known failures list: {error}")
        return 1

    selected = set(opts.select)
    names = {name.split(".", 1)[0] for name in selected}
    benches = sorted(p.parent for p in ROOT.glob("dv/**/files.f"))
    every_run = {name for bench in benches for name, _ in read_runs(bench, set())}
    stale = sorted(name for name in set(known) - every_run - {"coverage.lines",
                   "coverage.branches", "coverage.bins"} if not name.startswith("mutant."))
    if stale:
        print(f"FAIL known failures list: {', '.join(stale)} in no runs file")
        return 1
    found = [bench for bench in benches if not names or bench.name in names]
    if not found:
        print("no bench found")
        return 1

    # Every build is queued before a slot is taken, the longest first, ahead of every run
    BUILD.mkdir(parents=True, exist_ok=True)
    record = recorded_times()
    slots = Slots(opts.jobs)
    waves = []
    for bench in found:
        measured = sum(record.get((bench.name, step), 0.0) for step in ("verilate", "compile"))
        priority = 1e9 + (measured * 1e6 if measured else source_bytes(bench / "files.f", set())
                          / 1e3)
        waves.append(slots.submit(priority, build_and_queue, bench, opts, slots, record, known))
    results = [task.result() for wave in waves for task in wave.result()]
    if not results:
        print("no run selected")
        return 1

    passed = failed = expected = 0
    for name, verdict, reason in sorted(results):
        if verdict == "PASS":
            passed += 1
            print(f"PASS {name}" + ("  (listed as a known failure, now passing)"
                                    if listed_as(name) in known else ""))
        elif verdict == "KNOWN":
            expected += 1
            print(f"KNOWN {name}: {reason}; known issue: {known[listed_as(name)][1]}")
        else:
            failed += 1
            print(f"FAIL {name}: {reason}")
    if opts.seeds > 1:
        print_figures(results)

    # Seconds inside a job slot for each step, wall clock and CPU
    for bench in found:
        runs = [name for name, _ in read_runs(bench, selected, opts.seeds)
                if (name, "run") in TIMES]
        steps = [f"{step} {TIMES.get((bench.name, step), (0, 0))[0]:.0f} s "
                 f"(CPU {TIMES.get((bench.name, step), (0, 0))[1]:.0f} s)"
                 for step in ("verilate", "compile")]
        steps.append(f"runs {sum(TIMES[(name, 'run')][0] for name in runs):.0f} s "
                     f"(CPU {sum(TIMES[(name, 'run')][1] for name in runs):.0f} s)")
        if runs:
            longest = max(runs, key=lambda name: TIMES[(name, "run")][0])
            steps.append(f"longest {longest} {TIMES[(longest, 'run')][0]:.0f} s")
        print(f"TIME {bench.name}: " + ", ".join(steps))
    print(f"known failures not counted: {expected}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
