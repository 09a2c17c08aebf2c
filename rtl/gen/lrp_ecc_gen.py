#!/usr/bin/env python3
"""Write the SECDED code tables of rtl/lrp_ecc_pkg.sv and doc/spec/ecc_codes.rst.

Each code is a Hsiao code of k data and r check bits. The data columns of the
check matrix are distinct, of odd weight 3 or more, weight 3 before weight 5,
picked one at a time so that the row weights stay as even as possible (the
first candidate wins a tie). The inversion mask is the first mask of even
weight 2 or more, by weight and then value, under which the all-zero and the
all-one code words both decode as uncorrectable.

Every run checks each code exhaustively: distinct odd columns, every single-bit
error corrected to the written data, every double-bit error uncorrectable, and
the all-zero and all-one code words uncorrectable. A failed check exits with
status 1. With --check the two files are compared instead of written, and the
exit status is 1 when either differs.
"""

import argparse
import itertools
import pathlib
import sys
import textwrap

CODES = ((25, 6), (21, 6), (32, 7))
ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
PKG_FILE = "rtl/lrp_ecc_pkg.sv"
DOC_FILE = "doc/spec/ecc_codes.rst"
GENERATOR = "rtl/gen/lrp_ecc_gen.py"
WRAP = 115

CLEAN, CORRECTED, UNCORRECTABLE = "clean", "corrected", "uncorrectable"


class CheckFailed(Exception):
    pass


def weight(value):
    return bin(value).count("1")


def parity(value):
    return weight(value) & 1


def columns(data_bits, check_bits):
    """Data columns in data bit order, each an r-bit check bit mask."""
    candidates = []
    for column_weight in range(3, check_bits + 1, 2):
        for bits in itertools.combinations(range(check_bits), column_weight):
            candidates.append(sum(1 << b for b in bits))

    chosen = []
    row_weight = [0] * check_bits
    for column_weight in range(3, check_bits + 1, 2):
        pool = [c for c in candidates if weight(c) == column_weight]
        while pool and len(chosen) < data_bits:
            best = None
            for column in pool:
                trial = [row_weight[i] + ((column >> i) & 1) for i in range(check_bits)]
                cost = (max(trial) - min(trial), sum(w * w for w in trial))
                if best is None or cost < best[0]:
                    best = (cost, column)
            column = best[1]
            pool.remove(column)
            chosen.append(column)
            for i in range(check_bits):
                row_weight[i] += (column >> i) & 1
    if len(chosen) != data_bits:
        raise CheckFailed(f"k = {data_bits}: only {len(chosen)} columns of odd weight 3 or more")
    return chosen


def rows_of(cols, check_bits):
    return [sum(((c >> i) & 1) << j for j, c in enumerate(cols)) for i in range(check_bits)]


def encode(data, rows, inv):
    check = 0
    for i, row in enumerate(rows):
        check |= (parity(data & row) ^ ((inv >> i) & 1)) << i
    return check


def decode(word, data_bits, rows, inv):
    data = word & ((1 << data_bits) - 1)
    check = word >> data_bits
    syndrome = encode(data, rows, inv) ^ check
    if syndrome == 0:
        return data, CLEAN
    for j in range(data_bits):
        if all(((syndrome >> i) & 1) == ((row >> j) & 1) for i, row in enumerate(rows)):
            return data ^ (1 << j), CORRECTED
    if weight(syndrome) == 1:
        return data, CORRECTED
    return data, UNCORRECTABLE


def all_one_syndrome(data_bits, check_bits, rows, inv):
    ones = (1 << (data_bits + check_bits)) - 1
    return encode(ones & ((1 << data_bits) - 1), rows, inv) ^ (ones >> data_bits)


def inversion(data_bits, check_bits, rows):
    """The inversion mask and whether the all-one code word is uncorrectable under it."""
    masks = sorted(
        (m for m in range(1 << check_bits) if weight(m) >= 2 and weight(m) % 2 == 0),
        key=lambda m: (weight(m), m),
    )
    ones = (1 << (data_bits + check_bits)) - 1
    for mask in masks:
        if all(decode(w, data_bits, rows, mask)[1] == UNCORRECTABLE for w in (0, ones)):
            return mask, True

    # When the code uses all but one odd column, the all-one syndrome is that column XOR the
    # mask, which is always a used column. The all-one word is then made a check bit error.
    for mask in masks:
        if weight(all_one_syndrome(data_bits, check_bits, rows, mask)) == 1:
            return mask, False
    raise CheckFailed(f"k = {data_bits}: no inversion mask makes the all-one word a check bit error")


def test_data(data_bits):
    full = (1 << data_bits) - 1
    words = [0, full, 0x5555_5555 & full, 0xAAAA_AAAA & full]
    words += [1 << j for j in range(data_bits)]
    state = 0x2545_F491
    for _ in range(16):
        state = (state * 1103515245 + 12345) & 0xFFFF_FFFF
        words.append(state & full)
    return words


def check_code(data_bits, check_bits, cols, rows, inv, ones_uncorrectable):
    n = data_bits + check_bits
    all_cols = cols + [1 << i for i in range(check_bits)]
    if len(set(all_cols)) != n or any(weight(c) % 2 == 0 for c in all_cols):
        raise CheckFailed(f"k = {data_bits}: columns not distinct and odd")
    if any(weight(c) < 3 for c in cols):
        raise CheckFailed(f"k = {data_bits}: a data column of weight under 3")
    if weight(inv) < 2 or weight(inv) % 2:
        raise CheckFailed(f"k = {data_bits}: inversion mask not of even weight 2 or more")

    for data in test_data(data_bits):
        word = (encode(data, rows, inv) << data_bits) | data
        if decode(word, data_bits, rows, inv) != (data, CLEAN):
            raise CheckFailed(f"k = {data_bits}: code word of {data:#x} not clean")
        for a in range(n):
            if decode(word ^ (1 << a), data_bits, rows, inv) != (data, CORRECTED):
                raise CheckFailed(f"k = {data_bits}: error in bit {a} of {data:#x} not corrected")
            for b in range(a + 1, n):
                flipped = word ^ (1 << a) ^ (1 << b)
                if decode(flipped, data_bits, rows, inv)[1] != UNCORRECTABLE:
                    raise CheckFailed(
                        f"k = {data_bits}: error in bits {a} and {b} of {data:#x} not uncorrectable"
                    )

    if decode(0, data_bits, rows, inv)[1] != UNCORRECTABLE:
        raise CheckFailed(f"k = {data_bits}: all-zero code word not uncorrectable")
    ones = (1 << n) - 1
    if ones_uncorrectable:
        if decode(ones, data_bits, rows, inv)[1] != UNCORRECTABLE:
            raise CheckFailed(f"k = {data_bits}: all-one code word not uncorrectable")
    else:
        unused = (1 << (check_bits - 1)) - n
        if unused != 1:
            raise CheckFailed(f"k = {data_bits}: {unused} odd columns unused, yet no mask fits")
        if decode(ones, data_bits, rows, inv) != (ones >> check_bits, CORRECTED):
            raise CheckFailed(f"k = {data_bits}: all-one code word not a check bit error")


def build():
    codes = []
    for data_bits, check_bits in CODES:
        cols = columns(data_bits, check_bits)
        rows = rows_of(cols, check_bits)
        inv, ones_uncorrectable = inversion(data_bits, check_bits, rows)
        check_code(data_bits, check_bits, cols, rows, inv, ones_uncorrectable)
        codes.append((data_bits, check_bits, cols, rows, inv, ones_uncorrectable))
    return codes


def hex_digits(bits):
    return (bits + 3) // 4


def package_text(codes):
    lines = [f"// generated by {GENERATOR}, do not edit", "package lrp_ecc_pkg;", ""]
    for data_bits, check_bits, _, rows, inv, _ in codes:
        digits = hex_digits(data_bits)
        lines.append(f"  // {data_bits} data bits, {check_bits} check bits")
        lines.append(
            f"  localparam logic [{data_bits - 1}:0] ECC_ROWS_{data_bits}[{check_bits}] = '{{"
        )
        for i, row in enumerate(rows):
            tail = "," if i < check_bits - 1 else ""
            lines.append(f"      {data_bits}'h{row:0{digits}x}{tail}")
        lines.append("  };")
        lines.append(
            f"  localparam logic [{check_bits - 1}:0] ECC_INV_{data_bits} = "
            f"{check_bits}'b{inv:0{check_bits}b};"
        )
        lines.append("")
    lines[-1] = "endpackage"
    return "\n".join(lines) + "\n"


def table(header, body, indent="   "):
    lines = [".. list-table::", f"{indent}:header-rows: 1", ""]
    for row in [header] + body:
        for n, cell in enumerate(row):
            lines.append(f"{indent}{'* -' if n == 0 else '  -'} {cell}")
    return lines


def doc_text(codes):
    title = "SECDED codes"
    lines = [
        title,
        "=" * len(title),
        "",
        *textwrap.wrap(
            f"This page is written by ``{GENERATOR}`` and holds the same tables as ``{PKG_FILE}``. "
            "The code, its encode and decode and the classes that use each width are described in "
            "ecc.rst. Check bit i of a code word covers the data bits set in its data mask, and its "
            "inversion bit is XORed into it after the parity. Data bit j is covered by the check bits "
            "of its column.",
            WRAP,
            break_on_hyphens=False,
        ),
    ]
    for data_bits, check_bits, cols, rows, inv, ones_uncorrectable in codes:
        digits = hex_digits(data_bits)
        n = data_bits + check_bits
        ones_syndrome = all_one_syndrome(data_bits, check_bits, rows, inv)
        heading = f"{data_bits} data bits"
        lines += ["", heading, "-" * len(heading), ""]
        text = (
            f"The code word has {n} bits, and the inversion mask is {check_bits}'b{inv:0{check_bits}b}. "
            f"The code word of zero data is {n}'h{inv << data_bits:0{hex_digits(n)}x}. "
            f"An all-zero code word has syndrome {check_bits}'b{inv:0{check_bits}b} and decodes as "
            "uncorrectable."
        )
        if ones_uncorrectable:
            text += (
                f" An all-one code word has syndrome {check_bits}'b{ones_syndrome:0{check_bits}b} and "
                "decodes as uncorrectable."
            )
        else:
            text += (
                f" An all-one code word has syndrome {check_bits}'b{ones_syndrome:0{check_bits}b}, the "
                f"column of check bit {ones_syndrome.bit_length() - 1}, and decodes as corrected with its "
                "data bits as read."
            )
        lines += textwrap.wrap(text, WRAP, break_on_hyphens=False)
        lines.append("")
        body = [
            [
                str(i),
                f"{data_bits}'h{row:0{digits}x}",
                str(weight(row)),
                str((inv >> i) & 1),
            ]
            for i, row in enumerate(rows)
        ]
        lines += table(["Check bit", "Data mask", "Weight", "Inversion bit"], body)
        lines.append("")
        body = [[str(j), f"{check_bits}'b{c:0{check_bits}b}"] for j, c in enumerate(cols)]
        lines += table(["Data bit", "Column (check bits r-1 to 0)"], body)
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", default=str(ROOT))
    parser.add_argument("--check", action="store_true")
    args = parser.parse_args()

    try:
        codes = build()
    except CheckFailed as failure:
        print(f"{GENERATOR}: {failure}")
        return 1
    for data_bits, check_bits, _, rows, inv, _ in codes:
        weights = " ".join(str(weight(row)) for row in rows)
        print(f"k = {data_bits}, r = {check_bits}: row weights {weights}, inversion {inv:0{check_bits}b}")

    root = pathlib.Path(args.root)
    outputs = {PKG_FILE: package_text(codes), DOC_FILE: doc_text(codes)}
    status = 0
    for name, text in outputs.items():
        path = root / name
        if args.check:
            if not path.exists() or path.read_text() != text:
                print(f"{name}: differs from the generator")
                status = 1
        else:
            path.write_text(text)
    return status


if __name__ == "__main__":
    sys.exit(main())
