#!/usr/bin/env python3
"""Synthesize a design unit by unit, then buffer, size and time each unit up to the top."""

import argparse
import hashlib
import json
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

# Units synthesized on their own. Each one below the top is a black box in
# its parent, and a unit used again with the same parameters is built once.
# The largest blocks of the partitioner and the sort unit, and the table's
# bank queues, are units too, which keeps each run of abc to a few hundred
# thousand cells. Ready steps start longest first by the times of the last
# run, and in this order where a unit has none.
UNITS = [
    "rh_sort_unit",
    "rh_partitioner",
    "rh_partition_combine",
    "rh_partition_nulls",
    "rh_page_decoder",
    "rh_hash_table",
    "rh_table_bank_queue",
    "rh_table_bank",
    "rh_write_engine",
    "rh_filter_unit",
    "rh_read_engine",
    "rh_sort_merge_node",
    "rh_partition_scatter",
    "rh_hash_unit",
    "rh_recovery_controller",
    "rh_job_frontend",
    "rh_job_sequencer",
    "rh_registers",
    "rh_irq_ctrl",
    "rh_ras",
]

FILELIST = Path("rtl/rh_qae.f")
SCRIPTS = {"synth": "syn/synth.tcl", "repair": "syn/sta.tcl", "model": "syn/model.tcl"}
# Memory of a step that has not run before, in GB
FIRST_ESTIMATE_GB = 2.0
SUMMARY_KEYS = [
    "cells_synthesized",
    "cells_buffered",
    "worst_setup_slack_ps",
    "total_negative_slack_ps",
    "worst_hold_slack_ps",
    "reg2reg_slack_ps",
    "in2reg_slack_ps",
    "reg2out_slack_ps",
    "in2out_slack_ps",
]


def digest(*parts):
    return hashlib.sha256("\n".join(parts).encode()).hexdigest()[:20]


def read_filelist(path):
    files = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("//"):
            continue
        files += read_filelist(Path(fields[1])) if fields[0] == "-f" else [fields[0]]
    return files


def parse_value(text):
    """A parameter value as a decimal string, or None for a wide local table."""
    if re.fullmatch(r"-?\d+", text):
        return text
    sized = re.fullmatch(r"(\d+)'([01]+)", text)
    if sized and int(sized.group(1)) > 64:
        return None
    if sized:
        return f"{sized.group(1)}'d{int(sized.group(2), 2)}"
    raise ValueError(f"unsupported parameter value {text}")


def parse_children(path):
    """Unit cells of a netlist: a count per module and their parameters."""
    cells = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[0] == "cell" and len(fields) == 3:
            cells.append((fields[1].lstrip("\\"), []))
        elif fields[0] == "parameter" and len(fields) == 3 and cells:
            name = fields[1].lstrip("\\")
            # Genvars and local tables come along with the parameters and are
            # left out, by case and by width
            value = parse_value(fields[2])
            if name.isupper() and value is not None:
                cells[-1][1].append(f"{name}={value}")
        else:
            raise ValueError(f"{path}: cannot parse '{line}'")
    counts = {}
    params = {}
    for module, cell_params in cells:
        counts[module] = counts.get(module, 0) + 1
        if params.setdefault(module, cell_params) != cell_params:
            raise ValueError(f"{path}: {module} is used with two parameter sets")
    return counts, params


def parse_cells(path):
    """Cell, flop and macro counts from the Yosys statistics of one netlist."""
    stats = {"cells": None, "flops": 0, "macros": 0}
    for line in path.read_text().splitlines():
        fields = line.split()
        # A count, an area where the cells have one, and a name
        if len(fields) not in (2, 3) or not fields[0].isdigit():
            continue
        name = fields[-1]
        if name == "cells":
            stats["cells"] = int(fields[0])
        elif re.match(r"(DFF|DHL|DLL)", name):
            stats["flops"] += int(fields[0])
        elif name.startswith("fake"):
            stats["macros"] += int(fields[0])
        elif name in UNITS:
            stats["cells"] -= int(fields[0])
    if stats["cells"] is None:
        raise ValueError(f"{path}: no cell count")
    return stats


def parse_summary(path):
    values = {}
    for line in path.read_text().splitlines():
        key, value = line.split()
        values[key] = None if value == "none" else float(value)
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise ValueError(f"{path}: missing {' '.join(missing)}")
    return values


def source_files(rtlil, sources):
    """The files an elaborated unit was read from, with the packages they import."""
    files = set()
    with open(rtlil) as handle:
        for line in handle:
            match = re.match(r'\s*attribute \\src "([^"]+)"', line)
            if match:
                files.update(item.split(":")[0] for item in match.group(1).split("|"))
    files &= set(sources)
    packages = {}
    for name in sources:
        for package in re.findall(r"^\s*package\s+(\w+)\s*;", Path(name).read_text(), re.M):
            packages[package] = name
    added = True
    while added:
        text = "".join(Path(name).read_text() for name in files)
        new = {name for package, name in packages.items() if f"{package}::" in text} - files
        files |= new
        added = bool(new)
    return sorted(files)


def write_box_netlist(source, module, path):
    """A netlist of a unit's ports alone, from its netlist or elaborated design."""
    ports = []
    inside = False
    with open(source) as handle:
        for line in handle:
            if line.startswith("module "):
                inside = re.split(r"[\s(]", line)[1].lstrip("\\") == module
            wire = re.match(r"\s*wire (?:width (\d+) )?.*?(input|output|inout) \d+ \\?(\S+)$", line)
            port = re.match(r"\s*(input|output|inout) (?:\[(\d+):0\] )?\\?(\S+) ?;", line)
            if inside and wire:
                width, direction, name = wire.groups()
                ports.append((direction, int(width or 1), name))
            elif inside and port:
                direction, high, name = port.groups()
                ports.append((direction, int(high or 0) + 1, name))
    if not ports:
        raise ValueError(f"{source}: no ports of {module}")
    lines = [f"module {module} ({', '.join(port[2] for port in ports)});"]
    for direction, width, name in ports:
        lines.append(f"  {direction} [{width - 1}:0] {name};" if width > 1
                     else f"  {direction} {name};")
    path.write_text("\n".join(lines + ["endmodule", ""]))


def write_stub_lef(netlist, module, path):
    """A placeholder LEF view of a unit, so that its parent links in OpenROAD.

    Buffering before placement needs only the pin names and directions, which
    are taken from the unit's own netlist. The size and pin shapes are dummies.
    """
    pins = []
    for direction, high, low, name in re.findall(
            r"^  (input|output|inout) (?:\[(\d+):(\d+)\] )?\\?(\S+) ?;", netlist.read_text(), re.M):
        if high:
            step = 1 if int(low) <= int(high) else -1
            pins += [(direction, f"{name}[{bit}]") for bit in range(int(low), int(high) + step, step)]
        else:
            pins.append((direction, name))
    pitch = 0.144
    height = max(10.0, pitch * (len(pins) + 1))
    lines = ["VERSION 5.8 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;', "",
             f"MACRO {module}", "  CLASS BLOCK ;", "  ORIGIN 0 0 ;",
             f"  SIZE 10.0 BY {height:.3f} ;"]
    for index, (direction, name) in enumerate(pins):
        y = pitch * index
        lines += [f"  PIN {name}", f"    DIRECTION {direction.upper()} ;",
                  f"    USE {'CLOCK' if name == 'clk' else 'SIGNAL'} ;", "    PORT",
                  "      LAYER M4 ;", f"        RECT 0.000 {y:.3f} 0.024 {y + 0.024:.3f} ;",
                  "    END", f"  END {name}"]
    lines += [f"END {module}", "", "END LIBRARY", ""]
    path.write_text("\n".join(lines))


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
    def __init__(self, module, params, cache):
        self.module = module
        self.params = params
        self.name = module + (f"-{digest(*params)[:8]}" if params else "")
        self.home = cache / self.name
        self.children = None  # module name to instance count, once elaborated
        self.synth_dir = self.repair_dir = self.model_dir = None
        self.stats = {}
        self.timing = None
        self.peak = 0.0
        self.running = None
        self.failure = None
        self.unbuffered_model = False
        self.box = None  # netlist of its ports alone, for its parent


class Flow:
    def __init__(self, args):
        self.top = args.top
        self.build = Path(args.build)
        self.cache = Path(os.environ.get("RH_SYNTH_CACHE", self.build / "cache"))
        self.budget = args.memory
        self.jobs = args.jobs
        self.timeout = args.timeout * 60
        self.unbuffered = os.environ.get("SYNTH_UNBUFFERED", "").split()
        self.boxes = os.environ.get("SYNTH_BOXES", "").split()
        self.env = dict(os.environ, TMPDIR="/tmp")
        self.sources = read_filelist(FILELIST)
        self.hashes = {name: hashlib.sha256(Path(name).read_bytes()).hexdigest()
                       for name in self.sources + list(SCRIPTS.values())}
        self.units = {}
        self.running = []
        self.add_unit(args.top, args.params.split())

    def add_unit(self, module, params):
        unit = self.units.get(module)
        if unit is None:
            unit = self.units[module] = Unit(module, params, self.cache)
        elif unit.params != params:
            raise ValueError(f"{module} is used with two parameter sets")
        return unit

    def log(self, text):
        print(f"synth: {time.strftime('%H:%M:%S')} {text}", flush=True)

    # CACHE KEYS
    # A netlist is keyed by the files its last synthesis read, as they were
    # when this run started, its parameters and the synthesis script. A
    # buffered netlist and a model add the keys of what they were made from.
    def synth_key(self, unit, files):
        return digest(unit.module, *unit.params, self.hashes[SCRIPTS["synth"]],
                      *(f"{name} {self.hashes[name]}" for name in files))

    def cached_synthesis(self, unit):
        deps = unit.home / "deps.txt"
        if not deps.exists():
            return None
        files = deps.read_text().split()
        if any(name not in self.hashes for name in files):
            return None
        folder = unit.home / f"synth-{self.synth_key(unit, files)}"
        return folder if (folder / "done").exists() else None

    def repair_key(self, unit):
        return digest(unit.synth_dir.name, self.hashes[SCRIPTS["repair"]],
                      *sorted(self.units[child].model_dir.name for child in unit.children))

    def model_key(self, unit, source):
        return digest(source.name, self.hashes[SCRIPTS["model"]],
                      *sorted(self.units[child].model_dir.name for child in unit.children))

    # STEPS
    # The last run's memory peak and minutes of each step are kept per unit
    def history(self, unit):
        path = unit.home / "history.json"
        return json.loads(path.read_text()) if path.exists() else {}

    def estimate(self, unit, step):
        return self.history(unit).get(step, {}).get("peak_gb", FIRST_ESTIMATE_GB)

    def start(self, unit, step, tool, out, extra):
        work = out.with_name(out.name + ".partial")
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)
        # A box needs no models, and may have units below it that have none
        below_done = [child for child in unit.children or [] if self.units[child].model_dir]
        models = [str(self.units[child].model_dir / f"{child}.lib") for child in below_done]
        lefs = [str(self.units[child].model_dir / f"{child}.stub.lef") for child in below_done]
        below = [name for name in UNITS if name != unit.module]
        step_env = dict(self.env, TOP=unit.module, OUT=str(work), PARAMS=" ".join(unit.params),
                        BLACKBOXES=" ".join(below), MODELS=" ".join(models),
                        LEFS=" ".join(lefs))
        step_env.update(extra)
        if tool == "yosys":
            command = ["yosys", "-q", "-l", str(work / "yosys.log"), "-c", SCRIPTS[step]]
        else:
            command = [tool, "-no_init", "-exit"] + (["-threads", "1"] if tool == "openroad" else [])
            command.append(SCRIPTS[step])
        limit = int(self.budget * 1024**3)
        hard = resource.getrlimit(resource.RLIMIT_AS)[1]
        if hard != resource.RLIM_INFINITY:
            limit = min(limit, hard)
        with open(work / f"{step}.out", "w") as handle:
            process = subprocess.Popen(
                command, env=step_env, stdout=handle, stderr=subprocess.STDOUT,
                start_new_session=True,
                preexec_fn=lambda: resource.setrlimit(resource.RLIMIT_AS, (limit, limit)))
        if out.name.startswith("box-"):
            unit.box = Path(extra["NETLIST"])
        elif step == "model" and unit.failure:
            unit.unbuffered_model = True
        unit.running = {"step": step, "process": process, "out": out, "work": work,
                        "netlist": Path(extra.get("NETLIST", work / "none")),
                        "start": time.time(), "estimate": self.estimate(unit, step), "rss": 0.0}
        self.running.append(unit)
        self.log(f"{unit.name} {step} started")

    def finish(self, unit, status, usage):
        job = unit.running
        unit.running = None
        self.running.remove(unit)
        minutes = (time.time() - job["start"]) / 60
        peak = max(usage.ru_maxrss / 1024**2, job["rss"])
        unit.peak = max(unit.peak, peak)
        code = os.waitstatus_to_exitcode(status)
        if code != 0:
            log = job["work"] / f"{job['step']}.out"
            return self.fail(unit, f"{job['step']} exited with {code} after {minutes:.1f} min "
                                   f"(see {log})")
        history = self.history(unit)
        history[job["step"]] = {"peak_gb": round(peak, 2), "minutes": round(minutes, 1)}
        (unit.home / "history.json").write_text(json.dumps(history))
        self.log(f"{unit.name} {job['step']} done in {minutes:.1f} min, {peak:.1f} GB")
        try:
            getattr(self, f"after_{job['step']}")(unit, job)
        except (ValueError, OSError, KeyError) as error:
            self.fail(unit, f"{job['step']}: {error}")

    def after_synth(self, unit, job):
        work = job["work"]
        files = source_files(work / "elaborated.il", self.sources)
        (work / "elaborated.il").unlink()
        changed = [name for name in files
                   if hashlib.sha256(Path(name).read_bytes()).hexdigest() != self.hashes[name]]
        if changed:
            raise ValueError(f"{' '.join(changed)} changed during the run, run again")
        (work / "deps.txt").write_text("\n".join(files) + "\n")
        (work / "done").write_text("")
        out = unit.home / f"synth-{self.synth_key(unit, files)}"
        shutil.rmtree(out, ignore_errors=True)
        work.rename(out)
        shutil.copy(out / "deps.txt", unit.home / "deps.txt")
        self.use_synthesis(unit, out)

    def after_repair(self, unit, job):
        parse_summary(job["work"] / "timing_summary.txt")
        job["work"].rename(job["out"])
        unit.repair_dir = job["out"]

    def after_model(self, unit, job):
        if unit.failure:
            source = "ports alone" if unit.box else "unbuffered netlist"
            self.log(f"{unit.name} model made from its {source}")
        write_stub_lef(job["netlist"], unit.module, job["work"] / f"{unit.module}.stub.lef")
        job["work"].rename(job["out"])
        unit.model_dir = job["out"]

    def use_synthesis(self, unit, folder):
        unit.stats = parse_cells(folder / "cells.txt")
        self.read_children(unit, folder)
        unit.synth_dir = folder

    def read_children(self, unit, folder):
        unit.children, params = parse_children(folder / "children.txt")
        for child, child_params in params.items():
            self.add_unit(child, child_params)

    def fail(self, unit, reason):
        unit.failure = f"{unit.failure}, then {reason}" if unit.failure else reason
        self.log(f"{unit.name} failed: {reason}")

    # SCHEDULING
    # Every step that is ready starts while the memory of the running steps,
    # the larger of each one's use so far and its last peak, and the new
    # step's last peak stay within the budget. A parent is repaired only once
    # every unit below it has a model.
    def ready_steps(self):
        rank = {name: index for index, name in enumerate(UNITS)}

        def order(unit):
            minutes = sum(step["minutes"] for step in self.history(unit).values())
            return -minutes, rank.get(unit.module, -1)

        for unit in sorted(self.units.values(), key=order):
            if unit.running:
                continue
            if unit.synth_dir is None and not unit.failure:
                cached = self.cached_synthesis(unit)
                if cached:
                    self.log(f"{unit.name} netlist taken from the cache")
                    self.use_synthesis(unit, cached)
            # A unit that did not finish still gives its parent a model. Where
            # its buffering failed that is the model of its unbuffered netlist,
            # and otherwise a box of its ports with no timing arcs.
            boxed = unit.module in self.boxes and unit.synth_dir
            if unit.failure or boxed:
                if unit.model_dir or unit.module == self.top:
                    continue
                if (unit.failure and not boxed and unit.synth_dir and unit.repair_dir is None
                        and not unit.unbuffered_model
                        and all(self.units[child].model_dir for child in unit.children)):
                    out = unit.home / f"model-{self.model_key(unit, unit.synth_dir)}"
                    if (out / f"{unit.module}.lib").exists():
                        unit.model_dir = out
                    else:
                        netlist = str(unit.synth_dir / f"{unit.module}.v")
                        yield unit, "model", "sta", out, {"NETLIST": netlist}
                elif unit.box is None and self.box_source(unit):
                    box = unit.home / "box.v"
                    write_box_netlist(self.box_source(unit), unit.module, box)
                    key = digest(box.read_text(), self.hashes[SCRIPTS["model"]])
                    out = unit.home / f"box-{key}"
                    if (out / f"{unit.module}.lib").exists():
                        unit.box = box
                        unit.model_dir = out
                    else:
                        yield unit, "model", "sta", out, {"NETLIST": str(box), "MODELS": ""}
                continue
            if unit.synth_dir is None:
                yield unit, "synth", "yosys", unit.home / "synth", {}
                continue
            children = [self.units[name] for name in unit.children]
            if unit.repair_dir is None:
                missing = [child.module for child in children if not self.model_coming(child)]
                if missing:
                    self.fail(unit, f"not buffered or timed, because {' '.join(missing)} "
                                    f"has no model")
                    continue
                if any(child.model_dir is None for child in children):
                    continue
                # A unit named in SYNTH_UNBUFFERED gets no buffering or timing
                # of its own, and its parent takes the model of its netlist
                if unit.module in self.unbuffered and unit.module != self.top:
                    if unit.model_dir is None:
                        out = unit.home / f"model-{self.model_key(unit, unit.synth_dir)}"
                        if (out / f"{unit.module}.lib").exists():
                            unit.model_dir = out
                        else:
                            netlist = str(unit.synth_dir / f"{unit.module}.v")
                            yield unit, "model", "sta", out, {"NETLIST": netlist}
                    continue
                out = unit.home / f"repair-{self.repair_key(unit)}"
                if (out / "timing_summary.txt").exists():
                    unit.repair_dir = out
                else:
                    netlist = str(unit.synth_dir / f"{unit.module}.v")
                    yield unit, "repair", "openroad", out, {"NETLIST": netlist}
                    continue
            if unit.model_dir is None and unit.module != self.top:
                out = unit.home / f"model-{self.model_key(unit, unit.repair_dir)}"
                if (out / f"{unit.module}.lib").exists():
                    unit.model_dir = out
                else:
                    netlist = str(unit.repair_dir / f"{unit.module}.buffered.v")
                    yield unit, "model", "sta", out, {"NETLIST": netlist}

    def box_source(self, unit):
        if unit.synth_dir:
            return unit.synth_dir / f"{unit.module}.v"
        elaborated = unit.home / "synth.partial" / "elaborated.il"
        return elaborated if elaborated.exists() else None

    def model_coming(self, unit):
        if unit.model_dir or unit.running:
            return True
        if unit.failure or (unit.module in self.boxes and unit.synth_dir):
            return unit.box is None and self.box_source(unit) is not None
        return all(self.model_coming(self.units[child]) for child in unit.children or [])

    def run(self):
        while True:
            # Children are known as soon as a running synthesis has elaborated
            for unit in self.running:
                if unit.running["step"] == "synth" and unit.children is None:
                    if (unit.running["work"] / "children.txt").exists():
                        self.read_children(unit, unit.running["work"])
            for unit in list(self.running):
                job = unit.running
                job["rss"] = max(job["rss"], group_rss_gb(job["process"].pid))
                pid, status, usage = os.wait4(job["process"].pid, os.WNOHANG)
                if pid:
                    self.finish(unit, status, usage)
                elif time.time() - job["start"] > self.timeout:
                    os.killpg(job["process"].pid, signal.SIGKILL)
                    os.wait4(job["process"].pid, 0)
                    unit.running = None
                    self.running.remove(unit)
                    self.fail(unit, f"{job['step']} did not finish in "
                                    f"{self.timeout / 60:g} min and was stopped")
            before = self.state()
            used = sum(max(unit.running["rss"], unit.running["estimate"])
                       for unit in self.running)
            for unit, step, tool, out, extra in self.ready_steps():
                if len(self.running) >= self.jobs:
                    break
                need = self.estimate(unit, step)
                if self.running and used + need > self.budget:
                    continue
                self.start(unit, step, tool, out, extra)
                used += need
            if self.state() == before:
                if not self.running:
                    return
                time.sleep(5)

    def state(self):
        return [(unit.synth_dir, unit.repair_dir, unit.model_dir, unit.failure, unit.running)
                for unit in self.units.values()]

    # SUMMARY
    def link_results(self):
        for unit in self.units.values():
            folder = self.build / unit.module
            shutil.rmtree(folder, ignore_errors=True)
            folder.mkdir(parents=True)
            for source in [unit.synth_dir, unit.repair_dir, unit.model_dir]:
                for path in source.iterdir() if source else []:
                    if not (folder / path.name).exists():
                        (folder / path.name).symlink_to(path.resolve())
            if unit.repair_dir:
                unit.timing = parse_summary(unit.repair_dir / "timing_summary.txt")

    def summary(self):
        counts = {self.top: 1}
        order = [self.top]
        for module in order:
            for child, count in (self.units[module].children or {}).items():
                counts[child] = counts.get(child, 0) + count * counts[module]
                if child not in order:
                    order.append(child)

        # OpenSTA gives a huge slack where no path is constrained
        def slack(value):
            return "-" if value is None or abs(value) > 1e9 else f"{value:.1f}"

        header = ["unit", "instances", "cells", "flops", "macros", "buffered", "wns_ps", "tns_ps",
                  "reg2reg_ps", "in2reg_ps", "reg2out_ps", "in2out_ps", "hold_ps", "peak_gb"]
        rows = []
        for module in order:
            unit = self.units[module]
            stats = [str(unit.stats.get(key, "-")) for key in ["cells", "flops", "macros"]]
            timing = unit.timing or {}
            figures = [timing.get(key) for key in
                       ["worst_setup_slack_ps", "total_negative_slack_ps", "reg2reg_slack_ps",
                        "in2reg_slack_ps", "reg2out_slack_ps", "in2out_slack_ps",
                        "worst_hold_slack_ps"]]
            buffered = f"{timing['cells_buffered']:.0f}" if timing else "-"
            unit.peak = max([unit.peak] + [step["peak_gb"] for step in self.history(unit).values()])
            rows.append([module, str(counts[module])] + stats + [buffered]
                        + [slack(value) for value in figures] + [f"{unit.peak:.1f}"])
        totals = {key: 0 for key in ["cells", "flops", "macros", "buffered"]}
        for module in order:
            unit = self.units[module]
            for key in ["cells", "flops", "macros"]:
                totals[key] += counts[module] * unit.stats.get(key, 0)
            if unit.timing:
                totals["buffered"] += counts[module] * unit.timing["cells_buffered"]
        synthesized = all(self.units[module].stats for module in order)
        complete = synthesized and all(self.units[module].timing for module in order)
        if synthesized:
            buffered = f"{totals['buffered']:.0f}" if complete else "-"
            rows.append([f"{self.top} total", "1"] + [str(totals[key]) for key in
                                                       ["cells", "flops", "macros"]]
                        + [buffered] + rows[0][6:13]
                        + [f"{max(unit.peak for unit in self.units.values()):.1f}"])
        widths = [max(len(row[column]) for row in [header] + rows)
                  for column in range(len(header))]
        lines = [
            f"ASAP7 slow corner, {self.top} {' '.join(self.units[self.top].params)}".rstrip(),
            "Clock 1667 ps. Every port has input and output delays of 333 ps (max) and 166 ps "
            "(min).",
            "Cells, flops and macros count each netlist without the units below it, and the total",
            "counts every instance. Every netlist is timed after repair_design and repair_timing",
            "before placement, with timing models of the buffered units below it, so a parent's",
            "figures cover the paths between its units. Resets are not buffered before placement,",
            "so only data pins are timed and recovery checks are left to layout. peak_gb is the",
            "largest resident memory of any step of the unit, in the run that made it.",
            "",
        ]
        for row in [header] + rows:
            lines.append("  ".join(value.rjust(width) if index else value.ljust(width)
                                   for index, (value, width) in enumerate(zip(row, widths))))
        failures = [unit for unit in self.units.values() if unit.failure]
        if failures:
            lines += ["", "Not finished:"]
            lines += [f"  {unit.module}: {unit.failure}" for unit in failures]
        boxes = [unit.module for unit in self.units.values()
                 if unit.model_dir and unit.model_dir.name.startswith("box-")]
        if boxes:
            lines += ["", "Timed in their parents as boxes of their ports, with no timing arcs, "
                      "so no path into or out of them is timed: " + " ".join(boxes)]
        unbuffered = [unit.module for unit in self.units.values() if unit.model_dir
                      and unit.model_dir.name.startswith("model-")
                      and (unit.failure or unit.module in self.unbuffered)]
        if unbuffered:
            lines += ["", "Not buffered, and timed in their parents with models of their "
                      "unbuffered netlists: " + " ".join(unbuffered)]
        if not synthesized:
            lines += ["", f"No total for {self.top}, because the units above did not finish."]
        folder = self.build / self.top
        folder.mkdir(parents=True, exist_ok=True)
        (folder / "summary.txt").write_text("\n".join(lines) + "\n")
        return complete and not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="rh_qae")
    parser.add_argument("--params", default="")
    parser.add_argument("--build", default="build/synth")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("SYNTH_JOBS",
                                                                       os.cpu_count())))
    parser.add_argument("--memory", type=float, default=float(os.environ.get("SYNTH_MEMORY_GB",
                                                                             20)),
                        help="GB shared by the steps that run at once")
    parser.add_argument("--timeout", type=float, default=float(os.environ.get("SYNTH_TIMEOUT_MIN",
                                                                              360)),
                        help="minutes allowed to each step")
    args = parser.parse_args()
    flow = Flow(args)
    # Steps run in their own process groups, so they are stopped with the driver
    signal.signal(signal.SIGTERM, lambda *_: sys.exit(1))
    try:
        flow.run()
    finally:
        for unit in flow.running:
            os.killpg(unit.running["process"].pid, signal.SIGKILL)
    flow.link_results()
    return 0 if flow.summary() else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (RuntimeError, ValueError, OSError, KeyError) as error:
        print(f"synth: {error}", file=sys.stderr)
        sys.exit(1)
