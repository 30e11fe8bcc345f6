#!/usr/bin/env python3
"""Draws mutants (deliberate test bugs) into dv/mutants/mutants.tsv.

    dv/mutants/draw.py gbk_corr=corr_basic gbk_ffe=ffe_taps ...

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
"""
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


OPERATORS = [op_addsub, op_cond, op_const, op_cmp, op_dropterm, op_hold]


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


def main(words):
    asked = dict(w.split("=", 1) for w in words)
    bad = [u for u in asked if u not in UNITS or not unit_files(u)]
    if not asked or bad:
        sys.exit(__doc__ + f"\nunknown or missing units: {bad}" if bad else __doc__)
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = [l.split("\t") for l in TABLE.read_text().splitlines()
            if l and not l.startswith(("#", "id\t"))]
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
    next_id, new_rows = len(rows) + 1, []
    with tempfile.TemporaryDirectory() as tmp:
        for unit in [u for u in UNITS if u in asked]:
            cands = {}
            for path, no, text in lines[unit]:
                code = text.split("//")[0]
                if "\t" in text or SKIP.match(text) or not STATEMENT.search(code) \
                        or re.match(r"\s*(for|while|case|unique|priority)\b", code):
                    continue
                muts = [(op, op(text)) for op in OPERATORS]
                muts = [(op, new) for op, new in muts if new and new != text]
                if muts:
                    parts = {p for w in re.findall(r"\w+", code) for p in w.lower().split("_")}
                    cands[f"{path}:{no}"] = (text, muts, "control" if parts & CONTROL else "data")
            k = min(share[unit], len(cands))
            pools = {kind: [n for n, c in cands.items() if c[2] == kind]
                     for kind in ("control", "data")}
            want = {"control": min(k // 2, len(pools["control"]))}
            want["data"] = min(k - want["control"], len(pools["data"]))
            want["control"] = min(k - want["data"], len(pools["control"]))
            picked = []
            for kind in ("control", "data"):
                picked += shuf(pools[kind], want[kind], f"grosbeak/{unit}/{kind}", tmp)
            for key in sorted(picked, key=lambda k: (k.split(":")[0], int(k.split(":")[1]))):
                text, muts, kind = cands[key]
                path, no = key.split(":")
                # The operator list in turn, from the one after the last mutant's.
                start = (next_id - 1) % len(OPERATORS)
                op, new = min(muts, key=lambda m: (OPERATORS.index(m[0]) - start)
                              % len(OPERATORS))
                new_rows.append([f"m{next_id:02d}", path, no, text.strip(), new.strip(),
                                 asked[unit], ""])
                print(f"m{next_id:02d} {key} {kind} {op.__name__[3:]}: "
                      f"{text.strip()}  ->  {new.strip()}")
                next_id += 1
            print(f"{unit}: {len(picked)} of a share of {share[unit]} "
                  f"({len(lines[unit])} code lines, {len(cands)} candidate lines)")
    with open(TABLE, "a") as fh:
        for r in new_rows:
            fh.write("\t".join(r) + "\n")
    print(f"{len(rows) + len(new_rows)} of {TOTAL} mutants now in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main(sys.argv[1:])
