#!/usr/bin/env python3
"""Top-level bench runs with units' synthesized netlists in place of their RTL, under Verilator."""

import argparse
import os
import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
RUNS = ["build_probe_inner", "sort_one_pass"]
# A module's name at an instance, before its parameters or its instance name and array ranges
INSTANCE = r"\b(\w+)\s*(?:#\s*\(|\w+\s*(?:\[[^]]*\]\s*)*\()"


def read_list(listing):
    """Every file of a file list, through nested lists, as paths from the repository."""
    files = []
    for line in (REPO / listing).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line.startswith("-f "):
            files += read_list(line[3:].strip())
        elif line:
            files.append(line)
    return files


def unit_netlists(folder, unit):
    """Netlist of the unit and of every unit below it, by module name."""
    found, queue = {}, [unit]
    while queue:
        cell = queue.pop(0)
        home = folder / cell
        path = next((path for path in [home / f"{cell}.buffered.v", home / f"{cell}.v"]
                     if path.exists()), None)
        if path is None:
            raise RuntimeError(f"no netlist of {cell} in {folder}, run make synth")
        found[cell] = path
        children = home / "children.txt"
        for line in children.read_text().splitlines() if children.exists() else []:
            words = line.split()
            if words and words[0] != words[1]:
                raise RuntimeError(f"{cell} holds {words[0]}, a unit at its own parameters, "
                                   "whose netlist cannot stand in for its RTL module")
            if words and words[0] not in found and words[0] not in queue:
                queue.append(words[0])
    return found


def bench_files(netlists, bench):
    """The bench's files without the RTL of the replaced units, the modules only they held and
    the checkers bound to modules that are no longer RTL."""
    names = read_list("dv/top/files.f")
    texts = {name: (REPO / name).read_text(errors="replace") for name in names
             if name.endswith(".sv")}
    defines, held, binds = {}, {}, {}
    for name, text in texts.items():
        for module, body in re.findall(r"^\s*module\s+(\w+)(.*?)^\s*endmodule", text, re.M | re.S):
            defines.setdefault(name, set()).add(module)
            held.setdefault(module, set()).update(re.findall(INSTANCE, body))
        binds[name] = re.findall(r"^(\s*bind\s+(\w+)\s+(\w+)[^;]*;)", text, re.M)
        for _, target, checker in binds[name]:
            held.setdefault(target, set()).add(checker)

    # Modules still elaborated from RTL, from the bench's top and the netlists' cells (macros)
    live, queue = set(), ["tb"]
    for path in netlists.values():
        queue += set(re.findall(r"^\s*(\w+)\s+\S+\s*\(", Path(path).read_text(), re.M))
    while queue:
        module = queue.pop()
        if module not in live and module not in netlists and module in held:
            live.add(module)
            queue += held[module]

    files = []
    for name in names:
        if defines.get(name) and not defines[name] & live:
            print(f"gate_top: leaves out {name}")
            continue
        stale = [bind for bind in binds.get(name, []) if bind[1] not in live]
        if not stale:
            files.append(name)
            continue
        text = texts[name]
        for statement, target, _ in stale:
            print(f"gate_top: drops the binding to {target} from {name}")
            text = text.replace(statement, "")
        copy = bench / Path(name).name
        copy.write_text(text)
        files.append(str(copy))
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", help="units whose netlists replace their RTL")
    parser.add_argument("--synth", default="build/synth", help="make synth's folder of netlists")
    parser.add_argument("--runs", nargs="+", default=RUNS, help="runs of dv/top/runs")
    parser.add_argument("--timeout", type=int, default=7200)
    args = parser.parse_args()
    if "FLOW_HOME" not in os.environ:
        raise RuntimeError("FLOW_HOME is not set")

    # Bench files around the netlists
    netlists = {}
    for unit in args.units:
        netlists.update(unit_netlists(Path(args.synth), unit))
    name = "gate_" + "_".join(args.units)
    bench = REPO / "build" / "gate_top" / "benches" / name
    bench.mkdir(parents=True, exist_ok=True)
    files = bench_files(netlists, bench)
    # The platform's combinational cells, and clocked models of its flip-flops, because Verilator
    # returns wrong values from its sequential primitives (a register read one read late)
    cells = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = REPO / "syn" / "gate_cells.v"
    modelled = set(re.findall(r"^module\s+(\w+)", models.read_text(), re.M))
    sequential = set()
    for path in cells.glob("*SEQ*RVT*.v"):
        sequential |= set(re.findall(r"^module\s+(\w+)", path.read_text(errors="replace"), re.M))
    for path in netlists.values():
        used = set(re.findall(r"^\s*(\w+)\s+\S+\s*\(", path.read_text(), re.M)) & sequential
        if used - modelled:
            raise RuntimeError(f"{path} uses {' '.join(sorted(used - modelled))}, which "
                               f"{models.relative_to(REPO)} does not model")
    files += [str(path) for path in netlists.values()]
    files += sorted(str(path) for path in cells.glob("*RVT*.v") if "SEQ" not in path.name)
    files += [str(models), str(cells / "empty.v")]

    (bench / "files.f").write_text("\n".join(files) + "\n")
    # A unit's netlist is made at the parameters its parent passes and declares none, so the
    # parent's parameter connections are dropped
    (bench / "verilator.args").write_text(
        (REPO / "dv" / "top" / "verilator.args").read_text().replace("--coverage-user", "")
        + " -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -Wno-PINNOTFOUND\n")
    runs = {words[0]: words[1:] for words in
            (line.split("#", 1)[0].split() for line in
             (REPO / "dv" / "top" / "runs").read_text().splitlines()) if words}
    missing = [run for run in args.runs if run not in runs]
    if missing:
        raise RuntimeError(f"no run {' '.join(missing)} in dv/top/runs")

    # The test runner's build and run steps, without coverage, in build/gate_top/sim/
    os.environ.update(RH_BUILD_DIR="build/gate_top", RH_COVERAGE="0")
    sys.path.insert(0, str(REPO / "dv" / "scripts"))
    import run_tests
    print(f"gate_top: {name}, {len(netlists)} netlists: "
          + " ".join(str(path) for path in netlists.values()), flush=True)
    if not run_tests.build(bench, run_tests.Slots(int(os.environ.get("RH_JOBS", 2)))):
        raise RuntimeError(f"build failed, see {run_tests.BUILD / name / 'build.log'}")
    # No gate-level run is excused by the known failures of the RTL runs
    failed = 0
    for run in args.runs:
        _, status, where = run_tests.run(bench, f"{name}.{run}", runs[run], args.timeout, {})
        seconds = run_tests.TIMES.get((f"{name}.{run}", "run"), (0, 0))[1]
        print(f"{status} {name}.{run} ({seconds:.0f} CPU-s) {where}", flush=True)
        failed += status != "PASS"
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (RuntimeError, OSError) as error:
        print(f"gate_top: {error}", file=sys.stderr)
        sys.exit(1)
