#!/usr/bin/env python3
"""usage: changed.py MERGED_DAT EXCLUSIONS BASE [SOURCE_DIR]

Line and branch figures of the design lines added or changed since the git
revision BASE, counted as summary.py counts them. A branch belongs to the
line it starts on. The lines not hit go to changed_missed.txt beside the
merged file.
"""

import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from summary import design_points, fail_input, read_exclusions, read_points  # noqa: E402

HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@")


def changed_lines(base, source_dir):
    command = ["git", "diff", "-U0", "--no-color", "--no-renames", base, "--", f"{source_dir}/*.sv"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        fail_input(f"git diff against {base} failed: {result.stderr.strip()}")
    changed = {}
    file = None
    for raw in result.stdout.splitlines():
        if raw.startswith("+++ "):
            name = raw[4:]
            file = None if name == "/dev/null" else name[2:]
            # design files only, not the macro models below rtl/model/
            if file is not None and "/" in file[len(source_dir) + 1:]:
                file = None
            continue
        hunk = HUNK.match(raw)
        if hunk and file is not None:
            first = int(hunk.group(1))
            count = int(hunk.group(2)) if hunk.group(2) is not None else 1
            changed.setdefault(file, set()).update(range(first, first + count))
    return changed


def main():
    if len(sys.argv) not in (4, 5):
        fail_input("usage: changed.py MERGED_DAT EXCLUSIONS BASE [SOURCE_DIR]")
    merged, exclusions_path, base = sys.argv[1:4]
    source_dir = (sys.argv[4] if len(sys.argv) == 5 else "rtl").rstrip("/")

    excluded, _ = read_exclusions(exclusions_path)
    changed = changed_lines(base, source_dir)
    if not changed:
        fail_input(f"no lines of {source_dir}/ changed since {base}")
    line_hit, branch_hit, _ = design_points(read_points(merged), excluded, source_dir)

    def share(hit, total):
        return f"{hit:>5}/{total:<5} {100.0 * hit / total:5.1f}%" if total else f"{'-':>18}"

    print(f"\nlines of {source_dir}/ changed since {base}")
    print(f"{'file':<28} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    missed_path = Path(merged).with_name("changed_missed.txt")
    with missed_path.open("w") as missed:
        for file in sorted(changed):
            lines = {n: hit for n, hit in line_hit.get(file, {}).items() if n in changed[file]}
            branches = {k: hit for k, hit in branch_hit.get(file, {}).items() if k[0] in changed[file]}
            if not lines and not branches:
                continue
            counts = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
            totals = [a + b for a, b in zip(totals, counts)]
            print(f"{Path(file).name:<28} {share(counts[0], counts[1])} {share(counts[2], counts[3])}")
            text = Path(file).read_text().splitlines()
            for line in sorted(n for n, hit in lines.items() if not hit):
                missed.write(f"{file}:{line}: line: {text[line - 1].strip()}\n")
            for start, column, _, kind in sorted(k for k, hit in branches.items() if not hit):
                missed.write(f"{file}:{start}:{column}: {kind}: {text[start - 1].strip()}\n")
    if totals[1] == 0:
        fail_input(f"no line point of {merged} lies on a changed line")
    print(f"{'total':<28} {share(totals[0], totals[1])} {share(totals[2], totals[3])}")
    print(f"changed lines and branches not hit: {missed_path}")


if __name__ == "__main__":
    main()
