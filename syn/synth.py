#!/usr/bin/env python3
"""Synthesize a design unit by unit, buffer and time every unit and the top."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import resource
import subprocess
import sys
import time
from pathlib import Path

# Units synthesized on their own. Each one below the top is a black box in
# its parent, and a unit used again with the same parameters is built once.
UNITS = [
    "rh_registers",
    "rh_irq_ctrl",
    "rh_ras",
    "rh_job_frontend",
    "rh_job_sequencer",
    "rh_read_engine",
    "rh_page_decoder",
    "rh_hash_unit",
    "rh_hash_table",
    "rh_table_bank",
    "rh_write_engine",
    "rh_filter_unit",
    "rh_partitioner",
    "rh_sort_unit",
    "rh_recovery_controller",
]

MEMORY_LIMIT = 10 * 1024**3
JOBS = 2
SUMMARY_KEYS = [
    "cells_synthesized",
    "cells_buffered",
    "macros",
    "worst_setup_slack_ps",
    "total_negative_slack_ps",
    "worst_hold_slack_ps",
    "reg2reg_slack_ps",
    "in2reg_slack_ps",
    "reg2out_slack_ps",
    "in2out_slack_ps",
]


class Node:
    def __init__(self, module, params):
        self.module = module
        self.params = params
        self.children = {}  # module name to instance count
        self.stats = {}
        self.timing = {}


def limit_memory():
    resource.setrlimit(resource.RLIMIT_AS, (MEMORY_LIMIT, MEMORY_LIMIT))


def run(command, env, log):
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(command, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                preexec_fn=limit_memory, check=False)
    minutes = (time.time() - start) / 60
    if result.returncode != 0:
        raise RuntimeError(f"{command[0]} exited with {result.returncode} after {minutes:.1f} min, "
                           f"see {log}")
    return minutes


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
        if len(fields) == 3 and fields[2] == "cells" and fields[0].isdigit():
            stats["cells"] = int(fields[0])
        elif len(fields) == 3 and fields[0].isdigit():
            name = fields[2]
            if re.match(r"(DFF|DHL|DLL)", name):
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="rh_qae")
    parser.add_argument("--params", default="")
    parser.add_argument("--build", default="build/synth")
    args = parser.parse_args()

    build = Path(args.build)
    env = dict(os.environ, TMPDIR="/tmp")
    nodes = {args.top: Node(args.top, args.params.split())}

    # SYNTHESIS, parents first because they name their units' parameters
    def synthesize(node):
        out = build / node.module
        out.mkdir(parents=True, exist_ok=True)
        below = [unit for unit in UNITS if unit != node.module]
        unit_env = dict(env, TOP=node.module, OUT=str(out), PARAMS=" ".join(node.params),
                        BLACKBOXES=" ".join(below))
        minutes = run(["yosys", "-q", "-l", str(out / "yosys.log"), "-c", "syn/synth.tcl"],
                      unit_env, out / "yosys.stdout")
        if "is unchanged" in (out / "yosys.stdout").read_text():
            print(f"synth: {node.module} is unchanged, its netlist is kept", flush=True)
        else:
            print(f"synth: {node.module} synthesized in {minutes:.1f} min", flush=True)
        node.stats = parse_cells(out / "cells.txt")
        counts, params = parse_children(out / "children.txt")
        node.children = counts
        return params

    # BUFFERING AND TIMING
    # A unit without units below it is repaired and timed by openroad, and its
    # buffered netlist is turned into a timing model by OpenSTA. A parent is
    # timed by OpenSTA with its own netlist and the models of its units.
    def run_step(node, tool, script, files, models, mode):
        out = build / node.module
        # A step whose inputs and scripts are unchanged keeps its results
        digest = hashlib.md5()
        for name in files + models + [script]:
            digest.update(Path(name).read_bytes())
        key_file = out / ("openroad.key" if tool == "openroad" else f"{mode}.key")
        if key_file.exists() and key_file.read_text() == digest.hexdigest():
            return
        key_file.unlink(missing_ok=True)
        step_env = dict(env, TOP=node.module, OUT=str(out), NETLISTS=" ".join(files),
                        MODELS=" ".join(models), MODE=mode)
        command = [tool, "-no_init", "-exit"] + (["-threads", "1"] if tool == "openroad" else [])
        log = out / ("openroad.log" if tool == "openroad" else f"{mode}.log")
        minutes = run(command + [script], step_env, log)
        print(f"synth: {node.module} {mode} step done in {minutes:.1f} min", flush=True)
        key_file.write_text(digest.hexdigest())

    def time_unit(node):
        out = build / node.module
        netlist = str(out / f"{node.module}.v")
        if node.children:
            models = [str(build / child / f"{child}.lib") for child in node.children]
            run_step(node, "sta", "syn/link.tcl", [netlist], models, "link")
        else:
            run_step(node, "openroad", "syn/sta.tcl", [netlist], [], "repair")
            buffered = str(out / f"{node.module}.buffered.v")
            run_step(node, "sta", "syn/link.tcl", [buffered], [], "model")
        node.timing = parse_summary(out / "timing_summary.txt")

    # SCHEDULE
    # A unit is timed once it and every unit below it are done. Timing goes
    # ahead of synthesis so that the first figures come early.
    synthesized = set()
    timed = set()
    failed = []
    with concurrent.futures.ThreadPoolExecutor(JOBS) as pool:
        running = {}
        queued = [("synthesize", args.top)]
        while True:
            for module in nodes:
                ready = (module in synthesized and module not in timed
                         and ("time", module) not in queued
                         and all(child in timed for child in nodes[module].children)
                         and ("time", module) not in running.values())
                if ready:
                    queued.insert(0, ("time", module))
            while queued and len(running) < JOBS:
                step, module = queued.pop(0)
                work = synthesize if step == "synthesize" else time_unit
                running[pool.submit(work, nodes[module])] = (step, module)
            if not running:
                break
            done, _ = concurrent.futures.wait(
                running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                step, module = running.pop(future)
                # A failed unit stops the units above it, the others go on
                try:
                    result = future.result()
                except (RuntimeError, ValueError, OSError, KeyError) as error:
                    print(f"synth: {error}", file=sys.stderr, flush=True)
                    failed.append(module)
                    continue
                if step == "time":
                    timed.add(module)
                    continue
                synthesized.add(module)
                for child, params in result.items():
                    if child in nodes:
                        if nodes[child].params != params:
                            raise ValueError(f"{child} is used with two parameter sets")
                        continue
                    nodes[child] = Node(child, params)
                    queued.append(("synthesize", child))

    if failed:
        raise RuntimeError(f"failed units: {' '.join(failed)}")

    # SUMMARY
    def instances(module):
        total = dict(nodes[module].stats, buffered=nodes[module].timing["cells_buffered"])
        for child, count in nodes[module].children.items():
            below = instances(child)
            for key in ["cells", "flops", "macros", "buffered"]:
                total[key] += count * below[key]
        return total

    def slack(value):
        return "-" if value is None else f"{value:.1f}"

    header = ["unit", "instances", "cells", "flops", "macros", "buffered", "wns_ps", "tns_ps",
              "reg2reg_ps", "in2reg_ps", "reg2out_ps", "in2out_ps", "hold_ps"]
    counts = {args.top: 1}
    for module in nodes:
        for child, count in nodes[module].children.items():
            counts[child] = counts.get(child, 0) + count * counts[module]
    total = instances(args.top)
    rows = []
    for module, node in list(nodes.items()) + [(f"{args.top} total", None)]:
        stats = node.stats if node else total
        timing = node.timing if node else nodes[args.top].timing
        buffered = total["buffered"] if node is None else timing["cells_buffered"]
        rows.append([module, str(counts.get(module, 1)), str(stats["cells"]), str(stats["flops"]),
                     str(stats["macros"]), f"{buffered:.0f}",
                     slack(timing["worst_setup_slack_ps"]), slack(timing["total_negative_slack_ps"]),
                     slack(timing["reg2reg_slack_ps"]), slack(timing["in2reg_slack_ps"]),
                     slack(timing["reg2out_slack_ps"]), slack(timing["in2out_slack_ps"]),
                     slack(timing["worst_hold_slack_ps"])])
    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    lines = [
        f"ASAP7 slow corner, {args.top} {args.params}".rstrip(),
        "Clock 1667 ps. Every port has input and output delays of 333 ps (max) and 166 ps (min).",
        "Cells, flops and macros count each netlist without the units below it, and the total",
        "counts every instance. Units are timed after repair_design and repair_timing before",
        "placement. A parent's own netlist keeps the buffering and sizing of abc and is timed",
        "with timing models of its buffered units, so its figures cover the paths between",
        "them. Resets are not buffered before placement, so only data pins are timed and",
        "recovery checks are left to layout.",
        "",
    ]
    for row in [header] + rows:
        lines.append("  ".join(value.rjust(width) if index else value.ljust(width)
                               for index, (value, width) in enumerate(zip(row, widths))))
    (build / args.top / "summary.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    try:
        main()
    except (RuntimeError, ValueError, OSError, KeyError) as error:
        print(f"synth: {error}", file=sys.stderr)
        sys.exit(1)
