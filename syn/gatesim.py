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

# Outputs, or bit ranges of them, that carry data only and may stay unknown
# until their valid is asserted. Every other output bit must be 0 or 1 in
# reset and after it.
DATA_PORTS = {
    "rh_irq_ctrl": ["irq_wr_line"],
    # A RAS event's payload is everything below its valid bit
    "rh_job_sequencer": ["seq_fe_done", "seq_dec_cmd", "seq_ht_cmd", "seq_exec_job",
                         "seq_rd_abort_job", "seq_wr_job_tag", "seq_wr_job_buffers",
                         "seq_wr_open", "seq_wr_settle_job", "seq_wr_abort_job",
                         "seq_rcv_build", "seq_ras_event[33:0]", "seq_ras_scrub_event[33:0]"],
}


def find_netlist(top):
    """The routed netlist of a unit, else the flow's synthesized one, else make synth's."""
    results = REPO / "build" / "pnr" / top / "results" / "asap7" / top / "base"
    for path in [results / "6_final.v", results / "1_2_yosys.v",
                 REPO / "build" / "synth" / top / f"{top}.v"]:
        if path.exists():
            return path
    raise RuntimeError(f"no routed or synthesized netlist of {top}, run make pnr or make synth")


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


def control_masks(top, ports, data_ports):
    """Outputs to check, each with a mask of its control bits."""
    widths = {name: width for direction, width, name in ports if direction == "output"}
    masks = {name: (1 << width) - 1 for name, width in widths.items()}
    for entry in data_ports:
        match = re.fullmatch(r"(\w+)(?:\[(\d+):(\d+)\])?", entry)
        if not match or match.group(1) not in widths:
            raise RuntimeError(f"{top} has no output {entry}")
        name = match.group(1)
        high, low = (int(match.group(2)), int(match.group(3))) if match.group(2) else \
            (widths[name] - 1, 0)
        if not widths[name] > high >= low:
            raise RuntimeError(f"{top}: {entry} is outside the port")
        masks[name] &= ~(((1 << (high - low + 1)) - 1) << low)
    return [(widths[name], name, mask) for name, mask in masks.items() if mask]


def write_bench(path, top, ports, data_ports):
    names = {name for _, _, name in ports}
    for required in ["clk", "rst_n"]:
        if required not in names:
            raise RuntimeError(f"{top} has no port {required}")
    checked = control_masks(top, ports, data_ports)
    if not checked:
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
    for width, name, mask in checked:
        lines += [f"      if (^({name} & {width}'h{mask:x}) === 1'bx) begin",
                  f"        $display(\"gatesim: %0s, {name} = %b\", phase, {name});",
                  "        errors = errors + 1;", "      end"]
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
              f"    $display(\"gatesim: {len(checked)} control outputs checked, %0d unknown\", errors);",
              "    if (errors != 0) $fatal(1, \"gatesim: FAIL\");",
              "    $display(\"gatesim: PASS\");",
              "    $finish;", "  end", "", "endmodule", ""]
    path.write_text("\n".join(lines))
    return checked


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", help="default: the routed netlist, else the synthesized one")
    parser.add_argument("--build", default="build/gatesim")
    args = parser.parse_args()
    if "FLOW_HOME" not in os.environ:
        raise RuntimeError("FLOW_HOME is not set")

    netlist = Path(args.netlist) if args.netlist else find_netlist(args.top)
    out = REPO / args.build / args.top
    out.mkdir(parents=True, exist_ok=True)
    ports = read_ports(netlist, args.top)
    checked = write_bench(out / "bench.sv", args.top, ports, DATA_PORTS.get(args.top, []))
    print(f"gatesim: {args.top} from {netlist.name}, {len(checked)} outputs checked", flush=True)

    # The cell models, and the macro models for units that have macros
    cells = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    sources = sorted(str(path) for path in cells.glob("*RVT*.v")) + [str(cells / "empty.v")]
    sources += sorted(str(path) for path in (REPO / "rtl" / "macros").glob("fake*.sv"))
    build = ["iverilog", "-g2012", "-o", str(out / "bench.vvp"), "-s", "rh_gatesim_bench",
             str(out / "bench.sv"), str(netlist)] + sources
    with open(out / "build.log", "w") as log:
        if subprocess.run(build, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            raise RuntimeError(f"iverilog failed, see {out / 'build.log'}")
    result = subprocess.run(["vvp", "-n", str(out / "bench.vvp")], capture_output=True, text=True)
    (out / "run.log").write_text(result.stdout + result.stderr)
    print(result.stdout.rstrip())
    if result.returncode != 0 or "gatesim: PASS" not in result.stdout:
        raise RuntimeError(f"{args.top} failed, see {out / 'run.log'}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (RuntimeError, OSError) as error:
        print(f"gatesim: {error}", file=sys.stderr)
        sys.exit(1)
