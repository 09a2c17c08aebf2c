#!/usr/bin/env python3
"""Compare the fixed-point Coates correction with -N ln(1 - h / (N - S)) in double precision.

usage: check_coates.py [--seed N] [--histograms N]

The fixed-point side is lrp_fixed_model.py, written from the arithmetic of the specification. The check covers
every input of the logarithm, every (N, D, h) with 1 <= N <= 256 and 0 <= h < D <= N (N is as low as 1 for the N_f
of a zoom point), and random first-photon histograms, for the working count c and, separately, for the fine count
cf. A deliberately coarse variant must fail the bound of c, which shows that the check can fail.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import lrp_fixed_model  # noqa: E402
import lrp_float_model  # noqa: E402

REL = 0.005
ABS = 0.5
LOG_FRAC = lrp_fixed_model.LOG_OUT_FRAC
LOG_LIMIT = 2.0 ** -(LOG_FRAC + 1) + 2.0 ** -14


def bound(exact):
    return np.maximum(REL * exact, ABS)


def fine_bound(exact, n):
    """Bound of |cf - c| in counts: final rounding, log error and the floor of the quotient."""
    step = 2.0 ** -16 * np.exp(np.asarray(exact, dtype=np.float64) / n)
    return 2.0 ** -9 + n * LOG_LIMIT - n * np.log1p(-step)


def fixed_product(n, d, h, frac=16):
    """p = N y in 2^-16 count for arrays d and h with 0 <= h < d."""
    x = ((d - h) << frac) // d
    return n * lrp_fixed_model.neg_log(x << (16 - frac))


def fixed_c(n, d, h, frac=16):
    """c in counts."""
    return np.minimum((fixed_product(n, d, h, frac) + (1 << 11)) >> 12, lrp_fixed_model.C_MAX) / 16


def fixed_cf(n, d, h):
    """cf in counts."""
    return np.minimum((fixed_product(n, d, h) + (1 << 7)) >> 8, lrp_fixed_model.CF_MAX) / 256


def check_log():
    x = np.arange(1, 65537, dtype=np.int64)
    y = lrp_fixed_model.neg_log(x) / 2.0 ** LOG_FRAC
    error = np.abs(y + np.log(x / 65536))
    worst = int(np.argmax(error))
    print(f"log: all 65,536 inputs, {LOG_FRAC} fractional bits, worst error {error[worst]:.4e} at X = {x[worst]}, "
          f"limit {LOG_LIMIT:.4e}")
    zero_ok = int(lrp_fixed_model.neg_log(np.array([0]))[0]) == (1 << lrp_fixed_model.LOG_OUT_W) - 1
    return bool(error.max() <= LOG_LIMIT) and zero_ok


def grid_cases():
    for n in range(1, 257):
        d, h = np.meshgrid(np.arange(1, n + 1), np.arange(0, n), indexing="ij")
        keep = h < d
        d, h = d[keep].astype(np.int64), h[keep].astype(np.int64)
        yield n, d, h, -n * np.log1p(-h / d)


def check_grid(frac=16, quiet=False):
    worst_ratio, worst_case, cases, over_tight = 0.0, None, 0, 0
    for n, d, h, exact in grid_cases():
        err = np.abs(fixed_c(n, d, h, frac) - exact)
        ratio = err / bound(exact)
        over_tight += int((err > lrp_float_model.fixed_point_error(exact, n)).sum())
        i = int(np.argmax(ratio))
        cases += len(d)
        if ratio[i] > worst_ratio:
            worst_ratio, worst_case = float(ratio[i]), (n, int(d[i]), int(h[i]), float(err[i]), float(exact[i]))
    if not quiet:
        n, d, h, err, exact = worst_case
        print(f"grid c: {cases:,} cases (N, D = N - S, h), worst error {err:.4f} counts at N = {n}, D = {d}, "
              f"h = {h} (c = {exact:.3f}), {worst_ratio:.3f} of the bound; {over_tight} cases above the error bound "
              f"used by check_accuracy.py")
    return worst_ratio <= 1.0, over_tight


def check_grid_fine():
    worst_ratio, worst_case, worst_abs, cases, within = 0.0, None, 0.0, 0, 0
    for n, d, h, exact in grid_cases():
        err = np.abs(fixed_cf(n, d, h) - exact)
        ratio = err / fine_bound(exact, n)
        within += int((err <= 2.0 ** -4).sum())
        worst_abs = max(worst_abs, float(err.max()))
        i = int(np.argmax(ratio))
        cases += len(d)
        if ratio[i] > worst_ratio:
            worst_ratio, worst_case = float(ratio[i]), (n, int(d[i]), int(h[i]), float(err[i]), float(exact[i]))
    n, d, h, err, exact = worst_case
    print(f"grid cf: {cases:,} cases, largest error {worst_abs:.4f} counts, {within / cases:.4%} within 1/16 count; "
          f"worst against |cf - c| <= 2^-9 + N (2^-{LOG_FRAC + 1} + 2^-14) - N ln(1 - 2^-16 exp(c / N)) is "
          f"{err:.4f} counts at N = {n}, D = {d}, h = {h} (c = {exact:.3f}), {worst_ratio:.3f} of that bound")
    return worst_ratio <= 1.0


def first_photon_histogram(rng, shots, gate_lo):
    ambient = float(np.exp(rng.uniform(np.log(1e-6), np.log(3e-4))))
    first = np.full(shots, np.inf)
    for _ in range(rng.integers(0, 4)):
        t, strength, sigma = rng.uniform(0, 32768), rng.uniform(0.05, 3.0), rng.uniform(5, 30)
        hit = rng.random(shots) < 1 - np.exp(-strength)
        first = np.minimum(first, np.where(hit, rng.normal(t, sigma, shots), np.inf))
    first = np.minimum(first, rng.exponential(1 / ambient, shots))
    first = first[(first >= 0) & (first < 32768)]
    bins = np.floor(first).astype(np.int64) >> 5
    if gate_lo > 0:
        bins = np.where(bins < gate_lo, gate_lo - 1, bins)
    return np.bincount(bins, minlength=1024)


def check_histograms(rng, count):
    bins = skipped_sat = skipped_floor = bad = bad_fine = 0
    worst = worst_fine = 0.0
    for _ in range(count):
        shots = int(rng.integers(8, 257))
        gate_lo = int(rng.choice([0, 24, 100]))
        ns_floor = int(rng.choice([0, 1, 8, 32]))
        h = first_photon_histogram(rng, shots, gate_lo)
        c_q, c_f, sat, floor_hit = lrp_fixed_model.pileup(h, shots, 1, 1, ns_floor)
        exact, sat_f, d = lrp_float_model.coates(h, shots)
        if not np.array_equal(sat, sat_f):
            bad += 1
        if (c_q[sat] != lrp_fixed_model.C_MAX).any() or (c_f[sat] != lrp_fixed_model.CF_MAX).any():
            bad += 1
        zero = d <= 0
        if (c_q[zero] != 0).any() or (c_f[zero] != 0).any():
            bad += 1
        use = ~sat & ~floor_hit & ~zero
        skipped_sat += int(sat.sum())
        skipped_floor += int((floor_hit & ~sat & ~zero).sum())
        err = np.abs(c_q[use] / 16 - exact[use])
        ratio = err / bound(exact[use])
        bad += int((ratio > 1).sum())
        worst = max(worst, float(ratio.max()) if len(ratio) else 0.0)
        ratio_fine = np.abs(c_f[use] / 256 - exact[use]) / fine_bound(exact[use], shots)
        bad_fine += int((ratio_fine > 1).sum())
        worst_fine = max(worst_fine, float(ratio_fine.max()) if len(ratio_fine) else 0.0)
        bins += int(use.sum())
    print(f"histograms: {count} random first-photon histograms, {bins:,} bins compared, c worst {worst:.3f} of its "
          f"bound, {bad} failures; cf worst {worst_fine:.3f} of its bound, {bad_fine} failures; left out "
          f"{skipped_sat} saturated and {skipped_floor} floor bins")
    return bad == 0 and bad_fine == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--histograms", type=int, default=2000)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    print(f"bound: |c_fixed - c| <= max({REL:.1%} of c, {ABS} count)")
    results = [check_log()]
    grid_ok, over_tight = check_grid()
    results.append(grid_ok)
    results.append(over_tight == 0)
    results.append(check_grid_fine())
    results.append(check_histograms(rng, args.histograms))

    control_ok, _ = check_grid(frac=8, quiet=True)
    print(f"control: a quotient of 8 fractional bits {'passes' if control_ok else 'fails'} the bound (must fail)")
    results.append(not control_ok)

    if all(results):
        print("TEST PASSED")
        return 0
    print("TEST FAILED")
    return 1


if __name__ == "__main__":
    sys.exit(main())
