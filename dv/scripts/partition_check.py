#!/usr/bin/env python3
"""Redo a dumped PARTITION job with NumPy and compare it with what the engine wrote.

Each file holds one job: a line "job seed fanout_log2 radix_shift two_keys output_nulls rows",
the input rows ("in key0 key1 rowid nulls"), the records of output 0 in order ("out key0 key1
rowid nulls") and the offset table ("offset value"). Values are hexadecimal, nulls decimal.
"""
import sys

try:
    import numpy as np
except ImportError:
    print("partition_check: NumPy is not installed")
    sys.exit(2)

ROTATE_A = (11, 23, 37, 47)
ROTATE_B = (29, 13, 41, 19)
CONSTANT = (0x9E3779B97F4A7C15, 0xC2B2AE3D27D4EB4F, 0x165667B19E3779F9, 0xD6E8FEB86659FD93)


def rotl(value, amount):
    return (value << np.uint64(amount)) | (value >> np.uint64(64 - amount))


def mix(value):
    with np.errstate(over="ignore"):
        for a, b, c in zip(ROTATE_A, ROTATE_B, CONSTANT):
            value = value + (rotl(value, a) ^ np.uint64(c))
            value = value ^ rotl(value, b)
    return value


def column(lines, tag, index):
    return np.array([int(fields[index], 16) for fields in lines if fields[0] == tag], dtype=np.uint64)


def check(path):
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    seed, log2, shift, two_keys, with_nulls, rows = (int(lines[0][1], 16),) + tuple(
        int(field) for field in lines[0][2:7])
    key0, key1, rowid = (column(lines, "in", i) for i in (1, 2, 3))
    nulls = np.array([int(f[4]) for f in lines if f[0] == "in"], dtype=np.int64)
    out = np.stack([column(lines, "out", i) for i in (1, 2, 3)], axis=1)
    out_nulls = np.array([int(f[4]) for f in lines if f[0] == "out"], dtype=np.int64)
    offsets = column(lines, "offset", 1)
    fanout = 1 << log2
    size = 24 if two_keys else 16
    if len(key0) != rows or len(out) != rows or len(offsets) != fanout + 1:
        return [f"{path}: {len(key0)} rows, {len(out)} records and {len(offsets)} offsets"]

    # Partition index from the hash, then a stable sort keeps input order in a partition
    hashed = mix(np.uint64(seed) ^ key0)
    if two_keys:
        hashed = mix(hashed ^ key1)
    part = ((hashed >> np.uint64(32 + shift)) & np.uint64(fanout - 1)).astype(np.int64)
    order = np.argsort(part, kind="stable")
    expected = np.stack([key0, key1 if two_keys else np.zeros_like(key0), rowid], axis=1)[order]
    expected_offsets = np.concatenate(([0], np.cumsum(np.bincount(part, minlength=fanout)))) * size

    problems = []
    wrong = np.nonzero((out != expected).any(axis=1))[0]
    if len(wrong):
        problems.append(f"{path}: {len(wrong)} records differ, first at record {wrong[0]}: "
                        f"{[hex(v) for v in out[wrong[0]]]} instead of "
                        f"{[hex(v) for v in expected[wrong[0]]]}")
    wrong = np.nonzero(offsets != expected_offsets.astype(np.uint64))[0]
    if len(wrong):
        problems.append(f"{path}: {len(wrong)} offsets differ, first entry {wrong[0]} is "
                        f"{int(offsets[wrong[0]])} instead of {int(expected_offsets[wrong[0]])}")
    if with_nulls and (out_nulls != nulls[order]).any():
        problems.append(f"{path}: the null array differs from the input order")
    return problems


def main():
    # The first vector of the model's self-test, from the hash pseudocode
    if int(mix(np.array([0], dtype=np.uint64))[0]) != 0x76095B8BB5E0E358:
        print("partition_check: the hash does not match its vector")
        return 1
    if len(sys.argv) < 2:
        print("partition_check: no dump given")
        return 1
    problems = []
    for path in sys.argv[1:]:
        problems += check(path)
    for problem in problems:
        print(f"partition_check: {problem}")
    print(f"partition_check: {len(sys.argv) - 1} jobs, {len(problems)} differences")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
