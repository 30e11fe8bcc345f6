#!/usr/bin/env python3
"""Runs the mutants of dv/mutants/mutants.tsv: `make mutants`.

Each mutant is planted in a copy of rtl/ in build/mutants/<id>/rtl, and its
test runs against the copy (the test's filelist with rtl/ paths remapped).
killed: the test fails (a cycle watchdog too).  survived: it passes.  A build
error, a wall-clock timeout, a line that no longer matches (stale) or a test
that fails on the clean RTL is no kill and is reported as such.  Exits non-zero
if any mutant is not killed and not waived in the table (at most two waivers).

--no-assertions compiles the copies, and the clean baseline, with SYNTHESIS
defined, which leaves out every assertion block of the RTL, so that a kill
comes from the testbench alone.  There a row may survive only if its eighth
column, assertion_only, gives the reason why the line it changes is read by
an RTL assertion and by nothing else; with the assertions in place that
column has no effect.  --rows takes a regular expression on the ids.
"""
import argparse
import os
import re
import shutil
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402  (dv/run_tests.py)

# Lines a mutant may have moved since the draw and still be found
RELOCATE = 20
ROOT = run_tests.ROOT
MAX_WAIVERS = 2


def read_mutants(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if line and not line.startswith(("#", "id\t")):
            f = line.split("\t")
            if len(f) < 6:
                sys.exit(f"{path}: bad row {line!r}")
            rows.append(dict(id=f[0], file=f[1], line=int(f[2]), old=f[3], new=f[4],
                             test=f[5], waiver=f[6].strip() if len(f) > 6 else "",
                             assertion_only=f[7].strip() if len(f) > 7 else ""))
    return rows


def plant(m, work):
    """Copies rtl/ to work/rtl and changes the mutant's line; False if stale."""
    rtl = work / "rtl"
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", rtl)
    target = work / m["file"]
    lines = target.read_text().splitlines(keepends=True)
    at = m["line"] - 1
    if not (0 <= at < len(lines) and lines[at].strip() == m["old"]):
        # The line moved: take the one copy of its text, or, among the copies
        # within RELOCATE lines of the drawn line, the one strictly nearest it.
        hits = [i for i, l in enumerate(lines) if l.strip() == m["old"]]
        if len(hits) > 1:
            near = sorted(hits, key=lambda i: abs(i - at))
            near = [i for i in near if abs(i - at) <= RELOCATE]
            if len(near) == 1 or (len(near) > 1 and abs(near[0] - at) < abs(near[1] - at)):
                hits = near[:1]
        if len(hits) != 1:
            return False
        at = hits[0]
    indent = lines[at][:len(lines[at]) - len(lines[at].lstrip())]
    lines[at] = indent + m["new"] + "\n"
    target.write_text("".join(lines))
    return True


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    ap.add_argument("--list", default=str(ROOT / "dv/tests/tests.txt"))
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    ap.add_argument("--timeout", type=float, default=300.0, help="seconds per run")
    ap.add_argument("--sim", default=os.environ.get("GBK_SIM"), help="simulator command")
    ap.add_argument("--workdir", default=None,
                    help="build/mutants, or build/mutants_tb with --no-assertions")
    ap.add_argument("--rows", default="", help="regular expression on mutant ids")
    ap.add_argument("--no-assertions", action="store_true",
                    help="the RTL's assertion blocks left out (SYNTHESIS defined)")
    args = ap.parse_args()
    defines = ("SYNTHESIS",) if args.no_assertions else ()
    if args.workdir is None:
        args.workdir = str(ROOT / ("build/mutants_tb" if args.no_assertions else "build/mutants"))
    if not args.sim:
        sys.exit("no simulator command: run `make mutants`, or give --sim / GBK_SIM")
    if not Path(args.table).exists() or not read_mutants(args.table):
        print(f"no mutants in {args.table}: nothing checked (dv/mutants/draw.py draws them)")
        return 1
    muts, tests = read_mutants(args.table), run_tests.read_tests(args.list)
    waived = [m for m in muts if m["waiver"]]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"{len(waived)} waivers in {args.table}; at most {MAX_WAIVERS} are allowed")
    muts = [m for m in muts if re.search(args.rows, m["id"])]
    waived = [m for m in muts if m["waiver"]]
    if not muts:
        print(f"no mutant id matches {args.rows!r}: nothing checked")
        return 1
    unknown = sorted({m["test"] for m in muts} - tests.keys())
    if unknown:
        sys.exit(f"mutants name tests that {args.list} lacks: {unknown}")
    work = Path(args.workdir)

    def baseline(name):
        return run_tests.run_test(tests[name], args.sim, args.timeout, work / "baseline",
                                  defines=defines)

    def one(m):
        if not plant(m, work / m["id"]):
            return "stale", f"line {m['line']} of {m['file']} no longer reads {m['old']!r}"
        kind, reason = run_tests.run_test(tests[m["test"]], args.sim, args.timeout,
                                          work / m["id"], rtl_dir=work / m["id"] / "rtl",
                                          defines=defines)
        return {"fail": "killed", "pass": "survived", "build": "build error",
                "timeout": "timeout"}[kind], reason

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        names = sorted({m["test"] for m in muts})
        base = dict(zip(names, pool.map(baseline, names)))
        clean = [m for m in muts if base[m["test"]][0] == "pass"]
        results = dict(zip([m["id"] for m in clean], pool.map(one, clean)))
    for name, (kind, reason) in base.items():
        if kind != "pass":
            print(f"baseline {name} fails on the clean RTL ({reason}): its mutants are not run")
    counts, bad, exempt = {}, [], []
    for m in muts:
        kind, reason = results.get(m["id"], ("no baseline", base[m["test"]][1]))
        counts[kind] = counts.get(kind, 0) + 1
        note = ""
        if kind != "killed":
            if m["waiver"]:
                note = f" [waived: {m['waiver']}]"
            elif args.no_assertions and kind == "survived" and m["assertion_only"]:
                note = f" [assertion only: {m['assertion_only']}]"
                exempt.append(m["id"])
            else:
                note = " [NOT WAIVED]"
                bad.append(m["id"])
        print(f"{m['id']} {kind:11s} {m['file']}:{m['line']} by {m['test']}: "
              f"{m['old']}  ->  {m['new']}  ({reason}){note}")
    print("mutants" + (" (RTL assertions left out)" if args.no_assertions else "") + ": "
          + ", ".join(f"{n} {k}" for k, n in sorted(counts.items()))
          + f" of {len(muts)}; {len(waived)} waived"
          + (f", {len(exempt)} marked assertion only ({' '.join(exempt)})" if exempt else ""))
    if bad:
        print(f"mutants not killed and not waived: {' '.join(bad)}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
