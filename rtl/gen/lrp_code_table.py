#!/usr/bin/env python3
"""Write the shot code permutation tables of rtl/lrp_code.sv.

Table k (1 to 8) is the permutation pi_k of 0 to 2^k - 1. Entry 0 is 0 and
entry i (1 to 2^k - 1) is state i - 1 of the k-bit Galois LFSR started at 1,
which shifts left and applies F_k when bit k - 1 leaves. The rows of table k
replace the lines between its two marker comments in rtl/lrp_code.sv. With
--check the file is compared instead and the exit status is 1 when it differs.

Every run also checks the code built from the tables over every tag and SEED:
each epoch takes every delay once, and the SEEDs give 256 different orders of
an epoch at SPAN 4 to 7 and 2, 4 and 64 at SPAN 1 to 3.
"""

import argparse
import pathlib
import sys

CODE_BITS = 8
SPAN_MAX = 7

# feedback of the primitive polynomial of each width
FEEDBACK = {
    1: 0x01,  # x + 1
    2: 0x03,  # x^2 + x + 1
    3: 0x03,  # x^3 + x + 1
    4: 0x03,  # x^4 + x + 1
    5: 0x05,  # x^5 + x^2 + 1
    6: 0x03,  # x^6 + x + 1
    7: 0x03,  # x^7 + x + 1
    8: 0x1D,  # x^8 + x^4 + x^3 + x^2 + 1
}

# distinct orders of one epoch over the SEEDs, per SPAN
ORDERS = {1: 2, 2: 4, 3: 64, 4: 256, 5: 256, 6: 256, 7: 256}

INDENT = " " * 6


def begin_marker(bits):
    return f"// begin table {bits}, written by rtl/gen/lrp_code_table.py"


def end_marker(bits):
    return f"// end table {bits}"


def permutation(bits):
    size = 1 << bits
    entries = [0]
    state = 1
    for _ in range(size - 1):
        entries.append(state)
        carry = state >> (bits - 1)
        state = (state << 1) & (size - 1)
        if carry:
            state ^= FEEDBACK[bits]
    if sorted(entries) != list(range(size)):
        sys.exit(f"table {bits}: the sequence does not visit every nonzero value once")
    return entries


def delay(tables, tag, span, seed):
    low = tag & ((1 << span) - 1)
    epoch = tag >> span
    word = tables[CODE_BITS][tables[CODE_BITS][epoch] ^ seed]
    mask = word & ((1 << span) - 1)
    flip = word >> (CODE_BITS - span)
    return tables[span][tables[span][low] ^ mask] ^ flip


def check_code(tables):
    counts = []
    for span in range(1, SPAN_MAX + 1):
        size = 1 << span
        worst = None
        for epoch in range(1 << (CODE_BITS - span)):
            orders = set()
            for seed in range(1 << CODE_BITS):
                order = tuple(
                    delay(tables, (epoch << span) | low, span, seed) for low in range(size)
                )
                if sorted(order) != list(range(size)):
                    sys.exit(f"SPAN {span}, SEED {seed}: epoch {epoch} repeats a delay")
                orders.add(order)
            if len(orders) != ORDERS[span]:
                sys.exit(
                    f"SPAN {span}: epoch {epoch} has {len(orders)} orders over the SEEDs, "
                    f"not {ORDERS[span]}"
                )
            worst = len(orders) if worst is None else min(worst, len(orders))
        counts.append(str(worst))
    print(f"orders of an epoch over the SEEDs at SPAN 1 to {SPAN_MAX}: {' '.join(counts)}")


def rows(bits, entries):
    lines = []
    name = f"code_perm_{bits}"
    # labels padded as the formatter aligns them
    label_w = len(f"{bits}'d{(1 << bits) - 1}:")
    for index, value in enumerate(entries):
        lines.append(
            f"{INDENT}{bits}'d{index}:".ljust(len(INDENT) + label_w)
            + f" {name} = {bits}'d{value};"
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

    tables = {bits: permutation(bits) for bits in FEEDBACK}
    check_code(tables)

    path = pathlib.Path(args.file)
    text = path.read_text().splitlines()
    new = text
    for bits in sorted(tables):
        starts = [n for n, line in enumerate(new) if line.strip() == begin_marker(bits)]
        ends = [n for n, line in enumerate(new) if line.strip() == end_marker(bits)]
        if len(starts) != 1 or len(ends) != 1 or ends[0] < starts[0]:
            sys.exit(f"{path}: markers of table {bits} not found exactly once")
        new = new[: starts[0] + 1] + rows(bits, tables[bits]) + new[ends[0] :]

    if args.check:
        if new != text:
            print(f"{path}: tables differ from the generator")
            return 1
        return 0
    path.write_text("\n".join(new) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
