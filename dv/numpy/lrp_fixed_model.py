"""Integer model of the pile-up correction, lanes and centroid, written from the specification.

Every quantity is an exact integer (Python int, or NumPy int64 where no value can exceed 2^62). The model serves
check_coates.py, check_zoom_rules.py and make_synthetic.py. It is not the testbench reference model. Besides the
lanes it holds the ingress rules of zoom points: coarse bins, the pick and the page mapping of fine events.
"""

import math

import numpy as np

BINS = 1024
BLOCK = 64
LOCAL_MIN_BINS = 16
LOCAL_RECIP_ONE = 524288
C_MAX = 65535
CF_MAX = (1 << 20) - 1
TIME_MAX = (1 << 20) - 1
ZOOM_TIME_MAX = (1 << 21) - 1
COARSE_BINS = 64
PAGES = 16
SEGMENTS = 8
PICK_KEEP = 8

LOG_IN_FRAC = 16
LOG_OUT_FRAC = 16
LOG_OUT_W = 20
LN2_Q16 = 45426
LN2_Q20 = 726817


def log_table():
    base = []
    for i in range(65):
        exact = math.log2(1 + i / 64) * 65536 + 0.5
        if abs(exact - math.floor(exact) - 0.5) < 1e-6 and i not in (0, 64):
            raise ValueError(f"log table entry {i} lies near a rounding tie")
        base.append(math.floor(exact))
    slope = [base[i + 1] - base[i] for i in range(64)]
    return np.array(base[:64], dtype=np.int64), np.array(slope, dtype=np.int64)


LOG_BASE, LOG_SLOPE = log_table()


def neg_log(x, out_frac=LOG_OUT_FRAC, out_w=LOG_OUT_W):
    """y = -ln(x / 2^16) in 2^-out_frac, out_w bits saturating, for an array of integers x (0 to 2^16)."""
    x = np.asarray(x, dtype=np.int64)
    y = np.full(x.shape, (1 << out_w) - 1, dtype=np.int64)
    live = x > 0

    # normalise
    big = x >= (1 << LOG_IN_FRAC)
    _, length = np.frexp(np.where(live, x, 1).astype(np.float64))
    lead = length.astype(np.int64) - 1
    exponent = np.where(big, 0, LOG_IN_FRAC - lead)
    shifted = np.where(big, 0, (np.where(live, x, 1) << np.maximum(exponent, 0)) - (1 << LOG_IN_FRAC))
    mantissa = shifted

    # table and interpolation
    index = mantissa >> 10
    step = mantissa & 1023
    log2_mant = LOG_BASE[index] + ((LOG_SLOPE[index] * step + 512) >> 10)
    ln_mant = (log2_mant * LN2_Q16) >> 12

    # exponent term, rounding, saturation
    z = exponent * LN2_Q20 + (1 << (19 - out_frac)) - ln_mant
    value = z >> (20 - out_frac)
    value = np.minimum(value, (1 << out_w) - 1)
    y[live] = value[live]
    return y


def pileup(h, shots, mode, coates, ns_floor):
    """Working counts c (1/16 count), fine counts cf (1/256 count), c_sat and floor bits of one channel."""
    h = np.asarray(h, dtype=np.int64)
    if mode == 0 or not coates:
        zeros = np.zeros(BINS, dtype=bool)
        return h << 4, h << 8, zeros, zeros.copy()

    running = np.concatenate(([0], np.cumsum(h)[:-1]))
    d = shots - running
    c = np.zeros(BINS, dtype=np.int64)
    cf = np.zeros(BINS, dtype=np.int64)
    sat = (d > 0) & (h >= d)
    work = (d > 0) & (h < d)
    safe_d = np.where(work, d, 1)
    x = ((safe_d - np.where(work, h, 0)) << 16) // safe_d
    product = shots * neg_log(x)
    c[work] = np.minimum((product[work] + (1 << 11)) >> 12, C_MAX)
    cf[work] = np.minimum((product[work] + (1 << 7)) >> 8, CF_MAX)
    c[sat] = C_MAX
    cf[sat] = CF_MAX
    floor_hit = d < ns_floor
    return c, cf, sat, floor_hit


def plain_layout():
    """(tbin, run, run_first) of a point without zoom: one run over the whole buffer."""
    return np.arange(BINS, dtype=np.int64), np.zeros(BINS, dtype=np.int64), np.zeros(BINS, dtype=bool)


def zoom_layout(mask):
    """(tbin, run, run_first) of a channel of a zoom point, run -1 in unused segments."""
    tbin = np.zeros(BINS, dtype=np.int64)
    run = np.full(BINS, -1, dtype=np.int64)
    run_first = np.zeros(BINS, dtype=bool)
    selected = bin(mask).count("1")
    number = -1
    for b in range(BINS):
        segment, offset = b >> 7, b & 127
        if segment >= selected:
            continue
        # page of the segment: the (segment + 1)-th set bit of the mask
        below = mask
        for _ in range(segment):
            below &= below - 1
        page = (below & -below).bit_length() - 1
        continues = segment > 0 and (mask >> (page - 1)) & 1 == 1
        if offset == 0 and not continues:
            number += 1
            run_first[b] = True
        tbin[b] = 128 * page + offset
        run[b] = number
    return tbin, run, run_first


def valid_bins(cfg, floor_hit, layout, zoom):
    tbin, run, run_first = layout
    if zoom:
        gate_lo, gate_hi = cfg.gate_lo, cfg.gate_hi
    else:
        gate_lo, gate_hi = min(cfg.gate_lo, BINS - 1), min(cfg.gate_hi, BINS - 1)
    valid = (run >= 0) & (tbin >= gate_lo) & (tbin <= gate_hi) & ~floor_hit
    if zoom and cfg.mode == 1:
        valid &= ~run_first
    return valid


def background(c, valid, cfg):
    """(B, no_block, T) with B and T in 1/1024 count per bin."""
    best = None
    for j in range(BINS // BLOCK):
        lo, hi = BLOCK * j, BLOCK * j + BLOCK - 1
        if valid[lo:hi + 1].all():
            total = int(c[lo:hi + 1].sum())
            best = total if best is None else min(best, total)
    if best is None:
        bsum, no_block = 0, True
    else:
        bsum, no_block = best, False
    root = math.isqrt(1024 * bsum)
    return bsum, no_block, bsum + ((cfg.k * root) >> 4)


def local_sums(c, valid):
    """U_k of every block, None where fewer than 16 bins are valid."""
    sums = []
    for lo in range(0, BINS, BLOCK):
        count = int(valid[lo:lo + BLOCK].sum())
        if count < LOCAL_MIN_BINS:
            sums.append(None)
            continue
        total = int(c[lo:lo + BLOCK][valid[lo:lo + BLOCK]].sum())
        sums.append((total * (LOCAL_RECIP_ONE // count) + 4096) >> 13)
    return sums


def local_threshold(sums, run_first, bsum, k, b):
    """T_e of the entry at buffer bin b from B and the local sums of its own and neighbouring blocks in its run."""
    j = b // BLOCK
    level = bsum
    for n in (j - 1, j, j + 1):
        if not 0 <= n < BINS // BLOCK or sums[n] is None:
            continue
        if n != j and run_first[BLOCK * max(j, n)]:
            continue
        level = max(level, sums[n])
    return level + ((k * math.isqrt(1024 * level)) >> 4)


def seen(b, offset, valid, run):
    """Bin b + offset is a valid bin of the run of b."""
    n = b + offset
    return 0 <= n < BINS and run[b] >= 0 and run[n] == run[b] and bool(valid[n])


def filter_output(c, valid, taps, run):
    """Filter output, each run of bins filtered on its own with zeros beyond its ends."""
    f = np.zeros(BINS, dtype=np.int64)
    masked = np.where(valid, c, 0).astype(np.int64)
    for number in range(int(run.max()) + 1):
        span = np.flatnonzero(run == number)
        lo, hi = int(span[0]), int(span[-1]) + 1
        padded = np.concatenate((np.zeros(3, dtype=np.int64), masked[lo:hi], np.zeros(4, dtype=np.int64)))
        for k, tap in enumerate(taps):
            f[lo:hi] += int(tap) * padded[k:k + hi - lo]
    return f


def local_maxima(f, valid, run):
    found = []
    for b in np.nonzero(valid & (f > 0))[0]:
        b = int(b)
        if seen(b, -1, valid, run) and not f[b] >= f[b - 1]:
            continue
        if seen(b, 1, valid, run) and not f[b] > f[b + 1]:
            continue
        found.append(b)
    return found


def capture(maxima, f, pulse_width, tbin, depth=8):
    """Held entries (time bin, f, buffer bin)."""
    held = []
    for b in maxima:
        p, value = int(tbin[b]), f[b]
        near = [e for e in held if p - e[0] <= pulse_width]
        if near:
            if near[0][1] >= value:
                continue
            held.remove(near[0])
            held.append((p, value, b))
        elif len(held) < depth:
            held.append((p, value, b))
        else:
            weakest = min(held, key=lambda e: (e[1], -e[0]))
            if value > weakest[1]:
                held.remove(weakest)
                held.append((p, value, b))
    return held


def select(held, passes, echoes):
    """Buffer bins of the kept entries in ascending order."""
    keep = [e for e in held if passes(e)]
    keep.sort(key=lambda e: (-e[1], e[0]))
    n = min(len(keep), min(echoes, 4))
    return [b for _, _, b in sorted(keep[:n])]


def detect(h, cfg, shots, layout, zoom):
    """Shared detection front end. Returns (c, cf, valid, bsum, no_block, thr, peaks, flags)."""
    c, cf, sat, floor_hit = pileup(h, shots, cfg.mode, cfg.pileup, cfg.ns_floor)
    floor_hit &= layout[1] >= 0
    valid = valid_bins(cfg, floor_hit, layout, zoom)
    bsum, no_block, thr = background(c, valid, cfg)
    tapsum = sum(cfg.taps)
    f = filter_output(c, valid, cfg.taps, layout[1])
    held = capture(local_maxima(f, valid, layout[1]), f, cfg.pulse_width, layout[0])
    if getattr(cfg, "local", 0) == 1:
        sums = local_sums(c, valid)
        limits = {b: local_threshold(sums, layout[2], bsum, cfg.k, b) for _, _, b in held}
    else:
        limits = {b: thr for _, _, b in held}
    peaks = select(held, lambda e: 64 * int(e[1]) >= limits[e[2]] * tapsum, cfg.echoes)
    flags = {
        "saturated": bool((np.asarray(h) == 1023).any()),
        "no_block": no_block,
        "floor_hit": bool(floor_hit.any()),
        "pileup_sat": bool(sat.any()),
    }
    return c, cf, valid, bsum, no_block, thr, peaks, flags


def residual_term(r, h, cf, mode):
    """r'_f in 1/256 count times LSB."""
    if mode == 0:
        return 256 * r
    if h == 0:
        mean = 0
    elif r >= 32 * h:
        mean = 2047
    else:
        mean = (64 * r) // h
    return (mean * cf) // 64


def edge(v, used, window, side):
    centre = v[3]
    for k in range(1, window + 1):
        i = 3 + side * k
        if not used[i]:
            return 512 * (k - 1)
        if 2 * v[i] < centre:
            a = 2 * v[i - side] - centre
            b = 2 * (v[i - side] - v[i])
            return 512 * (k - 1) + (512 * a) // b
    return 512 * window


def centroid(b, h, r, cf, valid, bsum, cfg, layout, time_max=TIME_MAX):
    """(dropped, time16, sig, width) of the echo at buffer bin b, from the fine counts cf of the window."""
    tbin, run, _ = layout
    used = [False] * 7
    hw, rw, fw = [0] * 7, [0] * 7, [0] * 7
    for i in range(7):
        if seen(b, i - 3, valid, run):
            n = b - 3 + i
            hw[i], rw[i], fw[i] = int(h[n]), int(r[n]), int(cf[n])
            used[i] = abs(i - 3) <= cfg.window
    v = [4 * fw[i] - bsum if used[i] else 0 for i in range(7)]
    s0 = sum(v)
    if s0 <= 0:
        return True, 0, 0, 0
    dsum = sum((i - 3) * fw[i] for i in range(7) if used[i])
    msum = sum(64 * (i - 3) + 31 for i in range(7) if used[i])
    rsum = sum(residual_term(rw[i], hw[i], fw[i], cfg.mode) for i in range(7) if used[i])
    s1x2 = 256 * dsum + 8 * rsum - msum * bsum
    j = max(0, s0.bit_length() - 22)
    divisor = s0 >> j
    mag = (((8 * abs(s1x2)) >> j) + (divisor >> 1)) // divisor
    z = -mag if s1x2 < 0 else mag
    time16 = min(max(512 * int(tbin[b]) + z, 0), time_max)
    sig = min(s0 >> 10, 65535)
    if not used[3] or v[3] <= 0:
        width = 0
    else:
        width = edge(v, used, cfg.window, 1) + edge(v, used, cfg.window, -1)
    return False, time16, sig, width


def channel(h, r, cfg, mask=None, fine_shots=0, coarse_sat=False, layout=None):
    """Record fields of one receive channel: flags dict, bg, list of (time16, sig, width).

    mask is the page mask of a zoom point's channel (None without zoom) and fine_shots its N_f. layout replaces
    the one of the mask, to plant faults.
    """
    h = np.asarray(h, dtype=np.int64)
    r = np.asarray(r, dtype=np.int64)
    zoom = mask is not None
    shots = fine_shots if zoom else cfg.shots
    if layout is None:
        layout = zoom_layout(mask if fine_shots else 0) if zoom else plain_layout()
    _, cf, valid, bsum, no_block, thr, peaks, flags = detect(h, cfg, shots, layout, zoom)
    echoes = []
    dropped = False
    for b in peaks:
        gone, time16, sig, width = centroid(b, h, r, cf, valid, bsum, cfg, layout,
                                            ZOOM_TIME_MAX if zoom else TIME_MAX)
        if gone:
            dropped = True
        else:
            echoes.append((time16, sig, width))
    flags["echo_dropped"] = dropped
    flags["saturated"] |= bool(coarse_sat)
    flags["zoom_short"] = zoom and fine_shots == 0
    return flags, bsum >> 6, echoes


# zoom ingress and pick

def time_bin(ts):
    """Time bin of a 16-bit timestamp in a zoom point."""
    return ts >> 5


def coarse_bin(tbin, cfg):
    """Buffer bin of a coarse-phase receive event (0 the coarse fold bin), or None when gated."""
    if tbin > cfg.gate_hi:
        return None
    if tbin < cfg.gate_lo:
        return 0 if cfg.mode == 1 else None
    return (tbin >> 5) + 1


def ranked_candidates(coarse, fold, mode, coarse_shots, min_count):
    """Kept coarse candidates (k, h or h', D) in rank order, at most eight."""
    h = [int(x) for x in coarse]
    found = []
    running = int(fold) if mode == 1 else 0
    for k in range(COARSE_BINS):
        d = coarse_shots - running
        running += h[k]
        if h[k] < max(min_count, 1):
            continue
        if k > 0 and h[k] < h[k - 1]:
            continue
        if k < COARSE_BINS - 1 and h[k] <= h[k + 1]:
            continue
        if mode == 1 and d <= 0:
            continue
        found.append((k, min(h[k], d) if mode == 1 else h[k], d))

    # insertion in front of the first lower-ranked entry keeps the earlier bin first on an equal rank
    ranked = []
    for k, value, d in found:
        at = len(ranked)
        for i, (_, value_i, d_i) in enumerate(ranked):
            if (value * d_i > value_i * d) if mode == 1 else (value > value_i):
                at = i
                break
        ranked.insert(at, (k, value, d))
    return ranked[:PICK_KEEP]


def place(ranked):
    mask = 0
    for k, _, _ in ranked:
        page = k >> 2
        need = 1 << page
        if k & 3 == 0 and page > 0:
            need |= 1 << (page - 1)
        if k & 3 == 3 and page < PAGES - 1:
            need |= 1 << (page + 1)
        if bin(mask | need).count("1") <= SEGMENTS:
            mask |= need
    return mask


def pick(coarse, fold, mode, coarse_shots, min_count):
    """Page mask from the 64 coarse counts and the coarse fold count of a channel."""
    return place(ranked_candidates(coarse, fold, mode, coarse_shots, min_count))


def fine_bin(tbin, cfg, mask):
    """Buffer bin of a fine-phase receive event, 'gated' (rules 6 and 7) or 'out' (rule 13)."""
    if tbin > cfg.gate_hi or (cfg.mode == 0 and tbin < cfg.gate_lo):
        return "gated"
    page = tbin >> 7
    selected = (mask >> page) & 1 == 1
    if cfg.mode == 1 and (tbin < cfg.gate_lo or not selected) and mask >> page:
        # fold bin of the run of the lowest selected page at or above the page of the event
        target = page
        while not (mask >> target) & 1:
            target += 1
        segment = bin(mask & ((1 << target) - 1)).count("1")
        while segment > 0 and (mask >> (target - 1)) & 1:
            target -= 1
            segment -= 1
        return 128 * segment
    if selected:
        return 128 * bin(mask & ((1 << page) - 1)).count("1") + (tbin & 127)
    return "out"
