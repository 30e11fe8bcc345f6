#!/usr/bin/env python3
"""Draws mutants (deliberate test bugs) into dv/mutants/mutants.tsv.

    dv/mutants/draw.py gbk_corr=corr_basic gbk_ffe=ffe_taps ...
    dv/mutants/draw.py --round r2 [--rows 2] [--since REV] [--lines arithmetic] \
        ffe=gbk_tb_datapath_s16 ...

Each word names a unit whose tests pass and the test that must catch its
mutants.  The plan has TOTAL mutants over the UNITS below, apportioned by
each unit's code lines (not blank, not comment; a unit is rtl/<unit>.sv
with its helpers rtl/<unit>_*.sv, packages aside).  A draw hands out what is
left of TOTAL over the units not yet in the table, counting a unit whose
file does not exist yet at the mean size of those that do, and draws only
the shares of the units named.  Rows already in the table stay; a unit is
drawn once.  Lines are picked with shuf and a fixed random source, about
half from control logic and half from data logic, and each line gets one
fault from the fixed OPERATORS list, so the same RTL gives the same draw.

A later round (--round NAME) adds --rows rows to each GROUPS entry named,
from lines that no row holds yet, seeded by the round's name.  With --since
only lines added or changed since that git revision are candidates, with
--lines arithmetic only lines that add, shift, multiply, compare, select or
invert, and with --functions only lines inside the bodies of the functions
named.  The round's command line goes into the table as a comment above its
rows.
"""
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
TOTAL = 30
UNITS = ["gbk_align", "gbk_corr", "gbk_cal_og", "gbk_cal_skew", "gbk_ffe", "gbk_dfe",
         "gbk_mlse", "gbk_symout", "gbk_cdr", "gbk_adapt", "gbk_mon", "gbk_coef",
         "gbk_regs", "gbk_seq"]
# File groups of the later rounds, by module name (rtl/<name>.sv)
GROUPS = {
    "align":     ["gbk_align"],
    "corr":      ["gbk_corr"],
    "ffe":       ["gbk_ffe", "gbk_csa_tree", "gbk_booth_pkg"],
    "dfe":       ["gbk_dfe", "gbk_dfe_compose", "gbk_dfe_prefix"],
    "mlse":      ["gbk_mlse", "gbk_mlse_block", "gbk_mlse_tree", "gbk_mlse_pkg"],
    "symout":    ["gbk_symout"],
    "mon_stats": ["gbk_mon_stats"],
    "mon_prbs":  ["gbk_mon_prbs"],
    "cdr_fd":    ["gbk_cdr_fd"],
    "cdr_loop":  ["gbk_cdr_loop", "gbk_cdr"],
    "cdr_det":   ["gbk_cdr_detect"],
    "cdr_pkg":   ["gbk_cdr_pkg"],
    "adapt":     ["gbk_adapt", "gbk_adapt_burst", "gbk_adapt_gear", "gbk_adapt_sums"],
    "seq":       ["gbk_seq"],
    "skew":      ["gbk_cal_skew", "gbk_cal_skew_dd", "gbk_cal_skew_solve", "gbk_cal_skew_clip"],
    "cal":       ["gbk_cal_og", "gbk_cal_acc", "gbk_cal_sums", "gbk_cal_window"],
    "regs":      ["gbk_regs", "gbk_regs_apb"],
}
HEADER = """\
# Mutants: deliberate test bugs, planted only in copies of the RTL
# (build/mutants/<id>/rtl/ by dv/mutants/run_mutants.py), never in rtl/.
# Each row changes one line; the test named must fail on that copy (killed).
# Drawn by dv/mutants/draw.py; later draws only add rows.  waiver: empty, or
# the reason why this mutant may survive (at most two waivers in all).
id\tfile\tline\told\tnew\ttest\twaiver
"""
CONTROL = {"valid", "vld", "rst", "reset", "state", "st", "en", "ena", "enable",
           "commit", "sel", "select", "cnt", "count", "counter", "ctr"}
SKIP = re.compile(r"^\s*(module|endmodule|import|input|output|inout|parameter|localparam|"
                  r"logic|wire|reg|bit|int|integer|typedef|genvar|function|endfunction|"
                  r"`|assert|property|endproperty|a_\w+\s*:|\$)")
# Lines that compute: an assignment, a test or a return (declarations and
# loop headers are left alone).
STATEMENT = re.compile(r"(?<![<>=!])=(?!=)|<=|\bif\s*\(|\?|\breturn\b")
OPERAND = r"(?:[A-Za-z_][\w.]*(?:\[[^\]\[]*\])*|\d+'[sS]?[dDhHbB][0-9a-fA-F_]+|\d+)"


def balanced(s, i):
    """Index after the parenthesis group that opens at s[i], or -1."""
    depth = 0
    for j in range(i, len(s)):
        depth += {"(": 1, ")": -1}.get(s[j], 0)
        if depth == 0:
            return j + 1
    return -1


def outside(s, pos):
    """True if pos is outside [...] (ranges and indexes are left alone)."""
    return s[:pos].count("[") == s[:pos].count("]")


def first(pattern, s):
    return next((m for m in re.finditer(pattern, s) if outside(s, m.start())), None)


def op_addsub(s):
    m = first(r"(?<=[\w)\]'])(\s*)([+-])(?![+\-:=>])(\s*)(?=[\w($'])", s)
    if m:
        return s[:m.start(2)] + ("-" if m.group(2) == "+" else "+") + s[m.end(2):]


def op_cond(s):
    m = re.search(r"\bif\s*\(", s)
    if m:
        end = balanced(s, m.end() - 1)
        if end > 0:
            return s[:m.end() - 1] + "(!" + s[m.end() - 1:end] + ")" + s[end:]


def op_const(s):
    m = first(r"\b(\d+)'([sS]?)([dD])(\d+)\b", s)
    if m:
        width, val = int(m.group(1)), int(m.group(4))
        new = val + 1 if val + 1 < 2 ** width else val - 1
        return s[:m.start(4)] + str(new) + s[m.end(4):]
    m = first(r"(?<![\w'.])(\d+)(?![\w'])", s.split("//")[0])
    if m:
        return s[:m.start()] + str(int(m.group(1)) + 1) + s[m.end():]


def op_cmp(s):
    swap = {"==": "!=", "!=": "==", ">=": "<", "<": ">=", ">": "<="}
    m = first(r"(?<![<>=!])(==|!=|>=|<(?![<=])|>(?![>=]))(?![=>])", s)
    if m and not re.search(r"(<=|=>|->|<<|>>)", s[m.start(1) - 1:m.end(1) + 1]):
        return s[:m.start(1)] + swap[m.group(1)] + s[m.end(1):]


def op_dropterm(s):
    m = first(r"(?<=[\w)\]])\s*([&|^])(?![&|~^=])\s*", s)
    if m:
        rest = s[m.end():]
        if rest.startswith("("):
            end = balanced(rest, 0)
        else:
            om = re.match(OPERAND, rest)
            end = om.end() if om else -1
        if end > 0:
            return s[:m.start()] + rest[end:]


def op_hold(s):
    m = re.search(r"(^\s*|\bbegin\s+|\belse\s+|\)\s*)([A-Za-z_][\w.]*(?:\[[^\]\[]*\])*)"
                  r"\s*<=\s*([^;]+);", s)
    if m and m.group(3).strip() != m.group(2):
        return s[:m.start(3)] + m.group(2) + s[m.end(3):]


def op_swap(s):
    """a ? b : c becomes a ? c : b."""
    m = first(r"\?", s)
    if not m:
        return None
    depth, colon, end = 0, -1, -1
    for j in range(m.end(), len(s)):
        c = s[j]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            if depth == 0:
                end = j
                break
            depth -= 1
        elif c == ":" and depth == 0 and colon < 0:
            colon = j
        elif c in ",;" and depth == 0:
            end = j
            break
    if colon < 0 or end < 0 or "?" in s[m.end():end]:
        return None
    yes, no = s[m.end():colon].strip(), s[colon + 1:end].strip()
    if yes == no:
        return None
    return f"{s[:m.end()]} {no} : {yes}{' ' if s[end] not in ',;)]}' else ''}{s[end:]}"


def op_invert(s):
    """Drops the first ~ or ! (not !=)."""
    m = first(r"[~!](?!=)", s.split("//")[0])
    if m:
        return s[:m.start()] + s[m.end():]


# Later operators go at the end, so that earlier draws stay reproducible.
OPERATORS = [op_addsub, op_cond, op_const, op_cmp, op_dropterm, op_hold, op_swap, op_invert]


def code_lines(path):
    """(number, text) of lines that are code: no comment, no blank, no assertion block."""
    out, block_comment, hidden = [], False, 0
    for no, line in enumerate(path.read_text().splitlines(), 1):
        text = line
        if block_comment:
            if "*/" not in text:
                continue
            text, block_comment = text.split("*/", 1)[1], False
        if "/*" in text:
            block_comment = "*/" not in text.split("/*", 1)[1]
            text = text.split("/*", 1)[0]
        code = text.split("//")[0].strip()
        if re.match(r"`ifn?def\s+SYNTHESIS|`ifdef\s+FORMAL", code) or hidden:
            hidden += code.startswith("`if") - code.startswith("`endif")
            continue
        if code:
            out.append((no, line))
    return out


def random_source(seed, path):
    """A fixed byte stream for shuf --random-source: SHA-256 of the seed in counter mode."""
    data = b"".join(hashlib.sha256(f"{seed}/{i}".encode()).digest() for i in range(4096))
    Path(path).write_bytes(data)


def shuf(items, k, seed, tmp):
    src, lst = Path(tmp) / "rand", Path(tmp) / "list"
    random_source(seed, src)
    lst.write_text("".join(f"{i}\n" for i in items))
    res = subprocess.run(["shuf", "-n", str(k), f"--random-source={src}", str(lst)],
                         check=True, capture_output=True, text=True)
    return res.stdout.split()


def apportion(budget, sizes):
    """Largest-remainder shares of budget by size."""
    total = sum(sizes.values()) or 1
    exact = {u: budget * n / total for u, n in sizes.items()}
    share = {u: int(x) for u, x in exact.items()}
    for u in sorted(exact, key=lambda u: share[u] - exact[u])[:budget - sum(share.values())]:
        share[u] += 1
    return share


def unit_files(unit):
    """A unit's own files: rtl/<unit>.sv and its helpers rtl/<unit>_*.sv, packages aside."""
    main = ROOT / f"rtl/{unit}.sv"
    helpers = [f for f in sorted((ROOT / "rtl").glob(f"{unit}_*.sv"))
               if not f.name.endswith("_pkg.sv")
               and not any(f.name.startswith(u + "_") for u in UNITS if len(u) > len(unit))]
    return [main] + helpers if main.exists() else []


def unit_of(path):
    return max((u for u in UNITS if Path(path).stem == u or Path(path).stem.startswith(u + "_")),
               key=len, default=None)


def read_rows():
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    return [l.split("\t") for l in TABLE.read_text().splitlines()
            if l and not l.startswith(("#", "id\t"))]


def arithmetic(text):
    """True for a line that adds, shifts, multiplies, compares, selects or inverts."""
    code = text.split("//")[0]
    return bool(op_addsub(code) or op_cmp(code) or first(r"<<<?|>>>?|\*|\?|\^|~", code))


def candidates(lines, taken=(), only_arithmetic=False):
    """Lines that take a fault: {path:no: (text, faults, kind)}.

    With only_arithmetic, lines that compute a value or a decision, and their
    faults without op_hold, which would only freeze a register.
    """
    cands = {}
    for path, no, text in lines:
        code = text.split("//")[0]
        if f"{path}:{no}" in taken or f"{path}\t{text.strip()}" in taken \
                or "\t" in text or SKIP.match(text) \
                or not STATEMENT.search(code) \
                or re.match(r"\s*(for|while|case|unique|priority)\b", code) \
                or (only_arithmetic and not arithmetic(text)):
            continue
        ops = [op for op in OPERATORS if not (only_arithmetic and op is op_hold)]
        muts = [(op, op(text)) for op in ops]
        muts = [(op, new) for op, new in muts if new and new != text]
        if muts:
            parts = {p for w in re.findall(r"\w+", code) for p in w.lower().split("_")}
            cands[f"{path}:{no}"] = (text, muts, "control" if parts & CONTROL else "data")
    return cands


def pick(cands, k, seed, tmp):
    """k lines, half control and half data where both pools allow."""
    k = min(k, len(cands))
    pools = {kind: [n for n, c in cands.items() if c[2] == kind] for kind in ("control", "data")}
    want = {"control": min(k // 2, len(pools["control"]))}
    want["data"] = min(k - want["control"], len(pools["data"]))
    want["control"] = min(k - want["data"], len(pools["control"]))
    picked = []
    for kind in ("control", "data"):
        picked += shuf(pools[kind], want[kind], f"{seed}/{kind}", tmp)
    return sorted(picked, key=lambda k: (k.split(":")[0], int(k.split(":")[1])))


def make_rows(picked, cands, test, next_id):
    rows = []
    for key in picked:
        text, muts, kind = cands[key]
        path, no = key.split(":")
        # The operator list in turn, from the one after the last mutant's.
        start = (next_id - 1) % len(OPERATORS)
        op, new = min(muts, key=lambda m: (OPERATORS.index(m[0]) - start) % len(OPERATORS))
        rows.append([f"m{next_id:02d}", path, no, text.strip(), new.strip(), test, ""])
        print(f"m{next_id:02d} {key} {kind} {op.__name__[3:]}: {text.strip()}  ->  {new.strip()}")
        next_id += 1
    return rows


def next_number(rows):
    return max((int(r[0][1:]) for r in rows), default=0) + 1


def append(new_rows, comment=None):
    with open(TABLE, "a") as fh:
        if comment:
            fh.write(f"# {comment}\n")
        for r in new_rows:
            fh.write("\t".join(r) + "\n")


def first_draw(words):
    asked = dict(w.split("=", 1) for w in words)
    bad = [u for u in asked if u not in UNITS or not unit_files(u)]
    if not asked or bad:
        sys.exit(__doc__ + f"\nunknown or missing units: {bad}" if bad else __doc__)
    rows = read_rows()
    drawn = {unit_of(r[1]) for r in rows}
    again = [u for u in asked if u in drawn]
    if again:
        sys.exit(f"already drawn: {again}")
    lines = {u: [(f.relative_to(ROOT).as_posix(), no, text)
                 for f in unit_files(u) for no, text in code_lines(f)]
             for u in UNITS if unit_files(u)}
    mean = sum(len(v) for v in lines.values()) / max(1, len(lines))
    pending = {u: len(lines[u]) if u in lines else mean for u in UNITS if u not in drawn}
    share = apportion(TOTAL - len(rows), pending)
    next_id, new_rows = next_number(rows), []
    with tempfile.TemporaryDirectory() as tmp:
        for unit in [u for u in UNITS if u in asked]:
            cands = candidates(lines[unit])
            picked = pick(cands, share[unit], f"grosbeak/{unit}", tmp)
            new_rows += make_rows(picked, cands, asked[unit], next_id)
            next_id += len(picked)
            print(f"{unit}: {len(picked)} of a share of {share[unit]} "
                  f"({len(lines[unit])} code lines, {len(cands)} candidate lines)")
    append(new_rows)
    print(f"{len(rows) + len(new_rows)} of {TOTAL} mutants now in {TABLE.relative_to(ROOT)}")


def function_lines(path, names):
    """Line numbers inside the bodies of the named functions of path."""
    numbers, inside = set(), False
    for no, line in enumerate(path.read_text().splitlines(), 1):
        code = line.split("//")[0]
        if inside and re.match(r"\s*endfunction\b", code):
            inside = False
        elif inside:
            numbers.add(no)
        else:
            m = re.match(r"\s*function\b.*?(\w+)\s*\(", code)
            inside = bool(m) and m.group(1) in names
    return numbers


def changed_lines(path, since):
    """Line numbers of path added or changed since the git revision."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT,
                          check=True, capture_output=True, text=True).stdout
    numbers = set()
    for m in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(m.group(1)), int(m.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def round_draw(argv):
    ap = argparse.ArgumentParser(prog="draw.py --round")
    ap.add_argument("--round", required=True, help="name of the round, part of its seed")
    ap.add_argument("--rows", type=int, default=2, help="rows a group")
    ap.add_argument("--since", help="git revision: only lines changed since it")
    ap.add_argument("--lines", choices=("all", "arithmetic"), default="all",
                    help="arithmetic: lines that compute a value or a decision")
    ap.add_argument("--functions", help="comma-separated function names: only their bodies")
    ap.add_argument("groups", nargs="+", metavar="GROUP=TEST")
    args = ap.parse_args(argv)
    names = set(args.functions.split(",")) if args.functions else None
    asked = dict(w.split("=", 1) for w in args.groups)
    bad = [g for g in asked if g not in GROUPS]
    if bad:
        sys.exit(f"unknown groups {bad}; known: {' '.join(GROUPS)}")
    rows = read_rows()
    if any(l.startswith(f"# round {args.round}:") for l in TABLE.read_text().splitlines()):
        sys.exit(f"round {args.round} is already in the table")
    # A row's line may have moved since its draw, so its text counts as well
    taken = {f"{r[1]}:{r[2]}" for r in rows} | {f"{r[1]}\t{r[3]}" for r in rows}
    next_id, new_rows = next_number(rows), []
    with tempfile.TemporaryDirectory() as tmp:
        for group, test in asked.items():
            files = [ROOT / f"rtl/{name}.sv" for name in GROUPS[group]]
            lines = []
            for f in files:
                if not f.exists():
                    continue
                keep = changed_lines(f, args.since) if args.since else None
                if names is not None:
                    inside = function_lines(f, names)
                    keep = inside if keep is None else keep & inside
                lines += [(f.relative_to(ROOT).as_posix(), no, text)
                          for no, text in code_lines(f) if keep is None or no in keep]
            cands = candidates(lines, taken, args.lines == "arithmetic")
            picked = pick(cands, args.rows, f"grosbeak/{args.round}/{group}", tmp)
            new_rows += make_rows(picked, cands, test, next_id)
            next_id += len(picked)
            print(f"{group}: {len(picked)} of {args.rows} ({len(lines)} code lines, "
                  f"{len(cands)} candidate lines)")
    if not new_rows:
        sys.exit(f"round {args.round}: no line to draw, nothing written")
    command = " ".join(["dv/mutants/draw.py"] + argv)
    append(new_rows, f"round {args.round}: {command}")
    print(f"{len(rows) + len(new_rows)} mutants now in {TABLE.relative_to(ROOT)}")


def main(argv):
    if any(a.startswith("--") for a in argv):
        round_draw(argv)
    else:
        first_draw(argv)


if __name__ == "__main__":
    main(sys.argv[1:])
