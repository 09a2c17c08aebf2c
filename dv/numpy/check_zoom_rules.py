#!/usr/bin/env python3
"""Check the zoom rules of both NumPy models on cases worked out by hand from the specification.

usage: check_zoom_rules.py

Covers the coarse bins, the pick (candidates, rank, eight kept, placement and skips), the page mapping of fine
events, the layout of the buffer (time bins, runs and fold bins) and the processing of a zoom channel (runs
searched apart, an echo across two consecutive pages, N_f in the Coates correction, ZOOM_SHORT). Prints one line
per case and 'TEST PASSED' only when every case holds.
"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import lrp_dump  # noqa: E402
import lrp_fixed_model as fixed  # noqa: E402
import lrp_float_model as double  # noqa: E402

MULTI, FIRST = 0, 1


def config(mode=MULTI, pileup=0, gate_lo=0, gate_hi=2047, shots=32, taps=(0, 0, 0, 1, 0, 0, 0, 0), k=0,
           pulse_width=2, window=3, echoes=4, ns_floor=1):
    return lrp_dump.Config(shots=shots, mode=mode, pileup=pileup, gate_lo=gate_lo, gate_hi=gate_hi, echoes=echoes,
                           taps=taps, k=k, pulse_width=pulse_width, window=window, ns_floor=ns_floor)


def coarse(**counts):
    h = [0] * 64
    for name, value in counts.items():
        h[int(name[1:])] = value
    return h


def pages(*numbers):
    return sum(1 << n for n in numbers)


failures = []


def expect(name, got, want):
    ok = got == want
    print(f"{'ok  ' if ok else 'FAIL'} {name}: {got}" + ("" if ok else f", expected {want}"))
    if not ok:
        failures.append(name)


def check_coarse_bins():
    multi = config(gate_lo=24, gate_hi=1500)
    first = config(mode=FIRST, gate_lo=24, gate_hi=1500)
    expect("coarse: MULTI_EVENT below GATE_LO is gated", fixed.coarse_bin(10, multi), None)
    expect("coarse: FIRST_PHOTON below GATE_LO goes to the fold bin", fixed.coarse_bin(10, first), 0)
    expect("coarse: time bin 24 in coarse bin 0, held at bin 1", fixed.coarse_bin(24, multi), 1)
    expect("coarse: time bin 1,500 in coarse bin 46", fixed.coarse_bin(1500, first), 47)
    expect("coarse: above GATE_HI is gated", fixed.coarse_bin(1501, first), None)
    expect("coarse: time bin 2,047 in coarse bin 63", fixed.coarse_bin(2047, config()), 64)


def check_pick():
    # a pedestrian at coarse bin 15 ahead of a wall at 19 keeps both
    expect("pick: weaker surface four coarse bins ahead", fixed.pick(coarse(k15=30, k19=90), 0, MULTI, 8, 4),
           pages(3, 4, 5))
    expect("pick: coarse bins 0, 4 and 63 at the range ends", fixed.pick(coarse(k0=5, k4=6, k63=7), 0, MULTI, 8, 1),
           pages(0, 1, 15))

    # four two-page candidates fill the mask, a fifth and a one-page sixth are skipped, a seventh on a selected
    # page adds nothing
    h = coarse(k3=50, k11=40, k19=30, k27=20, k35=10, k45=9, k5=8)
    expect("pick: candidates that do not fit are skipped", fixed.pick(h, 0, MULTI, 8, 1), pages(*range(8)))

    # eight candidates on pages 0 to 3; the ninth would add pages 9 and 10 but is not kept
    ladder = dict(k0=20, k2=19, k4=18, k6=17, k8=16, k10=15, k12=14, k14=13)
    expect("pick: only eight candidates kept", fixed.pick(coarse(**ladder, k40=12), 0, MULTI, 8, 1), pages(0, 1, 2, 3))
    even = {name: 10 for name in ladder}
    expect("pick: equal rank keeps the earlier bin", fixed.pick(coarse(**even, k40=10), 0, MULTI, 8, 1),
           pages(0, 1, 2, 3))
    even["k14"] = 9
    expect("pick: the ninth candidate drops out", fixed.pick(coarse(**even, k40=10), 0, MULTI, 8, 1),
           pages(0, 1, 2, 3, 9, 10))

    # plateau, MIN_COUNT and h >= 1
    expect("pick: plateau takes its last bin", fixed.pick(coarse(k5=4, k6=4), 0, MULTI, 8, 4), pages(1))
    expect("pick: MIN_COUNT above the count", fixed.pick(coarse(k5=4, k6=4), 0, MULTI, 8, 5), 0)
    expect("pick: MIN_COUNT 0 still needs a count", fixed.pick(coarse(), 0, MULTI, 8, 0), 0)

    # FIRST_PHOTON: N_c = 16, h_f = 2, bin 20 (3 of D = 4) outranks bin 3 (10 of D = 14), 42 > 40
    ranked = fixed.ranked_candidates(coarse(k3=10, k20=3), 2, FIRST, 16, 1)
    expect("pick: FIRST_PHOTON ranks by h' / D", [(k, v, d) for k, v, d in ranked], [(20, 3, 4), (3, 10, 14)])
    ranked = fixed.ranked_candidates(coarse(k3=10, k20=3), 2, MULTI, 16, 1)
    expect("pick: MULTI_EVENT ranks by count", [k for k, _, _ in ranked], [3, 20])
    expect("pick: h' = min(h, D)", fixed.ranked_candidates(coarse(k9=12), 6, FIRST, 16, 1), [(9, 10, 10)])

    # FIRST_PHOTON: N_c = 8, h_f = 5, bin 10 has D = 8 - 5 - 3 = 0; the fold bin is not a neighbour of bin 0
    expect("pick: D <= 0 is no candidate", fixed.pick(coarse(k2=3, k10=2), 5, FIRST, 8, 1), pages(0))
    expect("pick: MULTI_EVENT ignores the fold bin", fixed.pick(coarse(k2=3, k10=2), 5, MULTI, 8, 1), pages(0, 2))
    expect("pick: fold bin is not a neighbour of coarse bin 0", fixed.pick(coarse(k0=2), 9, FIRST, 16, 1), pages(0))


def check_mapping():
    mask = pages(2, 3, 7)
    multi = config()
    first = config(mode=FIRST)
    cases = [
        ("page 2 offset 44 in segment 0", multi, 300, 44),
        ("page 3 offset 16 in segment 1", multi, 400, 144),
        ("page 7 offset 4 in segment 2", multi, 900, 260),
        ("MULTI_EVENT unselected page 4 is out", multi, 600, "out"),
        ("MULTI_EVENT page 0 below every selected page is out", multi, 10, "out"),
        ("above the highest selected page is out", multi, 1100, "out"),
        ("FIRST_PHOTON page 4 folds into the run of page 7", first, 600, 256),
        ("FIRST_PHOTON page 0 folds into the run of pages 2 and 3", first, 10, 0),
        ("FIRST_PHOTON above the highest selected page is out", first, 1100, "out"),
        ("fold bin takes its own time bin", first, 256, 0),
        ("bin 0 of a continuing segment is ordinary", first, 384, 128),
        ("FIRST_PHOTON below GATE_LO on a selected page folds", config(mode=FIRST, gate_lo=310), 300, 0),
        ("FIRST_PHOTON fold bin is in the first segment of the run", config(mode=FIRST, gate_lo=450), 400, 0),
        ("MULTI_EVENT below GATE_LO is gated", config(gate_lo=310), 300, "gated"),
        ("GATE_HI itself is mapped", config(gate_hi=1000), 1000, 360),
        ("above GATE_HI is gated", config(mode=FIRST, gate_hi=1000), 1001, "gated"),
    ]
    for name, cfg, tbin, want in cases:
        expect(f"mapping: {name}", fixed.fine_bin(tbin, cfg, mask), want)
    expect("mapping: no selected page, FIRST_PHOTON", fixed.fine_bin(10, first, 0), "out")
    expect("mapping: time bin of timestamp 0xFFFF", fixed.time_bin(0xFFFF), 2047)


def check_layouts():
    for label, layout in (("integer", fixed.zoom_layout), ("double", double.zoom_layout)):
        got = layout(pages(2, 3, 7))
        tbin, run, first = (got.tbin, got.run, got.run_first) if label == "double" else got
        picks = [0, 127, 128, 255, 256, 383]
        expect(f"layout {label}: time bins of pages 2, 3 and 7", [int(tbin[b]) for b in picks],
               [256, 383, 384, 511, 896, 1023])
        expect(f"layout {label}: runs", [int(run[b]) for b in (0, 255, 256, 383, 384, 1023)], [0, 0, 1, 1, -1, -1])
        expect(f"layout {label}: fold bins", [int(b) for b in np.flatnonzero(first)], [0, 256])
        got = layout(0xFF00)
        tbin, run, first = (got.tbin, got.run, got.run_first) if label == "double" else got
        expect(f"layout {label}: pages 8 to 15 in one run", (int(tbin[0]), int(tbin[1023]), int(run.max()),
                                                              int(first.sum())), (1024, 2047, 0, 1))
        got = layout(pages(0, 15))
        tbin, run, first = (got.tbin, got.run, got.run_first) if label == "double" else got
        expect(f"layout {label}: pages 0 and 15", (int(tbin[128]), int(run[128]), int(first.sum())), (1920, 1, 2))


def channels(h, r, cfg, mask, fine_shots):
    """Echo times and flags of both models."""
    flags, _, echoes = fixed.channel(h, r, cfg, mask, fine_shots, False)
    model = double.channel(h, r, cfg, mask, fine_shots, False)
    return [t for t, _, _ in echoes], [float(e.time16) for e in model.echoes], flags, model


def check_processing():
    zeros = np.zeros(1024, dtype=np.int64)

    # runs are searched apart: bin 255 (time bin 511) ends run 0 and bin 256 (time bin 896) starts run 1
    h = zeros.copy()
    h[255] = h[256] = 10
    ints, reals, _, model = channels(h, zeros, config(), pages(2, 3, 7), 20)
    expect("processing: echoes on both sides of a run boundary, integer", ints, [511 * 512, 896 * 512])
    expect("processing: echoes on both sides of a run boundary, double", reals, [511 * 512, 896 * 512])
    expect("processing: MULTI_EVENT validity", [bool(model.valid[b]) for b in (0, 128, 256, 383, 384)],
           [True, True, True, True, False])

    # FIRST_PHOTON echo across pages 2 and 3: bin 128 is ordinary, centroid 384 - 1/2 bin
    h = zeros.copy()
    h[127] = h[128] = 6
    ints, reals, _, model = channels(h, zeros, config(mode=FIRST), pages(2, 3), 20)
    expect("processing: echo across consecutive pages, integer", ints, [384 * 512 - 256])
    expect("processing: echo across consecutive pages, double", reals, [384 * 512 - 256])
    expect("processing: FIRST_PHOTON fold bins invalid", [bool(model.valid[b]) for b in (0, 1, 128, 256)],
           [False, True, True, False])

    # COATES with N_f = 10: h = 5 at D = 10 gives c = 10 ln 2, 111/16 in the integer model
    h = zeros.copy()
    h[5] = 5
    c, cf, _, _ = fixed.pileup(h, 10, FIRST, 1, 1)
    expect("processing: Coates with N_f, integer c and cf", (int(c[5]), int(cf[5])), (111, 1774))
    model = double.channel(h, zeros, config(mode=FIRST, pileup=1, shots=32), pages(4), 10, False)
    expect("processing: Coates with N_f, double c", round(float(model.c[5]), 6), round(10 * float(np.log(2)), 6))

    # ZOOM_SHORT: masks count as empty
    h = zeros.copy()
    ints, reals, flags, model = channels(h, zeros, config(), pages(2), 0)
    expect("processing: ZOOM_SHORT integer", (ints, flags["zoom_short"], flags["no_block"]), ([], True, True))
    expect("processing: ZOOM_SHORT double", (reals, model.flags["zoom_short"], model.flags["no_block"]),
           ([], True, True))

    # background blocks: FIRST_PHOTON leaves out the first block of each run, unused segments never count
    h = zeros.copy()
    h[300] = 1
    model = double.channel(h, zeros, config(mode=FIRST), pages(2, 3, 7), 20, False)
    flags, bg, _ = fixed.channel(h, zeros, config(mode=FIRST), pages(2, 3, 7), 20, False)
    expect("processing: blocks of a FIRST_PHOTON zoom channel", (float(model.bg), bg, flags["no_block"]),
           (0.0, 0, False))
    h[64:128] = 1
    h[128:256] = 2
    h[320:384] = 3
    model = double.channel(h, zeros, config(mode=FIRST), pages(2, 3, 7), 100, False)
    flags, bg, _ = fixed.channel(h, zeros, config(mode=FIRST), pages(2, 3, 7), 100, False)
    expect("processing: smallest included block", (float(model.bg), bg), (1.0, 16))


def main():
    check_coarse_bins()
    check_pick()
    check_mapping()
    check_layouts()
    check_processing()
    if failures:
        print(f"{len(failures)} cases failed")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
