"""Double-precision model of the channel processing: pile-up, background, filter, echo selection and centroid.

The algorithm is the one of the specification (Processing) with every quantity as a real number. Decisions that
depend only on the raw histogram (bin validity, floor bins, saturation, block inclusion) are the same as in the
design. Counts are in whole counts, times in 1/16 TDC LSB. A zoom point is processed through the page mask of the
channel: buffer bins get time bins segment by segment, and every run of segments is searched on its own.
"""

from dataclasses import dataclass, field

import numpy as np

BINS = 1024
BLOCK = 64
LOCAL_MIN_BINS = 16
SEGMENT = 128
PAGES = 16
BIN16 = 512
C_LIMIT = 65535 / 16
TIME_MAX = (1 << 20) - 1
ZOOM_TIME_MAX = (1 << 21) - 1
COATES_REL = 0.005
COATES_ABS = 0.5


@dataclass
class Echo:
    peak: int
    time16: float
    sig: float
    width: float
    sig_tolerance: float
    alternates: list = field(default_factory=list)
    rank: int = -1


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
    local_rejects: int = 0


@dataclass
class Layout:
    """Time bin of every buffer bin, its run (-1 in an unused segment) and the first bin of every run."""
    tbin: np.ndarray
    run: np.ndarray
    run_first: np.ndarray

    @property
    def used(self):
        return self.run >= 0


def plain_layout():
    return Layout(np.arange(BINS), np.zeros(BINS, dtype=np.int64), np.zeros(BINS, dtype=bool))


def zoom_layout(mask):
    pages = [j for j in range(PAGES) if (mask >> j) & 1]
    if len(pages) > BINS // SEGMENT:
        raise ValueError(f"page mask {mask:#06x} selects more than {BINS // SEGMENT} pages")
    tbin = np.zeros(BINS, dtype=np.int64)
    run = np.full(BINS, -1, dtype=np.int64)
    run_first = np.zeros(BINS, dtype=bool)
    number = -1
    for segment, page in enumerate(pages):
        start = SEGMENT * segment
        if segment == 0 or page != pages[segment - 1] + 1:
            number += 1
            run_first[start] = True
        tbin[start:start + SEGMENT] = SEGMENT * page + np.arange(SEGMENT)
        run[start:start + SEGMENT] = number
    return Layout(tbin, run, run_first)


def fixed_point_error(c, shots):
    """Bound of |c_design - c| from the Coates arithmetic: final rounding, log error and quotient floor."""
    c = np.asarray(c, dtype=np.float64)
    if shots <= 0:
        return np.zeros_like(c)
    # a bin below saturation has D / (D - h) = exp(c / N) <= 256, and a saturated bin is exact
    quotient = np.exp(np.minimum(np.minimum(c, C_LIMIT) / shots, np.log(256.0)))
    return 1 / 32 + shots * 0.75 * 2.0 ** -12 + shots * 2.0 ** -16 * quotient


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


def working_counts(h, cfg, shots):
    h = np.asarray(h, dtype=np.float64)
    if cfg.mode == 1 and cfg.pileup == 1:
        c, sat, d = coates(h, shots)
        return c, sat, d < cfg.ns_floor
    none = np.zeros(BINS, dtype=bool)
    return h.copy(), none, none.copy()


def neighbour(layout, valid, offset):
    """Buffer index b + offset and whether it is a valid bin of the run of b."""
    index = np.arange(BINS) + offset
    inside = (index >= 0) & (index < BINS)
    clipped = np.clip(index, 0, BINS - 1)
    same = inside & (layout.run[clipped] == layout.run) & layout.used
    return clipped, same & valid[clipped]


def run_filter(values, near, taps):
    """Filter output of every bin, reading only valid bins of its own run."""
    f = np.zeros(BINS)
    for k, tap in enumerate(taps):
        index, ok = near[k - 3]
        f += tap * np.where(ok, values[index], 0.0)
    return f


def _edge(v, used, window, side):
    centre = v[3]
    for k in range(1, window + 1):
        i = 3 + side * k
        if not used[i]:
            return float(k - 1)
        if 2 * v[i] < centre:
            return (k - 1) + (2 * v[i - side] - centre) / (2 * (v[i - side] - v[i]))
    return float(window)


def _measure(b, h, r, c, near, layout, bg, cfg, tolerance_of, time_max):
    index = np.array([near[i - 3][0][b] for i in range(7)])
    used = np.array([bool(near[i - 3][1][b]) and abs(i - 3) <= cfg.window for i in range(7)])
    hw = np.where(used, h[index], 0.0)
    rw = np.where(used, r[index], 0.0)
    cw = np.where(used, c[index], 0.0)
    d = np.arange(-3, 4, dtype=np.float64)
    p = int(layout.tbin[b])

    v = np.where(used, cw - bg, 0.0)
    s0 = v.sum()
    if s0 <= 0:
        return None
    if cfg.mode == 0:
        rprime = rw
    else:
        rprime = np.divide(rw * cw, hw, out=np.zeros(7), where=hw > 0)
    moment = np.where(used, 32 * d * cw + rprime - bg * (32 * d + 15.5), 0.0).sum()
    time16 = min(max(BIN16 * p + 16 * moment / s0, 0.0), float(time_max))

    if not used[3] or v[3] <= 0:
        width = 0.0
    else:
        width = BIN16 * (_edge(v, used, cfg.window, 1) + _edge(v, used, cfg.window, -1))
    sig_tolerance = 1.0 + sum(tolerance_of(cw[i]) + tolerance_of(bg) for i in range(7) if used[i])
    return Echo(p, time16, s0, width, sig_tolerance)


def local_levels(c, valid, layout, bg):
    """Level of an entry in every block: B raised to the largest local sum of its own and neighbouring blocks in
    its run, each the sum of a block's valid bins scaled to 64 bins, per bin."""
    blocks = BINS // BLOCK
    means = []
    for lo in range(0, BINS, BLOCK):
        count = int(valid[lo:lo + BLOCK].sum())
        if count < LOCAL_MIN_BINS:
            means.append(None)
        else:
            local_sum = c[lo:lo + BLOCK][valid[lo:lo + BLOCK]].sum() * BLOCK / count
            means.append(local_sum / BLOCK)
    levels = []
    for j in range(blocks):
        level = bg
        for k in (j - 1, j, j + 1):
            if not 0 <= k < blocks or means[k] is None:
                continue
            if k != j and layout.run_first[BLOCK * max(j, k)]:
                continue
            level = max(level, means[k])
        levels.append(level)
    return levels


def channel(h, r, cfg, mask=None, fine_shots=None, coarse_sat=False, every_candidate=False):
    """Process one receive channel from its raw counts h and residual sums r.

    mask is the page mask of a zoom point's channel (None in a point without zoom), fine_shots its N_f. With
    every_candidate all passing entries are measured, not only the ECHOES best-ranked ones.
    """
    h = np.asarray(h, dtype=np.float64)
    r = np.asarray(r, dtype=np.float64)
    zoom = mask is not None
    if zoom:
        shots = fine_shots
        layout = zoom_layout(mask if fine_shots > 0 else 0)
        gate_lo, gate_hi, time_max = cfg.gate_lo, cfg.gate_hi, ZOOM_TIME_MAX
    else:
        shots = cfg.shots
        layout = plain_layout()
        gate_lo, gate_hi, time_max = min(cfg.gate_lo, BINS - 1), min(cfg.gate_hi, BINS - 1), TIME_MAX
    c, sat, floor_hit = working_counts(h, cfg, shots)
    floor_hit &= layout.used
    coates_on = cfg.mode == 1 and cfg.pileup == 1

    def tolerance_of(value):
        return max(COATES_REL * value, COATES_ABS) if coates_on else 0.0

    # validity
    t = layout.tbin
    valid = layout.used & (t >= gate_lo) & (t <= gate_hi) & ~floor_hit
    if zoom and cfg.mode == 1:
        valid &= ~layout.run_first

    # background and threshold
    sums = [c[lo:lo + BLOCK].sum() for lo in range(0, BINS, BLOCK) if valid[lo:lo + BLOCK].all()]
    no_block = not sums
    bg = 0.0 if no_block else min(sums) / BLOCK
    threshold = bg + (cfg.k / 16) * np.sqrt(bg)
    local = getattr(cfg, "local", 0) == 1
    levels = local_levels(c, valid, layout, bg) if local else [bg] * (BINS // BLOCK)

    def threshold_at(b):
        level = levels[b // BLOCK]
        return level + (cfg.k / 16) * np.sqrt(level)

    # matched filter within each run
    near = {offset: neighbour(layout, valid, offset) for offset in range(-3, 5)}
    f = run_filter(c, near, cfg.taps)
    tapsum = sum(cfg.taps)

    # local maxima
    left_index, left_valid = near[-1]
    right_index, right_valid = near[1]
    left_ok = ~left_valid | (f >= f[left_index])
    right_ok = ~right_valid | (f > f[right_index])
    maxima = np.nonzero(valid & (f > 0) & left_ok & right_ok)[0]

    # capture with merge, positions in time bins
    held = []
    for b in maxima:
        b = int(b)
        p = int(t[b])
        close = [e for e in held if p - e[0] <= cfg.pulse_width]
        if close:
            if close[0][1] >= f[b]:
                continue
            held.remove(close[0])
            held.append((p, f[b], b))
        elif len(held) < 8:
            held.append((p, f[b], b))
        else:
            weakest = min(held, key=lambda e: (e[1], -e[0]))
            if f[b] > weakest[1]:
                held.remove(weakest)
                held.append((p, f[b], b))

    # selection, with the entry's own threshold when LOCAL is set
    passing = [e for e in held if e[1] >= threshold_at(e[2]) * tapsum]
    local_rejects = sum(1 for e in held if threshold * tapsum <= e[1] < threshold_at(e[2]) * tapsum)
    passing.sort(key=lambda e: (-e[1], e[0]))
    rank = {b: i for i, (_, _, b) in enumerate(passing)}
    cut = len(passing) if every_candidate else min(len(passing), min(cfg.echoes, 4))
    kept = sorted((p, b) for p, _, b in passing[:cut])

    # decisions the fixed-point rounding can turn
    if coates_on:
        dc = np.where(valid, fixed_point_error(c, shots), 0.0)
        dbg = float(fixed_point_error(bg, shots)) if not no_block else 0.0
    else:
        dc = np.zeros(BINS)
        dbg = 0.0
    df = run_filter(dc, near, cfg.taps)

    # centroid, signal, width
    echoes = []
    dropped = 0
    ambiguous = []
    for p, b in kept:
        echo = _measure(b, h, r, c, near, layout, bg, cfg, tolerance_of, time_max)
        if echo is None:
            dropped += 1
        else:
            echo.rank = rank[b]
            echoes.append(echo)
            # the peak the design takes when the rounding turns a tie with a nearby bin of the run
            for n in range(max(b - cfg.pulse_width, 0), min(b + cfg.pulse_width + 1, BINS)):
                if n != b and valid[n] and layout.run[n] == layout.run[b] and f[n] > 0 and \
                        df[b] + df[n] > 0 and abs(f[n] - f[b]) <= df[b] + df[n]:
                    other = _measure(n, h, r, c, near, layout, bg, cfg, tolerance_of, time_max)
                    if other is not None:
                        echo.alternates.append(other)
        if echo is None or echo.sig <= echo.sig_tolerance:
            ambiguous.append(f"signal of bin {p} near zero")
    dthr = (dbg + (cfg.k / 16) * np.sqrt(dbg) + (cfg.k / 16 + 1) / 1024) * tapsum
    limit = threshold * tapsum
    contenders = [int(b) for b in np.nonzero(valid & (f + df >= limit - dthr))[0]]
    peak_set = {int(b) for b in maxima}
    for b in contenders:
        if b in peak_set and abs(f[b] - limit) <= df[b] + dthr:
            ambiguous.append(f"bin {t[b]} at the threshold")
        n = right_index[b]
        if right_valid[b] and df[b] + df[n] > 0 and abs(f[b] - f[n]) <= df[b] + df[n]:
            ambiguous.append(f"bins {t[b]} and {t[n]} tie as maxima")
    tops = sorted((b for b in contenders if b in peak_set), key=lambda b: f[b])
    for a, b in zip(tops, tops[1:]):
        if df[a] + df[b] > 0 and f[b] - f[a] <= df[a] + df[b]:
            ambiguous.append(f"bins {t[a]} and {t[b]} tie in capture or rank")
    # a level taken from a local sum carries the error of that block's own sum and of its scaling to 64 bins
    if local:
        for b in peak_set:
            level = levels[b // BLOCK]
            if level == bg:
                continue
            dlevel = float(fixed_point_error(level, shots)) if coates_on else 0.0
            dlevel += level / 8192 + 1 / 2048
            dlocal = (dlevel + (cfg.k / 16) * np.sqrt(dlevel) + (cfg.k / 16 + 1) / 1024) * tapsum
            if abs(f[b] - threshold_at(b) * tapsum) <= df[b] + dlocal:
                ambiguous.append(f"bin {t[b]} at its local threshold")

    flags = {
        "saturated": bool((h == 1023).any()) or bool(coarse_sat),
        "no_block": no_block,
        "floor_hit": bool(floor_hit.any()),
        "pileup_sat": bool(sat.any()),
        "echo_dropped": dropped > 0,
        "zoom_short": zoom and fine_shots == 0,
    }
    return Channel(c, valid, bg, tolerance_of(bg), threshold, echoes, dropped, flags, ambiguous, local_rejects)
