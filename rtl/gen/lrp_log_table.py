#!/usr/bin/env python3
"""Write the log2 mantissa table of rtl/lrp_log.sv.

Entry i (0 to 63) holds base = round(log2(1 + i/64) * 2^16) and
slope = base(i + 1) - base(i), with base(64) = 2^16. The rows replace the
lines between the two marker comments in rtl/lrp_log.sv. With --check the
file is compared instead and the exit status is 1 when it differs.
"""

import argparse
import math
import pathlib
import sys

TABLE_BITS = 6
BASE_FRAC = 16
BASE_W = 16
SLOPE_W = 11
BEGIN = "// begin table, written by rtl/gen/lrp_log_table.py"
END = "// end table"
INDENT = " " * 6


def bases():
    entries = []
    for i in range((1 << TABLE_BITS) + 1):
        exact = math.log2(1.0 + i / (1 << TABLE_BITS)) * (1 << BASE_FRAC)
        # keep away from a rounding tie so that any double-precision model agrees
        if abs(exact - math.floor(exact) - 0.5) < 1e-6:
            sys.exit(f"entry {i} lies on a rounding tie")
        entries.append(math.floor(exact + 0.5))
    return entries


def rows():
    base = bases()
    lines = []
    # labels padded as the formatter aligns them
    label_w = len(f"{TABLE_BITS}'d{(1 << TABLE_BITS) - 1}:")
    for i in range(1 << TABLE_BITS):
        slope = base[i + 1] - base[i]
        if base[i] >= 1 << BASE_W or slope >= 1 << SLOPE_W:
            sys.exit(f"entry {i} does not fit its field")
        lines.append(
            f"{INDENT}{TABLE_BITS}'d{i}:".ljust(len(INDENT) + label_w)
            + " log_entry = "
            f"{{{BASE_W}'d{base[i]}, {SLOPE_W}'d{slope}}};"
        )
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument(
        "--file",
        default=str(pathlib.Path(__file__).resolve().parent.parent / "lrp_log.sv"),
    )
    parser.add_argument("--check", action="store_true")
    args = parser.parse_args()

    path = pathlib.Path(args.file)
    text = path.read_text().splitlines()
    starts = [n for n, line in enumerate(text) if line.strip() == BEGIN]
    ends = [n for n, line in enumerate(text) if line.strip() == END]
    if len(starts) != 1 or len(ends) != 1 or ends[0] < starts[0]:
        sys.exit(f"{path}: table markers not found exactly once")

    new = text[: starts[0] + 1] + rows() + text[ends[0] :]
    if args.check:
        if new != text:
            print(f"{path}: table differs from the generator")
            return 1
        return 0
    path.write_text("\n".join(new) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
