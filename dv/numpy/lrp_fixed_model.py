"""Integer model of the pile-up correction, lanes and centroid, written from the specification.

Every quantity is an exact integer (Python int, or NumPy int64 where no value can exceed 2^62). The model serves
check_coates.py and make_synthetic.py. It is not the testbench reference model.
"""

import math

import numpy as np

BINS = 1024
BLOCK = 64
C_MAX = 65535
CF_MAX = (1 << 20) - 1
TIME_MAX = (1 << 20) - 1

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


def valid_bins(cfg, floor_hit):
    b = np.arange(BINS)
    return (b >= cfg.gate_lo) & (b <= cfg.gate_hi) & ~floor_hit


def background(c, floor_hit, cfg):
    """(B, no_block, T) with B and T in 1/1024 count per bin."""
    best = None
    for j in range(BINS // BLOCK):
        lo, hi = BLOCK * j, BLOCK * j + BLOCK - 1
        if lo >= cfg.gate_lo and hi <= cfg.gate_hi and not floor_hit[lo:hi + 1].any():
            total = int(c[lo:hi + 1].sum())
            best = total if best is None else min(best, total)
    if best is None:
        bsum, no_block = 0, True
    else:
        bsum, no_block = best, False
    root = math.isqrt(1024 * bsum)
    return bsum, no_block, bsum + ((cfg.k * root) >> 4)


def filter_output(c, valid, taps):
    masked = np.where(valid, c, 0)
    padded = np.concatenate((np.zeros(3, dtype=np.int64), masked, np.zeros(4, dtype=np.int64)))
    f = np.zeros(BINS, dtype=np.int64)
    for k, tap in enumerate(taps):
        f += int(tap) * padded[k:k + BINS]
    return f


def local_maxima(f, valid):
    found = []
    for b in np.nonzero(valid & (f > 0))[0]:
        b = int(b)
        if b > 0 and valid[b - 1] and not f[b] >= f[b - 1]:
            continue
        if b < BINS - 1 and valid[b + 1] and not f[b] > f[b + 1]:
            continue
        found.append(b)
    return found


def capture(maxima, f, pulse_width, depth=8):
    held = []
    for p in maxima:
        value = f[p]
        near = [e for e in held if p - e[0] <= pulse_width]
        if near:
            if near[0][1] >= value:
                continue
            held.remove(near[0])
            held.append((p, value))
        elif len(held) < depth:
            held.append((p, value))
        else:
            weakest = min(held, key=lambda e: (e[1], -e[0]))
            if value > weakest[1]:
                held.remove(weakest)
                held.append((p, value))
    return held


def select(held, passes, echoes):
    keep = [e for e in held if passes(e[1])]
    keep.sort(key=lambda e: (-e[1], e[0]))
    n = min(len(keep), min(echoes, 4))
    return sorted(p for p, _ in keep[:n])


def detect(h, cfg, pileup_fn=pileup):
    """Shared detection front end. Returns (c, cf, valid, bsum, no_block, thr, peaks, flags)."""
    c, cf, sat, floor_hit = pileup_fn(h, cfg.shots, cfg.mode, cfg.pileup, cfg.ns_floor)
    valid = valid_bins(cfg, floor_hit)
    bsum, no_block, thr = background(c, floor_hit, cfg)
    tapsum = sum(cfg.taps)
    f = filter_output(c, valid, cfg.taps)
    held = capture(local_maxima(f, valid), f, cfg.pulse_width)
    peaks = select(held, lambda value: 64 * int(value) >= thr * tapsum, cfg.echoes)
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


def centroid(p, h, r, cf, valid, bsum, cfg):
    """(dropped, time16, sig, width) of the echo at bin p, from the fine counts cf of the window."""
    used = [False] * 7
    hw, rw, fw = [0] * 7, [0] * 7, [0] * 7
    for i in range(7):
        b = p - 3 + i
        if 0 <= b < BINS and valid[b]:
            hw[i], rw[i], fw[i] = int(h[b]), int(r[b]), int(cf[b])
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
    time16 = min(max(512 * p + z, 0), TIME_MAX)
    sig = min(s0 >> 10, 65535)
    if not used[3] or v[3] <= 0:
        width = 0
    else:
        width = edge(v, used, cfg.window, 1) + edge(v, used, cfg.window, -1)
    return False, time16, sig, width


def channel(h, r, cfg):
    """Record fields of one receive channel: flags dict, bg, list of (time16, sig, width)."""
    h = np.asarray(h, dtype=np.int64)
    r = np.asarray(r, dtype=np.int64)
    _, cf, valid, bsum, no_block, thr, peaks, flags = detect(h, cfg)
    echoes = []
    dropped = False
    for p in peaks:
        gone, time16, sig, width = centroid(p, h, r, cf, valid, bsum, cfg)
        if gone:
            dropped = True
        else:
            echoes.append((time16, sig, width))
    flags["echo_dropped"] = dropped
    return flags, bsum >> 6, echoes
