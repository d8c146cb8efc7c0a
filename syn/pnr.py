#!/usr/bin/env python3
"""Lay out the units of the synthesized design with the OpenROAD flow and check their sign-off figures."""

import argparse
import hashlib
import math
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

from flow_files import block_lef, lef_sizes, netlist_area, netlist_pins, parameter_values
from synth import STEPS, UNITS, Flow, group_rss_gb

REPO = Path(__file__).resolve().parent.parent
INPUT_FILES = ["syn/pnr_config.mk", "syn/pnr.sdc", "syn/pnr_io.tcl", "syn/pnr_repair.tcl",
               "syn/pnr_report.tcl", "syn/pnr.py"]
SIGNOFF_KEYS = ["unrouted_nets", "cells", "macros", "setup_slack_ps_WC", "hold_slack_ps_WC",
                "setup_slack_ps_BC", "hold_slack_ps_BC"]
SLACK_KEYS = SIGNOFF_KEYS[3:]
# Memory of a unit with no earlier run, fitted to the 18 GB that 60,000 cells
# take on this platform and to the units laid out so far
BASE_GB = 2.0
GB_PER_CELL = 0.27e-3


def sha256(data):
    return hashlib.sha256(data if isinstance(data, bytes) else data.encode()).hexdigest()


def config_value(name):
    text = (REPO / "syn" / "pnr_config.mk").read_text()
    match = re.search(rf"^export {name}\s*=\s*(\S+)", text, re.M)
    if match is None:
        raise RuntimeError(f"syn/pnr_config.mk sets no {name}")
    return float(match.group(1))


# HIERARCHY
# The units, their parameters, netlists and timing models are those of the
# make synth of this tree, found in its cache under the keys of the current
# sources, so a synthesis of older sources is never used.
def load_hierarchy(top, params):
    flow = Flow(argparse.Namespace(top=top, params=params, build="build/synth"))
    order = [flow.units[top]]
    for unit in order:
        folder = flow.cached(unit, "synth")
        if folder is None:
            state = ("was synthesized from other sources" if any(unit.home.glob("synth-*"))
                     else "has not been synthesized")
            raise LookupError(f"{unit.cell} {state} in {flow.cache}")
        flow.finish_step(unit, "synth", folder)
        order += [flow.units[cell] for cell in unit.children if flow.units[cell] not in order]

    def finish(unit):
        for cell in sorted(unit.children):
            if "model" not in flow.units[cell].done:
                finish(flow.units[cell])
        for step in [step for step in STEPS if step != "synth"]:
            if step == "model" and unit.cell == top:
                continue
            folder = flow.cached(unit, step)
            if folder is None:
                raise LookupError(f"{unit.cell} has no {step} result for its current netlist")
            flow.finish_step(unit, step, folder)

    finish(flow.units[top])
    return flow


# BLOCK VIEWS
# A unit below another enters its layout as a block: the timing model of its
# buffered netlist and a LEF view of the die it would get from the same
# configuration, its cells' area at CORE_UTILIZATION within CORE_MARGIN.
class Views:
    def __init__(self, flow):
        self.flow = flow
        platform = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "lef"
        self.sizes = lef_sizes([platform / "asap7sc7p5t_28_R_1x_220121a.lef"]
                               + sorted(platform.glob("fake*.lef")))
        self.utilization = config_value("CORE_UTILIZATION") / 100
        self.margin = config_value("CORE_MARGIN")
        self.lefs = {}

    def lef(self, cell):
        if cell not in self.lefs:
            unit = self.flow.units[cell]
            for child in unit.children:
                self.lef(child)
            netlist = unit.done["repair"] / f"{cell}.buffered.v"
            core = netlist_area(netlist, self.sizes) / self.utilization
            side = math.sqrt(core) + 2 * self.margin
            text = block_lef(cell, netlist_pins(netlist), side * side)
            width, height = re.search(r"SIZE ([\d.]+) BY ([\d.]+)", text).groups()
            self.sizes[cell] = (float(width), float(height))
            self.lefs[cell] = text
        return self.lefs[cell]

    def lib(self, cell):
        return self.flow.units[cell].done["model"] / f"{cell}.lib"


# Unit cells of the flow's synthesis take the cell types that make synth gave
# their parameter sets, found by the same rule as there, and lose their
# parameters, which OpenROAD does not read on cells. The timing models then
# replace the frontend's black boxes, whose ports are those of the first
# instance, and a port resized on the way is an error, since it would leave
# part of the port unconnected.
CELL_TYPES_TCL = r"""set cell_types [dict create {table}]
set renames {{}}
set names {{}}
foreach module $::env(SYNTH_BLACKBOXES) {{
  foreach path [tee -q -s result.string select -list t:$module] {{
    set path [string map {{[ \\[ ] \\] * \\* ? \\?}} $path]
    set params {{}}
    foreach line [split [tee -q -s result.string dump $path] "\n"] {{
      if {{![regexp {{^\s*parameter \\(\S+) (\S+)$}} $line -> name value]}} {{
        continue
      }}
      lappend names $name
      if {{$name ne [string toupper $name]}} {{
        continue
      }}
      if {{[regexp {{^(\d+)'([01]+)$}} $value -> width bits]}} {{
        if {{$width > 64}} {{
          continue
        }}
        set value [expr "0b$bits"]
      }} elseif {{![string is entier -strict $value]}} {{
        error "$module: unsupported value $value of parameter $name"
      }}
      lappend params "$name=$value"
    }}
    set key [join [concat $module [lsort $params]]]
    if {{![dict exists $cell_types $key]}} {{
      error "$path: make synth has no unit for $key"
    }}
    lappend renames [dict get $cell_types $key] $path
  }}
}}
foreach {{type path}} $renames {{
  select -assert-count 1 $path
  chtype -set $type $path
}}
set unit_cells [lmap type [lsort -unique [dict values $cell_types]] {{string cat t:$type}}]
foreach name [lsort -unique $names] {{
  setparam -unset $name {{*}}$unit_cells
}}
read_liberty -overwrite -setattr liberty_cell -lib {libs}
logger -werror "Resizing cell port"
hierarchy -check -top $::env(DESIGN_NAME)
"""


class Layout:
    def __init__(self, flow, unit, views, build):
        self.unit, self.cell, self.views = unit, unit.cell, views
        self.out = (REPO / build / unit.cell).resolve()
        self.params = parameter_values(unit.module, unit.params, flow.sources)
        self.children = sorted(unit.children)
        self.files = [str(REPO / name) for name in flow.sources]
        self.size = unit.timing["cells_buffered"] + unit.timing["macros"] + len(self.children)
        self.values, self.failures, self.note = {}, [], ""
        self.minutes = self.peak = None
        self.job = None

        # INPUTS
        table = " ".join(
            "{" + " ".join([module] + sorted(params)) + "} " + cell
            for cell, (module, params, _) in sorted(unit.children.items()))
        libs = " ".join(str(self.out / "blocks" / f"{child}.lib") for child in self.children)
        self.hook = CELL_TYPES_TCL.format(table=table, libs=libs) if self.children else ""
        deps = (unit.done["synth"] / "deps.txt").read_text().split()
        parts = [unit.cell, unit.module, *self.params]
        parts += [f"{name} {flow.hashes[name]}" for name in deps]
        parts += [f"{name} {sha256((REPO / name).read_bytes())}" for name in INPUT_FILES]
        for child in self.children:
            parts += [child, sha256(views.lef(child)), sha256(views.lib(child).read_bytes())]
        parts.append(sha256(self.hook))
        self.digest = sha256("\n".join(parts))

    def estimate(self):
        last = read_record(self.out / "summary.txt")
        if last and "peak_gb" in last:
            return float(last["peak_gb"])
        return BASE_GB + GB_PER_CELL * self.size

    def reuse(self):
        """Takes the result of the last finished run if its inputs were these."""
        inputs = self.out / "inputs.txt"
        last = read_record(self.out / "summary.txt")
        if not inputs.exists() or inputs.read_text().strip() != self.digest or last is None:
            return False
        try:
            self.values = {key: float(last[key]) for key in SIGNOFF_KEYS + ["drc"]}
            self.minutes, self.peak = float(last["wall_minutes"]), float(last["peak_gb"])
        except (KeyError, ValueError):
            return False
        result = last["result"]
        self.failures = [] if result == "pass" else result.removeprefix("fail: ").split(", ")
        self.note = "last run, same inputs"
        return True

    def write_inputs(self):
        for folder in ["objects", "results", "logs", "reports", "blocks"]:
            shutil.rmtree(self.out / folder, ignore_errors=True)
        (self.out / "summary.txt").unlink(missing_ok=True)
        self.out.mkdir(parents=True, exist_ok=True)
        (self.out / "inputs.txt").write_text(self.digest + "\n")
        blocks = self.out / "blocks"
        blocks.mkdir()
        for child in self.children:
            (blocks / f"{child}.lef").write_text(self.views.lef(child))
            shutil.copyfile(self.views.lib(child), blocks / f"{child}.lib")
        if self.hook:
            (blocks / "cell_types.tcl").write_text(self.hook)
        macros = sorted(path.stem for path in (REPO / "rtl" / "macros").glob("fake*.sv"))
        pairs = " ".join(f"{name} {value}" for name, value in
                         (param.split("=", 1) for param in self.params))
        lines = [
            f"export PNR_DESIGN = {self.unit.module}",
            f"export PNR_CELL = {self.cell}",
            f"export PNR_FILES = {' '.join(self.files)}",
            f"export PNR_PARAMS = {pairs}",
            f"export PNR_MACROS = {' '.join(macros)}",
            f"export PNR_BLACKBOXES = {' '.join(name for name in UNITS if name != self.unit.module)}",
            f"export PNR_BLOCKS = {' '.join(self.children)}",
            f"export PNR_BLOCK_DIR = {blocks}",
            f"export PNR_CELL_TYPES = {blocks / 'cell_types.tcl' if self.hook else ''}",
            f"export PNR_SYN = {REPO / 'syn'}",
            f"include {REPO / 'syn' / 'pnr_config.mk'}",
        ]
        (self.out / "config.mk").write_text("\n".join(lines) + "\n")

    def start(self, stage, cores):
        estimate = self.estimate()
        self.write_inputs()
        command = ["make", "-f", str(Path(os.environ["FLOW_HOME"]) / "Makefile"),
                   "DESIGN_CONFIG=config.mk", stage]
        env = dict(os.environ, TMPDIR="/tmp", NUM_CORES=str(cores))
        with open(self.out / "flow.log", "w") as log:
            process = subprocess.Popen(command, cwd=self.out, stdout=log, stderr=subprocess.STDOUT,
                                       env=env, start_new_session=True)
        self.job = {"process": process, "start": time.time(), "rss": 0.0, "estimate": estimate}

    def stop(self):
        if self.job:
            os.killpg(self.job["process"].pid, signal.SIGKILL)
            self.job["process"].wait()

    def peak_memory(self):
        """Largest peak memory in GB logged by a step of the flow, or seen by the driver."""
        peak = self.job["rss"] if self.job else 0.0
        for log in (self.out / "logs").rglob("*.log"):
            for match in re.finditer(r"Peak memory: (\d+)KB", log.read_text(errors="replace")):
                peak = max(peak, int(match.group(1)) / 1024**2)
        return peak

    # CHECKS
    def check(self):
        reports = self.out / "reports" / "asap7" / self.cell / "base"
        logs = self.out / "logs" / "asap7" / self.cell / "base"
        try:
            self.values = read_signoff(reports / "pnr_signoff.txt")
            self.values["drc"] = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
        except (RuntimeError, OSError, ValueError) as error:
            self.failures = [str(error)]
            return False
        if self.values["unrouted_nets"] != 0:
            self.failures.append(f"{self.values['unrouted_nets']:.0f} nets unrouted")
        if self.values["drc"] != 0:
            self.failures.append(f"{self.values['drc']:.0f} router DRC violations")
        for corner in ["WC", "BC"]:
            for check in ["setup", "hold"]:
                slack = self.values[f"{check}_slack_ps_{corner}"]
                if slack < 0:
                    self.failures.append(f"{check} slack {slack:.1f} ps at {corner}")
        return True

    def record(self):
        lines = [f"unit {self.cell} {' '.join(self.params)}".rstrip()]
        lines += [f"{key} {self.values[key]:.0f}" for key in SIGNOFF_KEYS[:3] + ["drc"]]
        lines += [f"{key} {self.values[key]:.1f}" for key in SLACK_KEYS]
        lines += [f"wall_minutes {self.minutes:.1f}", f"peak_gb {self.peak:.1f}",
                  "result " + self.result()]
        return "\n".join(lines) + "\n"

    def result(self):
        return "fail: " + ", ".join(self.failures) if self.failures else "pass"


def read_record(path):
    """A unit's last summary as a dictionary, or None where its run did not finish."""
    if not path.exists():
        return None
    record = dict(line.split(" ", 1) for line in path.read_text().splitlines() if " " in line)
    return record if "result" in record else None


def count_drc(report, log):
    """Violations in the router's DRC report, which must agree with its log."""
    for path in [report, log]:
        if not path.exists():
            raise RuntimeError(f"no router report {path}")
    listed = len(re.findall(r"^\s*violation type", report.read_text(), re.M))
    counts = re.findall(r"Number of violations = (\d+)", log.read_text(errors="replace"))
    if not counts:
        raise RuntimeError(f"{log}: no violation count")
    if int(counts[-1]) != listed:
        raise RuntimeError(f"the router logged {counts[-1]} violations and listed {listed}")
    return listed


def read_signoff(path):
    if not path.exists():
        raise RuntimeError(f"no sign-off report {path}")
    values = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise RuntimeError(f"{path}: cannot parse '{line}'")
        values[fields[0]] = float(fields[1])
    missing = [key for key in SIGNOFF_KEYS if key not in values]
    if missing:
        raise RuntimeError(f"{path}: missing {' '.join(missing)}")
    return values


# SCHEDULING
# Units start smallest first, while the jobs running stay within PNR_JOBS and
# their memory (the larger of their use so far and their estimate) within
# PNR_MEMORY_GB. A unit whose estimate alone is past the budget is not run.
def run_layouts(layouts, stage, check_only, timeout):
    jobs = int(os.environ.get("PNR_JOBS") or 2)
    budget = float(os.environ.get("PNR_MEMORY_GB") or 20)
    if jobs < 1:
        raise RuntimeError("PNR_JOBS must be at least 1")
    cores = int(os.environ.get("NUM_CORES") or max(1, (os.cpu_count() or 1) // jobs))
    pending, running = [], []
    for layout in sorted(layouts, key=lambda layout: layout.size):
        if check_only:
            layout.check()
            layout.note = "reports of the last run"
            continue
        if stage == "finish" and layout.reuse():
            log(f"{layout.cell} unchanged since its last run: {layout.result()}")
        elif layout.estimate() > budget:
            layout.failures = [f"not run, as its estimated {layout.estimate():.1f} GB is past "
                               f"PNR_MEMORY_GB ({budget:g})"]
        else:
            pending.append(layout)

    while pending or running:
        for layout in list(running):
            job = layout.job
            job["rss"] = max(job["rss"], group_rss_gb(job["process"].pid))
            minutes = (time.time() - job["start"]) / 60
            code = job["process"].poll()
            if code is None and timeout and minutes > timeout:
                layout.stop()
                code = f"stopped by PNR_TIMEOUT_MIN after {minutes:.0f} min"
            if code is None:
                continue
            running.remove(layout)
            finish(layout, stage, code, minutes)
            layout.job = None
        used = sum(max(layout.job["rss"], layout.job["estimate"]) for layout in running)
        for layout in list(pending):
            if len(running) >= jobs:
                break
            if running and used + layout.estimate() > budget:
                continue
            pending.remove(layout)
            log(f"{layout.cell} started on {cores} cores in {layout.out}")
            layout.start(stage, cores)
            running.append(layout)
            used += layout.job["estimate"]
        if pending or running:
            time.sleep(5)


def finish(layout, stage, code, minutes):
    layout.minutes, layout.peak = minutes, layout.peak_memory()
    if isinstance(code, str):
        layout.failures = [code]
    elif code != 0:
        layout.failures = [f"the flow exited with {code}, see {layout.out}/flow.log"]
    elif stage != "finish":
        layout.failures = [f"stopped after {stage}, so nothing was checked"]
    elif layout.check():
        (layout.out / "summary.txt").write_text(layout.record())
    log(f"{layout.cell} done in {minutes:.1f} min, {layout.peak:.1f} GB: {layout.result()}")


def log(text):
    print(f"pnr: {time.strftime('%H:%M:%S')} {text}", flush=True)


# SUMMARY
def summary(layouts, path):
    header = ["unit", "parameters", "cells", "macros", "unrouted", "drc", "setup_wc_ps",
              "hold_wc_ps", "setup_bc_ps", "hold_bc_ps", "minutes", "peak_gb", "result"]
    rows = []
    for layout in layouts:
        values = [layout.values.get(key) for key in ["cells", "macros", "unrouted_nets", "drc"]]
        figures = [f"{value:.0f}" if value is not None else "-" for value in values]
        figures += [f"{layout.values[key]:.1f}" if key in layout.values else "-"
                    for key in SLACK_KEYS]
        figures += [f"{layout.minutes:.1f}" if layout.minutes is not None else "-",
                    f"{layout.peak:.1f}" if layout.peak is not None else "-"]
        result = layout.result() + (f" ({layout.note})" if layout.note else "")
        rows.append([layout.cell, ",".join(layout.params) or "-"] + figures + [result])
    table = [header] + rows
    widths = [max(len(row[column]) for row in table) for column in range(len(header) - 1)]
    lines = [
        "ASAP7, WC and BC corners, clock 1667 ps, port delays 333 ps (max) and 166 ps (min).",
        "Each unit is laid out with its own logic, and the units below it are blocks with their",
        "timing models and LEF views. Cells are the routed standard cells without taps and",
        "fillers, and macros count RAM macros and blocks.",
        "",
    ]
    for row in table:
        lines.append("  ".join([value.ljust(widths[0]) if column == 0 else
                                value.rjust(widths[column])
                                for column, value in enumerate(row[:-1])] + [row[-1]]))
    passed = sum(not layout.failures for layout in layouts)
    lines += ["", f"{passed} of {len(layouts)} units pass"]
    text = "\n".join(lines) + "\n"
    if path:
        path.write_text(text)
    print(text, end="")
    return passed == len(layouts)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="",
                        help="one unit, by the cell name make synth gave it; every unit if empty")
    parser.add_argument("--params", default="",
                        help="with --top, parameters that must match the unit's")
    parser.add_argument("--build", default="build/pnr")
    parser.add_argument("--timeout", type=float, default=float(os.environ.get("PNR_TIMEOUT_MIN")
                                                                or 0),
                        help="minutes for each unit, 0 for none")
    parser.add_argument("--stage", default="finish", choices=["synth", "floorplan", "place",
                                                                "cts", "route", "finish"],
                        help="a stage before finish runs no checks and fails")
    parser.add_argument("--check-only", action="store_true",
                        help="check the reports of earlier runs without running the flow")
    args = parser.parse_args()
    if "FLOW_HOME" not in os.environ:
        raise RuntimeError("FLOW_HOME is not set")
    os.chdir(REPO)
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    if not args.top:
        (build / "summary.txt").unlink(missing_ok=True)

    # A unit can also come from a make synth of its own (SYNTH_TOP)
    try:
        flow = load_hierarchy("rh_qae", "")
    except LookupError as error:
        if not args.top:
            raise RuntimeError(f"no finished make synth of these sources ({error}), "
                               "so run make synth first")
        try:
            flow = load_hierarchy(args.top, args.params)
        except LookupError as own:
            raise RuntimeError(f"no finished make synth of these sources for {args.top} "
                               f"({error}; {own}), so run make synth first, or make synth "
                               f"SYNTH_TOP={args.top} with its PARAMS")
    cells = [args.top] if args.top else list(flow.units)
    if args.top:
        if args.top not in flow.units:
            raise RuntimeError(f"{args.top} is no unit of {flow.top}: "
                               f"{' '.join(sorted(flow.units))}")
        unit = flow.units[args.top]
        given = parameter_values(unit.module, args.params.split(), flow.sources)
        others = [param for param in given
                  if param not in parameter_values(unit.module, unit.params, flow.sources)]
        if others:
            raise RuntimeError(f"{args.top} has other values than {' '.join(others)} in "
                               f"{flow.top}: {' '.join(unit.params)}")

    views = Views(flow)
    layouts = [Layout(flow, flow.units[cell], views, build) for cell in cells]
    # Runs are in their own process groups, so they are stopped with the driver
    signal.signal(signal.SIGTERM, lambda *_: sys.exit(1))
    try:
        run_layouts(layouts, args.stage, args.check_only, args.timeout)
    finally:
        for layout in layouts:
            layout.stop()
    layouts.sort(key=lambda layout: layout.size)
    return 0 if summary(layouts, None if args.top else build / "summary.txt") else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (RuntimeError, OSError, ValueError, KeyError) as error:
        print(f"pnr: {error}", file=sys.stderr)
        sys.exit(1)
