#!/usr/bin/env python3
"""Write a dump file from simulated photons and the integer model, to exercise check_accuracy.py.

usage: make_synthetic.py OUT [--seed N] [--points N] [--scene mixed|sun|zoom|zoom_sun] [--fault FAULT]
                         [--lanes LANES]

The mixed scene cycles through MULTI_EVENT, COATES and FIRST_PHOTON without correction at low and high ambient
light. The sun scene has only COATES points under strong ambient light. The zoom scene has zoom points in the same
three modes with surfaces out to 600 m: coarse shots, guard shots and fine shots are simulated, the coarse
histograms go through the pick, the fine events through the page masks, and one point in twelve is a ZOOM_SHORT
point. The zoom_sun scene has only COATES zoom points under strong ambient light. LANES, for scenes of COATES
points only, receives the corrected bins of every channel in the format of the lane monitor, for
check_coates_bins.py.

The records come from lrp_fixed_model.py in place of the design. The faults spoil the records on purpose so that
the checker can be shown to fail:

=======  ========================================================================
time     one echo in ten moved by 5/16 LSB
count    ECHO_COUNT of one channel in twenty set one lower
shots    zoom points corrected with N = SHOTS in place of N_f, in the records and LANES
runs     zoom points processed as one run over all used segments
tbin     zoom points with peak positions in buffer bins instead of time bins
=======  ========================================================================
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import lrp_dump  # noqa: E402
import lrp_fixed_model  # noqa: E402

LSB_PER_BIN = 32
TIMESTAMPS = 1024 * LSB_PER_BIN
ZOOM_TIMESTAMPS = 2048 * LSB_PER_BIN
PAGE_LSB = 128 * LSB_PER_BIN
COARSE_LSB = 64 * LSB_PER_BIN
DEAD_TIME = 160
ZOOM_FAULTS = ("shots", "runs", "tbin")

TAP_SETS = (
    (0, 0, 0, 1, 0, 0, 0, 0),
    (0, 1, 2, 4, 2, 1, 0, 0),
    (0, 0, 3, 5, 3, 0, 0, 0),
    (1, 2, 3, 4, 4, 3, 2, 1),
)


def scene(rng):
    """Surfaces of one channel as (time in LSB, photons per shot, pulse sigma in LSB)."""
    surfaces = []
    for _ in range(rng.integers(0, 5)):
        where = rng.choice(["any", "edge", "pair"], p=[0.8, 0.1, 0.1])
        if where == "edge":
            t = float(rng.choice([rng.uniform(0, 64), rng.uniform(TIMESTAMPS - 64, TIMESTAMPS - 1)]))
        else:
            t = rng.uniform(800, TIMESTAMPS - 100)
        strength = float(np.exp(rng.uniform(np.log(0.05), np.log(4.0))))
        sigma = rng.uniform(6, 30)
        surfaces.append((t, strength, sigma))
        if where == "pair":
            surfaces.append((t + rng.uniform(32, 80), strength * rng.uniform(0.3, 1.0), sigma))
    return surfaces


def zoom_scene(rng, mode):
    """Surfaces out to 600 m, with pairs across page edges, pairs a few coarse bins apart and a cover glass."""
    surfaces = []
    for _ in range(rng.integers(0, 6)):
        where = rng.choice(["any", "page_edge", "coarse_pair", "range_end"], p=[0.55, 0.2, 0.15, 0.1])
        strength = float(np.exp(rng.uniform(np.log(0.05), np.log(4.0))))
        sigma = rng.uniform(6, 30)
        if where == "page_edge":
            t = PAGE_LSB * int(rng.integers(1, 16)) + rng.uniform(-40, 40)
        elif where == "range_end":
            t = float(rng.choice([rng.uniform(800, COARSE_LSB), rng.uniform(ZOOM_TIMESTAMPS - COARSE_LSB,
                                                                             ZOOM_TIMESTAMPS - 100)]))
        else:
            t = rng.uniform(800, ZOOM_TIMESTAMPS - 100)
        surfaces.append((t, strength, sigma))
        if where == "coarse_pair":
            # the weaker surface first, one to five coarse bins ahead
            ahead = t - COARSE_LSB * int(rng.integers(1, 6))
            if ahead > 800:
                surfaces.append((ahead, strength * rng.uniform(0.3, 0.9), sigma))
    if mode == 1 and rng.random() < 0.3:
        surfaces.append((rng.uniform(5, 60), float(rng.uniform(0.5, 3.0)), 8.0))
    return surfaces


def photons(rng, shots, ambient, surfaces, jitter, span=TIMESTAMPS):
    """Timestamps and shot numbers of every detected photon, with a simple dead time."""
    n = rng.poisson(ambient * span * shots)
    times = [rng.uniform(0, span, n)]
    shot = [rng.integers(0, shots, n)]
    fire = rng.normal(0, jitter, shots)
    for t, strength, sigma in surfaces:
        m = rng.poisson(strength * shots)
        s = rng.integers(0, shots, m)
        times.append(rng.normal(t, sigma, m) + fire[s])
        shot.append(s)
    times = np.concatenate(times)
    shot = np.concatenate(shot)
    keep = (times >= 0) & (times < span)
    times, shot = np.floor(times[keep]).astype(np.int64), shot[keep]
    order = np.lexsort((times, shot))
    times, shot = times[order], shot[order]
    alive = np.ones(len(times), dtype=bool)
    last_shot, last_time = -1, -DEAD_TIME
    for i in range(len(times)):
        if shot[i] == last_shot and times[i] - last_time < DEAD_TIME:
            alive[i] = False
            continue
        last_shot, last_time = shot[i], times[i]
    return times[alive], shot[alive]


def first_photons(times, shot):
    first = np.ones(len(times), dtype=bool)
    first[1:] = shot[1:] != shot[:-1]
    return times[first], shot[first]


def accumulate(times, shot, cfg, receive):
    """Histogram of one channel after the ingress rules (gate, fold, first photon, saturation)."""
    if cfg.mode == 1:
        times, shot = first_photons(times, shot)
    bins = times >> 5
    residual = times & 31
    if receive:
        if cfg.mode == 1:
            early = bins < cfg.gate_lo
            bins = np.where(early, cfg.gate_lo - 1, bins)
            keep = bins <= cfg.gate_hi
        else:
            keep = (bins >= cfg.gate_lo) & (bins <= cfg.gate_hi)
    else:
        # reference channels of a zoom point are gated above time bin 1,023
        keep = bins < 1024
    bins, residual = bins[keep], residual[keep]
    counts = np.zeros(1024, dtype=np.int64)
    sums = np.zeros(1024, dtype=np.int64)
    for b, rr in zip(bins, residual):
        if counts[b] < 1023:
            counts[b] += 1
            sums[b] += rr
    return counts, sums


def zoom_channel(times, shot, cfg, zoom_cfg, guard, min_count):
    """Coarse counts, page mask and fine histogram of one receive channel of a zoom point."""
    if cfg.mode == 1:
        times, shot = first_photons(times, shot)
    tbins = lrp_fixed_model.time_bin(times)
    coarse = np.zeros(lrp_fixed_model.COARSE_BINS + 1, dtype=np.int64)
    for t in tbins[shot < zoom_cfg.coarse_shots]:
        b = lrp_fixed_model.coarse_bin(int(t), cfg)
        if b is not None and coarse[b] < 1023:
            coarse[b] += 1
    mask = lrp_fixed_model.pick(coarse[1:], coarse[0], cfg.mode, zoom_cfg.coarse_shots, min_count)
    if zoom_cfg.fine_shots == 0:
        mask = 0

    counts = np.zeros(1024, dtype=np.int64)
    sums = np.zeros(1024, dtype=np.int64)
    fine = shot >= zoom_cfg.coarse_shots + guard
    for t, residual in zip(tbins[fine], times[fine] & 31):
        b = lrp_fixed_model.fine_bin(int(t), cfg, mask)
        if not isinstance(b, str) and counts[b] < 1023:
            counts[b] += 1
            sums[b] += int(residual)
    return counts, sums, mask, bool((coarse == 1023).any())


def random_config(rng, index, sun, zoom=False):
    kind = 1 + index % 2 if sun else index % 4
    if kind == 0:
        mode, pileup, shots = 0, 0, int(rng.choice([8, 32, 64, 256]))
    elif kind == 1:
        mode, pileup, shots = 1, 1, int(rng.choice([32, 64, 128, 256]))
    elif kind == 2:
        mode, pileup, shots = 1, 1, int(rng.integers(8, 257))
    else:
        mode, pileup, shots = 1, 0, int(rng.choice([32, 128]))
    gate_lo = int(rng.choice([0, 24, 64, 130]))
    gate_hi = int(rng.choice([1023, 1023, 959, 1000]))
    if zoom:
        gate_lo = int(rng.choice([0, 24, 64, 130, 300]))
        gate_hi = int(rng.choice([2047, 2047, 1900, 1500, 1023]))
    return lrp_dump.Config(
        shots=shots, mode=mode, pileup=pileup, gate_lo=gate_lo, gate_hi=gate_hi,
        echoes=int(rng.integers(1, 5)), taps=TAP_SETS[index % len(TAP_SETS)], k=int(rng.choice([0x30, 0x50, 0x80])),
        pulse_width=int(rng.integers(1, 5)), window=int(rng.integers(1, 4)), ns_floor=int(rng.choice([1, 4, 16])))


def flag_word(flags):
    word = 0
    for name, value in flags.items():
        if value:
            word |= 1 << lrp_dump.FLAG_BITS[name]
    return word


def random_zoom(rng, index, cfg):
    """Zoom fields of a point: COARSE_SHOTS, MIN_COUNT, N_f after one to three guard shots, or a ZOOM_SHORT point."""
    coarse_shots = int(rng.choice([c for c in (4, 8, 16, 32) if c <= cfg.shots // 2]))
    guard = int(rng.choice([1, 1, 1, 2, 3]))
    fine_shots = cfg.shots - coarse_shots - guard
    if index % 12 == 7:
        fine_shots, guard = 0, cfg.shots - coarse_shots
    min_count = int(rng.choice([1, 2, 4]))
    return lrp_dump.Zoom(coarse_shots, min_count, fine_shots, 0), guard


def fault_layout(fault, mask):
    """Layout of a design that ignores the runs or the time bins of the segments."""
    tbin, run, run_first = lrp_fixed_model.zoom_layout(mask)
    used = run >= 0
    if fault == "runs":
        run = np.where(used, 0, -1)
        run_first = np.zeros_like(run_first)
        run_first[0] = bool(used[0])
    if fault == "tbin":
        tbin = np.arange(len(tbin))
    return tbin, run, run_first


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--points", type=int, default=12)
    parser.add_argument("--scene", choices=["mixed", "sun", "zoom", "zoom_sun"], default="mixed")
    parser.add_argument("--lanes")
    parser.add_argument("--fault", choices=("none", "time", "count") + ZOOM_FAULTS, default="none")
    parser.add_argument("--local", action="store_true", help="set DET_CFG.LOCAL in every point")
    args = parser.parse_args()
    zoomed = args.scene.startswith("zoom")
    sun = args.scene.endswith("sun")
    if args.fault in ZOOM_FAULTS and not zoomed:
        parser.error(f"fault {args.fault} needs a zoom scene")
    if args.lanes and not sun:
        parser.error("--lanes needs a scene of COATES points (sun or zoom_sun)")
    rng = np.random.default_rng(args.seed)
    fault_rng = np.random.default_rng(args.seed + 1)
    lanes = open(args.lanes, "w") if args.lanes else None

    with open(args.out, "w") as handle:
        handle.write(lrp_dump.MAGIC + "\n")
        for number in range(args.points):
            cfg = random_config(rng, number, sun, zoomed)
            cfg.local = int(args.local)
            bright = cfg.mode == 1 and (sun or rng.random() < 0.5)
            zoom, guard = random_zoom(rng, number, cfg) if zoomed else (None, 0)
            counts, sums, records = {}, {}, {}
            masks, coarse_sat = [], 0
            for ch in range(lrp_dump.CHANNELS):
                receive = ch < lrp_dump.RECEIVE
                if not receive:
                    ambient = 0.0
                elif sun and zoomed:
                    ambient = rng.uniform(3e-5, 1.5e-4)
                elif sun:
                    ambient = rng.uniform(2e-5, 1e-4)
                elif zoomed:
                    ambient = rng.uniform(5e-6, 6e-5)
                else:
                    ambient = rng.uniform(5e-6, 1e-4) if bright else rng.uniform(1e-7, 2e-5)
                if not receive:
                    surfaces = [(3200.0, 1.0, 8.0)]
                elif zoomed:
                    surfaces = zoom_scene(rng, cfg.mode)
                else:
                    surfaces = scene(rng)
                span = ZOOM_TIMESTAMPS if zoomed else TIMESTAMPS
                times, shot = photons(rng, cfg.shots, ambient, surfaces, jitter=4.0, span=span)
                if zoomed and receive:
                    counts[ch], sums[ch], mask, saturated = zoom_channel(times, shot, cfg, zoom, guard,
                                                                         zoom.min_count)
                    masks.append(mask)
                    coarse_sat |= int(saturated) << ch
                else:
                    counts[ch], sums[ch] = accumulate(times, shot, cfg, receive)
            if zoomed:
                zoom.masks, zoom.coarse_sat = masks, coarse_sat
            for ch in range(lrp_dump.RECEIVE):
                if zoomed:
                    shots, layout = zoom.fine_shots, None
                    if args.fault == "shots" and shots:
                        shots = cfg.shots
                    if args.fault in ("runs", "tbin"):
                        layout = fault_layout(args.fault, zoom.mask(ch))
                    flags, bg, echoes = lrp_fixed_model.channel(counts[ch], sums[ch], cfg, zoom.mask(ch), shots,
                                                                zoom.saturated(ch), layout)
                else:
                    flags, bg, echoes = lrp_fixed_model.channel(counts[ch], sums[ch], cfg)
                echoes = list(echoes)
                if args.fault == "time":
                    echoes = [(t + 5, s, w) if fault_rng.random() < 0.1 else (t, s, w) for t, s, w in echoes]
                if args.fault == "count" and echoes and fault_rng.random() < 0.05:
                    echoes = echoes[:-1]
                slots = echoes + [(0, 0, 0)] * (4 - len(echoes))
                records[ch] = (flag_word(flags), len(echoes), bg, slots)
                if zoomed:
                    records[ch] += (zoom.fine_shots,)
            lrp_dump.write_point(handle, number, cfg, counts, sums, records, zoom)
            if lanes:
                shots = cfg.shots
                if zoomed and args.fault != "shots":
                    shots = zoom.fine_shots
                for ch in range(lrp_dump.RECEIVE):
                    c, cf, sat, floor_hit = lrp_fixed_model.pileup(counts[ch], shots, 1, 1, cfg.ns_floor)
                    fields = np.stack((counts[ch], c, cf, sat, floor_hit), axis=1).astype(np.int64)
                    lanes.write(f"lane lane{ch % 8} {number} {ch // 8} {cfg.shots} {cfg.mode} {cfg.pileup} 1 "
                                + " ".join(str(int(v)) for v in fields.ravel()) + "\n")
    if lanes:
        lanes.close()
    return 0


if __name__ == "__main__":
    sys.exit(main())
