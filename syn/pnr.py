#!/usr/bin/env python3
"""Place and route one unit with the OpenROAD flow and check its sign-off figures."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
SIGNOFF_KEYS = ["unrouted_nets", "cells", "macros", "setup_slack_ps_WC", "hold_slack_ps_WC",
                "setup_slack_ps_BC", "hold_slack_ps_BC"]


def read_filelist(path):
    """Source files of a file list, nested lists expanded, as absolute paths."""
    files = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("//"):
            continue
        if fields[0] == "-f":
            files += read_filelist(REPO / fields[1])
        else:
            files.append(str(REPO / fields[0]))
    return files


def write_config(out, top, params):
    macros = sorted(path.stem for path in (REPO / "rtl" / "macros").glob("fake*.sv"))
    pairs = " ".join(f"{name} {value}" for name, value in
                     (param.split("=", 1) for param in params))
    lines = [
        f"export PNR_TOP = {top}",
        f"export PNR_FILES = {' '.join(read_filelist(REPO / 'rtl' / 'rh_qae.f'))}",
        f"export PNR_PARAMS = {pairs}",
        f"export PNR_MACROS = {' '.join(macros)}",
        f"export PNR_SYN = {REPO / 'syn'}",
        f"include {REPO / 'syn' / 'pnr_config.mk'}",
    ]
    (out / "config.mk").write_text("\n".join(lines) + "\n")


def run_flow(out, stage, timeout):
    """Run the flow up to a stage, return its minutes and memory peak in GB."""
    command = ["make", "-f", str(Path(os.environ["FLOW_HOME"]) / "Makefile"),
               "DESIGN_CONFIG=config.mk", stage]
    start = time.time()
    with open(out / "flow.log", "w") as log:
        process = subprocess.Popen(command, cwd=out, stdout=log, stderr=subprocess.STDOUT,
                                   env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True)
        try:
            process.wait(timeout=timeout * 60 if timeout else None)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 15)
            process.wait()
            raise RuntimeError(f"the flow did not finish in {timeout} min, see {out}/flow.log")
    minutes = (time.time() - start) / 60
    peak = peak_memory(out)
    if process.returncode != 0:
        raise RuntimeError(f"the flow exited with {process.returncode} after {minutes:.1f} min, "
                           f"see {out}/flow.log")
    return minutes, peak


def peak_memory(out):
    """Largest peak memory in GB reported by any step of the flow."""
    peak = 0.0
    for log in (out / "logs").rglob("*.log"):
        for match in re.finditer(r"Peak memory: (\d+)KB", log.read_text(errors="replace")):
            peak = max(peak, int(match.group(1)) / 1024**2)
    return peak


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--build", default="build/pnr")
    parser.add_argument("--timeout", type=float, default=0, help="minutes, 0 for none")
    parser.add_argument("--stage", default="finish", choices=["synth", "floorplan", "place",
                                                                "cts", "route", "finish"],
                        help="a stage before finish runs no checks and fails")
    parser.add_argument("--check-only", action="store_true",
                        help="check the reports of an earlier run without running the flow")
    args = parser.parse_args()
    if "FLOW_HOME" not in os.environ:
        raise RuntimeError("FLOW_HOME is not set")

    out = (REPO / args.build / args.top).resolve()
    out.mkdir(parents=True, exist_ok=True)
    minutes = peak = None
    if not args.check_only:
        # Every run starts clean, so no report of an earlier run is checked
        for folder in ["objects", "results", "logs", "reports"]:
            shutil.rmtree(out / folder, ignore_errors=True)
        (out / "summary.txt").unlink(missing_ok=True)
        write_config(out, args.top, args.params.split())
        print(f"pnr: {args.top} running the flow in {out}", flush=True)
        minutes, peak = run_flow(out, args.stage, args.timeout)
        if args.stage != "finish":
            print(f"pnr: {args.top} stopped after {args.stage} in {minutes:.1f} min, "
                  f"{peak:.1f} GB, so nothing was checked")
            return 1

    # CHECKS
    reports = out / "reports" / "asap7" / args.top / "base"
    values = read_signoff(reports / "pnr_signoff.txt")
    logs = out / "logs" / "asap7" / args.top / "base"
    values["drc"] = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    failures = []
    if values["unrouted_nets"] != 0:
        failures.append(f"{values['unrouted_nets']:.0f} nets unrouted")
    if values["drc"] != 0:
        failures.append(f"{values['drc']} router DRC violations")
    for corner in ["WC", "BC"]:
        for check in ["setup", "hold"]:
            slack = values[f"{check}_slack_ps_{corner}"]
            if slack < 0:
                failures.append(f"{check} slack {slack:.1f} ps at {corner}")

    lines = [
        f"unit {args.top} {args.params}".rstrip(),
        f"cells {values['cells']:.0f}",
        f"macros {values['macros']:.0f}",
        f"unrouted_nets {values['unrouted_nets']:.0f}",
        f"drc {values['drc']}",
    ] + [f"{key} {values[key]:.1f}" for key in SIGNOFF_KEYS[3:]]
    if minutes is not None:
        lines += [f"wall_minutes {minutes:.1f}", f"peak_gb {peak:.1f}"]
    lines.append("result " + ("fail: " + ", ".join(failures) if failures else "pass"))
    if minutes is not None:
        (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(f"pnr: {line}" for line in lines))
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (RuntimeError, OSError, ValueError, KeyError) as error:
        print(f"pnr: {error}", file=sys.stderr)
        sys.exit(1)
