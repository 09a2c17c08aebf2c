#!/usr/bin/env python3
"""Check a finished layout from the flow's reports and print its figures.

usage: check_layout.py REPORTS_DIR RESULTS_DIR PERIOD_PS
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"-?\d+(?:\.\d+)?"
SINGLE = {
    "design": r"\S+",
    "cells": r"\d+",
    "macros": r"\d+",
    "cell_area_um2": NUMBER,
    "core_area_um2": NUMBER,
    "die_area_um2": NUMBER,
    "utilization_pct": NUMBER,
    "signal_nets": r"\d+",
    "routed_nets": r"\d+",
    "drc_violations": r"\d+|none",
    "clock_period_ps": NUMBER,
}
PER_CORNER = {
    "setup_slack_ps": NUMBER + "|none",
    "hold_slack_ps": NUMBER + "|none",
    "setup_path": r"\S+ \S+",
    "hold_path": r"\S+ \S+",
}
# lines of the router's violation report
DRC_LINES = (r"violation type: .*", r"srcs: .*", r"bbox = .*", r"comment: .*", r"congestion .*")


def read_summary(path, errors):
    values = {}
    unrouted = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        key, _, rest = line.partition(" ")
        if key == "unrouted_net" and rest:
            unrouted.append(rest)
        elif key in SINGLE and re.fullmatch(SINGLE[key], rest):
            values[key] = rest
        elif key in PER_CORNER:
            corner, _, value = rest.partition(" ")
            if corner in CORNERS and re.fullmatch(PER_CORNER[key], value):
                values[(key, corner)] = value
            else:
                errors.append(f"{path.name}:{number}: unparsed line: {line}")
        else:
            errors.append(f"{path.name}:{number}: unparsed line: {line}")
    wanted = list(SINGLE) + [(key, corner) for key in PER_CORNER for corner in CORNERS]
    for key in wanted:
        if key not in values:
            name = key if isinstance(key, str) else " ".join(key)
            errors.append(f"{path.name}: no {name} line")
    return values, unrouted


def count_drc(path, errors):
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        if not any(re.fullmatch(pattern, text) for pattern in DRC_LINES):
            errors.append(f"{path.name}:{number}: unparsed line: {text}")
        elif text.startswith("violation type:"):
            count += 1
    return count


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__.strip())
    reports = Path(sys.argv[1])
    results = Path(sys.argv[2])
    period = float(sys.argv[3])
    errors = []

    needed = [reports / name for name in ("lrp_layout.rpt", "lrp_paths.rpt", "5_route_drc.rpt", "6_finish.rpt")]
    needed += [results / name for name in ("6_final.v", "6_final.def", "6_final.gds")]
    for path in needed:
        if not path.is_file():
            errors.append(f"missing report or result {path}")
        elif path.name != "5_route_drc.rpt" and path.stat().st_size == 0:
            errors.append(f"empty report or result {path}")
    if errors:
        print("\n".join(errors), file=sys.stderr)
        sys.exit(1)

    values, unrouted = read_summary(reports / "lrp_layout.rpt", errors)
    drc_listed = count_drc(reports / "5_route_drc.rpt", errors)

    def figure(key, corner=None):
        return values.get(key if corner is None else (key, corner), "missing")

    print(f"layout of {figure('design')}")
    rows = [
        ("cells (without fill and taps)", figure("cells")),
        ("macros", figure("macros")),
        ("cell and macro area", f"{figure('cell_area_um2')} um2"),
        ("core area", f"{figure('core_area_um2')} um2"),
        ("utilization", f"{figure('utilization_pct')} %"),
        ("clock period", f"{figure('clock_period_ps')} ps"),
    ]
    for corner in CORNERS:
        rows.append((f"worst setup slack {corner}", f"{figure('setup_slack_ps', corner)} ps"))
        rows.append((f"worst hold slack {corner}", f"{figure('hold_slack_ps', corner)} ps"))
    rows.append(("router violations", f"{figure('drc_violations')} on the layout, {drc_listed} in 5_route_drc.rpt"))
    rows.append(("routed nets", f"{figure('routed_nets')} of {figure('signal_nets')}"))
    for name, value in rows:
        print(f"  {name:32} {value}")

    if "clock_period_ps" in values and abs(float(values["clock_period_ps"]) - period) > 0.01:
        errors.append(f"clock period {values['clock_period_ps']} ps, not {period:g} ps")
    if "signal_nets" in values and "routed_nets" in values:
        if values["routed_nets"] != values["signal_nets"] or unrouted:
            errors.append(f"{int(values['signal_nets']) - int(values['routed_nets'])} net(s) unrouted: "
                          + " ".join(unrouted[:5]))
        if int(values["signal_nets"]) == 0:
            errors.append("no signal nets")
    drc = values.get("drc_violations")
    if drc == "none":
        errors.append("the layout holds no record of the router's checks")
    elif drc is not None and (int(drc) != 0 or drc_listed != 0):
        errors.append(f"router violations: {drc} on the layout, {drc_listed} in the report")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = values.get((f"{check}_slack_ps", corner))
            if slack == "none":
                errors.append(f"no {check} path timed at {corner}")
            elif slack is not None and float(slack) < 0:
                start, end = values.get((f"{check}_path", corner), "? ?").split(" ")
                errors.append(f"{check} slack {slack} ps at {corner}, from {start} to {end}")

    if errors:
        print("FAIL", file=sys.stderr)
        print("\n".join(f"  {error}" for error in errors), file=sys.stderr)
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
