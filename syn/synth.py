#!/usr/bin/env python3
"""Synthesize a design unit by unit, then buffer, size and time each unit up to the top."""

import argparse
import hashlib
import os
import resource
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

from flow_files import (digest, parameter_values, parse_cells, parse_children, parse_values,
                        read_filelist, source_files, stub_lef)

# Units synthesized on their own, each a black box in its parent. A unit used
# with one parameter set is built once however many instances it has, and one
# used with several gets a netlist for each set. The largest blocks of the sort
# unit, the partitioner, the page decoder and the table are units too, which
# keeps every netlist to a few hundred thousand cells. Ready steps start longest
# first by their last run, and in this order where they have none.
UNITS = """
    rh_sort_unit rh_sort_run_buffer rh_ram_banked rh_sort_leaf_drain rh_sort_bitonic
    rh_sort_writer rh_sort_join rh_sort_read_rank rh_sort_leaf_fill rh_sort_merge_node
    rh_partitioner rh_partition_combine rh_partition_nulls rh_partition_scatter
    rh_page_decoder rh_page_column rh_hash_table rh_table_bank_queue rh_table_bank
    rh_write_engine rh_filter_unit rh_read_engine rh_hash_unit rh_recovery_controller
    rh_job_frontend rh_job_sequencer rh_registers rh_irq_ctrl rh_ras
""".split()

FILELIST = Path("rtl/rh_qae.f")
STEPS = {"synth": "syn/synth.tcl", "repair": "syn/sta.tcl", "model": "syn/model.tcl"}
FIRST_ESTIMATE_GB = 2.0  # a step with no recorded peak
TIMING_KEYS = ["worst_setup_slack_ps", "worst_hold_slack_ps"]


def group_rss_gb(group):
    """Resident memory of every process in a process group."""
    total = 0
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
            if int(fields[2]) == group:
                total += int(fields[21]) * os.sysconf("SC_PAGE_SIZE")
        except (OSError, IndexError, ValueError):
            continue
    return total / 1024**3


class Unit:
    def __init__(self, cell, module, params, cache):
        self.cell, self.module, self.params = cell, module, params
        self.home = cache / cell
        self.children = None  # cell type to [module, parameters, instances]
        self.done = {}  # step to its folder
        self.stats, self.timing, self.failure, self.job = {}, {}, None, None
        self.lef = None  # pins of the buffered netlist, for the parent

    def usage(self, step, folder=None):
        """Minutes and peak memory of a step, from its folder or else the last one made."""
        paths = [folder / "usage.txt"] if folder else sorted(
            self.home.glob(f"{step}-*/usage.txt"), key=lambda path: path.stat().st_mtime)
        return parse_values(paths[-1], ["minutes", "peak_gb"]) if paths else None

    def estimate(self, step):
        usage = self.usage(step)
        return usage["peak_gb"] if usage else FIRST_ESTIMATE_GB


class Flow:
    def __init__(self, args):
        self.top = args.top
        self.build = Path(args.build)
        self.cache = Path(os.environ.get("RH_SYNTH_CACHE", self.build / "cache")).resolve()
        # Memory shared by the steps that run at once, and minutes allowed to each
        self.budget = float(os.environ.get("SYNTH_MEMORY_GB", 20))
        self.jobs = int(os.environ.get("SYNTH_JOBS", os.cpu_count()))
        self.timeout = float(os.environ.get("SYNTH_TIMEOUT_MIN", 360)) * 60
        self.sources = read_filelist(FILELIST)
        self.hashes = {name: hashlib.sha256(Path(name).read_bytes()).hexdigest()
                       for name in self.sources + list(STEPS.values())}
        self.units = {}
        self.add_unit(args.top, args.top, args.params.split())

    def add_unit(self, cell, module, params):
        unit = self.units.setdefault(cell, Unit(cell, module, params, self.cache))
        if (unit.module, unit.params) != (module, params):
            raise ValueError(f"{cell} is used with two parameter sets")

    def log(self, text):
        print(f"synth: {time.strftime('%H:%M:%S')} {text}", flush=True)

    def fail(self, unit, reason):
        unit.failure = unit.failure or reason
        self.log(f"{unit.cell} failed: {reason}")

    # CACHE KEYS
    # A netlist is keyed by the files its synthesis read, as they were when this
    # run started, the units among them, its parameters and the script. A
    # buffered netlist and a model add the folders they were made from.
    def key(self, unit, step, files=None):
        if step == "synth":
            units = [name for name in UNITS if any(Path(file).stem == name for file in files)]
            return digest(unit.cell, unit.module, *unit.params, self.hashes[STEPS[step]], *units,
                          *(f"{name} {self.hashes[name]}" for name in files))
        children = [self.units[child] for child in sorted(unit.children)]
        views = [child.done["model"].name for child in children]
        if step == "repair":
            views += [digest(self.stub_lef(child)) for child in children]
        source = unit.done["synth" if step == "repair" else "repair"].name
        return digest(source, self.hashes[STEPS[step]], *views)

    def stub_lef(self, unit):
        if unit.lef is None:
            unit.lef = stub_lef(unit.done["repair"] / f"{unit.cell}.buffered.v", unit.cell)
        return unit.lef

    def cached(self, unit, step):
        if step != "synth":
            folder = unit.home / f"{step}-{self.key(unit, step)}"
            return folder if (folder / "usage.txt").exists() else None
        for deps in unit.home.glob("synth-*/deps.txt"):
            files = deps.read_text().split()
            if all(name in self.hashes for name in files):
                if deps.parent.name == f"synth-{self.key(unit, step, files)}":
                    return deps.parent
        return None

    # STEPS
    def next_step(self, unit):
        """The unit's next step that is ready, after taking what the cache holds."""
        while not unit.failure and not unit.job:
            step = next((name for name in STEPS if name not in unit.done), None)
            if step is None or (step == "model" and unit.cell == self.top):
                return None
            if step != "synth":
                children = [self.units[child] for child in unit.children]
                failed = [child.cell for child in children if child.failure]
                if failed:
                    self.fail(unit, f"not buffered or timed, because {' '.join(failed)} failed")
                if failed or any("model" not in child.done for child in children):
                    return None
            folder = self.cached(unit, step)
            if folder is None:
                return step
            self.finish_step(unit, step, folder)
        return None

    def start(self, unit, step):
        work = unit.home / f"{step}.partial-{os.getpid()}"
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)
        children = [self.units[child] for child in unit.children or []]
        env = dict(os.environ, TMPDIR="/tmp", OUT=str(work), TOP=unit.cell,
                   MODELS=" ".join(str(child.done["model"] / f"{child.cell}.lib")
                                   for child in children),
                   LEFS=" ".join(str(work / f"{child.cell}.lef") for child in children))
        for child in children if step == "repair" else []:
            (work / f"{child.cell}.lef").write_text(self.stub_lef(child))
        if step == "synth":
            params = parameter_values(unit.module, unit.params, self.sources)
            env.update(TOP=unit.module, CELL=unit.cell, PARAMS=" ".join(params),
                       BLACKBOXES=" ".join(name for name in UNITS if name != unit.module))
            command = ["yosys", "-q", "-l", str(work / "yosys.log"), "-c", STEPS[step]]
        else:
            netlist = (unit.done["synth"] / f"{unit.cell}.v" if step == "repair"
                       else unit.done["repair"] / f"{unit.cell}.buffered.v")
            env["NETLIST"] = str(netlist)
            command = (["openroad", "-threads", "1"] if step == "repair" else ["sta"])
            command += ["-no_init", "-exit", STEPS[step]]
        limit = int(self.budget * 1024**3)
        hard = resource.getrlimit(resource.RLIMIT_AS)[1]
        limit = limit if hard == resource.RLIM_INFINITY else min(limit, hard)
        with open(work / f"{step}.out", "w") as output:
            process = subprocess.Popen(
                command, env=env, stdout=output, stderr=subprocess.STDOUT, start_new_session=True,
                preexec_fn=lambda: resource.setrlimit(resource.RLIMIT_AS, (limit, limit)))
        unit.job = {"step": step, "process": process, "work": work, "start": time.time(),
                    "estimate": unit.estimate(step), "rss": 0.0}
        self.log(f"{unit.cell} {step} started")

    def poll(self, unit, usage_now):
        job = unit.job
        job["rss"] = max(job["rss"], group_rss_gb(job["process"].pid))
        minutes = (time.time() - job["start"]) / 60
        if job["step"] == "synth" and unit.children is None:
            # Units below are known, and can start, once the design is elaborated
            if (job["work"] / "children.txt").exists():
                self.read_children(unit, job["work"])
        if usage_now is None and minutes * 60 > self.timeout:
            os.killpg(job["process"].pid, signal.SIGKILL)
            os.wait4(job["process"].pid, 0)
            unit.job = None
            return self.fail(unit, f"{job['step']} was stopped after {minutes:.0f} min")
        if usage_now is None:
            return None
        unit.job = None
        status, rusage = usage_now
        peak = max(rusage.ru_maxrss / 1024**2, job["rss"])
        code = os.waitstatus_to_exitcode(status)
        if code != 0:
            return self.fail(unit, f"{job['step']} exited with {code} after {minutes:.1f} min "
                                   f"(see {job['work'] / (job['step'] + '.out')})")
        self.log(f"{unit.cell} {job['step']} done in {minutes:.1f} min, {peak:.1f} GB")
        (job["work"] / "usage.txt").write_text(f"minutes {minutes:.1f}\npeak_gb {peak:.2f}\n")
        try:
            self.store(unit, job["step"], job["work"])
        except (ValueError, OSError) as error:
            self.fail(unit, f"{job['step']}: {error}")
        return None

    def store(self, unit, step, work):
        """Checks a finished step's results and moves them to their cache folder."""
        if step == "synth":
            files = source_files(work / "elaborated.il", self.sources)
            (work / "elaborated.il").unlink()
            changed = [name for name in files
                       if hashlib.sha256(Path(name).read_bytes()).hexdigest() != self.hashes[name]]
            if changed:
                raise ValueError(f"{' '.join(changed)} changed during the run, run again")
            (work / "deps.txt").write_text("\n".join(files) + "\n")
            folder = unit.home / f"synth-{self.key(unit, step, files)}"
        else:
            if step == "repair":
                parse_values(work / "timing_summary.txt", TIMING_KEYS)
            elif not (work / f"{unit.cell}.lib").exists():
                raise ValueError(f"no timing model in {work}")
            folder = unit.home / f"{step}-{self.key(unit, step)}"
        # Another tree may have made the same folder meanwhile
        if folder.exists():
            shutil.rmtree(work)
        else:
            work.rename(folder)
        self.finish_step(unit, step, folder)

    def finish_step(self, unit, step, folder):
        unit.done[step] = folder
        if step == "synth":
            self.read_children(unit, folder)
            unit.stats = parse_cells(folder / "cells.txt", unit.children)
        elif step == "repair":
            unit.timing = parse_values(folder / "timing_summary.txt", TIMING_KEYS)

    def read_children(self, unit, folder):
        unit.children = parse_children(folder / "children.txt")
        for cell, (module, params, _) in unit.children.items():
            self.add_unit(cell, module, params)

    # SCHEDULING
    # Ready steps start, longest first by their last run, while the memory of
    # the running ones (the larger of their use so far and their last peak)
    # and the new step's last peak stay within the budget.
    def run(self):
        rank = {name: index for index, name in enumerate(UNITS)}

        def order(unit):
            usages = [unit.usage(step) for step in STEPS]
            return -sum(usage["minutes"] for usage in usages if usage), rank.get(unit.module, -1)

        while True:
            running = [unit for unit in self.units.values() if unit.job]
            for unit in running:
                pid, status, rusage = os.wait4(unit.job["process"].pid, os.WNOHANG)
                self.poll(unit, (status, rusage) if pid else None)
            running = [unit for unit in self.units.values() if unit.job]
            used = sum(max(unit.job["rss"], unit.job["estimate"]) for unit in running)
            before = self.progress()
            for unit in sorted(self.units.values(), key=order):
                step = self.next_step(unit)
                if step is None or len(running) >= self.jobs:
                    continue
                if running and used + unit.estimate(step) > self.budget:
                    continue
                self.start(unit, step)
                running.append(unit)
                used += unit.job["estimate"]
            # Results taken from the cache may have readied more steps
            if not running and self.progress() == before:
                return
            time.sleep(5 if running else 0)

    def progress(self):
        return len(self.units), sum(len(unit.done) for unit in self.units.values())

    def stop(self):
        for unit in self.units.values():
            if unit.job:
                os.killpg(unit.job["process"].pid, signal.SIGKILL)

    # SUMMARY
    def summary(self):
        counts, order = {self.top: 1}, [self.top]
        for cell in order:
            for child, (_, _, instances) in (self.units[cell].children or {}).items():
                counts[child] = counts.get(child, 0) + instances * counts[cell]
                order += [] if child in order else [child]
        header = ["unit", "instances", "cells", "flops", "macros", "buffered", "wns_ps", "hold_ps",
                  "minutes", "peak_gb"]
        rows, totals = [], [0, 0, 0, 0]
        for cell in order:
            unit = self.units[cell]
            link = self.build / cell
            shutil.rmtree(link, ignore_errors=True)
            link.mkdir(parents=True)
            for source in unit.done.values():
                for path in source.iterdir():
                    if not (link / path.name).exists():
                        (link / path.name).symlink_to(path)
            figures = [unit.stats.get(key) for key in ["cells", "flops", "macros"]]
            figures.append(int(unit.timing["cells_buffered"]) if unit.timing else None)
            totals = [total + counts[cell] * (figure or 0) for total, figure in zip(totals, figures)]
            usages = [unit.usage(step, folder) for step, folder in unit.done.items()]
            rows.append([cell, counts[cell]] + figures
                        + [unit.timing.get(key) for key in TIMING_KEYS]
                        + [sum(usage["minutes"] for usage in usages),
                           max([0] + [usage["peak_gb"] for usage in usages])])
        failures = [unit for unit in self.units.values() if unit.failure]
        complete = not failures and all(self.units[cell].timing for cell in order)
        if complete:
            rows.append([f"{self.top} total", 1] + totals
                        + [min(row[column] for row in rows) for column in (6, 7)]
                        + [sum(row[8] for row in rows), max(row[9] for row in rows)])

        # OpenSTA gives a huge slack where no path is constrained
        def text(value):
            if isinstance(value, float) and abs(value) < 1e9:
                return f"{value:.1f}"
            return "-" if value is None or isinstance(value, float) else str(value)

        table = [header] + [[text(value) for value in row] for row in rows]
        widths = [max(len(row[column]) for row in table) for column in range(len(header))]
        lines = [
            f"ASAP7 slow corner, {self.top} {' '.join(self.units[self.top].params)}".rstrip(),
            "Clock 1667 ps, port delays 333 ps (max) and 166 ps (min). Cells, flops and macros count",
            "each netlist without its units, and the total every instance. Every netlist is timed",
            "after buffering and sizing before placement, with the models of its buffered units, and",
            "the total's slacks are the worst of all. Only data pins are timed, as resets are not",
            "buffered yet. Minutes and peak_gb are those of the runs that made the results.",
            "",
        ]
        lines += ["  ".join(value.rjust(width) if column else value.ljust(width)
                            for column, (value, width) in enumerate(zip(row, widths)))
                  for row in table]
        if failures:
            lines += ["", "Not finished:"] + [f"  {unit.cell}: {unit.failure}" for unit in failures]
        elif not complete:
            lines += ["", f"Not finished: {self.top} was not reached."]
        (self.build / self.top / "summary.txt").write_text("\n".join(lines) + "\n")

        # TIMING
        # A finished run still fails where the total's worst setup or hold slack is negative
        if complete:
            for column, check in [(6, "setup"), (7, "hold")]:
                missed = [row[0] for row in rows[:-1]
                          if isinstance(row[column], float) and row[column] < 0]
                if rows[-1][column] < 0:
                    complete = False
                    print(f"synth: {check} slack {rows[-1][column]:.1f} ps, negative in "
                          f"{' '.join(missed)}", file=sys.stderr)
        return complete


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="rh_qae")
    parser.add_argument("--params", default="")
    parser.add_argument("--build", default="build/synth")
    args = parser.parse_args()
    (Path(args.build) / args.top / "summary.txt").unlink(missing_ok=True)
    flow = Flow(args)
    # Steps run in their own process groups, so they are stopped with the driver
    signal.signal(signal.SIGTERM, lambda *_: sys.exit(1))
    try:
        flow.run()
    finally:
        flow.stop()
    return 0 if flow.summary() else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (RuntimeError, ValueError, OSError, KeyError) as error:
        print(f"synth: {error}", file=sys.stderr)
        sys.exit(1)
