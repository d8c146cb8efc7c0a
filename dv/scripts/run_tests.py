#!/usr/bin/env python3
"""Build every Verilator bench under dv/ and run each line of its runs file."""
import argparse
import concurrent.futures as cf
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

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / os.environ.get("RH_BUILD_DIR", "build") / "sim"
RUNTIME = pathlib.Path(os.environ.get("RH_RUNTIME_DIR", BUILD / "runtime"))
VERSION = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
TIMES = {}
CPU = {}
TIMES_LOCK = threading.Lock()

# The testbench tasks carry no_inline_task, so that each one becomes a C++ function of its own
# instead of a copy inside every test that calls it. Verilator reports IMPURE for every such task
# that touches the bench's variables, which is intended here.
# Large model functions are cut at 4,000 statements so that no single one dominates the compile.
# Every bench is built once, with line and user coverage (covergroups and cover properties), and
# the same build runs the tests and feeds `make coverage`.
# DFG is off: its temporaries are numbered per instance, which stops Verilator from sharing one
# C++ function among the instances of a module and doubled the hash table bench's C++.
# dv/scripts/sim.vlt keeps the largest modules with many instances (table banks, merge nodes,
# banked RAMs, leaf drains) as classes of their own whose code every instance shares.
COVERAGE = os.environ.get("RH_COVERAGE", "1") != "0"
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Wno-IMPURE", "--x-assign", "unique", "--x-initial", "unique", "-O2", "-fno-dfg",
    "--output-split-cfuncs", "4000", "--top-module", "tb",
    str(ROOT / "dv" / "scripts" / "sim.vlt"),
] + (["--coverage-line", "--coverage-user"] if COVERAGE else [])

# The model's run-time code is compiled at -O1 and its start-up (settle) code, which runs once
# and is a third of the top bench's C++, at -O0. RH_OPT_FAST and RH_OPT_SLOW change them.
MAKE_OPT = [f"OPT_FAST={os.environ.get('RH_OPT_FAST', '-O1')}",
            f"OPT_SLOW={os.environ.get('RH_OPT_SLOW', '-O0')}",
            f"OPT_GLOBAL={os.environ.get('RH_OPT_GLOBAL', '-O1')}"]

# Runs with no time on record are ordered by their cycle limit, top-level runs first
TOP_RUN_GUESS = 120.0
UNIT_RUN_GUESS = 20.0
DEFAULT_MAX_CYCLES = 600_000


def timed(key, start, cpu):
    """Keep the seconds of one step, also in a file so that an interrupted pass keeps them."""
    with TIMES_LOCK:
        TIMES[key] = time.monotonic() - start
        CPU[key] = cpu
        with open(BUILD / "times.txt", "a") as handle:
            handle.write(f"{key[0]} {key[1]} {TIMES[key]:.1f} {cpu:.1f}\n")


def execute(key, cmd, timeout=None, **options):
    """Run one step and keep its wall-clock and CPU seconds, the CPU of its children included."""
    start = time.monotonic()
    process = subprocess.Popen(cmd, **options)
    cpu = 0.0
    try:
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                cpu = usage.ru_utime + usage.ru_stime
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode
            if timeout is not None and time.monotonic() - start > timeout:
                process.kill()
                _, _, usage = os.wait4(process.pid, 0)
                cpu = usage.ru_utime + usage.ru_stime
                process.returncode = -9
                raise subprocess.TimeoutExpired(cmd, timeout)
            time.sleep(0.05)
    finally:
        timed(key, start, cpu)


def recorded_times():
    """Seconds of each step from earlier passes, the latest of each."""
    record = {}
    path = BUILD / "times.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            parts = line.split()
            if len(parts) >= 3:
                try:
                    record[(parts[0], parts[1])] = float(parts[2])
                except ValueError:
                    pass
    return record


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


class Queue:
    """Starts the waiting step of highest priority each time a job slot comes free.

    A slot is only taken while a step is waiting, so an idle pass holds none. The
    step keeps its slot to the end, and a compile's sub-make takes more from the FIFO.
    """

    def __init__(self, server):
        self.server = server
        self.waiting = []
        self.order = itertools.count()
        self.ready = threading.Condition()
        self.started = False

    def submit(self, priority, function, *args):
        future = cf.Future()
        with self.ready:
            heapq.heappush(self.waiting, (-priority, next(self.order), future, function, args))
            self.ready.notify()
        return future

    def start(self):
        if not self.started:
            self.started = True
            threading.Thread(target=self.dispatch, daemon=True).start()

    def dispatch(self):
        while True:
            with self.ready:
                while not self.waiting:
                    self.ready.wait()
            token = os.read(self.server.fd, 1)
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
            os.write(self.server.fd, token)


def done(result):
    future = cf.Future()
    future.set_result(result)
    return future


def benches(selected):
    found = sorted(p.parent for p in ROOT.glob("dv/**/files.f"))
    names = {name.split(".", 1)[0] for name in selected}
    if names:
        found = [b for b in found if b.name in names]
    return found


def source_bytes(listing, seen=None):
    """Size of every file a file list names, through nested lists, as a guess of build time."""
    seen = set() if seen is None else seen
    total = 0
    for word in listing.read_text().split():
        if word.startswith(("+", "-")) and word != "-f":
            continue
        path = ROOT / word
        if word == "-f" or path in seen or not path.is_file():
            continue
        seen.add(path)
        total += source_bytes(path, seen) if path.suffix == ".f" else path.stat().st_size
    return total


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


def run_priority(bench, name, args, record):
    if (name, "run") in record:
        return record[(name, "run")]
    cycles = DEFAULT_MAX_CYCLES
    for arg in args:
        if arg.startswith("+max_cycles="):
            cycles = int(arg.split("=", 1)[1])
    guess = TOP_RUN_GUESS if bench.parent.name == "dv" else UNIT_RUN_GUESS
    return guess * cycles / DEFAULT_MAX_CYCLES


def build_priority(bench, record):
    # Every build goes ahead of every run, the longest build first
    measured = sum(record.get((bench.name, step), 0.0) for step in ("verilate", "compile"))
    return 1e9 + (measured * 1e6 if measured else source_bytes(bench / "files.f") / 1e3)


def build(bench, server):
    out = BUILD / bench.name
    out.mkdir(parents=True, exist_ok=True)
    extra = bench / "verilator.args"
    flags = VERILATOR_FLAGS + (extra.read_text().split() if extra.exists() else [])
    cmd = ["verilator", "--Mdir", str(out), "-f", str(bench / "files.f"), *flags]
    log = out / "build.log"
    with open(log, "w") as handle:
        if execute((bench.name, "verilate"), cmd, cwd=ROOT, stdout=handle,
                   stderr=subprocess.STDOUT) != 0:
            return False, log

        # The Verilator runtime objects depend only on the model's switches and the C++
        # flags, so one build of each is copied into every bench that has the same ones.
        classes = (out / "Vtb_classes.mk").read_text()
        cflags = (out / "Vtb.mk").read_text().split("VM_USER_CFLAGS", 1)[1].split("\n\n", 1)[0]
        switches = classes.split("### Object file lists", 1)[0]
        key = hashlib.sha256("\n".join([VERSION, cflags, switches, " ".join(MAKE_OPT)])
                      .encode()).hexdigest()[:16]
        runtime = RUNTIME / key
        names = re.findall(r"\w+", classes.split("VM_GLOBAL_FAST +=", 1)[1].split("\n\n", 1)[0])
        for name in names:
            if (runtime / f"{name}.o").exists():
                shutil.copy(runtime / f"{name}.o", out / f"{name}.o")
        env = dict(os.environ, MAKEFLAGS=server.makeflags)

        # A rebuild after a small RTL change, or a mutant's copy, recompiles only the files
        # whose text changed, because Verilator groups its output by dependency set
        if shutil.which("ccache"):
            env["OBJCACHE"] = "ccache"
            env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
            env.setdefault("CCACHE_BASEDIR", str(ROOT))

        status = execute((bench.name, "compile"),
                         ["make", "-C", str(out), "-f", "Vtb.mk", "Vtb", *MAKE_OPT],
                         env=env, stdout=handle, stderr=subprocess.STDOUT)
        runtime.mkdir(parents=True, exist_ok=True)
        for name in names:
            if status == 0 and not (runtime / f"{name}.o").exists():
                shutil.copy(out / f"{name}.o", out / f"{name}.o.shared")
                os.replace(out / f"{name}.o.shared", runtime / f"{name}.o")
    return status == 0, log


def run(bench, name, args, timeout):
    out = BUILD / bench.name
    log = out / f"{name}.log"
    coverage = out / "coverage" / f"{name}.dat"
    coverage.parent.mkdir(exist_ok=True)
    coverage.unlink(missing_ok=True)
    cmd = [str(out / "Vtb"), "+verilator+rand+reset+2", "+verilator+seed+7",
           f"+out_dir={out}", f"+run_name={name}", f"+verilator+coverage+file+{coverage}", *args]
    try:
        with open(log, "w") as handle:
            status = execute((name, "run"), cmd, timeout, cwd=ROOT, stdout=handle,
                             stderr=subprocess.STDOUT)
        text = log.read_text(errors="replace")
        ok = status == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
        reason = "" if ok else f"exit {status}, see {log.relative_to(ROOT)}"
    except subprocess.TimeoutExpired:
        ok, reason = False, f"wall-clock time-out after {timeout} s"
    return name, ok, reason


def build_and_queue(bench, selected, opts, server, queue, record):
    """Build one bench in its slot, then queue its runs, the longest first."""
    ok, log = build(bench, server)
    if not ok:
        return [done((bench.name + ".build", False,
                      f"build failed, see {log.relative_to(ROOT)}"))]
    return [queue.submit(run_priority(bench, name, args, record), run, bench, name, args,
                         opts.timeout)
            for name, args in read_runs(bench, selected)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="bench or bench.run")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("RH_JOBS", 0)) or os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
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

    # Every build is queued before the first slot is taken, so the longest starts first
    BUILD.mkdir(parents=True, exist_ok=True)
    record = recorded_times()
    server = JobServer(opts.jobs)
    queue = Queue(server)
    waves = [queue.submit(build_priority(bench, record), build_and_queue, bench, selected, opts,
                          server, queue, record)
             for bench in found]
    queue.start()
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

    # Seconds inside a job slot for each step, wall clock and CPU, to see where the time goes
    for bench in found:
        names = [name for name, _ in read_runs(bench, selected) if (name, "run") in TIMES]
        longest = max(names, key=lambda name: TIMES[(name, "run")], default="")
        steps = [f"{step} {TIMES.get((bench.name, step), 0):.0f} s "
                 f"(CPU {CPU.get((bench.name, step), 0):.0f} s)" for step in ("verilate", "compile")]
        steps.append(f"runs {sum(TIMES[(name, 'run')] for name in names):.0f} s "
                     f"(CPU {sum(CPU[(name, 'run')] for name in names):.0f} s)")
        print(f"TIME {bench.name}: " + ", ".join(steps)
              + (f", longest {longest} {TIMES[(longest, 'run')]:.0f} s" if longest else ""))
    print(f"known failures not counted: {expected}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
