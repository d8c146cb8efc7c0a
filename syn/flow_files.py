import hashlib
import re
from pathlib import Path


def digest(*parts):
    return hashlib.sha256("\n".join(parts).encode()).hexdigest()[:20]


def read_filelist(path):
    files = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("//"):
            files += read_filelist(Path(fields[1])) if fields[0] == "-f" else [fields[0]]
    return files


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
    while True:
        text = "".join(Path(name).read_text() for name in files)
        new = {name for package, name in packages.items() if f"{package}::" in text} - files
        if not new:
            return sorted(files)
        files |= new


def parameter_values(module, params, sources):
    """Values for slang's -G, cast where the parameter has an enum or struct type."""
    source = next((name for name in sources if Path(name).stem == module), None)
    text = Path(source).read_text() if source else ""
    values = []
    for param in params:
        name, value = param.split("=", 1)
        # Local parameters, also those of generate blocks, come along in the
        # netlist's cell and cannot be overridden
        if source and not re.search(rf"\bparameter\b[^;=]*\b{name}\b", text):
            continue
        match = re.search(rf"parameter\s+([\w:]+)\s+{name}\b", text)
        builtin = not match or match.group(1) in ["int", "integer", "bit", "logic", "byte"]
        values.append(param if builtin else f"{name}={match.group(1)}'({value})")
    return values


def parse_children(path):
    """Unit cells of a netlist, by cell type: module, parameters and instance count."""
    children = {}
    for line in path.read_text().splitlines():
        cell, module, *params = line.split()
        entry = children.setdefault(cell, [module, params, 0])
        if entry[:2] != [module, params]:
            raise ValueError(f"{path}: {cell} is used with two parameter sets")
        entry[2] += 1
    return children


def parse_cells(path, children):
    """Cell, flop and macro counts of one netlist from its Yosys statistics."""
    stats = {"cells": None, "flops": 0, "macros": 0}
    for line in path.read_text().splitlines():
        fields = line.split()
        # A count, an area where the cells have one, and a name
        if len(fields) not in (2, 3) or not fields[0].isdigit():
            continue
        count, name = int(fields[0]), fields[-1]
        if name == "cells":
            stats["cells"] = count
        elif re.match(r"(DFF|DHL|DLL)", name):
            stats["flops"] += count
        elif name.startswith("fake"):
            stats["macros"] += count
        elif name in children:
            stats["cells"] -= count
    if stats["cells"] is None:
        raise ValueError(f"{path}: no cell count")
    return stats


def parse_values(path, keys):
    values = {}
    for line in path.read_text().splitlines():
        key, value = line.split()
        values[key] = None if value == "none" else float(value)
    missing = [key for key in keys if key not in values]
    if missing:
        raise ValueError(f"{path}: missing {' '.join(missing)}")
    return values


def stub_lef(netlist, cell):
    """A LEF view of a unit with its pins alone, so that its parent links in OpenROAD.

    Buffering before placement needs only the pin names and directions. The
    size and pin shapes are placeholders.
    """
    pins = []
    with open(netlist) as handle:
        for line in handle:
            port = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;", line)
            if port is None and pins and not re.match(r"\s*(wire\b|$)", line):
                break
            if port is None:
                continue
            direction, high, low, name = port.groups()
            if high:
                step = 1 if int(low) <= int(high) else -1
                bits = range(int(low), int(high) + step, step)
                pins += [(direction, f"{name}[{bit}]") for bit in bits]
            else:
                pins.append((direction, name))
    if not pins:
        raise ValueError(f"{netlist}: no ports")
    pitch = 0.144
    lines = ["VERSION 5.8 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;', "", f"MACRO {cell}",
             "  CLASS BLOCK ;", "  ORIGIN 0 0 ;",
             f"  SIZE 10.0 BY {max(10.0, pitch * (len(pins) + 1)):.3f} ;"]
    for index, (direction, name) in enumerate(pins):
        y = pitch * index
        lines += [f"  PIN {name}", f"    DIRECTION {direction.upper()} ;",
                  f"    USE {'CLOCK' if name == 'clk' else 'SIGNAL'} ;", "    PORT",
                  "      LAYER M4 ;", f"        RECT 0.000 {y:.3f} 0.024 {y + 0.024:.3f} ;",
                  "    END", f"  END {name}"]
    return "\n".join(lines + [f"END {cell}", "", "END LIBRARY", ""])
