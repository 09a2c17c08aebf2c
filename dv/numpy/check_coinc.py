#!/usr/bin/env python3
"""Check the coincidence filter on the design's own candidates, and the echo times against the double-precision model.

usage: check_coinc.py DUMP CANDIDATES [--verbose]

DUMP is a dump file whose points all carry a coinc line. CANDIDATES is the file of the candidate monitor at the
input of lrp_coinc. The filter and the echo cut are applied here to the integer ranges and signals of the design's
candidates, and the records must hold exactly the echoes, support and pass bits that this gives. The times of the
reported echoes are then compared with the double-precision model.

Exit status 0 and 'TEST PASSED' only when every limit holds, 1 when a limit is missed and 2 when a file cannot be
read.
"""

import argparse
import sys
from collections import defaultdict
from dataclasses import dataclass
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
RANGE_MIN = -(1 << 21)
RANGE_MAX = (1 << 21) - 1
TIME_MASK = (1 << 21) - 1


@dataclass
class Candidate:
    rank: int
    dropped: bool
    range16: int
    sig: int
    time16: int
    order: int
    support: int = 0
    passed: bool = True


def read_candidates(path):
    """Candidates of every point in monitor order: a list of points, each a dict channel -> candidates."""
    points = defaultdict(lambda: defaultdict(list))
    channels_seen = defaultdict(set)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            tokens = line.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            if tokens[0] == "reset":
                raise lrp_dump.DumpError(f"{path}:{number}: a reset inside the run")
            if tokens[0] != "cand" or len(tokens) != 10:
                raise lrp_dump.DumpError(f"{path}:{number}: expected 'cand' and nine values")
            try:
                seq, _, chan, has_echo, rank, dropped, range16, sig, time16 = (int(t) for t in tokens[1:])
            except ValueError:
                raise lrp_dump.DumpError(f"{path}:{number}: expected decimal integers") from None
            if not 0 <= chan < lrp_dump.RECEIVE:
                raise lrp_dump.DumpError(f"{path}:{number}: channel {chan} out of range")
            channels_seen[seq].add(chan)
            if has_echo:
                items = points[seq][chan]
                items.append(Candidate(rank, bool(dropped), range16, sig, time16, len(items)))
    order = sorted(channels_seen)
    for seq in order:
        if len(channels_seen[seq]) != lrp_dump.RECEIVE:
            raise lrp_dump.DumpError(f"{path}: point {seq} has items of {len(channels_seen[seq])} channels")
    return [points[seq] for seq in order]


def rs(candidate):
    return min(max(candidate.range16, RANGE_MIN), RANGE_MAX)


def supports(present, e, window):
    return any(not o.dropped and abs(rs(e) - rs(o)) <= 16 * window for o in present)


def judge(point, previous, coinc):
    """Support and pass of every candidate from the whole lists of the point and of the previous one."""
    has_prev = not coinc.first and previous is not None
    for ch in range(lrp_dump.RECEIVE):
        for e in point[ch]:
            if e.dropped:
                continue
            n = 0
            neighbours = []
            if coinc.space:
                neighbours += [(point, ch - 1, False), (point, ch + 1, False)]
            if coinc.prev:
                neighbours.append((previous, ch, True))
            if coinc.diag:
                neighbours += [(previous, ch - 1, True), (previous, ch + 1, True)]
            for lists, c, old in neighbours:
                if not 0 <= c < lrp_dump.RECEIVE or (old and not has_prev):
                    n += 1
                elif supports(lists[c], e, coinc.window):
                    n += 1
            e.support = n
            e.passed = n >= coinc.need or (coinc.strong != 0 and e.sig >= coinc.strong)


def cut(candidates, echoes, coinc):
    """Reported candidates in bin order, ECHO_DROPPED, COINC_DROP and the number removed."""
    used, kept, removed, echo_dropped = 0, [], 0, False
    for e in sorted(candidates, key=lambda c: c.rank):
        if e.dropped:
            if used < echoes:
                used += 1
                echo_dropped = True
        elif coinc.enable and coinc.action and not e.passed:
            removed += 1
        elif used < echoes:
            used += 1
            kept.append(e)
    return sorted(kept, key=lambda c: c.order), echo_dropped, removed > 0, removed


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
    parser.add_argument("candidates")
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    try:
        points = lrp_dump.read(args.dump)
        lists = read_candidates(args.candidates)
    except (OSError, lrp_dump.DumpError) as error:
        print(f"check_coinc: {error}")
        print("TEST FAILED")
        return 2

    errors = []
    if len(lists) != len(points):
        errors.append(f"the monitor saw {len(lists)} points, the dump file holds {len(points)}")
    deltas = []
    unmatched = []
    removed_total = kept_total = candidates_total = 0
    supports_seen = defaultdict(int)
    previous = None
    for point, candidates in zip(points, lists):
        coinc = point.coinc
        if coinc is None:
            errors.append(f"point {point.number} has no coinc line")
            previous = candidates
            continue
        judge(candidates, previous, coinc)
        for ch in range(lrp_dump.RECEIVE):
            where = f"point {point.number} channel {ch}"
            rec = point.records[ch]
            cands = candidates[ch]
            candidates_total += len(cands)

            # the records against the rule applied here
            kept, echo_dropped, coinc_drop, removed = cut(cands, min(point.cfg.echoes, 4), coinc)
            removed_total += removed
            kept_total += len(kept)
            if rec.echo_count != len(kept):
                errors.append(f"{where}: ECHO_COUNT {rec.echo_count}, the rule keeps {len(kept)}")
            if rec.flag("echo_dropped") != echo_dropped or rec.flag("coinc_drop") != coinc_drop:
                errors.append(f"{where}: ECHO_DROPPED {int(rec.flag('echo_dropped'))} COINC_DROP "
                              f"{int(rec.flag('coinc_drop'))}, the rule gives {int(echo_dropped)} {int(coinc_drop)}")
            for i, e in enumerate(kept[:lrp_dump.ECHO_SLOTS]):
                time, signal, _ = rec.slots[i]
                want = e.time16 | ((e.support << 28) | (int(e.passed) << 31) if coinc.enable else 0)
                if time != want or signal != e.sig:
                    errors.append(f"{where}: slot {i} TIME {time:08x} SIGNAL {signal}, the rule gives {want:08x} "
                                  f"{e.sig}")
                supports_seen[e.support] += 1

            # times of the reported echoes against the double-precision model
            model = lrp_float_model.channel(point.counts[ch], point.residuals[ch], point.cfg, every_candidate=True)
            model_times = [e.time16 for e in model.echoes]
            design_times = [float(rec.slots[i][0] & TIME_MASK) for i in range(min(rec.echo_count, 4))]
            pairs = match(model_times, design_times)
            for i, j in pairs:
                echo = model.echoes[i]
                d = design_times[j] - echo.time16
                if abs(d) > TIME_LIMIT:
                    turned = [a for a in echo.alternates if abs(design_times[j] - a.time16) <= TIME_LIMIT]
                    if turned:
                        d = design_times[j] - turned[0].time16
                deltas.append(d)
                if args.verbose and abs(d) > TIME_LIMIT:
                    print(f"{where}: TIME {design_times[j]:.0f}, model {echo.time16:.2f} at bin {echo.peak}")
            paired = {j for _, j in pairs}
            reason = f"near tie: {model.ambiguous[0]}" if model.ambiguous else "UNEXPLAINED"
            for j, t in enumerate(design_times):
                if j not in paired:
                    unmatched.append((bool(model.ambiguous), f"{where}: reported echo at time {t:.0f} has no "
                                      f"candidate of the model, {reason}"))
        previous = candidates

    d = np.array(deltas) if deltas else np.zeros(0)
    within = int((np.abs(d) <= TIME_LIMIT).sum())
    print(f"points {len(points)}, candidates {candidates_total}, reported {kept_total}, removed {removed_total}")
    print("reported echoes by support: " + ", ".join(f"{k}: {supports_seen[k]}" for k in sorted(supports_seen)))
    if d.size:
        print(f"compared {d.size}, within 1/4 LSB {within} ({within / d.size:.5f}), mean {d.mean():.4f}, "
              f"max |d| {np.abs(d).max():.4f} (1/16 LSB, design minus model)")
    unexplained = sum(1 for explained, _ in unmatched if not explained)
    print(f"reported echoes without a model candidate {len(unmatched)}, {unexplained} without a near tie")
    for explained, line in unmatched:
        if args.verbose or not explained or len(unmatched) <= 40:
            print(f"  {line}")
    for line in errors[:50]:
        print(f"error: {line}")
    if len(errors) > 50:
        print(f"error: {len(errors) - 50} more")

    failures = []
    if d.size < MIN_COMPARED:
        failures.append(f"only {d.size} echoes compared, at least {MIN_COMPARED} needed")
    if d.size and within < SHARE * d.size:
        failures.append(f"{within} of {d.size} echo times within 1/4 LSB, below {SHARE:.1%}")
    if removed_total == 0:
        failures.append("no candidate removed, so the run did not exercise DROP")
    if len(unmatched) > UNMATCHED_SHARE * max(kept_total, 1):
        failures.append(f"{len(unmatched)} unmatched echoes, above {UNMATCHED_SHARE:.0%} of {kept_total}")
    if unexplained > (1 - SHARE) * max(kept_total, 1):
        failures.append(f"{unexplained} unmatched echoes without a near tie")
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
