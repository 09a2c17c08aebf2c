#!/usr/bin/env python3
"""Write a dump file from simulated photons and the integer model, to exercise check_accuracy.py.

usage: make_synthetic.py OUT [--seed N] [--points N] [--scene mixed|sun] [--fault none|time|count]

The mixed scene cycles through MULTI_EVENT, COATES and FIRST_PHOTON without correction at low and high ambient
light. The sun scene has only COATES points under strong ambient light.

The records come from lrp_fixed_model.py in place of the design. The faults spoil the records on purpose
(time: one echo in ten moved by 5/16 LSB; count: ECHO_COUNT of one channel in twenty set one lower) so that the
checker can be shown to fail.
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
DEAD_TIME = 160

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


def photons(rng, shots, ambient, surfaces, jitter):
    """Timestamps and shot numbers of every detected photon, with a simple dead time."""
    n = rng.poisson(ambient * TIMESTAMPS * shots)
    times = [rng.uniform(0, TIMESTAMPS, n)]
    shot = [rng.integers(0, shots, n)]
    fire = rng.normal(0, jitter, shots)
    for t, strength, sigma in surfaces:
        m = rng.poisson(strength * shots)
        s = rng.integers(0, shots, m)
        times.append(rng.normal(t, sigma, m) + fire[s])
        shot.append(s)
    times = np.concatenate(times)
    shot = np.concatenate(shot)
    keep = (times >= 0) & (times < TIMESTAMPS)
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


def accumulate(times, shot, cfg, receive):
    """Histogram of one channel after the ingress rules (gate, fold, first photon, saturation)."""
    if cfg.mode == 1:
        first = np.ones(len(times), dtype=bool)
        first[1:] = shot[1:] != shot[:-1]
        times = times[first]
    bins = times >> 5
    residual = times & 31
    if receive:
        if cfg.mode == 1:
            early = bins < cfg.gate_lo
            bins = np.where(early, cfg.gate_lo - 1, bins)
            keep = bins <= cfg.gate_hi
        else:
            keep = (bins >= cfg.gate_lo) & (bins <= cfg.gate_hi)
        bins, residual = bins[keep], residual[keep]
    counts = np.zeros(1024, dtype=np.int64)
    sums = np.zeros(1024, dtype=np.int64)
    for b, rr in zip(bins, residual):
        if counts[b] < 1023:
            counts[b] += 1
            sums[b] += rr
    return counts, sums


def random_config(rng, index, sun):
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--points", type=int, default=12)
    parser.add_argument("--scene", choices=["mixed", "sun"], default="mixed")
    parser.add_argument("--fault", choices=["none", "time", "count"], default="none")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    fault_rng = np.random.default_rng(args.seed + 1)
    sun = args.scene == "sun"

    with open(args.out, "w") as handle:
        handle.write(lrp_dump.MAGIC + "\n")
        for number in range(args.points):
            cfg = random_config(rng, number, sun)
            bright = cfg.mode == 1 and (sun or rng.random() < 0.5)
            counts, sums, records = {}, {}, {}
            for ch in range(lrp_dump.CHANNELS):
                receive = ch < lrp_dump.RECEIVE
                if not receive:
                    ambient = 0.0
                elif sun:
                    ambient = rng.uniform(2e-5, 1e-4)
                else:
                    ambient = rng.uniform(5e-6, 1e-4) if bright else rng.uniform(1e-7, 2e-5)
                surfaces = scene(rng) if receive else [(3200.0, 1.0, 8.0)]
                times, shot = photons(rng, cfg.shots, ambient, surfaces, jitter=4.0)
                counts[ch], sums[ch] = accumulate(times, shot, cfg, receive)
            for ch in range(lrp_dump.RECEIVE):
                flags, bg, echoes = lrp_fixed_model.channel(counts[ch], sums[ch], cfg)
                echoes = list(echoes)
                if args.fault == "time":
                    echoes = [(t + 5, s, w) if fault_rng.random() < 0.1 else (t, s, w) for t, s, w in echoes]
                if args.fault == "count" and echoes and fault_rng.random() < 0.05:
                    echoes = echoes[:-1]
                slots = echoes + [(0, 0, 0)] * (4 - len(echoes))
                records[ch] = (flag_word(flags), len(echoes), bg, slots)
            lrp_dump.write_point(handle, number, cfg, counts, sums, records)
    return 0


if __name__ == "__main__":
    sys.exit(main())
