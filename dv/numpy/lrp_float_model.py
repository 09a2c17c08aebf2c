"""Double-precision model of the channel processing: pile-up, background, filter, echo selection and centroid.

The algorithm is the one of the specification (Processing) with every quantity as a real number. Decisions that
depend only on the raw histogram (bin validity, floor bins, saturation, block inclusion) are the same as in the
design. Counts are in whole counts, times in 1/16 TDC LSB.
"""

from dataclasses import dataclass

import numpy as np

BINS = 1024
BLOCK = 64
BIN16 = 512
C_LIMIT = 65535 / 16
TIME_MAX = (1 << 20) - 1
COATES_REL = 0.005
COATES_ABS = 0.5


@dataclass
class Echo:
    peak: int
    time16: float
    sig: float
    width: float
    sig_tolerance: float


@dataclass
class Channel:
    c: np.ndarray
    valid: np.ndarray
    bg: float
    bg_tolerance: float
    threshold: float
    echoes: list
    dropped: int
    flags: dict
    ambiguous: list


def fixed_point_error(c, shots):
    """Bound of |c_design - c| from the Coates arithmetic: final rounding, log error and quotient floor."""
    c = np.asarray(c, dtype=np.float64)
    return 1 / 32 + shots * 0.75 * 2.0 ** -12 + shots * 2.0 ** -16 * np.exp(np.minimum(c, C_LIMIT) / shots)


def coates(h, shots):
    """c = -N ln(1 - h / (N - S)), with c_sat and the D = N - S of every bin."""
    h = np.asarray(h, dtype=np.float64)
    running = np.concatenate(([0.0], np.cumsum(h)[:-1]))
    d = shots - running
    c = np.zeros(BINS)
    sat = (d > 0) & (h >= d)
    work = (d > 0) & (h < d)
    c[work] = -shots * np.log1p(-h[work] / d[work])
    c[sat] = C_LIMIT
    return np.minimum(c, C_LIMIT), sat, d


def working_counts(h, cfg):
    h = np.asarray(h, dtype=np.float64)
    if cfg.mode == 1 and cfg.pileup == 1:
        c, sat, d = coates(h, cfg.shots)
        return c, sat, d < cfg.ns_floor
    none = np.zeros(BINS, dtype=bool)
    return h.copy(), none, none.copy()


def _edge(v, used, window, side):
    centre = v[3]
    for k in range(1, window + 1):
        i = 3 + side * k
        if not used[i]:
            return float(k - 1)
        if 2 * v[i] < centre:
            return (k - 1) + (2 * v[i - side] - centre) / (2 * (v[i - side] - v[i]))
    return float(window)


def _measure(p, h, r, c, valid, bg, cfg, tolerance_of):
    used = np.zeros(7, dtype=bool)
    bins = np.arange(p - 3, p + 4)
    inside = (bins >= 0) & (bins < BINS)
    used[inside] = valid[bins[inside]]
    used &= np.abs(np.arange(-3, 4)) <= cfg.window
    hw = np.where(used, h[np.clip(bins, 0, BINS - 1)], 0.0)
    rw = np.where(used, r[np.clip(bins, 0, BINS - 1)], 0.0)
    cw = np.where(used, c[np.clip(bins, 0, BINS - 1)], 0.0)
    d = np.arange(-3, 4, dtype=np.float64)

    v = np.where(used, cw - bg, 0.0)
    s0 = v.sum()
    if s0 <= 0:
        return None
    if cfg.mode == 0:
        rprime = rw
    else:
        rprime = np.divide(rw * cw, hw, out=np.zeros(7), where=hw > 0)
    moment = np.where(used, 32 * d * cw + rprime - bg * (32 * d + 15.5), 0.0).sum()
    time16 = min(max(BIN16 * p + 16 * moment / s0, 0.0), float(TIME_MAX))

    if not used[3] or v[3] <= 0:
        width = 0.0
    else:
        width = BIN16 * (_edge(v, used, cfg.window, 1) + _edge(v, used, cfg.window, -1))
    sig_tolerance = 1.0 + sum(tolerance_of(cw[i]) + tolerance_of(bg) for i in range(7) if used[i])
    return Echo(p, time16, s0, width, sig_tolerance)


def channel(h, r, cfg):
    """Process one receive channel from its raw counts h and residual sums r."""
    h = np.asarray(h, dtype=np.float64)
    r = np.asarray(r, dtype=np.float64)
    c, sat, floor_hit = working_counts(h, cfg)
    coates_on = cfg.mode == 1 and cfg.pileup == 1

    def tolerance_of(value):
        return max(COATES_REL * value, COATES_ABS) if coates_on else 0.0

    # validity
    b = np.arange(BINS)
    valid = (b >= cfg.gate_lo) & (b <= cfg.gate_hi) & ~floor_hit

    # background and threshold
    sums = []
    for j in range(BINS // BLOCK):
        lo, hi = BLOCK * j, BLOCK * j + BLOCK - 1
        if lo >= cfg.gate_lo and hi <= cfg.gate_hi and not floor_hit[lo:hi + 1].any():
            sums.append(c[lo:hi + 1].sum())
    no_block = not sums
    bg = 0.0 if no_block else min(sums) / BLOCK
    threshold = bg + (cfg.k / 16) * np.sqrt(bg)

    # matched filter
    masked = np.where(valid, c, 0.0)
    padded = np.concatenate((np.zeros(3), masked, np.zeros(4)))
    f = np.zeros(BINS)
    for k, tap in enumerate(cfg.taps):
        f += tap * padded[k:k + BINS]
    tapsum = sum(cfg.taps)

    # local maxima
    left = np.concatenate(([-np.inf], f[:-1]))
    right = np.concatenate((f[1:], [-np.inf]))
    left_ok = ~np.concatenate(([False], valid[:-1])) | (f >= left)
    right_ok = ~np.concatenate((valid[1:], [False])) | (f > right)
    maxima = np.nonzero(valid & (f > 0) & left_ok & right_ok)[0]

    # capture with merge
    held = []
    for p in maxima:
        p = int(p)
        near = [e for e in held if p - e[0] <= cfg.pulse_width]
        if near:
            if near[0][1] >= f[p]:
                continue
            held.remove(near[0])
            held.append((p, f[p]))
        elif len(held) < 8:
            held.append((p, f[p]))
        else:
            weakest = min(held, key=lambda e: (e[1], -e[0]))
            if f[p] > weakest[1]:
                held.remove(weakest)
                held.append((p, f[p]))

    # selection
    passing = [e for e in held if e[1] >= threshold * tapsum]
    passing.sort(key=lambda e: (-e[1], e[0]))
    kept = sorted(p for p, _ in passing[:min(len(passing), min(cfg.echoes, 4))])

    # centroid, signal, width
    echoes = []
    dropped = 0
    ambiguous = []
    for p in kept:
        echo = _measure(p, h, r, c, valid, bg, cfg, tolerance_of)
        if echo is None:
            dropped += 1
        else:
            echoes.append(echo)
        if echo is None or echo.sig <= echo.sig_tolerance:
            ambiguous.append(f"signal of bin {p} near zero")

    # decisions the fixed-point rounding can turn
    if coates_on:
        dc = np.where(valid, fixed_point_error(c, cfg.shots), 0.0)
        dbg = float(fixed_point_error(bg, cfg.shots)) if not no_block else 0.0
    else:
        dc = np.zeros(BINS)
        dbg = 0.0
    padded = np.concatenate((np.zeros(3), dc, np.zeros(4)))
    df = np.zeros(BINS)
    for k, tap in enumerate(cfg.taps):
        df += tap * padded[k:k + BINS]
    dthr = (dbg + (cfg.k / 16) * np.sqrt(dbg) + (cfg.k / 16 + 1) / 1024) * tapsum
    limit = threshold * tapsum
    contenders = [int(b) for b in np.nonzero(valid & (f + df >= limit - dthr))[0]]
    peak_set = {int(b) for b in maxima}
    for b in contenders:
        if b in peak_set and abs(f[b] - limit) <= df[b] + dthr:
            ambiguous.append(f"bin {b} at the threshold")
        if b + 1 < BINS and valid[b + 1] and df[b] + df[b + 1] > 0 and abs(f[b] - f[b + 1]) <= df[b] + df[b + 1]:
            ambiguous.append(f"bins {b} and {b + 1} tie as maxima")
    tops = sorted((b for b in contenders if b in peak_set), key=lambda b: f[b])
    for a, b in zip(tops, tops[1:]):
        if df[a] + df[b] > 0 and f[b] - f[a] <= df[a] + df[b]:
            ambiguous.append(f"bins {a} and {b} tie in capture or rank")

    flags = {
        "saturated": bool((h == 1023).any()),
        "no_block": no_block,
        "floor_hit": bool(floor_hit.any()),
        "pileup_sat": bool(sat.any()),
        "echo_dropped": dropped > 0,
    }
    return Channel(c, valid, bg, tolerance_of(bg), threshold, echoes, dropped, flags, ambiguous)
