#!/usr/bin/env python3
"""Draw mutant lines from the RTL and append them to the mutant table.

The candidate lines of every unit are listed in a fixed order, split into
control and data, and shuf picks the lines of each class with a random source
derived from the seed, so a draw can be repeated. The fault of a row is the
first operator of OPERATORS, starting at the row's id and wrapping around,
that applies to its line. An existing table is never rewritten: a draw only
adds rows, up to the wanted number of each class.

With --changed-since REV only the lines that `git diff -U0 REV -- rtl/` shows
as added or changed in the working tree are drawn, and the seed line of the
table names the commit of REV, so the draw can be repeated.
"""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path("dv/mutants/mutants.tsv")
COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test", "survivor"]

HEADER = """\
# Mutation table: deliberate test bugs. Each row is one planted one-line fault
# in the RTL, applied by dv/mutants/run.sh only to a copy of rtl/ under the build
# folder, never to the design itself. A row must be caught by its test.
# Rows are drawn by dv/mutants/draw.py and never edited: a row leaves only when it
# does not build or its line is gone, and moves to the list of removed rows at the
# end. A later draw with a new seed adds rows.
# The survivor column stays empty unless the row survives its test. It then reads
# "equivalent: reason" for a row whose module dv/mutants/prove.sh proves equal to
# the design, or "waived: reason" for at most two rows the specification cannot
# tell apart from the design.
"""

# unit test of each source file, first match wins
TESTS = [
    (r"lrp_zoom", "zoom_unit"),
    (r"lrp_hist", "hist_unit"),
    (r"lrp_cal", "cal_cal"),
    (r"lrp_interp", "cal_interp"),
    (r"lrp_ref\.sv", "cal_ref"),
    (r"lrp_(seq|regs)", "regs_unit"),
    (r"lrp_ingress", "ingress_unit"),
    (r"lrp_(peak|bg)", "lanes_peak_local"),
    (r"lrp_pileup", "lanes_peak"),
    (r"lrp_merge\.sv", "lanes_merge"),
    (r"lrp_coinc", "coinc_unit"),
    (r"lrp_code\.sv", "code_unit"),
    (r"lrp_(xyz|cordic)\.sv", "xyz_unit"),
    (r"lrp_dma", "dma_unit"),
    (r"lrp_health\.sv", "health_unit"),
    (r"lrp_div\.sv", "lrp_div"),
    (r"lrp_sqrt\.sv", "lrp_sqrt"),
    (r"lrp_log\.sv", "lrp_log"),
    (r"lrp_fifo\.sv", "lrp_fifo"),
    (r"lrp_ram_sp\.sv", "lrp_ram_sp"),
    (r"lrp_ram_ecc\.sv", "lrp_ram_ecc"),
]
EXCLUDED = {"lrp_pkg.sv", "lrp_top.sv"}

OPERATORS = [
    "eq_ne",  # == and !=
    "lt_le",  # < and <=
    "gt_ge",  # > and >=
    "add_sub",  # + and -
    "and_or",  # & and |
    "land_lor",  # && and ||
    "invert_cond",  # if (c) to if (!(c))
    "const_flip",  # 1'b0 and 1'b1, '0 and '1
    "drop_term",  # last term of a top-level && or || chain dropped
    "off_by_one",  # a number constant plus one
    "swap_arms",  # the two arms of a ?: swapped
]

DECL_WORDS = {
    "logic", "wire", "reg", "bit", "int", "integer", "localparam", "parameter", "typedef",
    "genvar", "import", "input", "output", "inout", "var", "signed", "unsigned", "longint",
}
SKIP_WORDS = {
    "always_ff", "always_comb", "always_latch", "always", "begin", "end", "else", "endcase",
    "endfunction", "endmodule", "function", "task", "endtask", "initial", "final", "default",
    "module", "endgenerate", "generate",
}
CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "credit", "ptr", "pointer", "state", "full", "empty", "busy",
    "start", "done", "req", "ack", "grant", "push", "pop", "stall", "last", "first", "fire",
    "pending", "active", "allowed", "wait", "claim", "issue", "we", "wr", "rd", "sel", "hit",
    "clear", "flush", "fence", "release", "open", "close", "drop", "err", "error", "overflow",
    "flag", "flags", "mode", "count", "cnt", "level", "left", "remain", "head", "tail", "run",
    "phase", "drain", "armed", "lock", "hold", "retry", "timeout", "take", "have", "go", "abort",
    "stop", "ok", "seen", "write", "read", "use", "free", "lost", "live", "own", "owner", "turn",
    "fault", "fail", "pend", "stuck", "sync", "arm", "armed", "swap", "dump", "keep", "skip", "ready", "accept",
}


def strip_comments(lines):
    out = []
    in_block = False
    for line in lines:
        text = ""
        i = 0
        while i < len(line):
            if in_block:
                end = line.find("*/", i)
                if end < 0:
                    i = len(line)
                else:
                    in_block = False
                    i = end + 2
                continue
            if line.startswith("/*", i):
                in_block = True
                i += 2
                continue
            if line.startswith("//", i):
                break
            if line[i] == '"':
                end = line.find('"', i + 1)
                end = len(line) if end < 0 else end + 1
                text += line[i:end]
                i = end
                continue
            text += line[i]
            i += 1
        out.append(text.rstrip())
    return out


def depth_delta(text):
    return sum(text.count(c) for c in "([{") - sum(text.count(c) for c in ")]}")


def statement_done(text):
    t = text.strip()
    return (t.endswith(";") or re.search(r"\bbegin(\s*:\s*\w+)?$", t) is not None
            or re.fullmatch(r"(end|endcase|endfunction|else|end\s+else)(\s*:\s*\w+)?", t)
            is not None or re.match(r"^(end\s+else\s+)?(if|else\s+if|unique\s+case|case|for)\b", t)
            is not None and t.endswith(")"))


def statements(lines):
    """Group the lines of a file into statements, leaving out the module
    header and the blocks under `ifndef SYNTHESIS."""
    code = strip_comments(lines)
    skip_stack = []
    in_header = False
    group = []
    depth = 0
    for number, text in enumerate(code, 1):
        t = text.strip()
        if t.startswith("`"):
            word = t.split()[0]
            if word in ("`ifndef", "`ifdef"):
                skip_stack.append(word == "`ifndef" and "SYNTHESIS" in t)
            elif word == "`else" and skip_stack:
                skip_stack[-1] = not skip_stack[-1]
            elif word == "`endif" and skip_stack:
                skip_stack.pop()
            continue
        if any(skip_stack):
            continue
        if re.match(r"^module\b", t):
            in_header = True
        if in_header:
            if t == ");":
                in_header = False
            continue
        if not t and not group:
            continue
        group.append((number, text))
        depth += depth_delta(text)
        if depth <= 0 and statement_done(text):
            yield group
            group = []
            depth = 0
    if group:
        yield group


def find_close(text, open_at):
    depth = 0
    for i in range(open_at, len(text)):
        if text[i] in "([{":
            depth += 1
        elif text[i] in ")]}":
            depth -= 1
            if depth == 0:
                return i
    return -1


def assignment_split(text, start):
    """Offset just past the assignment operator of a statement, or -1."""
    depth = 0
    i = start
    while i < len(text):
        c = text[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif depth == 0 and c == "<" and text.startswith("<=", i):
            return i + 2
        elif depth == 0 and c == "=" and not text.startswith("==", i) and text[i - 1] not in "=!<>":
            return i + 1
        i += 1
    return -1


def is_condition(expression):
    """A right-hand side that is a condition rather than a value."""
    return "?" not in expression and re.search(r"&&|\|\||==|!=|[<>]=?", expression.replace("<<", "")
                                                .replace(">>", "")) is not None


def analyse(group, one_bit):
    """Kind, class, expression region and top-level mask of a statement."""
    text = "\n".join(t for _, t in group)
    stripped = text.strip()
    lead = len(text) - len(text.lstrip())
    first = re.match(r"[\w$`]+", stripped)
    word = first.group(0) if first else ""

    if re.search(r"\bbegin\s*:\s*g_", stripped) or stripped.startswith("for (genvar"):
        return None
    if re.match(r"^(end\s+else\s+|else\s+)?if\s*\(\s*!\s*i_rst_n\s*\)", stripped):
        return None
    if word.startswith("$") or word in DECL_WORDS:
        return None
    if re.search(r"#\s*\(", stripped) or re.match(r"^\w+\s+u_\w+\s*\(", stripped):
        return None
    if re.match(r"^\w+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*(\s*,\s*\w+(\s*\[[^\]]*\])*)*\s*;$", stripped):
        return None
    if re.match(r"^\w+_[te](\s|\[)", stripped) or re.match(r"^(\w+::)?\w+_t\b", stripped):
        return None

    cond = re.match(r"^(end\s+else\s+|else\s+)?(if|unique\s+case|case|for)\s*\(", stripped)
    if cond:
        open_at = lead + cond.end() - 1
        close_at = find_close(text, open_at)
        if close_at < 0:
            return None
        start, end = open_at + 1, close_at
        if cond.group(2) == "for":
            parts = text[start:end].split(";")
            if len(parts) != 3:
                return None
            start = start + len(parts[0]) + 1
            end = start + len(parts[1])
        kind = "if" if cond.group(2) == "if" else cond.group(2).split()[-1]
        rest = text[close_at + 1:].strip()
        if kind == "if" and rest and not rest.startswith("begin"):
            # a one-line if with its statement: only the condition is mutated
            pass
        return {"kind": kind, "class": "control", "start": start, "end": end, "text": text}

    if word in SKIP_WORDS and word not in ("default",):
        return None
    label = re.match(r"^(\w+|default)\s*:\s*(?!begin)", stripped)
    offset = lead
    body = stripped
    if label and not stripped.startswith("assign"):
        offset = lead + label.end()
        body = stripped[label.end():]
        if not body or body.startswith("begin"):
            return None
    if word == "return":
        start = offset + len("return")
        end = len(text.rstrip()) - 1
        klass = "control" if is_condition(text[start:end]) else "data"
        return {"kind": "return", "class": klass, "start": start, "end": end, "text": text}
    if word == "assign":
        split = text.find("=", offset)
        lhs = text[offset + len("assign"):split].strip()
        start = split + 1
    else:
        split = assignment_split(text, offset)
        if split < 0:
            return None
        lhs = re.sub(r"\s*(<=|=)$", "", text[offset:split]).strip()
        start = split
    if not re.match(r"^[\w.\[\]{}:,\s'+\-*()]+$", lhs):
        return None
    base = re.match(r"\w+", lhs.lstrip("{"))
    klass = "data"
    words = set(re.split(r"[^a-z0-9]+", lhs.lower()))
    end = len(text.rstrip()) - 1
    if words & CONTROL_WORDS or (base and base.group(0) in one_bit and "." not in lhs):
        klass = "control"
    elif is_condition(text[start:end]):
        klass = "control"
    return {"kind": "assign", "class": klass, "start": start, "end": end, "text": text}


def masks(text, start, end):
    """Per character: inside the region and outside brackets, casts and
    strings (True means an operator may act there), and the paren depth
    relative to the region."""
    ok = [False] * len(text)
    depth = [0] * len(text)
    level = 0
    square = 0
    in_string = False
    for i in range(len(text)):
        c = text[i]
        if c == '"':
            in_string = not in_string
        if c == "[":
            square += 1
        depth[i] = level
        if c == "(":
            level += 1
        elif c == ")":
            level -= 1
        ok[i] = start <= i < end and square == 0 and not in_string
        if c == "]":
            square -= 1
    # width of a cast such as W'(x) or (W + 1)'(x)
    for m in re.finditer(r"'\(", text):
        j = m.start() - 1
        if j >= 0 and text[j] == ")":
            level = 0
            while j >= 0:
                if text[j] == ")":
                    level += 1
                elif text[j] == "(":
                    level -= 1
                ok[j] = False
                if level == 0:
                    break
                j -= 1
        else:
            while j >= 0 and (text[j].isalnum() or text[j] == "_"):
                ok[j] = False
                j -= 1
    return ok, depth


OPERAND_END = re.compile(r"[\w)\]}']$")


def binary_at(text, i):
    before = text[:i].rstrip()
    return bool(OPERAND_END.search(before))


def mutate(op, info, line_start, line_end):
    """Mutated text of the physical line, or None where op does not apply."""
    text = info["text"]
    ok, depth = masks(text, info["start"], info["end"])
    line = text[line_start:line_end]

    def usable(i, n=1):
        return line_start <= i and i + n <= line_end and all(ok[i:i + n])

    def replace(i, n, new):
        j = i - line_start
        return line[:j] + new + line[j + n:]

    single = "\n" not in text
    base_depth = depth[info["start"]] if info["start"] < len(depth) else 0

    if op == "eq_ne":
        for m in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", text):
            if usable(m.start(), 2):
                return replace(m.start(), 2, "!=" if m.group(1) == "==" else "==")
    elif op == "lt_le":
        for m in re.finditer(r"(?<![<])<(=?)(?![<=])", text):
            n = 1 + len(m.group(1))
            if usable(m.start(), n) and binary_at(text, m.start()):
                return replace(m.start(), n, "<" if m.group(1) else "<=")
    elif op == "gt_ge":
        for m in re.finditer(r"(?<![>\-=])>(=?)(?![>])", text):
            n = 1 + len(m.group(1))
            if usable(m.start(), n) and binary_at(text, m.start()):
                return replace(m.start(), n, ">" if m.group(1) else ">=")
    elif op == "add_sub":
        for m in re.finditer(r"(?<![+\-])([+\-])(?![+\-:>=])", text):
            if usable(m.start()) and binary_at(text, m.start()):
                return replace(m.start(), 1, "-" if m.group(1) == "+" else "+")
    elif op == "and_or":
        for m in re.finditer(r"(?<![&|~^])([&|])(?![&|=\-])", text):
            if usable(m.start()) and binary_at(text, m.start()):
                return replace(m.start(), 1, "|" if m.group(1) == "&" else "&")
    elif op == "land_lor":
        for m in re.finditer(r"(&&|\|\|)", text):
            if usable(m.start(), 2):
                return replace(m.start(), 2, "||" if m.group(1) == "&&" else "&&")
    elif op == "invert_cond":
        if info["kind"] == "if" and info["end"] <= line_end and info["start"] >= line_start:
            s, e = info["start"], info["end"]
            j, k = s - line_start, e - line_start
            return line[:j] + "!(" + line[j:k] + ")" + line[k:]
    elif op == "const_flip":
        for m in re.finditer(r"(?<![\w'])(1'b[01]|'[01])(?![\w'])", text):
            n = len(m.group(1))
            if usable(m.start(), n):
                old = m.group(1)
                return replace(m.start(), n, old[:-1] + ("0" if old[-1] == "1" else "1"))
    elif op == "drop_term":
        if single and info["kind"] in ("if", "assign", "return"):
            for pattern in (r"\|\|", r"&&"):
                hits = [m.start() for m in re.finditer(pattern, text)
                        if usable(m.start(), 2) and depth[m.start()] == base_depth]
                if not hits:
                    continue
                # no ?: at the same level, where the chain would only be an arm
                top = [i for i in range(info["start"], info["end"])
                       if text[i] == "?" and depth[i] == base_depth and ok[i]]
                if top:
                    return None
                cut = hits[-1]
                tail_end = info["end"]
                while text[cut - 1] == " ":
                    cut -= 1
                return text[:cut] + text[tail_end:]
    elif op == "off_by_one":
        for m in re.finditer(r"(?<![\w'.$])(\d+)'([dh])([0-9a-fA-F_]+)\b|(?<![\w'.$])(\d+)\b(?!')",
                             text):
            if not usable(m.start(), len(m.group(0))):
                continue
            if m.group(4) is not None:
                value = int(m.group(4))
                return replace(m.start(), len(m.group(0)), str(value + 1))
            width = int(m.group(1))
            value = int(m.group(3).replace("_", ""), 10 if m.group(2) == "d" else 16)
            if value + 1 < (1 << width):
                digits = str(value + 1) if m.group(2) == "d" else format(value + 1, "x")
                return replace(m.start(), len(m.group(0)), f"{width}'{m.group(2)}{digits}")
    elif op == "swap_arms":
        if single and info["kind"] in ("assign", "return"):
            s, e = info["start"], info["end"]
            marks = [i for i in range(s, e) if text[i] == "?" and depth[i] == base_depth and ok[i]]
            if len(marks) != 1:
                return None
            q = marks[0]
            colons = [i for i in range(q, e) if text[i] == ":" and depth[i] == base_depth and ok[i]]
            if len(colons) != 1:
                return None
            c = colons[0]
            arm1 = text[q + 1:c].strip()
            arm2 = text[c + 1:e].strip()
            if not arm1 or not arm2 or arm1 == arm2:
                return None
            return text[:q + 1] + " " + arm2 + " : " + arm1 + text[e:]
    return None


def candidates(path):
    lines = (ROOT / path).read_text().splitlines()
    code = strip_comments(lines)
    one_bit = set()
    for t in code:
        m = re.match(r"^\s*(input|output)?\s*(logic|wire|reg|bit)\s+(?!\[|signed)(\w+(\s*,\s*\w+)*)\s*[;,]?\s*$",
                     t)
        if m:
            one_bit.update(x.strip() for x in m.group(3).split(","))
    result = []
    reset_depth = 0
    for group in statements(lines):
        joined = " ".join(t for _, t in group).strip()
        if reset_depth:
            reset_depth += len(re.findall(r"\bbegin\b", joined))
            reset_depth -= len(re.findall(r"\bend\b", joined))
        elif re.match(r"^if\s*\(\s*!\s*i_rst_n\s*\)\s*begin$", joined):
            reset_depth = 1
        info = analyse(group, one_bit)
        if info is None:
            continue
        # data is written before it is used, so its reset value is not drawn
        if reset_depth and info["class"] == "data":
            continue
        offset = 0
        for number, text in group:
            start, end = offset, offset + len(text)
            offset = end + 1
            if end <= info["start"] or start >= info["end"] + 1:
                continue
            if lines[number - 1].strip() != text.strip():
                continue  # a comment on the line
            applicable = {}
            for op in OPERATORS:
                new = mutate(op, info, start, end)
                if new is not None and new.strip() != text.strip():
                    applicable[op] = new.strip()
            if applicable:
                result.append({"file": path, "line": number, "class": info["class"],
                               "old": text.strip(), "ops": applicable})
    return result


def test_of(path):
    name = Path(path).name
    for pattern, test in TESTS:
        if re.match(pattern, name):
            return test
    sys.exit(f"no unit test for {path}")


def random_source(seed, directory):
    path = Path(directory) / f"random.{seed}"
    with open(path, "wb") as out:
        for i in range(1 << 14):
            out.write(hashlib.sha256(f"lrp mutants {seed} {i}".encode()).digest())
    return path


def shuf(items, count, source):
    lines = "".join(f"{c['file']}:{c['line']}\n" for c in items)
    picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input=lines,
                            capture_output=True, text=True, check=True).stdout.split()
    index = {f"{c['file']}:{c['line']}": c for c in items}
    return [index[p] for p in picked]


REMOVED_TITLE = "# removed rows: id, reason, file:line"


def changed_lines(rev):
    """Commit of rev, and the (file, line) pairs of rtl/ added or changed since."""
    commit = subprocess.run(["git", "rev-parse", "--short", f"{rev}^{{commit}}"], cwd=ROOT,
                            capture_output=True, text=True, check=True).stdout.strip()
    diff = subprocess.run(["git", "diff", "-U0", "--no-color", "--no-ext-diff", commit, "--",
                           "rtl/"], cwd=ROOT, capture_output=True, text=True, check=True).stdout
    lines = set()
    path = None
    for raw in diff.splitlines():
        if raw.startswith("+++ "):
            path = raw[6:] if raw.startswith("+++ b/") else None
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", raw)
        if hunk and path:
            first = int(hunk.group(1))
            count = 1 if hunk.group(2) is None else int(hunk.group(2))
            lines.update((path, n) for n in range(first, first + count))
    return commit, lines


def read_table(path):
    """Rows, seeds drawn, removed rows as (id, file, line), and the text."""
    rows, seeds, removed = [], [], []
    if not path.exists():
        return rows, seeds, removed, None
    for raw in path.read_text().splitlines():
        if raw.startswith("#"):
            m = re.match(r"# draw seed (\d+)", raw)
            if m:
                seeds.append(int(m.group(1)))
            m = re.match(r"# (\d+)\t[^\t]+\t(\S+):(\d+)$", raw)
            if m:
                removed.append((int(m.group(1)), m.group(2), int(m.group(3))))
            continue
        if not raw.strip():
            continue
        cells = raw.split("\t")
        if cells[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, cells)))
    return rows, seeds, removed, path.read_text()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True, help="seed of this draw, used once")
    parser.add_argument("--per-class", type=int, default=15, help="rows wanted of each class")
    parser.add_argument("--list", action="store_true", help="print the candidates and stop")
    parser.add_argument("--changed-since", metavar="REV",
                        help="draw only lines of rtl/ added or changed since REV")
    args = parser.parse_args()

    files = sorted(p.relative_to(ROOT).as_posix() for p in (ROOT / "rtl").glob("lrp_*.sv")
                   if p.name not in EXCLUDED)
    pool = [c for f in files for c in candidates(f)]
    since = ""
    if args.changed_since:
        commit, changed = changed_lines(args.changed_since)
        pool = [c for c in pool if (c["file"], c["line"]) in changed]
        since = f", lines changed since {commit}"
    if args.list:
        for c in pool:
            print(f"{c['file']}:{c['line']}\t{c['class']}\t{','.join(c['ops'])}\t{c['old']}")
        return

    table = ROOT / TABLE
    rows, seeds, removed, existing = read_table(table)
    if args.seed in seeds:
        sys.exit(f"seed {args.seed} was drawn before: a new draw needs a new seed")
    # a line is drawn once, and an id is used once, even after its row was removed
    taken = {(r["file"], int(r["line"])) for r in rows} | {(f, n) for _, f, n in removed}
    ids = [int(r["id"]) for r in rows] + [i for i, _, _ in removed]
    next_id = max(ids, default=0) + 1

    added = []
    with tempfile.TemporaryDirectory() as tmp:
        source = random_source(args.seed, tmp)
        for klass in ("control", "data"):
            want = args.per_class - sum(r["class"] == klass for r in rows)
            if want <= 0:
                continue
            items = [c for c in pool if c["class"] == klass and (c["file"], c["line"]) not in taken]
            # a draw over changed lines takes every line of a class that has fewer than wanted
            if len(items) < want and args.changed_since:
                print(f"only {len(items)} {klass} lines changed, all of them drawn")
                want = len(items)
            if len(items) < want:
                sys.exit(f"only {len(items)} {klass} lines left to draw from")
            if want == 0:
                continue
            added.extend(shuf(items, want, source))

    new_rows = []
    for c in added:
        row_id = next_id + len(new_rows)
        count = len(OPERATORS)
        for k in range(count):
            op = OPERATORS[(row_id - 1 + k) % count]
            if op in c["ops"]:
                break
        new_rows.append({"id": str(row_id), "file": c["file"], "line": str(c["line"]),
                         "class": c["class"], "operator": op, "old": c["old"], "new": c["ops"][op],
                         "test": test_of(c["file"]), "survivor": ""})

    if not new_rows:
        print("the table already holds the wanted rows")
        return
    text = existing if existing is not None else HEADER + "\t".join(COLUMNS) + "\n"
    first, last = new_rows[0]["id"], new_rows[-1]["id"]
    marker = f"# draw seed {args.seed}: rows {first} to {last}{since}\n"
    if existing is None:
        text = HEADER + marker + "\t".join(COLUMNS) + "\n"
    else:
        # the seed line goes with the other header comments
        head, _, body = text.partition("id\t")
        text = head + marker + "id\t" + body
    # new rows go ahead of the removed rows
    body, mark, tail = text.partition(REMOVED_TITLE + "\n")
    for r in new_rows:
        body += "\t".join(r[c] for c in COLUMNS) + "\n"
    table.write_text(body + mark + tail)
    print(f"added rows {first} to {last} to {TABLE} with seed {args.seed}")


if __name__ == "__main__":
    main()
