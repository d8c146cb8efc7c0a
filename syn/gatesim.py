#!/usr/bin/env python3
"""Simulate a unit's gate-level netlist from X through reset and fail on an unknown control output."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
CLOCK_NS = 1.667
RESET_CYCLES = 8
SETTLE_CYCLES = 4

# A payload may be unknown while its valid is 0, and must be known when its valid is not. An
# output is paired with its valid by name: with the output named by a leading part of its own
# name and _valid (out_records with out_valid, wr_fe_ack with wr_fe_ack_valid), an AXI channel's
# payload with the channel's valid, and each event of an output named *event or *events with the
# event's own valid, its top bit. No output named *_valid or *_ready is paired by name. The pairs
# that do not follow these names are listed below, payload to valid. Every other output bit must
# be 0 or 1 in reset and after it.
EVENT_WIDTHS = [35, 27]  # ras_event_t, part_event_t
PAYLOADS = {
    # Lane flags of a beat
    "rh_sort_merge_node": {"out_lane_valid": "out_valid"},
    "rh_sort_bitonic": {"out_lane_valid": "out_valid"},
    "rh_sort_leaf_drain": {"out_lane_valid": "out_valid"},
    # The run for the drain, and the chunk request, which the sort unit takes only from the
    # leaf it grants
    "rh_sort_leaf_fill": {"drain_run": "drain_push", "request": "wants"},
    # Queue heads, and the last page's address, which the decoder reads only when the column has
    # ended short
    "rh_page_column": {"pop_values": "count", "pop_nulls": "count", "last_page_address": "ended"},
}


def find_netlists(top, synth):
    """The routed netlist of a unit, else make synth's buffered one, else its synthesized one.

    A netlist from make synth keeps the units below it as cells, so theirs are added too.
    """
    results = REPO / "build" / "pnr" / top / "results" / "asap7" / top / "base"
    for path in [] if synth else [results / "6_final.v", results / "1_2_yosys.v"]:
        if path.exists():
            return [path]
    folder = Path(synth or REPO / "build" / "synth")
    found, queue = [], [top]
    while queue:
        cell = queue.pop(0)
        home = folder / cell
        path = next((path for path in [home / f"{cell}.buffered.v", home / f"{cell}.v"]
                     if path.exists()), None)
        if path is None:
            raise RuntimeError(f"no netlist of {cell} in {folder}, run make pnr or make synth")
        found.append(path)
        children = home / "children.txt"
        for line in children.read_text().splitlines() if children.exists() else []:
            if line.split() and line.split()[0] not in queue + [p.parent.name for p in found]:
                queue.append(line.split()[0])
    return found


def read_ports(netlist, top):
    """Direction, width and name of every port of the top module."""
    text = netlist.read_text()
    match = re.search(rf"^module \\?{top}\b(.*?)^endmodule", text, re.M | re.S)
    if not match:
        raise RuntimeError(f"{netlist}: no module {top}")
    ports = []
    for direction, high, low, name in re.findall(
            r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?\\?([\w$\[\]]+)\s*;",
            match.group(1), re.M):
        width = abs(int(high) - int(low)) + 1 if high else 1
        ports.append((direction, width, name))
    if not ports:
        raise RuntimeError(f"{netlist}: no ports in {top}")
    return ports


def payload_pairs(top, widths, listed):
    """Payload bits of each output, each set with the valid that qualifies it."""
    pairs = []
    for name, width in widths.items():
        words = name.split("_")
        channel = re.match(r"m_axi_(aw|w|ar)(?!valid|ready)", name)
        valids = [f"m_axi_{channel[1]}valid"] if channel else []
        valids += ["_".join(words[:count]) + "_valid" for count in range(len(words), 0, -1)]
        element = next((size for size in EVENT_WIDTHS if width % size == 0), None)
        if name in listed:
            pairs.append((name, (1 << width) - 1, listed[name]))
        elif re.search(r"events?$", name) and element:
            for base in range(0, width, element):
                pairs.append((name, ((1 << (element - 1)) - 1) << base,
                              f"{name}[{base + element - 1}]"))
        elif not re.search(r"_(valid|ready)$", name) and \
                any(valid in widths and valid != name for valid in valids):
            pairs.append((name, (1 << width) - 1,
                          next(valid for valid in valids if valid in widths and valid != name)))
    for name, valid in listed.items():
        if name not in widths or not re.fullmatch(r"[\w\[\]:|=! ]+", valid):
            raise RuntimeError(f"{top}: no output {name}, or {valid} is not a valid")
    return pairs


def write_bench(path, top, ports, listed):
    names = {name for _, _, name in ports}
    for required in ["clk", "rst_n"]:
        if required not in names:
            raise RuntimeError(f"{top} has no port {required}")
    widths = {name: width for direction, width, name in ports if direction == "output"}
    pairs = payload_pairs(top, widths, listed)
    masks = {name: (1 << width) - 1 for name, width in widths.items()}
    for name, mask, _ in pairs:
        masks[name] &= ~mask
    checked = [(widths[name], name, mask, "1'b1") for name, mask in masks.items() if mask]
    checked += [(widths[name], name, mask, valid) for name, mask, valid in pairs]
    if not any(valid == "1'b1" for *_, valid in checked):
        raise RuntimeError(f"{top} has no control output to check")

    lines = ["`timescale 1ns/10ps", "", "module rh_gatesim_bench;", ""]
    for direction, width, name in ports:
        kind = "wire" if direction == "output" else "reg"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines += ["  integer errors;", "", f"  {top} dut ("]
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
    lines += ["  );", "", "  // CLOCK", "  initial clk = 1'b0;",
              f"  always #{CLOCK_NS / 2:.4f} clk = ~clk;", "",
              "  // CHECK", "  task automatic check(input string phase);", "    begin"]
    for width, name, mask, valid in checked:
        lines += [f"      if ((|({valid})) !== 1'b0 && ^({name} & {width}'h{mask:x}) === 1'bx) begin",
                  f"        $display(\"gatesim: %0s, {name} = %b\", phase, {name});",
                  "        errors = errors + 1;", "      end"]
        if valid != "1'b1":
            lines += [f"      if (^({name} & {width}'h{mask:x}) === 1'bx)",
                      f"        $display(\"gatesim: %0s, payload {name} unknown while {valid} is 0\","
                      " phase);"]
    lines += ["    end", "  endtask", "",
              "  // RESET FROM X", "  initial begin", "    errors = 0;", "    rst_n = 1'b0;"]
    for direction, width, name in ports:
        if direction == "input" and name not in ("clk", "rst_n"):
            lines.append(f"    {name} = '0;")
    lines += [f"    repeat ({RESET_CYCLES}) @(posedge clk);",
              "    #0.2 check(\"in reset\");",
              "    @(negedge clk) rst_n = 1'b1;",
              f"    repeat ({SETTLE_CYCLES}) @(posedge clk);",
              "    #0.2 check(\"after reset\");",
              f"    $display(\"gatesim: {len(widths)} outputs checked,"
              " %0d unknown\", errors);",
              "    if (errors != 0) $fatal(1, \"gatesim: FAIL\");",
              "    $display(\"gatesim: PASS\");",
              "    $finish;", "  end", "", "endmodule", ""]
    path.write_text("\n".join(lines))
    return checked


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", help="default: the routed netlist, else the synthesized one")
    parser.add_argument("--synth", help="make synth's folder of unit netlists (default build/synth)")
    parser.add_argument("--build", default="build/gatesim")
    args = parser.parse_args()
    if "FLOW_HOME" not in os.environ:
        raise RuntimeError("FLOW_HOME is not set")

    netlists = [Path(args.netlist)] if args.netlist else find_netlists(args.top, args.synth)
    netlist = netlists[0]
    out = REPO / args.build / args.top
    out.mkdir(parents=True, exist_ok=True)
    ports = read_ports(netlist, args.top)
    listed = next((PAYLOADS[name] for name in sorted(PAYLOADS, key=len, reverse=True)
                   if args.top.startswith(name)), {})
    checked = write_bench(out / "bench.sv", args.top, ports, listed)
    print(f"gatesim: {args.top} from {netlist}"
          + (f" and {len(netlists) - 1} units below it" if len(netlists) > 1 else "")
          , flush=True)

    # The cell models, and the macro models for units that have macros
    cells = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    sources = sorted(str(path) for path in cells.glob("*RVT*.v")) + [str(cells / "empty.v")]
    sources += sorted(str(path) for path in (REPO / "rtl" / "macros").glob("fake*.sv"))
    build = ["iverilog", "-g2012", "-o", str(out / "bench.vvp"), "-s", "rh_gatesim_bench",
             str(out / "bench.sv")] + [str(path) for path in netlists] + sources
    with open(out / "build.log", "w") as log:
        if subprocess.run(build, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            raise RuntimeError(f"iverilog failed, see {out / 'build.log'}")
    result = subprocess.run(["vvp", "-n", str(out / "bench.vvp")], capture_output=True, text=True)
    (out / "run.log").write_text(result.stdout + result.stderr)
    print(result.stdout.rstrip())
    payloads = sorted(set(re.findall(r"payload (\w+) unknown", result.stdout)))
    print(f"gatesim: payloads unknown while their valid is 0: {' '.join(payloads) or 'none'}")
    if result.returncode != 0 or "gatesim: PASS" not in result.stdout:
        raise RuntimeError(f"{args.top} failed, see {out / 'run.log'}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (RuntimeError, OSError) as error:
        print(f"gatesim: {error}", file=sys.stderr)
        sys.exit(1)
