#!/usr/bin/env python3
"""Write the shot code permutation table of rtl/lrp_code.sv.

Entry 0 is 0 and entry T (1 to 255) is state T - 1 of the 8-bit Galois LFSR
of x^8 + x^4 + x^3 + x^2 + 1 started at 1, which shifts left and applies 0x1D
when bit 7 leaves. The rows replace the lines between the two marker comments
in rtl/lrp_code.sv. With --check the file is compared instead and the exit
status is 1 when it differs.
"""

import argparse
import pathlib
import sys

CODE_BITS = 8
FEEDBACK = 0x1D
BEGIN = "// begin table, written by rtl/gen/lrp_code_table.py"
END = "// end table"
INDENT = " " * 6


def permutation():
    size = 1 << CODE_BITS
    entries = [0]
    state = 1
    for _ in range(size - 1):
        entries.append(state)
        carry = state >> (CODE_BITS - 1)
        state = (state << 1) & (size - 1)
        if carry:
            state ^= FEEDBACK
    if sorted(entries) != list(range(size)):
        sys.exit("the sequence does not visit every nonzero value once")
    return entries


def rows():
    entries = permutation()
    lines = []
    # labels padded as the formatter aligns them
    label_w = len(f"{CODE_BITS}'d{(1 << CODE_BITS) - 1}:")
    for index, value in enumerate(entries):
        lines.append(
            f"{INDENT}{CODE_BITS}'d{index}:".ljust(len(INDENT) + label_w)
            + f" code_perm = {CODE_BITS}'d{value};"
        )
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument(
        "--file",
        default=str(pathlib.Path(__file__).resolve().parent.parent / "lrp_code.sv"),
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
