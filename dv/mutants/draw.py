#!/usr/bin/env python3
import argparse
import hashlib
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
CONTROL = re.compile(r"(^|_)(state|valid|ready|enable|en|count|pointer|index|full|empty|busy|"
                     r"pending|grant|request|req|abort|active|push|pop|stall|reset|rst|done|"
                     r"idle|flush|drain|last|take|issue|credit|error|hit|stop|start|clear)(_|$)")
SKIP = re.compile(r"^\s*(input|output|logic|wire|bit|int|typedef|localparam|parameter|import|"
                  r"module|endmodule|function|endfunction|always\w*|initial|for|case|unique|"
                  r"end\w*|begin|default|\w+_t\s|`|\)|\$)")

# OPERATORS, tried in this order from the line's place in the draw
ENABLE = r"\w*(?:valid|enable|en|push|pop|req|load|take|issue|start)(?:_[a-z]\d?)?"


def on_expression(code, pattern, replace):
    """Replace the first match outside part selects, right of any assignment."""
    head = re.match(r"^\s*(assign\s+)?[^=<>!?(]*?(<=|(?<![=!<>])=(?!=))", code)
    start = head.end() if head and not re.search(r"\bif\s*\(", code) else 0
    masked = re.sub(r"\[[^\]]*\]", lambda m: "#" * len(m[0]), code)
    found = re.compile(pattern).search(masked, start)
    if not found:
        return code
    return code[:found.start()] + replace(code[found.start():found.end()]) + code[found.end():]


def invert_condition(code):
    if re.search(r"\bif\s*\(", code):
        return re.sub(r"\bif\s*\((.*)\)", r"if (!(\1))", code, count=1)
    return on_expression(code, r"==|!=", lambda text: "!=" if text == "==" else "==")


def swap_and_or(code):
    return on_expression(code, r"&&|\|\|", lambda text: "||" if text == "&&" else "&&")


def off_by_one_compare(code):
    flip = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return on_expression(code, r"(?<=\s)(<=?|>=?)(?=\s)", lambda text: flip[text])


def off_by_one_constant(code):
    return on_expression(code, r"(?<![\w'.$])\d+(?![\w'])", lambda text: str(int(text) + 1))


def drop_or_term(code):
    return on_expression(code, r"(?<=[\w\])])\s*\|\|?\s*[\w.#]+(?=\s*[);,])", lambda text: "")


def enable_to_one(code):
    port = re.match(rf"^(\s*\.{ENABLE}\s*\()(.+)(\)\s*,?)$", code)
    if port and port[2].strip() != "1'b1":
        return f"{port[1]}1'b1{port[3]}"
    if re.search(rf"\bif\s*\(.*\b{ENABLE}\b", code) and "rst" not in code:
        return re.sub(r"\bif\s*\((.*)\)", "if (1'b1)", code, count=1)
    return re.sub(rf"^(\s*assign\s+{ENABLE}\s*=)\s*[^;]*[A-Za-z_][^;]*;$", r"\1 1'b1;", code)


def swap_mux_operands(code):
    return re.sub(r"\?\s*([\w.'\[\]]+)\s*:\s*([\w.'\[\]]+)", r"? \2 : \1", code, count=1)


def stuck_at_zero(code):
    return re.sub(r"^(\s*(assign\s+)?[\w.\[\]]+\s*<?=)\s*[^;]*[A-Za-z_][^;]*;$", r"\1 '0;", code)


OPERATORS = [invert_condition, swap_and_or, off_by_one_compare, off_by_one_constant,
             drop_or_term, enable_to_one, swap_mux_operands, stuck_at_zero]


def bench_files(tree, listing):
    tokens, files = (tree / listing).read_text().split(), []
    for index, token in enumerate(tokens):
        if token == "-f":
            files += bench_files(tree, tokens[index + 1])
        elif not token.startswith(("-", "+")) and (index == 0 or tokens[index - 1] != "-f"):
            files.append(token)
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--commit", default="HEAD")
    parser.add_argument("--seed", default="railhead-mutants-1")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--ci", default="", help="comma-separated units whose tests all pass")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--unit", default="",
                        help="draw only this unit's share of the count, added to the table")
    opts = parser.parse_args()

    (ROOT / "build").mkdir(exist_ok=True)
    work = pathlib.Path(tempfile.mkdtemp(prefix="draw_", dir=ROOT / "build"))
    commit = subprocess.run(["git", "rev-parse", opts.commit], cwd=ROOT, check=True,
                            capture_output=True, text=True).stdout.strip()
    subprocess.run(f"git archive {commit} rtl dv | tar -x -C {work}", shell=True, cwd=ROOT,
                   check=True)

    # Each RTL file belongs to its unit and is tested by the smallest bench that compiles it,
    # which is the top-level bench only where no unit bench compiles the file
    folders = {path.parent.name: path.parent.relative_to(work)
               for path in sorted(work.glob("dv/unit/*/files.f")) + [work / "dv/top/files.f"]}
    benches = {bench: set(bench_files(work, folder / "files.f"))
               for bench, folder in folders.items()}
    lines, share = [], {}
    for path in sorted(work.glob("rtl/*/*.sv")):
        name = str(path.relative_to(work))
        unit = path.parent.name
        users = sorted((len(files), bench) for bench, files in benches.items() if name in files)
        if unit in ("macros", "top") or name.endswith(("_checker.sv", "_pkg.sv")) or not users:
            continue
        code = [re.sub(r"//.*", "", text).rstrip() for text in path.read_text().splitlines()]
        share[unit] = share.get(unit, 0) + sum(1 for text in code if text.strip())
        for number, text in enumerate(code, start=1):
            condition = re.search(r"\bif\s*\(", text)
            if (SKIP.match(text) and not condition) or not text.endswith((";", ",", "begin")):
                continue
            target = re.match(r"^\s*(assign\s+)?\.?([\w.]*)", text)[2].split(".")[-1]
            kind = "control" if condition or CONTROL.search(target) else "datapath"
            lines.append(f"{unit}\t{kind}\t{name}\t{number}\t{users[0][1]}")

    # Shares of the count by lines of RTL, largest remainder, each half control
    total = sum(share.values())
    quota = {unit: opts.count * lines_ / total for unit, lines_ in share.items()}
    whole = {unit: int(value) for unit, value in quota.items()}
    for unit in sorted(quota, key=lambda u: whole[u] - quota[u])[:opts.count - sum(whole.values())]:
        whole[unit] += 1
    room = {}
    for index, unit in enumerate(sorted(whole)):
        room[(unit, "control")] = (whole[unit] + index % 2) // 2
        room[(unit, "datapath")] = whole[unit] - room[(unit, "control")]

    header, rows = [], []
    for text in opts.table.read_text().splitlines():
        (header if text.startswith(("#", "id\t")) else rows).append(text)
    taken = set()
    halves = {"control": opts.count // 2, "datapath": opts.count - opts.count // 2}
    for row in rows:
        fields = row.split("\t")
        room[(fields[1], fields[2])] = room.get((fields[1], fields[2]), 0) - 1
        halves[fields[2]] -= 1
        taken.add((fields[3], fields[4]))
    used = [int(number) for number in re.findall(r"\bM(\d+)\b", "\n".join(header + rows))]
    next_id = max(used, default=0) + 1

    # Walk the shuffled list, keep each fault that still builds
    # shuf reads SHA-256 in counter mode over the seed, so a draw is reproducible
    listing, source = work / "lines.txt", work / "random.bin"
    listing.write_text("\n".join(lines) + "\n")
    source.write_bytes(b"".join(hashlib.sha256(f"{opts.seed}:{counter}".encode()).digest()
                                for counter in range(1 << 15)))
    order = subprocess.run(["shuf", f"--random-source={source}", str(listing)], check=True,
                           capture_output=True, text=True).stdout.splitlines()
    added = []
    for position, entry in enumerate(order):
        unit, kind, name, number, bench = entry.split("\t")
        if opts.unit:
            # One unit's share of the count, as if it had been drawn with the others, on top
            # of the rows already in the table
            if unit != opts.unit or room.get((unit, kind), 0) <= 0 or (name, number) in taken:
                continue
        elif len(rows) + len(added) >= opts.count:
            break
        elif room.get((unit, kind), 0) <= 0 or halves[kind] <= 0 or (name, number) in taken:
            continue
        source_lines = (work / name).read_text().splitlines()
        old = source_lines[int(number) - 1]
        for step in range(len(OPERATORS)):
            operator = OPERATORS[(position + step) % len(OPERATORS)]
            new = operator(old)
            if new.strip() != old.strip():
                break
        else:
            continue
        source_lines[int(number) - 1] = new
        (work / name).write_text("\n".join(source_lines) + "\n")
        extra = work / folders[bench] / "verilator.args"
        check = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                                "-Wno-IMPURE", "--timing", "--top-module", "tb", "-f",
                                f"{folders[bench]}/files.f",
                                *(extra.read_text().split() if extra.exists() else [])],
                               cwd=work, capture_output=True)
        source_lines[int(number) - 1] = old
        (work / name).write_text("\n".join(source_lines) + "\n")
        if check.returncode != 0:
            print(f"does not build, skipped: {name}:{number} {operator.__name__}")
            continue
        runs = [text.split()[0] for text in (work / folders[bench] / "runs").read_text().splitlines()
                if text.split("#", 1)[0].strip()]
        runs = [run for run in runs if run.startswith(f"{unit}_")] or runs
        added.append([f"M{next_id:02d}", unit, kind, name, number, operator.__name__, old.strip(),
                      new.strip(), f"{bench}.{runs[0]}", "yes" if unit in opts.ci.split(",") else "no", ""])
        room[(unit, kind)] -= 1
        halves[kind] -= 1
        next_id += 1

    what = f"the share of unit {opts.unit} " if opts.unit else ""
    header.insert(-1, f"# Draw of {what}from commit {commit} with seed {opts.seed} "
                      f"(dv/mutants/draw.py{' --unit ' + opts.unit if opts.unit else ''}).")
    opts.table.write_text("\n".join(header + rows + ["\t".join(row) for row in added]) + "\n")
    shutil.rmtree(work)
    print(f"{len(added)} rows added")
    return 0


if __name__ == "__main__":
    sys.exit(main())
