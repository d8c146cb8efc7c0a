import hashlib
import math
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


def netlist_pins(netlist):
    """Port bits of a netlist's top module, in declaration order, with their directions."""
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
    return pins


def stub_lef(netlist, cell):
    """A LEF view of a unit with its pins alone, so that its parent links in OpenROAD.

    Buffering before placement needs only the pin names and directions. The
    size and pin shapes are placeholders.
    """
    pins = netlist_pins(netlist)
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


def lef_sizes(paths):
    """Width and height in microns of every macro in LEF files."""
    sizes = {}
    for path in paths:
        text = Path(path).read_text()
        for name, width, height in re.findall(
                r"^MACRO\s+(\S+)\s*$(?:(?!^END\s).)*?^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)",
                text, re.M | re.S):
            sizes[name] = (float(width), float(height))
    return sizes


def netlist_area(netlist, sizes):
    """Placed area in square microns of the instances in a flat netlist."""
    area = 0.0
    with open(netlist) as handle:
        for line in handle:
            match = re.match(r"\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", line)
            if match is None or match.group(1) == "module":
                continue
            if match.group(1) not in sizes:
                raise ValueError(f"{netlist}: no size for {match.group(1)}")
            width, height = sizes[match.group(1)]
            area += width * height
    return area


def block_lef(cell, pins, area):
    """A LEF view of a unit laid out on its own, for its parent's floorplan.

    The view is drawn as the platform's RAM macros are: signal pins on M4,
    spread evenly over the left and right edges, VDD and VSS straps on M4 for
    the macro power grid, and M1 to M4 obstructed. It is square, and larger
    than the area where the pins would otherwise be closer than one track.
    """
    track = 0.048  # M4 pitch, with the tracks 0.012 above each multiple
    per_side = (len(pins) + 1) // 2
    side = max(math.sqrt(area), track * (per_side + 4))
    width = height = math.ceil(side / track) * track
    lines = ["VERSION 5.8 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;', "", f"MACRO {cell}",
             "  CLASS BLOCK ;", f"  FOREIGN {cell} 0 0 ;", "  ORIGIN 0 0 ;",
             f"  SIZE {width:.3f} BY {height:.3f} ;", "  SYMMETRY X Y ;"]

    # SIGNAL PINS
    # Declaration order is kept, so a bus stays together on one edge
    tracks = round(height / track)
    for edge, group in enumerate([pins[:per_side], pins[per_side:]]):
        left = 0.0 if edge == 0 else width - 0.024
        for index, (direction, name) in enumerate(group):
            y = track * ((2 * index + 1) * tracks // (2 * len(group)))
            lines += [f"  PIN {name}", f"    DIRECTION {direction.upper()} ;",
                      f"    USE {'CLOCK' if name == 'clk' else 'SIGNAL'} ;", "    PORT",
                      "      LAYER M4 ;",
                      f"        RECT {left:.3f} {y:.3f} {left + 0.024:.3f} {y + 0.024:.3f} ;",
                      "    END", f"  END {name}"]

    # POWER STRAPS
    # They stop 0.072 short of the pins, and the core grid's M5 stripes cross them
    pitch = 0.768
    for offset, net, use in [(0.384, "VDD", "POWER"), (1.152, "VSS", "GROUND")]:
        lines += [f"  PIN {net}", "    DIRECTION INOUT ;", f"    USE {use} ;", "    PORT",
                  "      LAYER M4 ;"]
        y = offset
        while y + 0.096 < height - 0.048:
            lines.append(f"        RECT 0.096 {y:.3f} {width - 0.096:.3f} {y + 0.096:.3f} ;")
            y += 2 * pitch
        lines += ["    END", f"  END {net}"]

    lines.append("  OBS")
    for layer in ["M1", "M2", "M3", "M4"]:
        lines += [f"    LAYER {layer} ;", f"      RECT 0.000 0.000 {width:.3f} {height:.3f} ;"]
    lines.append("  END")
    return "\n".join(lines + [f"END {cell}", "", "END LIBRARY", ""])
