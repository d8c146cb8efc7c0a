"""The list of known failures, dv/known_failures.txt, and the failure each entry expects.

An entry starts at the left margin with the name of a run (bench.run) or of a coverage target
(coverage.lines, coverage.branches, coverage.bins), a colon and a Python regular expression,
and goes on with the reason on one or more indented lines. A run is known to fail only when it
ends with its error count, every failure line of its log matches the expression and their
number is that count. A coverage target is known to miss only when the report's line for it
matches the expression.
"""
import pathlib
import re

PATH = pathlib.Path(__file__).resolve().parents[2] / "dv" / "known_failures.txt"
HEADER = re.compile(r"(\w+\.\w+): (\S.*)")

# Lines that report a failure in any bench, and the error count that ends a failed run
FAILURE = re.compile(r"TEST FAILED|\bERROR\b|%Error|%Fatal|Assertion failed")
SUMMARY = re.compile(r"TEST FAILED\W.*?\b(\d+) errors\)?\s*")


def read(path=PATH):
    """name -> (pattern, reason); a line that cannot be read raises ValueError."""
    entries, name = {}, None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        where = f"{path.name}:{number}"
        if not line.strip() or line.startswith("#"):
            continue
        if line[0].isspace():
            if name is None:
                raise ValueError(f"{where}: a reason line with no entry above it")
            entries[name][1].append(line.strip())
            continue
        found = HEADER.fullmatch(line.rstrip())
        if not found:
            raise ValueError(f"{where}: not '<bench>.<run>: <expected failure>'")
        name = found[1]
        if name in entries:
            raise ValueError(f"{where}: {name} is listed twice")
        try:
            entries[name] = (re.compile(found[2]), [])
        except re.error as error:
            raise ValueError(f"{where}: the expected failure of {name} is not a regular "
                             f"expression ({error})") from None
    for name, (_, reason) in entries.items():
        if not reason:
            raise ValueError(f"{path.name}: {name} has no reason")
    return {name: (pattern, " ".join(reason)) for name, (pattern, reason) in entries.items()}


def judge_log(text, pattern):
    """None when the log shows the expected failure and nothing else, else what differs."""
    if "TEST PASSED" in text:
        return "the log also says TEST PASSED"
    lines = [line.strip() for line in text.splitlines() if FAILURE.search(line)]
    summary = SUMMARY.fullmatch(lines[-1]) if lines else None
    if not summary:
        return "the run did not end with its error count"
    others = [line for line in lines[:-1] if not pattern.search(line)]
    if others:
        return f"another failure: {others[0][:200]}"
    if int(summary[1]) != len(lines) - 1:
        return f"{summary[1]} errors counted against {len(lines) - 1} expected failure lines"
    return None
