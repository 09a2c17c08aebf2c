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

FLAG_BITS = {
    "ref_lost": 0, "ref_fault": 1, "temp_clamped": 2, "drift": 3, "saturated": 4, "no_block": 5,
    "echo_dropped": 6, "tag_err": 7, "marker_err": 8, "event_err": 9, "pileup_sat": 10, "floor_hit": 11,
    "factory": 12,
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

    def check(self):
        limits = {
            "shots": (8, 256), "mode": (0, 1), "pileup": (0, 1), "gate_lo": (0, 1023), "gate_hi": (0, 1023),
            "echoes": (0, 7), "k": (0, 255), "pulse_width": (1, 15), "window": (1, 3), "ns_floor": (0, 256),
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
class Record:
    flags: int
    echo_count: int
    bg: int
    slots: list

    def flag(self, name):
        return bool((self.flags >> FLAG_BITS[name]) & 1)


@dataclass
class Point:
    number: int
    cfg: Config = None
    counts: dict = field(default_factory=dict)
    residuals: dict = field(default_factory=dict)
    records: dict = field(default_factory=dict)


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
    if i != len(tokens):
        raise DumpError(f"{where}: trailing tokens after the configuration")
    cfg = Config(**values)
    cfg.check()
    return cfg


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
    if len(values) != 4 + 3 * ECHO_SLOTS:
        raise DumpError(f"{where}: rec needs {4 + 3 * ECHO_SLOTS} values")
    ch, flags, count, bg = values[:4]
    slots = [tuple(values[4 + 3 * i:7 + 3 * i]) for i in range(ECHO_SLOTS)]
    return ch, Record(flags, count, bg, slots)


def read(path):
    points = []
    current = None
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
            if current.number < 0:
                raise DumpError(f"{where}: point needs one number")
            continue
        if current is None:
            raise DumpError(f"{where}: '{kind}' outside a point")
        if kind == "cfg":
            if current.cfg is not None:
                raise DumpError(f"{where}: second cfg line")
            current.cfg = _parse_cfg(rest, where)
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
            points.append(current)
            current = None
        else:
            raise DumpError(f"{where}: unknown line '{kind}'")
    if current is not None:
        raise DumpError(f"{path}: point {current.number} has no 'end'")
    return points


def write_point(handle, number, cfg, counts, residuals, records):
    """records: per receive channel (flags, echo_count, bg, [(time, signal, width)] * 4)."""
    handle.write(f"point {number}\n")
    handle.write(f"cfg shots {cfg.shots} mode {cfg.mode} pileup {cfg.pileup} gate_lo {cfg.gate_lo} "
                 f"gate_hi {cfg.gate_hi} echoes {cfg.echoes} taps {' '.join(str(t) for t in cfg.taps)} "
                 f"k {cfg.k} pulse_width {cfg.pulse_width} window {cfg.window} ns_floor {cfg.ns_floor}\n")
    for ch in range(CHANNELS):
        words = (np.asarray(residuals[ch], dtype=np.int64) << 16) | np.asarray(counts[ch], dtype=np.int64)
        handle.write(f"hist {ch} " + " ".join(f"{int(w):08x}" for w in words) + "\n")
    for ch in range(RECEIVE):
        flags, count, bg, slots = records[ch]
        fields = " ".join(f"{t} {s} {w}" for t, s, w in slots)
        handle.write(f"rec {ch} {flags} {count} {bg} {fields}\n")
    handle.write("end\n")
