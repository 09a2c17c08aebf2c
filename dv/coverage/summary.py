#!/usr/bin/env python3
"""usage: summary.py MERGED_DAT COVER_SV EXCLUSIONS KNOWN MIN_PERCENT [SOURCE_DIR]

A point is identified by its file, line, column and kind, and is counted once
however many instances or parameter sets carry it: it is hit when any of them
is. A source line counts as hit when any point that spans it is hit, as in
the lcov output of verilator_coverage. Branches are the outcomes of if, else,
case items and the conditional operator.

Exits 1 when the line or branch total is below MIN_PERCENT or a cover point
is missed, unless KNOWN lists it, and 2 on malformed or stale inputs.
"""

import re
import sys
from collections import defaultdict
from pathlib import Path

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*$")


def fail_input(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(2)


def read_points(path):
    points = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.startswith("C '"):
            if raw.startswith("#") or not raw.strip():
                continue
            fail_input(f"{path}:{number}: unparsed line")
        try:
            body, count = raw.rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01")[1:])
            points.append((fields, int(count)))
        except ValueError:
            fail_input(f"{path}:{number}: unparsed point")
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_table(path, columns):
    rows = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        cells = [cell.strip() for cell in raw.split("|")]
        if len(cells) != columns or not all(cells):
            fail_input(f"{path}:{number}: expected {columns} fields separated by |")
        rows.append((number, cells))
    return rows


def read_exclusions(path):
    """file:first[-last] | text of the first line | reason"""
    excluded = defaultdict(set)
    rows = []
    stale = 0
    for number, (where, text, reason) in read_table(path, 3):
        match = re.fullmatch(r"([\w/.]+):(\d+)(?:-(\d+))?", where)
        if not match:
            fail_input(f"{path}:{number}: expected file:first or file:first-last")
        file, first = match.group(1), int(match.group(2))
        last = int(match.group(3) or first)
        source = Path(file)
        lines = source.read_text().splitlines() if source.is_file() else []
        if first > len(lines) or last < first or not lines[first - 1].strip().startswith(text):
            print(f"coverage: stale exclusion {path}:{number}: {file}:{first} "
                  f"does not begin with '{text}'", file=sys.stderr)
            stale += 1
            continue
        excluded[file].update(range(first, last + 1))
        rows.append((where, reason))
    if stale:
        fail_input(f"{stale} stale exclusion(s): update the line numbers")
    return excluded, rows


def design_points(points, excluded, source_dir):
    """Line and branch hits of the design files, and the user points of every file."""
    prefix = source_dir.rstrip("/") + "/"
    line_hit = defaultdict(dict)
    branch_hit = defaultdict(dict)
    user_hits = defaultdict(lambda: defaultdict(int))
    for fields, count in points:
        file = fields.get("f", "")
        kind = fields.get("o", "")
        if fields.get("t") == "user":
            user_hits[file][kind] += count
            continue
        # design files only, not the macro models below rtl/model/
        if not file.startswith(prefix) or "/" in file[len(prefix):]:
            continue
        start = int(fields["l"])
        if start in excluded[file]:
            continue
        for line in line_set(fields.get("S", fields["l"])):
            if line not in excluded[file]:
                line_hit[file][line] = line_hit[file].get(line, False) or count > 0
        if kind in BRANCH_KINDS:
            key = (start, fields.get("n"), fields.get("t"), kind)
            branch_hit[file][key] = branch_hit[file].get(key, False) or count > 0
    if not line_hit:
        fail_input(f"no line points of {prefix} in the coverage file")
    return line_hit, branch_hit, user_hits


def main():
    if len(sys.argv) not in (6, 7):
        fail_input("usage: summary.py MERGED_DAT COVER_SV EXCLUSIONS KNOWN MIN_PERCENT [SOURCE_DIR]")
    merged, cover_sv, exclusions_path, known_path, minimum = sys.argv[1:6]
    source_dir = sys.argv[6] if len(sys.argv) == 7 else "rtl"
    minimum = float(minimum)

    excluded, exclusion_rows = read_exclusions(exclusions_path)

    # known shortfalls: name | reason, where name is a cover point, lines or branches
    known = {name: reason for _, (name, reason) in read_table(known_path, 2)}

    # cover points named in the bound file
    planned = []
    for raw in Path(cover_sv).read_text().splitlines():
        label = LABEL.match(raw)
        if label:
            planned.append(label.group(1))
    if not planned:
        fail_input(f"no cover points found in {cover_sv}")

    points = read_points(merged)
    line_hit, branch_hit, user_points = design_points(points, excluded, source_dir)
    user_hits = user_points[cover_sv]
    user_seen = set(user_hits)

    # per file and total
    print(f"\n{'file':<28} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]

    def share(hit, total):
        return f"{hit:>5}/{total:<5} {100.0 * hit / total:5.1f}%" if total else f"{'-':>18}"

    for file in sorted(set(line_hit) | set(branch_hit)):
        lines = line_hit[file]
        branches = branch_hit[file]
        counts = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
        totals = [a + b for a, b in zip(totals, counts)]
        print(f"{Path(file).name:<28} {share(counts[0], counts[1])} {share(counts[2], counts[3])}")
    print(f"{'total':<28} {share(totals[0], totals[1])} {share(totals[2], totals[3])}")

    # lines and branches not hit, for review next to the merged file
    missed_path = Path(merged).with_name("missed.txt")
    with missed_path.open("w") as missed:
        for file in sorted(set(line_hit) | set(branch_hit)):
            text = Path(file).read_text().splitlines()
            for line in sorted(n for n, hit in line_hit[file].items() if not hit):
                missed.write(f"{file}:{line}: line: {text[line - 1].strip()}\n")
            for start, column, _, kind in sorted(k for k, hit in branch_hit[file].items() if not hit):
                missed.write(f"{file}:{start}:{column}: {kind}: {text[start - 1].strip()}\n")
    print(f"lines and branches not hit: {missed_path}")
    print(f"exclusions applied: {len(exclusion_rows)} (see {exclusions_path})")

    failures = []
    for name, hit, total in (("lines", totals[0], totals[1]), ("branches", totals[2], totals[3])):
        percent = 100.0 * hit / total
        if percent < minimum:
            if name in known:
                print(f"known issue: {name} at {percent:.1f}%, below {minimum:g}%: {known[name]}")
            else:
                failures.append(f"{name} at {percent:.1f}%, below {minimum:g}%")

    # cover points
    print(f"\n{'cover point':<32} {'hits':>10}")
    for name in planned:
        if name not in user_seen:
            failures.append(f"cover point {name} is not in {merged}: was {cover_sv} built in?")
            continue
        hits = user_hits[name]
        note = ""
        if hits == 0:
            if name in known:
                note = f"  missed, known issue: {known[name]}"
            else:
                note = "  MISSED"
                failures.append(f"cover point {name} missed")
        print(f"{name:<32} {hits:>10}{note}")
    for name in sorted(user_seen - set(planned)):
        print(f"{name:<32} {user_hits[name]:>10}  not in {cover_sv}")
    hit_count = sum(1 for name in planned if user_hits[name] > 0)
    print(f"cover points hit: {hit_count} of {len(planned)}")

    if failures:
        print("\ncoverage FAILED:")
        for failure in failures:
            print(f"  {failure}")
        sys.exit(1)
    shortfalls = [name for name in planned if user_hits[name] == 0] + [
        name for name, hit, total in (("lines", totals[0], totals[1]), ("branches", totals[2], totals[3]))
        if 100.0 * hit / total < minimum]
    if shortfalls:
        print(f"\ncoverage passed with known shortfalls: {', '.join(shortfalls)}")
    else:
        print("\ncoverage passed")


if __name__ == "__main__":
    main()
