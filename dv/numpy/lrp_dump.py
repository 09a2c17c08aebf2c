"""Reader and writer of the accuracy dump file (format in README.rst)."""

from dataclasses import dataclass, field

import numpy as np

MAGIC = "lrp_dump 1"
CHANNELS = 66
RECEIVE = 64
BINS = 1024
ECHO_SLOTS = 4
CFG_KEYS = ("shots", "mode", "pileup", "gate_lo", "gate_hi", "echoes", "taps", "k", "pulse_width", "window",
            "ns_floor")
ZOOM_KEYS = ("coarse_shots", "min_count", "fine_shots", "coarse_sat")
COINC_KEYS = ("enable", "action", "need", "space", "prev", "diag", "window", "strong", "first")
PAGES = 16
SEGMENTS = 8

FLAG_BITS = {
    "ref_lost": 0, "ref_fault": 1, "temp_clamped": 2, "drift": 3, "saturated": 4, "no_block": 5,
    "echo_dropped": 6, "tag_err": 7, "marker_err": 8, "event_err": 9, "pileup_sat": 10, "floor_hit": 11,
    "factory": 12, "zoom_short": 13, "coinc_drop": 14,
}


class DumpError(Exception):
    pass


@dataclass
class Config:
    shots: int
    mode: int
    pileup: int
    gate_lo: int
    gate_hi: int
    echoes: int
    taps: tuple
    k: int
    pulse_width: int
    window: int
    ns_floor: int
    local: int = 0

    def check(self):
        limits = {
            "shots": (8, 256), "mode": (0, 1), "pileup": (0, 1), "gate_lo": (0, 2047), "gate_hi": (0, 2047),
            "echoes": (0, 7), "k": (0, 255), "pulse_width": (1, 15), "window": (1, 3), "ns_floor": (0, 256),
            "local": (0, 1),
        }
        for name, (lo, hi) in limits.items():
            value = getattr(self, name)
            if not lo <= value <= hi:
                raise DumpError(f"cfg {name} = {value} outside {lo} to {hi}")
        if self.gate_lo > self.gate_hi:
            raise DumpError("cfg gate_lo above gate_hi")
        if len(self.taps) != 8 or any(not 0 <= t <= 255 for t in self.taps):
            raise DumpError("cfg taps must be eight bytes")


@dataclass
class Zoom:
    coarse_shots: int
    min_count: int
    fine_shots: int
    coarse_sat: int
    masks: list = None

    def check(self, cfg):
        if not 4 <= self.coarse_shots <= cfg.shots // 2:
            raise DumpError(f"zoom coarse_shots = {self.coarse_shots} outside 4 to SHOTS / 2")
        if not 0 <= self.min_count <= 1023:
            raise DumpError(f"zoom min_count = {self.min_count} outside 0 to 1023")
        if not 0 <= self.fine_shots <= cfg.shots - self.coarse_shots - 1:
            raise DumpError(f"zoom fine_shots = {self.fine_shots} outside 0 to SHOTS - COARSE_SHOTS - 1")
        if not 0 <= self.coarse_sat < 1 << RECEIVE:
            raise DumpError("zoom coarse_sat must have 64 bits")
        for ch, mask in enumerate(self.masks):
            if bin(mask).count("1") > SEGMENTS:
                raise DumpError(f"mask of channel {ch} selects more than {SEGMENTS} pages")
            if self.fine_shots == 0 and mask:
                raise DumpError(f"mask of channel {ch} not empty in a ZOOM_SHORT point")

    def mask(self, ch):
        """Page mask of receive channel ch for processing, empty in a ZOOM_SHORT point."""
        return self.masks[ch] if self.fine_shots else 0

    def saturated(self, ch):
        return bool((self.coarse_sat >> ch) & 1)


@dataclass
class Coinc:
    """COINC_CFG of the point, and first = 1 when the point has no previous point."""
    enable: int
    action: int
    need: int
    space: int
    prev: int
    diag: int
    window: int
    strong: int
    first: int

    def check(self):
        limits = {"enable": 1, "action": 1, "need": 7, "space": 1, "prev": 1, "diag": 1, "window": 1023,
                  "strong": (1 << 14) - 1, "first": 1}
        for name, hi in limits.items():
            value = getattr(self, name)
            if not 0 <= value <= hi:
                raise DumpError(f"coinc {name} = {value} outside 0 to {hi}")


@dataclass
class Record:
    flags: int
    echo_count: int
    bg: int
    slots: list
    fine_shots: int = None

    def flag(self, name):
        return bool((self.flags >> FLAG_BITS[name]) & 1)


@dataclass
class Point:
    number: int
    cfg: Config = None
    counts: dict = field(default_factory=dict)
    residuals: dict = field(default_factory=dict)
    records: dict = field(default_factory=dict)
    zoom: Zoom = None
    coinc: Coinc = None


def _ints(tokens, where):
    try:
        return [int(t, 10) for t in tokens]
    except ValueError:
        raise DumpError(f"{where}: expected decimal integers") from None


def _parse_cfg(tokens, where):
    values = {}
    i = 0
    for key in CFG_KEYS:
        if i >= len(tokens) or tokens[i] != key:
            raise DumpError(f"{where}: expected key '{key}'")
        width = 8 if key == "taps" else 1
        chunk = _ints(tokens[i + 1:i + 1 + width], where)
        if len(chunk) != width:
            raise DumpError(f"{where}: '{key}' needs {width} values")
        values[key] = tuple(chunk) if key == "taps" else chunk[0]
        i += 1 + width
    # LOCAL follows as an optional last key, so files written before it are still read
    if i < len(tokens) and tokens[i] == "local":
        chunk = _ints(tokens[i + 1:i + 2], where)
        if len(chunk) != 1:
            raise DumpError(f"{where}: 'local' needs 1 value")
        values["local"] = chunk[0]
        i += 2
    if i != len(tokens):
        raise DumpError(f"{where}: trailing tokens after the configuration")
    cfg = Config(**values)
    cfg.check()
    return cfg


def _parse_zoom(tokens, where):
    if len(tokens) != 2 * len(ZOOM_KEYS) or tuple(tokens[0::2]) != ZOOM_KEYS:
        raise DumpError(f"{where}: zoom needs the keys {' '.join(ZOOM_KEYS)} in this order, each with one value")
    values = _ints(tokens[1:-2:2], where)
    try:
        coarse_sat = int(tokens[-1], 16)
    except ValueError:
        raise DumpError(f"{where}: coarse_sat must be hexadecimal") from None
    return Zoom(*values, coarse_sat)


def _parse_coinc(tokens, where):
    if len(tokens) != 2 * len(COINC_KEYS) or tuple(tokens[0::2]) != COINC_KEYS:
        raise DumpError(f"{where}: coinc needs the keys {' '.join(COINC_KEYS)} in this order, each with one value")
    coinc = Coinc(*_ints(tokens[1::2], where))
    coinc.check()
    return coinc


def _parse_mask(tokens, where):
    if len(tokens) != RECEIVE:
        raise DumpError(f"{where}: mask needs {RECEIVE} page masks, found {len(tokens)}")
    try:
        masks = [int(t, 16) for t in tokens]
    except ValueError:
        raise DumpError(f"{where}: page masks must be hexadecimal") from None
    if any(not 0 <= m < 1 << PAGES for m in masks):
        raise DumpError(f"{where}: page mask outside {PAGES} bits")
    return masks


def _parse_hist(tokens, where):
    if len(tokens) != 1 + BINS:
        raise DumpError(f"{where}: hist needs a channel and {BINS} words, found {len(tokens)} tokens")
    ch = _ints(tokens[:1], where)[0]
    try:
        words = np.array([int(t, 16) for t in tokens[1:]], dtype=np.int64)
    except ValueError:
        raise DumpError(f"{where}: hist words must be hexadecimal") from None
    if ((words < 0) | (words > 0xFFFFFFFF)).any():
        raise DumpError(f"{where}: hist word outside 32 bits")
    if (words & 0x8000FC00).any():
        raise DumpError(f"{where}: reserved bits set in a dump word")
    return ch, words & 0x3FF, (words >> 16) & 0x7FFF


def _parse_rec(tokens, where):
    values = _ints(tokens, where)
    if len(values) not in (4 + 3 * ECHO_SLOTS, 5 + 3 * ECHO_SLOTS):
        raise DumpError(f"{where}: rec needs {4 + 3 * ECHO_SLOTS} values, or {5 + 3 * ECHO_SLOTS} with FINE_SHOTS")
    ch, flags, count, bg = values[:4]
    slots = [tuple(values[4 + 3 * i:7 + 3 * i]) for i in range(ECHO_SLOTS)]
    fine_shots = values[4 + 3 * ECHO_SLOTS] if len(values) > 4 + 3 * ECHO_SLOTS else None
    return ch, Record(flags, count, bg, slots, fine_shots)


def read(path):
    points = []
    current = None
    pending_masks = None
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0].strip() != MAGIC:
        raise DumpError(f"{path}: first line must be '{MAGIC}'")
    for number, line in enumerate(lines[1:], 2):
        where = f"{path}:{number}"
        tokens = line.split()
        if not tokens or tokens[0].startswith("#"):
            continue
        kind, rest = tokens[0], tokens[1:]
        if kind == "point":
            if current is not None:
                raise DumpError(f"{where}: point before 'end' of the previous point")
            current = Point(_ints(rest, where)[0] if len(rest) == 1 else -1)
            pending_masks = None
            if current.number < 0:
                raise DumpError(f"{where}: point needs one number")
            continue
        if current is None:
            raise DumpError(f"{where}: '{kind}' outside a point")
        if kind == "cfg":
            if current.cfg is not None:
                raise DumpError(f"{where}: second cfg line")
            current.cfg = _parse_cfg(rest, where)
        elif kind == "zoom":
            if current.zoom is not None:
                raise DumpError(f"{where}: second zoom line")
            current.zoom = _parse_zoom(rest, where)
            current.zoom.masks = pending_masks
        elif kind == "coinc":
            if current.coinc is not None:
                raise DumpError(f"{where}: second coinc line")
            current.coinc = _parse_coinc(rest, where)
        elif kind == "mask":
            if pending_masks is not None:
                raise DumpError(f"{where}: second mask line")
            pending_masks = _parse_mask(rest, where)
            if current.zoom is not None:
                current.zoom.masks = pending_masks
        elif kind == "hist":
            ch, counts, residuals = _parse_hist(rest, where)
            if not 0 <= ch < CHANNELS or ch in current.counts:
                raise DumpError(f"{where}: hist channel {ch} out of range or repeated")
            current.counts[ch], current.residuals[ch] = counts, residuals
        elif kind == "rec":
            ch, record = _parse_rec(rest, where)
            if not 0 <= ch < RECEIVE or ch in current.records:
                raise DumpError(f"{where}: rec channel {ch} out of range or repeated")
            current.records[ch] = record
        elif kind == "end":
            if rest:
                raise DumpError(f"{where}: 'end' takes no values")
            if current.cfg is None or len(current.counts) != CHANNELS or len(current.records) != RECEIVE:
                raise DumpError(f"{where}: point {current.number} lacks cfg, hist or rec lines")
            if (current.zoom is None) != (pending_masks is None):
                raise DumpError(f"{where}: point {current.number} needs both a zoom and a mask line, or neither")
            if current.zoom is not None:
                current.zoom.check(current.cfg)
                if any(r.fine_shots is None for r in current.records.values()):
                    raise DumpError(f"{where}: rec lines of zoom point {current.number} need FINE_SHOTS")
            points.append(current)
            current = None
            pending_masks = None
        else:
            raise DumpError(f"{where}: unknown line '{kind}'")
    if current is not None:
        raise DumpError(f"{path}: point {current.number} has no 'end'")
    return points


def write_point(handle, number, cfg, counts, residuals, records, zoom=None):
    """records: per receive channel (flags, echo_count, bg, [(time, signal, width)] * 4), and FINE_SHOTS last in
    a zoom point."""
    handle.write(f"point {number}\n")
    handle.write(f"cfg shots {cfg.shots} mode {cfg.mode} pileup {cfg.pileup} gate_lo {cfg.gate_lo} "
                 f"gate_hi {cfg.gate_hi} echoes {cfg.echoes} taps {' '.join(str(t) for t in cfg.taps)} "
                 f"k {cfg.k} pulse_width {cfg.pulse_width} window {cfg.window} ns_floor {cfg.ns_floor}"
                 f"{' local 1' if cfg.local else ''}\n")
    if zoom is not None:
        handle.write(f"zoom coarse_shots {zoom.coarse_shots} min_count {zoom.min_count} fine_shots {zoom.fine_shots} "
                     f"coarse_sat {zoom.coarse_sat:016x}\n")
        handle.write("mask " + " ".join(f"{m:04x}" for m in zoom.masks) + "\n")
    for ch in range(CHANNELS):
        words = (np.asarray(residuals[ch], dtype=np.int64) << 16) | np.asarray(counts[ch], dtype=np.int64)
        handle.write(f"hist {ch} " + " ".join(f"{int(w):08x}" for w in words) + "\n")
    for ch in range(RECEIVE):
        flags, count, bg, slots = records[ch][:4]
        fields = " ".join(f"{t} {s} {w}" for t, s, w in slots)
        extra = "".join(f" {v}" for v in records[ch][4:])
        handle.write(f"rec {ch} {flags} {count} {bg} {fields}{extra}\n")
    handle.write("end\n")
