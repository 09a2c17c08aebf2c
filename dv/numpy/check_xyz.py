#!/usr/bin/env python3
"""Check the coordinates of long records against the double-precision transform.

usage: check_xyz.py FILE [--min-echoes N] [--far RANGE16] [--verbose]

FILE is an xyz file of the testbench (format in README.rst): the angle tables that were loaded and the long records
of its points as written to memory. Every coordinate of every reported echo is compared with the ideal transform of
the record's own range, the row of the table that SCAN names and the record's own scan angle, and must lie within
LIMIT units of 1/16 TDC LSB. The run must also have reached every quadrant of both rotations, the elevations of
+-90 degrees, both angles on each edge between quadrants, an azimuth on each axis, scan angles on both sides of zero
and at least one echo beyond the range FAR.

Exit status 0 and 'TEST PASSED' only when every limit holds, 1 when a limit is missed and 2 when the file cannot be
read.
"""

import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import lrp_xyz_float_model as xyz  # noqa: E402

MAGIC = "lrp_xyz 1"
RECEIVE = 64
SLOTS = 4
ROWS = 64
LIMIT = 4.0
MIN_ECHOES = 1000
# range16 of 537 m
FAR = 917504
NO_ANGLE_FLAG = 1 << 15
SCAN_NO_ANGLE = 1 << 24
SCAN_RESERVED = 0xFE000000
INT32 = (-(1 << 31), (1 << 31) - 1)
AXES = ("x", "y", "z")


class XyzError(Exception):
    pass


@dataclass
class Record:
    channel: int
    flags: int
    count: int
    ranges: list
    slots: list


@dataclass
class Point:
    number: int
    records: dict = field(default_factory=dict)


def integers(tokens, where, count):
    if len(tokens) != count:
        raise XyzError(f"{where}: expected {count} values, found {len(tokens)}")
    try:
        return [int(t, 10) for t in tokens]
    except ValueError:
        raise XyzError(f"{where}: expected decimal integers") from None


def within(value, lo, hi, name, where):
    if not lo <= value <= hi:
        raise XyzError(f"{where}: {name} {value} outside {lo} to {hi}")


def read(path):
    """Tables by SWAPS value, each a pair of arrays (eps, delta), and the points in file order."""
    tables = {}
    points = []
    point = None
    magic = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            where = f"{path}:{number}"
            tokens = line.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            if not magic:
                if line.strip() != MAGIC:
                    raise XyzError(f"{where}: expected '{MAGIC}'")
                magic = True
                continue
            keyword, values = tokens[0], tokens[1:]
            if keyword == "table":
                if point is not None:
                    raise XyzError(f"{where}: table inside point {point.number}")
                v = integers(values, where, 1 + 2 * ROWS)
                within(v[0], 0, 255, "SWAPS", where)
                for a in v[1:]:
                    within(a, -(1 << 15), (1 << 15) - 1, "angle", where)
                rows = (np.array(v[1::2], dtype=np.int64), np.array(v[2::2], dtype=np.int64))
                if v[0] in tables and not all(np.array_equal(a, b) for a, b in zip(tables[v[0]], rows)):
                    raise XyzError(f"{where}: a second table with SWAPS {v[0]} differs from the first")
                tables[v[0]] = rows
            elif keyword == "point":
                if point is not None:
                    raise XyzError(f"{where}: point {point.number} has no end")
                v = integers(values, where, 1)
                within(v[0], 0, (1 << 32) - 1, "point number", where)
                point = Point(v[0])
            elif keyword == "rec":
                if point is None:
                    raise XyzError(f"{where}: rec outside a point")
                v = integers(values, where, 3 + SLOTS + 4 * SLOTS)
                channel, flags, count = v[:3]
                within(channel, 0, RECEIVE - 1, "channel", where)
                within(flags, 0, 0xFFFF, "FLAGS", where)
                within(count, 0, SLOTS, "ECHO_COUNT", where)
                if channel in point.records:
                    raise XyzError(f"{where}: channel {channel} repeated in point {point.number}")
                ranges = v[3:3 + SLOTS]
                slots = [tuple(v[3 + SLOTS + 4 * i:7 + SLOTS + 4 * i]) for i in range(SLOTS)]
                for value in ranges + [c for s in slots for c in s[:3]]:
                    within(value, *INT32, "signed word", where)
                for s in slots:
                    within(s[3], 0, (1 << 32) - 1, "SCAN", where)
                point.records[channel] = Record(channel, flags, count, ranges, slots)
            elif keyword == "end":
                if point is None:
                    raise XyzError(f"{where}: end outside a point")
                if len(point.records) != RECEIVE:
                    raise XyzError(f"{where}: point {point.number} has {len(point.records)} records")
                points.append(point)
                point = None
            else:
                raise XyzError(f"{where}: unknown line '{keyword}'")
    if not magic:
        raise XyzError(f"{path}: empty file")
    if point is not None:
        raise XyzError(f"{path}: point {point.number} has no end")
    if not points:
        raise XyzError(f"{path}: no point")
    return tables, points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("file")
    parser.add_argument("--min-echoes", type=int, default=MIN_ECHOES)
    parser.add_argument("--far", type=int, default=FAR)
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    try:
        tables, points = read(args.file)
    except (OSError, XyzError) as error:
        print(f"check_xyz: {error}")
        print("TEST FAILED")
        return 2

    errors = []
    cases = []
    alphas = set()
    for point in points:
        scans = set()
        for channel in range(RECEIVE):
            rec = point.records[channel]
            where = f"point {point.number} channel {channel}"
            for i in range(rec.count, SLOTS):
                if any(rec.slots[i]):
                    errors.append(f"{where}: unused slot {i} holds {rec.slots[i]}")
            for i in range(rec.count):
                x, y, z, scan = rec.slots[i]
                if scan & SCAN_RESERVED:
                    errors.append(f"{where}: slot {i} SCAN {scan:08x} has reserved bits set")
                if bool(scan & SCAN_NO_ANGLE) != bool(rec.flags & NO_ANGLE_FLAG):
                    errors.append(f"{where}: slot {i} SCAN {scan:08x} and FLAGS {rec.flags:04x} differ in NO_ANGLE")
                scans.add(scan & ~SCAN_RESERVED)
                if scan & SCAN_NO_ANGLE:
                    errors.append(f"{where}: slot {i} under NO_ANGLE, with no table to compare")
                    continue
                swaps = (scan >> 16) & 0xFF
                if swaps not in tables:
                    errors.append(f"{where}: slot {i} names SWAPS {swaps}, which no table line holds")
                    continue
                eps, delta = tables[swaps]
                cases.append((rec.ranges[i], eps[channel], delta[channel], scan & 0xFFFF, x, y, z, where, i))
        if len(scans) > 1:
            errors.append(f"point {point.number}: SCAN differs between echoes: "
                          + ", ".join(f"{s:08x}" for s in sorted(scans)))
        alphas.update(s & 0xFFFF for s in scans)

    print(f"points {len(points)}, tables {len(tables)}, echoes compared {len(cases)}")
    worst = 0.0
    if cases:
        columns = list(zip(*cases))
        range16, eps, delta, alpha = (np.array(c, dtype=np.int64) for c in columns[:4])
        design = np.array(columns[4:7], dtype=np.float64)
        ideal = np.array(xyz.transform(range16, eps, delta, alpha))
        error = design - ideal
        for k, axis in enumerate(AXES):
            j = int(np.argmax(np.abs(error[k])))
            print(f"{axis}: max |error| {abs(error[k][j]):.4f}, mean {error[k].mean():+.4f}, rms "
                  f"{np.sqrt((error[k] ** 2).mean()):.4f} (1/16 LSB, design minus double precision), worst at "
                  f"{cases[j][7]} slot {cases[j][8]}")
        worst = float(np.abs(error).max())
        bad = np.nonzero((np.abs(error) > LIMIT).any(axis=0))[0]
        for j in bad[:50]:
            r, e, d, a, x, y, z, where, i = cases[j]
            ix, iy, iz = ideal[:, j]
            errors.append(f"{where} slot {i}: range16 {r} eps {e} delta {d} alpha {a}: design ({x}, {y}, {z}), "
                          f"double precision ({ix:.2f}, {iy:.2f}, {iz:.2f})")
            if args.verbose:
                print(f"  {errors[-1]}")
        if len(bad) > 50:
            errors.append(f"{len(bad) - 50} more echoes beyond {LIMIT} units")
        print(f"worst |error| {worst:.4f} of 1/16 LSB, limit {LIMIT}, {len(bad)} echoes beyond it")

        # reach of the run
        az = xyz.azimuth(alpha, delta)
        edges = {(1 << 13) + (k << 14) for k in range(4)}
        reach = {
            "every quadrant of the elevation": set(xyz.quadrant(eps).tolist()) == {0, 1, 2, 3},
            "every quadrant of the azimuth": set(xyz.quadrant(az).tolist()) == {0, 1, 2, 3},
            "elevation +90 degrees": bool((eps == 1 << 14).any()),
            "elevation -90 degrees": bool((eps == -(1 << 14)).any()),
            "elevation on each quadrant edge": edges <= set((eps % xyz.TURN).tolist()),
            "azimuth on each axis": {0, 1 << 14, 1 << 15, 3 << 14} <= set(az.tolist()),
            "azimuth on each quadrant edge": edges <= set(az.tolist()),
            f"range16 beyond {args.far}": bool((range16 > args.far).any()),
        }
        print(f"range16 from {range16.min()} to {range16.max()}, scan angles {len(alphas)}")
    else:
        reach = {}
    reach["scan angles on both sides of zero"] = (any(a >= (1 << 16) - (1 << 12) for a in alphas)
                                                  and any(a < 1 << 12 for a in alphas))
    for name, met in reach.items():
        print(f"reach: {name}: {'yes' if met else 'NO'}")

    for line in errors[:60]:
        print(f"error: {line}")
    if len(errors) > 60:
        print(f"error: {len(errors) - 60} more")

    failures = []
    if len(cases) < args.min_echoes:
        failures.append(f"only {len(cases)} echoes compared, at least {args.min_echoes} needed")
    if worst > LIMIT:
        failures.append(f"worst coordinate error {worst:.4f} above {LIMIT} units")
    failures += [f"the run did not reach {name}" for name, met in reach.items() if not met]
    if errors:
        failures.append(f"{len(errors)} record errors")
    for line in failures:
        print(f"FAIL: {line}")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
