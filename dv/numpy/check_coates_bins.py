#!/usr/bin/env python3
"""Compare the Coates-corrected bins that left the design's lanes with -N ln(1 - h / (N - S)) in double precision.

usage: check_coates_bins.py DUMP LANES [--zoom]

DUMP is a dump file (README.rst) with the raw histograms of the points, LANES the file of the lane monitor, one line
per channel and lane. Each lane is identified by the raw counts it carried, which must equal the dumped histogram of
one channel of its slot, and every receive channel of every point must appear once. For every bin of a COATES point,
D <= 0 must give c = cf = 0, h >= D must give the saturated values, and otherwise c / 16 and cf / 256 must lie within
0.5% or half a count of the estimate, whichever is larger. N is SHOTS, or N_f in a zoom point. With --zoom every
point must be a zoom point.
"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import lrp_dump  # noqa: E402

REL = 0.005
ABS = 0.5
C_MAX = 65535
CF_MAX = (1 << 20) - 1
LANES = 8
FIELDS = 5


class LaneError(Exception):
    pass


def read_lanes(path):
    """Records (name, point, slot, shots, mode, pileup, fields) with fields an array of BINS x 5."""
    records = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            tokens = line.split()
            if not tokens:
                continue
            if tokens[0] != "lane" or len(tokens) != 8 + FIELDS * lrp_dump.BINS:
                raise LaneError(f"{path}:{number}: expected 'lane', a name, 6 values and {FIELDS} per bin")
            try:
                values = [int(t) for t in tokens[2:]]
            except ValueError:
                raise LaneError(f"{path}:{number}: expected decimal integers") from None
            point, slot, shots, mode, pileup, in_order = values[:6]
            if in_order != 1:
                raise LaneError(f"{path}:{number}: bins of point {point} slot {slot} left the lane out of order")
            fields = np.array(values[6:], dtype=np.int64).reshape(lrp_dump.BINS, FIELDS)
            records.append((tokens[1], point, slot, shots, mode, pileup, fields))
    return records


def assign_lanes(records, points):
    """Lane of every monitor name, from the histograms it carried."""
    candidates = {}
    for name, number, slot, _, _, _, fields in records:
        if number not in points:
            raise LaneError(f"{name}: point {number} is not in the dump file")
        counts = points[number].counts
        match = {lane for lane in range(LANES) if np.array_equal(counts[LANES * slot + lane], fields[:, 0])}
        if not match:
            raise LaneError(f"{name}: raw counts of point {number} slot {slot} equal no dumped channel of the slot")
        candidates[name] = candidates.get(name, set(range(LANES))) & match
    lanes = {}
    for name, match in candidates.items():
        if len(match) != 1:
            raise LaneError(f"{name}: lane not decided by the histograms ({sorted(match)})")
        lanes[name] = match.pop()
    if sorted(lanes.values()) != list(range(LANES)):
        raise LaneError(f"monitor names do not cover the {LANES} lanes once each: {lanes}")
    return lanes


def coates(h, shots):
    """D of every bin and the estimate where 0 <= h < D."""
    h = h.astype(np.float64)
    d = shots - np.concatenate(([0.0], np.cumsum(h)[:-1]))
    work = (d > 0) & (h < d)
    exact = np.zeros_like(h)
    exact[work] = -shots * np.log1p(-h[work] / d[work])
    return d, work, exact


class Tally:
    def __init__(self, name, scale):
        self.name = name
        self.scale = scale
        self.checked = 0
        self.within = 0
        self.nonzero = 0
        self.nonzero_within = 0
        self.worst_ratio = -1.0
        self.worst = None

    def add(self, design, exact, h, where):
        error = np.abs(design / self.scale - exact)
        ratio = error / np.maximum(REL * exact, ABS)
        ok = ratio <= 1.0
        self.checked += ratio.size
        self.within += int(ok.sum())
        self.nonzero += int((h > 0).sum())
        self.nonzero_within += int((ok & (h > 0)).sum())
        if ratio.size and ratio.max() > self.worst_ratio:
            i = int(np.argmax(ratio))
            self.worst_ratio = float(ratio[i])
            self.worst = (where(i), float(error[i]), float(exact[i]), float(design[i] / self.scale))

    def report(self):
        share = 100.0 * self.within / max(self.checked, 1)
        share_nonzero = 100.0 * self.nonzero_within / max(self.nonzero, 1)
        print(f"{self.name}: {self.within} of {self.checked} bins within the bound ({share:.3f}%), "
              f"{self.nonzero_within} of {self.nonzero} with h > 0 ({share_nonzero:.3f}%)")
        if self.worst is not None:
            where, error, exact, design = self.worst
            print(f"{self.name}: worst {self.worst_ratio:.3f} of the bound, error {error:.4f} counts at {where} "
                  f"(estimate {exact:.4f}, design {design:.4f})")
        return self.checked > 0 and self.within == self.checked


def main():
    args = sys.argv[1:]
    zoom_only = "--zoom" in args
    if zoom_only:
        args.remove("--zoom")
    if len(args) != 2:
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 2
    try:
        points = {p.number: p for p in lrp_dump.read(args[0])}
        records = read_lanes(args[1])
        lanes = assign_lanes(records, points)
    except (OSError, lrp_dump.DumpError, LaneError) as error:
        print(f"FAIL {error}")
        print("TEST FAILED")
        return 2

    failures = []
    seen = set()
    tally_c = Tally("working count c", 16)
    tally_cf = Tally("fine count cf", 256)
    coarse = Tally("c truncated to whole counts", 1)
    empty = saturated = relative = 0
    largest = 0.0
    smallest_d = None
    for number, point in sorted(points.items()):
        if zoom_only and point.zoom is None:
            failures.append(f"point {number} is not a zoom point")
    for name, number, slot, shots, mode, pileup, fields in records:
        cfg = points[number].cfg
        zoom = points[number].zoom
        ch = LANES * slot + lanes[name]
        if (number, ch) in seen:
            failures.append(f"point {number} channel {ch} left the lanes twice")
        seen.add((number, ch))
        if (shots, mode, pileup) != (cfg.shots, cfg.mode, cfg.pileup):
            failures.append(f"point {number} channel {ch}: lane context SHOTS {shots} MODE {mode} PILEUP {pileup}, "
                            f"the point has {cfg.shots} {cfg.mode} {cfg.pileup}")
            continue
        if not (mode == 1 and pileup == 1):
            failures.append(f"point {number} is not a COATES point")
            continue
        h, c, cf = fields[:, 0], fields[:, 1], fields[:, 2]
        n = zoom.fine_shots if zoom else shots
        d, work, exact = coates(h, n)
        low = d <= 0
        full = (d > 0) & (h >= d)
        empty += int(low.sum())
        saturated += int(full.sum())
        for label, mask, want_c, want_cf in (("D <= 0", low, 0, 0), ("h >= D", full, C_MAX, CF_MAX)):
            bad = np.flatnonzero(mask & ((c != want_c) | (cf != want_cf)))
            if bad.size:
                b = int(bad[0])
                failures.append(f"point {number} channel {ch}: {bad.size} bins with {label} not c = {want_c}, "
                                f"cf = {want_cf}, first bin {b} with c = {c[b]}, cf = {cf[b]}")
        bins = np.flatnonzero(work)
        if bins.size:
            relative += int((REL * exact[work] > ABS).sum())
            largest = max(largest, float(exact[work].max()))
            busy = work & (h > 0)
            if busy.any():
                low_d = int(d[busy].min())
                smallest_d = low_d if smallest_d is None else min(smallest_d, low_d)

        def where(i, bins=bins):
            return f"point {number} channel {ch} bin {bins[i]} (N {n}, D {int(d[bins[i]])}, h {h[bins[i]]})"

        tally_c.add(c[work].astype(np.float64), exact[work], h[work], where)
        tally_cf.add(cf[work].astype(np.float64), exact[work], h[work], where)
        coarse.add((c[work] >> 4).astype(np.float64), exact[work], h[work], where)

    expected = {(n, ch) for n in points for ch in range(lrp_dump.RECEIVE)}
    if seen != expected:
        failures.append(f"{len(expected - seen)} channels of the dumped points never left the lanes, "
                        f"{len(seen - expected)} channels left the lanes without a dumped point")

    print(f"coates_bins: {len(points)} points, {len(records)} channels, lanes {sorted(lanes.values())} identified "
          f"by their raw counts")
    print(f"coates_bins: {empty} bins with D <= 0 and {saturated} with h >= D checked for their fixed values")
    print(f"coates_bins: largest estimate {largest:.2f} counts, {relative} bins under the relative bound, "
          f"smallest D with h > 0 {smallest_d}")
    ok_c = tally_c.report()
    ok_cf = tally_cf.report()
    # the same comparison must catch a count that lost its fraction
    coarse_caught = coarse.checked > coarse.within
    print(f"sensitivity: c truncated to whole counts breaks the bound at {coarse.checked - coarse.within} bins")
    if not ok_c:
        failures.append("working count c outside the bound")
    if not ok_cf:
        failures.append("fine count cf outside the bound")
    if not coarse_caught:
        failures.append("the comparison does not catch a truncated count")
    for failure in failures[:20]:
        print(f"FAIL {failure}")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
