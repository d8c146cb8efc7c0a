#!/usr/bin/env python3
"""Synthesize a design unit by unit, then buffer, size and time each unit up to the top."""

import argparse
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
# The largest blocks of the partitioner and the sort unit, and the table's
# bank queues, are units too, which keeps each run of abc to a few hundred
# thousand cells.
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
    "rh_table_bank_queue",
    "rh_write_engine",
    "rh_filter_unit",
    "rh_partitioner",
    "rh_partition_combine",
    "rh_partition_nulls",
    "rh_partition_scatter",
    "rh_sort_unit",
    "rh_sort_merge_node",
    "rh_recovery_controller",
]

# Steps run one at a time, each within a standard 24 GB machine
MEMORY_LIMIT = 20 * 1024**3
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


def limit_memory():
    resource.setrlimit(resource.RLIMIT_AS, (MEMORY_LIMIT, MEMORY_LIMIT))


def run(command, env, log):
    """Run one tool and return its minutes and memory peak in GB."""
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                   preexec_fn=limit_memory)
        _, status, usage = os.wait4(process.pid, 0)
    minutes = (time.time() - start) / 60
    code = os.waitstatus_to_exitcode(status)
    if code != 0:
        raise RuntimeError(f"{command[0]} exited with {code} after {minutes:.1f} min, see {log}")
    return minutes, usage.ru_maxrss / 1024**2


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


class Unit:
    def __init__(self, module, params):
        self.module = module
        self.params = params
        self.children = {}  # module name to instance count
        self.stats = {}
        self.timing = {}
        self.peak = 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="rh_qae")
    parser.add_argument("--params", default="")
    parser.add_argument("--build", default="build/synth")
    args = parser.parse_args()

    build = Path(args.build)
    env = dict(os.environ, TMPDIR="/tmp")
    units = {args.top: Unit(args.top, args.params.split())}

    # SYNTHESIS, BUFFERING, SIZING AND TIMING
    # A parent is synthesized first because it names its units' parameters.
    # Its units are then finished depth first, and the parent is repaired and
    # timed last with their models, so each unit's figures are ready as soon
    # as the units below it are done.
    def synthesize(unit):
        out = build / unit.module
        out.mkdir(parents=True, exist_ok=True)
        below = [name for name in UNITS if name != unit.module]
        step_env = dict(env, TOP=unit.module, OUT=str(out), PARAMS=" ".join(unit.params),
                        BLACKBOXES=" ".join(below))
        minutes, peak = run(["yosys", "-q", "-l", str(out / "yosys.log"), "-c", "syn/synth.tcl"],
                            step_env, out / "yosys.stdout")
        unit.peak = max(unit.peak, peak)
        if "is unchanged" in (out / "yosys.stdout").read_text():
            print(f"synth: {unit.module} is unchanged, its netlist is kept", flush=True)
        else:
            print(f"synth: {unit.module} synthesized in {minutes:.1f} min, {peak:.1f} GB",
                  flush=True)
        unit.stats = parse_cells(out / "cells.txt")
        unit.children, params = parse_children(out / "children.txt")
        for child, child_params in params.items():
            if child not in units:
                units[child] = Unit(child, child_params)
            elif units[child].params != child_params:
                raise ValueError(f"{child} is used with two parameter sets")

    # OpenROAD repairs and times each netlist with the timing models of the
    # units below it, and OpenSTA turns the buffered netlist into the model
    # that its parent uses.
    def step(unit, tool, script, inputs, mode):
        out = build / unit.module
        digest = hashlib.md5()
        for name in inputs + [script]:
            digest.update(Path(name).read_bytes())
        key_file = out / f"{mode}.key"
        if key_file.exists() and key_file.read_text() == digest.hexdigest():
            return
        key_file.unlink(missing_ok=True)
        models = [str(build / child / f"{child}.lib") for child in unit.children]
        lefs = [str(build / child / f"{child}.stub.lef") for child in unit.children]
        step_env = dict(env, TOP=unit.module, OUT=str(out), MODELS=" ".join(models),
                        LEFS=" ".join(lefs))
        command = [tool, "-no_init", "-exit"] + (["-threads", "1"] if tool == "openroad" else [])
        minutes, peak = run(command + [script], step_env, out / f"{mode}.log")
        unit.peak = max(unit.peak, peak)
        print(f"synth: {unit.module} {mode} done in {minutes:.1f} min, {peak:.1f} GB", flush=True)
        key_file.write_text(digest.hexdigest())

    done = set()

    def finish(module):
        unit = units[module]
        synthesize(unit)
        for child in unit.children:
            if child not in done:
                finish(child)
        out = build / module
        netlist = out / f"{module}.v"
        models = [build / child / f"{child}.lib" for child in unit.children]
        step(unit, "openroad", "syn/sta.tcl", [str(netlist)] + [str(m) for m in models], "repair")
        unit.timing = parse_summary(out / "timing_summary.txt")
        if module != args.top:
            step(unit, "sta", "syn/model.tcl", [str(out / f"{module}.buffered.v")]
                 + [str(m) for m in models], "model")
            write_stub_lef(netlist, module, out / f"{module}.stub.lef")
        done.add(module)

    finish(args.top)

    # SUMMARY
    counts = {args.top: 1}
    for module in units:
        for child, count in units[module].children.items():
            counts[child] = counts.get(child, 0) + count * counts[module]

    def total(module):
        unit = units[module]
        sums = dict(unit.stats, buffered=unit.timing["cells_buffered"])
        for child, count in unit.children.items():
            below = total(child)
            for key in ["cells", "flops", "macros", "buffered"]:
                sums[key] += count * below[key]
        return sums

    def slack(value):
        return "-" if value is None else f"{value:.1f}"

    header = ["unit", "instances", "cells", "flops", "macros", "buffered", "wns_ps", "tns_ps",
              "reg2reg_ps", "in2reg_ps", "reg2out_ps", "in2out_ps", "hold_ps", "peak_gb"]
    rows = []
    for module, unit in units.items():
        timing = unit.timing
        rows.append([module, str(counts[module]), str(unit.stats["cells"]),
                     str(unit.stats["flops"]), str(unit.stats["macros"]),
                     f"{timing['cells_buffered']:.0f}",
                     slack(timing["worst_setup_slack_ps"]),
                     slack(timing["total_negative_slack_ps"]),
                     slack(timing["reg2reg_slack_ps"]), slack(timing["in2reg_slack_ps"]),
                     slack(timing["reg2out_slack_ps"]), slack(timing["in2out_slack_ps"]),
                     slack(timing["worst_hold_slack_ps"]), f"{unit.peak:.1f}"])
    sums = total(args.top)
    rows.append([f"{args.top} total", "1", str(sums["cells"]), str(sums["flops"]),
                 str(sums["macros"]), f"{sums['buffered']:.0f}"] + rows[0][6:13]
                + [f"{max(unit.peak for unit in units.values()):.1f}"])
    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    lines = [
        f"ASAP7 slow corner, {args.top} {args.params}".rstrip(),
        "Clock 1667 ps. Every port has input and output delays of 333 ps (max) and 166 ps (min).",
        "Cells, flops and macros count each netlist without the units below it, and the total",
        "counts every instance. Every netlist is timed after repair_design and repair_timing",
        "before placement, with timing models of the buffered units below it, so a parent's",
        "figures cover the paths between its units. Resets are not buffered before placement,",
        "so only data pins are timed and recovery checks are left to layout. peak_gb is the",
        "largest resident memory of any step of the unit.",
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
