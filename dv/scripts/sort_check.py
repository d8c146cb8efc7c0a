#!/usr/bin/env python3
"""Redo a dumped SORT with NumPy's stable sort and compare it with what the engine wrote.

The file starts with "sort keys K output_nulls N width0 W signed0 S width1 W signed1 S rows R",
then one line per input row ("in raw0 null0 raw1 null1 rowid", raw keys before normalization)
and one per record of output 0 in order ("out key0 key1 rowid nulls"). Values are
hexadecimal, null flags decimal.
"""
import sys

try:
    import numpy as np
except ImportError:
    print("sort_check: NumPy is not installed")
    sys.exit(2)

ALL_ONES = (1 << 64) - 1


def normalize(raw, width, is_signed):
    mask = np.uint64(ALL_ONES if width >= 64 else (1 << width) - 1)
    value = raw & mask
    if is_signed:
        if width < 64:
            negative = ((value >> np.uint64(width - 1)) & np.uint64(1)) == 1
            value = np.where(negative, value | ~mask, value)
        value = value ^ np.uint64(1 << 63)
    return value


def column(lines, index, base):
    return np.array([int(line[index], base) for line in lines], dtype=np.uint64)


def main(path):
    with open(path) as handle:
        words = [line.split() for line in handle if line.strip()]
    header = dict(zip(words[0][1::2], (int(v) for v in words[0][2::2])))
    rows_in = [w[1:] for w in words if w[0] == "in"]
    rows_out = [w[1:] for w in words if w[0] == "out"]
    if len(rows_in) != header["rows"] or len(rows_out) != header["rows"]:
        print(f"sort_check: {path}: {len(rows_in)} input and {len(rows_out)} output rows, "
              f"header says {header['rows']}")
        return 1
    if not rows_in:
        print(f"sort_check: {path}: no rows, nothing to compare")
        return 0

    # SPECIFICATION ORDER
    null0 = column(rows_in, 1, 10)
    null1 = column(rows_in, 3, 10)
    key0 = np.where(null0 == 1, np.uint64(0),
                    normalize(column(rows_in, 0, 16), header["width0"], header["signed0"]))
    key1 = np.where(null1 == 1, np.uint64(0),
                    normalize(column(rows_in, 2, 16), header["width1"], header["signed1"]))
    rowid = column(rows_in, 4, 16)
    if header["keys"] == 2:
        order = np.lexsort((rowid, key1, 1 - null1, key0, 1 - null0))
    else:
        key1[:] = 0
        null1[:] = 0
        order = np.lexsort((rowid, key0, 1 - null0))

    # COMPARE
    expected = [key0[order], key1[order], rowid[order]]
    seen = [column(rows_out, 0, 16), column(rows_out, 1, 16), column(rows_out, 2, 16)]
    names = ["key 0", "key 1", "row identifier"]
    if header["output_nulls"]:
        expected.append(null0[order] | (null1[order] << np.uint64(1)))
        seen.append(column(rows_out, 3, 10))
        names.append("null flags")
    failures = 0
    for name, want, got in zip(names, expected, seen):
        wrong = np.nonzero(want != got)[0]
        for index in wrong[:5]:
            print(f"sort_check: {path}: record {index} {name} is {int(got[index]):#x}, "
                  f"NumPy gives {int(want[index]):#x}")
        failures += len(wrong)
    if failures:
        print(f"sort_check: {path}: {failures} fields differ")
        return 1
    print(f"sort_check: {path}: {len(rows_in)} records match")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        print("usage: sort_check.py DUMP")
        sys.exit(2)
    sys.exit(main(sys.argv[1]))
