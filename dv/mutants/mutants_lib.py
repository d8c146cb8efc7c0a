"""Shared pieces of the mutant draw and run scripts: units, table and operators."""
import pathlib
import re
import shutil
import subprocess

TABLE_COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "ci", "note"]

TABLE_HEADER = (
    "# Deliberate test bugs for mutation testing. Each row is applied to a copy of the repository "
    "under build/mutants/<id>/ and never to the product RTL."
)

# UNITS
# Each unit lists its benches in the order a file is matched against them, so a
# dedicated bench wins over one that only carries the file in a shared list.
UNITS = {
    "common": {"rtl": "rtl/common", "benches": ["common_fifo", "common_secded", "common_ram"]},
    "ras": {"rtl": "rtl/ras", "benches": ["ras"]},
    "read": {"rtl": "rtl/read", "benches": ["read_engine"]},
    "decoder": {"rtl": "rtl/decoder", "benches": ["page_decoder"]},
    "hash": {"rtl": "rtl/hash", "benches": ["hash_unit"]},
    "table": {"rtl": "rtl/table", "benches": ["hash_table"]},
    "frontend": {"rtl": "rtl/frontend", "benches": ["frontend", "sequencer"]},
    "regs": {"rtl": "rtl/regs", "benches": ["registers", "irq"]},
    "write": {"rtl": "rtl/write", "benches": ["write_engine"]},
}

# The run a row names when nothing on its line points at a more specific one
DEFAULT_RUN = {
    "common_fifo": "seed2",
    "common_secded": "seed2",
    "common_ram": "seed2",
    "ras": "seed2",
    "read_engine": "random_abort_1",
    "page_decoder": "mixed_1",
    "hash_unit": "random_1",
    "hash_table": "join_random",
    "frontend": "random_s1",
    "sequencer": "directed_s1",
    "registers": "access",
    "irq": "random_1",
    "write_engine": "streams_2",
}

# Words that tie a line to the scenario a run is named after. Anything else
# on a line says too little, since most lines of a unit share its nouns.
SCENARIO_WORDS = {
    "abort", "reset", "ecc", "error", "parity", "quiesce", "soft", "overflow", "bypass", "stall",
    "watchdog", "msi", "coalesce", "slverr", "signed", "record", "chain", "doorbell", "strobe",
    "unmapped", "leaf", "wrr", "batch", "pulse", "table", "inject", "wrap", "width", "clear",
}
WORD_ALIASES = {"rst": "reset", "errors": "error", "records": "record", "strobes": "strobe",
                "pulses": "pulse", "widths": "width", "aborts": "abort", "flush": "reset"}


def scenario_words(text):
    found = {WORD_ALIASES.get(word, word) for word in words(text)}
    return found & SCENARIO_WORDS


OPERATORS = [
    "invert_condition",
    "swap_and_or",
    "off_by_one_compare",
    "off_by_one_constant",
    "drop_or_term",
    "enable_to_one",
    "swap_mux_operands",
    "stuck_at_zero",
]

# A name is control when any of its words is a strong control word, or when
# its last word (after a _q, _d or _n suffix) is a weak one.
STRONG_CONTROL_WORDS = {
    "state", "valid", "ready", "enable", "count", "counter", "credit", "credits", "pointer", "ptr",
    "full", "empty", "busy", "pending", "grant", "request", "req", "abort", "active", "push", "pop",
    "stall", "reset", "rst", "timer", "timeout", "onehot", "done", "idle", "flush", "drain",
    "drained", "quiesce", "armed", "lock", "outstanding", "inflight", "occupancy", "fire", "accept",
}
WEAK_CONTROL_WORDS = {
    "en", "last", "write", "read", "hold", "head", "tail", "free", "slots", "issue", "load", "start",
    "wait", "remaining", "level", "alloc", "allocate", "release", "retire", "run", "stop", "ack",
    "take", "taken", "select", "turn", "owner", "advance", "go", "kick", "linked", "listed", "final",
    "error", "fault", "hit", "hits", "miss", "discard", "drop", "room", "phase", "step", "pulse",
    "set", "clear", "fits", "commit", "index", "sent", "raise", "open", "wins", "match", "valids", "readys",
}
REGISTER_SUFFIXES = {"q", "d", "n", "r", "s0", "s1", "s2", "s3", "s4", "s5", "next"}

ENABLE_WORDS = {
    "enable", "en", "load", "write", "push", "pop", "req", "request", "advance", "update", "capture",
    "take", "fire", "accept", "issue", "start", "shift", "step", "valid", "read",
}


def name_words(name):
    parts = [part for part in name.lower().split("_") if part]
    while parts and parts[-1] in REGISTER_SUFFIXES:
        parts.pop()
    return parts


def is_control_name(name):
    parts = name_words(name)
    if not parts:
        return False
    last = parts[-1]
    if set(parts) & STRONG_CONTROL_WORDS or last in WEAK_CONTROL_WORDS:
        return True
    return last.endswith(("valid", "ready", "enable"))


def is_enable_name(name):
    parts = name_words(name)
    if not parts or parts[-1] in ("invalid", "disable"):
        return False
    return parts[-1] in ENABLE_WORDS or parts[-1].endswith(("valid", "enable"))


DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|genvar|typedef|parameter|localparam|"
    r"import|export|module|endmodule|package|endpackage|function|endfunction|task|endtask|"
    r"struct|enum|union|interface|modport|bind|`|"
    r"[A-Za-z_]\w*_t\b(?!\s*'\()|[A-Za-z_]\w*_e\b(?!\s*'\())"
)
SKIPPED_STATEMENT = re.compile(
    r"^\s*(always_ff|always_comb|always_latch|always|initial|final|for\b|case\b|unique|priority|"
    r"casez\b|casex\b|\$)|\$(error|fatal|warning|info|display|write|finish|stop)\b"
)
IDENTIFIER = re.compile(r"[A-Za-z_]\w*")
CASE_LABEL = re.compile(r"^(\s*[\w'.]+(\s*,\s*[\w'.]+)*\s*:(?!:)\s*)(?!begin\b)")


def run(cmd, cwd=None, **kwargs):
    return subprocess.run(cmd, cwd=cwd, check=True, text=True, capture_output=True, **kwargs)


def export_tree(repo, commit, destination):
    """Copy rtl/, dv/ and the Makefile of a commit (or of the working tree) into destination."""
    destination = pathlib.Path(destination)
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    if commit:
        archive = subprocess.run(["git", "archive", commit, "rtl", "dv", "Makefile"], cwd=repo,
                                 check=True, capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", str(destination)], input=archive, check=True)
    else:
        for name in ["rtl", "dv"]:
            shutil.copytree(pathlib.Path(repo) / name, destination / name, symlinks=True,
                            ignore=shutil.ignore_patterns("__pycache__"))
        shutil.copy2(pathlib.Path(repo) / "Makefile", destination / "Makefile")
    return destination


# ============================================================================
# TABLE
# ============================================================================
def read_table(path):
    rows, comments = [], []
    path = pathlib.Path(path)
    if not path.exists():
        return rows, comments
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        if line.startswith("#"):
            comments.append(line)
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(TABLE_COLUMNS) - len(fields))
        row = dict(zip(TABLE_COLUMNS, fields))
        row["line"] = int(row["line"])
        rows.append(row)
    return rows, comments


def write_table(path, rows, comments):
    lines = list(comments)
    lines.append("\t".join(TABLE_COLUMNS))
    for row in rows:
        lines.append("\t".join(str(row[column]) for column in TABLE_COLUMNS))
    pathlib.Path(path).write_text("\n".join(lines) + "\n")


def apply_row(tree, row):
    """Put a row's new text on its line in a copied tree. Returns an error string or None."""
    path = pathlib.Path(tree) / row["file"]
    if not path.exists():
        return f"line gone: {row['file']} no longer exists"
    lines = path.read_text().split("\n")
    index = row["line"] - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return f"line gone: {row['file']}:{row['line']} no longer reads as the old text"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


# ============================================================================
# BENCH FILES
# ============================================================================
def bench_files(tree, bench):
    """Expand a bench file list, with nested -f lists, into repository paths."""
    files = []

    def expand(list_path):
        for raw in (tree / list_path).read_text().splitlines():
            entry = raw.split("//", 1)[0].split("#", 1)[0].strip()
            if not entry:
                continue
            if entry.startswith("-f"):
                expand(entry[2:].strip())
            elif not entry.startswith("-") and not entry.startswith("+"):
                files.append(entry)

    expand(f"dv/unit/{bench}/files.f")
    if any(not (tree / path).exists() for path in files):
        return None
    return files


def read_runs(tree, bench):
    runs = []
    for raw in (tree / "dv" / "unit" / bench / "runs").read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            name, *args = line.split()
            runs.append((name, args))
    return runs


def module_names(text):
    return re.findall(r"^\s*module\s+(\w+)", text, re.M)


def is_instantiated(tree, files, path):
    """True when a module of path is instantiated by another file in the bench list."""
    names = module_names((tree / path).read_text())
    for other in files:
        if other == path or not other.endswith(".sv"):
            continue
        text = (tree / other).read_text()
        for name in names:
            if re.search(rf"^\s*{name}\b\s*(#|\w)", text, re.M):
                return True
    return False


# ============================================================================
# LINE PARSING
# ============================================================================
def strip_comments(lines):
    """Return each line's code with // and /* */ comments removed."""
    code, in_block = [], False
    for line in lines:
        out, i = "", 0
        while i < len(line):
            if in_block:
                end = line.find("*/", i)
                if end < 0:
                    i = len(line)
                else:
                    in_block, i = False, end + 2
            elif line.startswith("/*", i):
                in_block, i = True, i + 2
            elif line.startswith("//", i):
                break
            elif line[i] == '"':
                end = line.find('"', i + 1)
                end = len(line) if end < 0 else end + 1
                out, i = out + line[i:end], end
            else:
                out, i = out + line[i], i + 1
        code.append(out.rstrip())
    return code


def words(text):
    found = set()
    for name in IDENTIFIER.findall(text):
        found.update(part for part in name.lower().split("_") if part)
    return found


def base_name(lhs):
    """The signal or field name an assignment drives, without selects."""
    lhs = re.sub(r"\[[^\]]*\]", "", lhs)
    return lhs.rsplit(".", 1)[-1].strip()


def split_assignment(code):
    """Split a statement line into (prefix, lhs, rhs) or None when it has no assignment."""
    label = CASE_LABEL.match(code)
    prefix = label.group(1) if label and "?" not in label.group(1) else ""
    body = code[len(prefix):]
    match = re.match(r"^(\s*(?:assign\s+)?)([A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*(?:\.[\w]+)*)\s*(<=|=)(?!=)\s*",
                     body)
    if not match:
        return None
    lhs = match.group(2)
    return prefix + body[: match.end()], lhs, body[match.end():]


def condition_span(code):
    """Return (start, end) of the condition inside if (...) on the line, or None."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth, start = 0, match.end() - 1
    for i in range(start, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return start + 1, i
    return None


def expression_spans(code):
    """Spans of the line that hold an expression, so operators leave the LHS alone."""
    span = condition_span(code)
    if span:
        return [span]
    split = split_assignment(code)
    if split:
        prefix, _, rhs = split
        return [(len(prefix), len(prefix) + len(rhs))]
    port = re.match(r"^\s*\.\w+\s*\(", code)
    if port:
        return [(port.end(), len(code))]
    return [(0, len(code))]


def mask_brackets(text):
    """Blank the inside of [...] so operators skip part selects."""
    out, depth = [], 0
    for char in text:
        if char == "[":
            depth += 1
            out.append(char)
        elif char == "]":
            depth -= 1
            out.append(char)
        else:
            out.append(" " if depth > 0 else char)
    return "".join(out)


def operand_end(text, start, stops):
    """Index where an operand starting at start ends at its own nesting depth."""
    depth, i = 0, start
    while i < len(text):
        char = text[i]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return i
            depth -= 1
        elif depth == 0:
            for stop in stops:
                if text.startswith(stop, i):
                    return i
        i += 1
    return i


def operand_start(text, end, stops):
    """Index where an operand ending at end starts, scanning backwards."""
    depth, i = 0, end - 1
    while i >= 0:
        char = text[i]
        if char in ")]}":
            depth += 1
        elif char in "([{":
            if depth == 0:
                return i + 1
            depth -= 1
        elif depth == 0:
            for stop in stops:
                if text.startswith(stop, i - len(stop) + 1) and i - len(stop) + 1 >= 0:
                    return i + 1
        i -= 1
    return 0


# ============================================================================
# OPERATORS
# ============================================================================
# Each operator takes the comment-free code of a line and returns the mutated
# code or None when it does not apply.
def op_invert_condition(code):
    span = condition_span(code)
    if span:
        start, end = span
        condition = code[start:end].strip()
        if condition in ("1'b1", "1'b0"):
            return None
        return code[:start] + f"!({condition})" + code[end:]
    for start, end in expression_spans(code):
        masked = mask_brackets(code[start:end])
        match = re.search(r"==|!=", masked)
        if match:
            position = start + match.start()
            swapped = "!=" if code[position:position + 2] == "==" else "=="
            return code[:position] + swapped + code[position + 2:]
    return None


def op_swap_and_or(code):
    for start, end in expression_spans(code):
        masked = mask_brackets(code[start:end])
        match = re.search(r"&&|\|\|", masked)
        if match:
            position = start + match.start()
            swapped = "||" if code[position:position + 2] == "&&" else "&&"
            return code[:position] + swapped + code[position + 2:]
    return None


def op_off_by_one_compare(code):
    for start, end in expression_spans(code):
        masked = mask_brackets(code[start:end])
        match = re.search(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", masked)
        if match:
            position = start + match.start()
            found = match.group(1)
            swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[found]
            return code[:position] + swapped + code[position + len(found):]
    return None


def op_off_by_one_constant(code):
    for start, end in expression_spans(code):
        masked = mask_brackets(code[start:end])
        pattern = r"(?<![\w'$.])(\d+)?'([dDhH])([0-9a-fA-F_]+)\b|(?<![\w'$.])(\d+)\b(?!')"
        for match in re.finditer(pattern, masked):
            position = start + match.start()
            if match.group(4) is not None:
                value = int(match.group(4)) + 1
                replacement = str(value)
            else:
                size, base, digits = match.group(1) or "", match.group(2), match.group(3)
                value = int(digits.replace("_", ""), 16 if base in "hH" else 10) + 1
                if size and value >= (1 << int(size)):
                    continue
                replacement = f"{size}'{base}{value:x}" if base in "hH" else f"{size}'{base}{value}"
            return code[:position] + replacement + code[position + len(match.group(0)):]
    return None


def op_drop_or_term(code):
    for start, end in expression_spans(code):
        region = code[start:end]
        masked = mask_brackets(region)
        match = re.search(r"\|\||(?<![|&^~])\|(?![|=])", masked)
        if not match:
            continue
        operator = match.group(0)
        stops = ["||", ";", ",", "?", ":"] if operator == "||" else ["||", "&&", "|", ";", ",", "?", ":"]
        right_end = operand_end(region, match.end(), stops)
        if region[match.end():right_end].strip():
            new_region = region[: match.start()].rstrip() + region[right_end:]
        else:
            left_start = operand_start(region, match.start(), stops + ["(", "="])
            if not region[left_start:match.start()].strip():
                continue
            new_region = region[:left_start] + region[match.end():].lstrip()
            if not new_region.strip():
                continue
        return code[:start] + new_region + code[end:]
    return None


def op_enable_to_one(code):
    span = condition_span(code)
    if span:
        start, end = span
        condition = code[start:end].strip()
        if "rst" in condition or condition in ("1'b1", "1'b0"):
            return None
        if any(is_enable_name(name) for name in IDENTIFIER.findall(condition)):
            return code[:start] + "1'b1" + code[end:]
        return None
    port = re.match(r"^(\s*\.(\w+)\s*\()(.*)(\)\s*,?\s*)$", code)
    if port and is_enable_name(port.group(2)) and port.group(3).strip() not in ("", "1'b1"):
        return port.group(1) + "1'b1" + port.group(4)
    split = split_assignment(code)
    if split and split[0].lstrip().startswith("assign") and is_enable_name(base_name(split[1])):
        prefix, _, rhs = split
        if rhs.rstrip().endswith(";") and rhs.strip() != "1'b1;":
            return prefix + "1'b1;"
    return None


def op_swap_mux_operands(code):
    for start, end in expression_spans(code):
        region = code[start:end]
        masked = mask_brackets(region)
        question = masked.find("?")
        if question < 0:
            continue
        colon = operand_end(region, question + 1, [":"])
        if colon >= len(region) or region[colon] != ":":
            continue
        first = region[question + 1:colon]
        second_end = operand_end(region, colon + 1, [";", ","])
        second = region[colon + 1:second_end]
        if not first.strip() or not second.strip() or "?" in second:
            continue
        if first.strip() == second.strip():
            continue
        new_region = (region[: question + 1] + " " + second.strip() + " :" + " " + first.strip() +
                      region[second_end:])
        return code[:start] + new_region + code[end:]
    return None


def op_stuck_at_zero(code):
    split = split_assignment(code)
    if not split:
        return None
    prefix, _, rhs = split
    if not rhs.rstrip().endswith(";"):
        return None
    value = rhs.strip()[:-1].strip()
    if re.fullmatch(r"(\d*'[bBdDhH]?[0-9a-fA-FxXzZ_]*|'0|'1|\d+)", value) or value == "'0":
        return None
    return prefix + "'0;"


OPERATOR_FUNCTIONS = {
    "invert_condition": op_invert_condition,
    "swap_and_or": op_swap_and_or,
    "off_by_one_compare": op_off_by_one_compare,
    "off_by_one_constant": op_off_by_one_constant,
    "drop_or_term": op_drop_or_term,
    "enable_to_one": op_enable_to_one,
    "swap_mux_operands": op_swap_mux_operands,
    "stuck_at_zero": op_stuck_at_zero,
}


def mutations(code):
    """Map each operator that applies to the line onto its mutated code."""
    found = {}
    for name in OPERATORS:
        result = OPERATOR_FUNCTIONS[name](code)
        if result is not None and result.strip() != code.strip():
            found[name] = result.strip()
    return found


def pick(position, found):
    """Take the first operator that applies, starting the list at the line's place in the draw."""
    for step in range(len(OPERATORS)):
        name = OPERATORS[(position + step) % len(OPERATORS)]
        if name in found:
            return name
    raise ValueError("no operator applies")
