#!/usr/bin/env python3
"""Compare the echoes of a dump file with the double-precision model.

usage: check_accuracy.py DUMP [--zoom] [--verbose]

With --zoom every point of the file must be a zoom point.

Exit status 0 and 'TEST PASSED' only when every limit of README.rst holds, 1 when a limit is missed and 2 when the
file cannot be read.
"""

import argparse
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import lrp_dump  # noqa: E402
import lrp_float_model  # noqa: E402

TIME_LIMIT = 4.0
MATCH_LIMIT = 512.0
SHARE = 0.999
MIN_COMPARED = 100
UNMATCHED_SHARE = 0.02
EXACT_FLAGS = ("saturated", "no_block", "floor_hit", "pileup_sat", "zoom_short")


def mode_name(point):
    cfg = point.cfg
    if cfg.mode == 0:
        name = "MULTI_EVENT"
    else:
        name = "FIRST_PHOTON/COATES" if cfg.pileup else "FIRST_PHOTON/NONE"
    return f"ZOOM {name}" if point.zoom else name


def match(model_times, design_times):
    """Pairs (i, j) of model and design echoes, closest first, at most one bin apart."""
    options = sorted((abs(m - d), i, j) for i, m in enumerate(model_times) for j, d in enumerate(design_times)
                     if abs(m - d) <= MATCH_LIMIT)
    pairs, used_model, used_design = [], set(), set()
    for _, i, j in options:
        if i not in used_model and j not in used_design:
            pairs.append((i, j))
            used_model.add(i)
            used_design.add(j)
    return pairs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("--zoom", action="store_true", help="every point must be a zoom point")
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    try:
        points = lrp_dump.read(args.dump)
    except (OSError, lrp_dump.DumpError) as error:
        print(f"check_accuracy: {error}")
        print("TEST FAILED")
        return 2

    errors = []
    deltas = defaultdict(list)
    signal_bad = defaultdict(int)
    width_deltas = []
    unmatched = []
    moved = []
    model_total = 0
    channels = 0

    for point in points:
        cfg = point.cfg
        zoom = point.zoom
        name = mode_name(point)
        if args.zoom and zoom is None:
            errors.append(f"point {point.number} is not a zoom point")
        for ch in range(lrp_dump.RECEIVE):
            channels += 1
            where = f"point {point.number} channel {ch}"
            rec = point.records[ch]
            if zoom is None:
                model = lrp_float_model.channel(point.counts[ch], point.residuals[ch], cfg)
            else:
                model = lrp_float_model.channel(point.counts[ch], point.residuals[ch], cfg, zoom.mask(ch),
                                                zoom.fine_shots, zoom.saturated(ch))

            # zoom fields and empty segments
            fine_shots = zoom.fine_shots if zoom else 0
            if rec.fine_shots is not None and rec.fine_shots != fine_shots:
                errors.append(f"{where}: FINE_SHOTS {rec.fine_shots}, the point has {fine_shots}")
            if zoom:
                unused = ~lrp_float_model.zoom_layout(zoom.mask(ch)).used
                full = np.flatnonzero(unused & ((point.counts[ch] != 0) | (point.residuals[ch] != 0)))
                if full.size:
                    errors.append(f"{where}: {full.size} bins of unused segments not zero, first bin {full[0]}")

            # record format
            if not 0 <= rec.echo_count <= min(cfg.echoes, 4):
                errors.append(f"{where}: ECHO_COUNT {rec.echo_count} above ECHOES {cfg.echoes}")
                continue
            if any(any(v != 0 for v in slot) for slot in rec.slots[rec.echo_count:]):
                errors.append(f"{where}: unused echo slot not zero")

            # flags decided from raw counts
            for flag in EXACT_FLAGS:
                if rec.flag(flag) != model.flags[flag]:
                    errors.append(f"{where}: flag {flag.upper()} is {int(rec.flag(flag))}, model "
                                  f"{int(model.flags[flag])}")

            # background
            bg_model = 16 * model.bg
            if abs(rec.bg - bg_model) > 1 + 16 * model.bg_tolerance:
                errors.append(f"{where}: BG {rec.bg}, model {bg_model:.3f} (1/16 count per bin)")

            # echoes
            model_times = [e.time16 for e in model.echoes]
            design_times = [float(rec.slots[i][0]) for i in range(rec.echo_count)]
            model_total += len(model_times)
            pairs = match(model_times, design_times)
            for i, j in pairs:
                echo = model.echoes[i]
                time, signal, width = rec.slots[j]
                if abs(time - echo.time16) > TIME_LIMIT:
                    # a peak that the fixed-point rounding moved to a tied bin is measured there
                    turned = [e for e in echo.alternates if abs(time - e.time16) <= TIME_LIMIT]
                    if turned:
                        moved.append(f"{where} ({name}): record echo {j} at time {time} measured at bin "
                                      f"{turned[0].peak} in place of bin {echo.peak}, a near tie")
                        echo = turned[0]
                deltas[name].append(time - echo.time16)
                if abs(signal - echo.sig) > echo.sig_tolerance:
                    signal_bad[name] += 1
                    if args.verbose:
                        print(f"{where}: SIGNAL {signal}, model {echo.sig:.2f}")
                width_deltas.append(width - echo.width)
                if args.verbose and abs(time - echo.time16) > TIME_LIMIT:
                    print(f"{where}: TIME {time}, model {echo.time16:.3f} at bin {echo.peak}")
            paired_model = {i for i, _ in pairs}
            paired_design = {j for _, j in pairs}
            reason = f"near tie: {model.ambiguous[0]}" if model.ambiguous else "UNEXPLAINED"
            for i, echo in enumerate(model.echoes):
                if i not in paired_model:
                    unmatched.append((bool(model.ambiguous), f"{where} ({name}): model echo at bin {echo.peak}, "
                                      f"time {echo.time16:.1f}, not in the record, {reason}"))
            for j in range(rec.echo_count):
                if j not in paired_design:
                    unmatched.append((bool(model.ambiguous), f"{where} ({name}): record echo {j} at time "
                                      f"{design_times[j]:.0f} (bin {int(design_times[j]) // 512}), not in the model, "
                                      f"{reason}"))

    # report
    print(f"points {len(points)}, receive channels {channels}, model echoes {model_total}")
    print(f"{'mode':26s} {'compared':>9s} {'within':>9s} {'share':>9s} {'mean':>9s} {'max |d|':>9s} "
          f"{'signal out':>10s}")
    compared = within = signal_out = 0
    short_modes = []
    for name in sorted(deltas):
        d = np.array(deltas[name])
        ok = int((np.abs(d) <= TIME_LIMIT).sum())
        compared += len(d)
        within += ok
        signal_out += signal_bad[name]
        if ok < SHARE * len(d):
            short_modes.append(f"{name}: {ok} of {len(d)} echo times within 1/4 LSB, below {SHARE:.1%}")
        print(f"{name:26s} {len(d):9d} {ok:9d} {ok / len(d):9.5f} {d.mean():9.4f} {np.abs(d).max():9.4f} "
              f"{signal_bad[name]:10d}")
    print("time difference in 1/16 TDC LSB (design minus model), limit 4 (1/4 LSB)")
    if width_deltas:
        w = np.abs(np.array(width_deltas))
        print(f"WIDTH (not a limit): median |d| {np.median(w):.2f}, 99th percentile {np.percentile(w, 99):.2f}, "
              f"max {w.max():.2f} (1/16 LSB)")
    print(f"matched echoes measured at a tied neighbour bin {len(moved)}")
    for line in moved:
        print(f"  {line}")
    unexplained = sum(1 for explained, _ in unmatched if not explained)
    print(f"unmatched echoes {len(unmatched)} of {model_total} model echoes, {unexplained} without a near tie")
    for explained, line in unmatched:
        if args.verbose or not explained or len(unmatched) <= 40:
            print(f"  {line}")
    for line in errors[:50]:
        print(f"error: {line}")
    if len(errors) > 50:
        print(f"error: {len(errors) - 50} more")

    failures = []
    if compared < MIN_COMPARED:
        failures.append(f"only {compared} echoes compared, at least {MIN_COMPARED} needed")
    if compared and within < SHARE * compared:
        failures.append(f"{within} of {compared} echo times within 1/4 LSB, below {SHARE:.1%}")
    failures += short_modes
    if compared and compared - signal_out < SHARE * compared:
        failures.append(f"{signal_out} of {compared} SIGNAL values outside their bound")
    if len(unmatched) > UNMATCHED_SHARE * max(model_total, 1):
        failures.append(f"{len(unmatched)} unmatched echoes, above {UNMATCHED_SHARE:.0%} of {model_total}")
    if unexplained > (1 - SHARE) * max(model_total, 1):
        failures.append(f"{unexplained} unmatched echoes without a near tie, above {1 - SHARE:.1%} of {model_total}")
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
