#!/usr/bin/env python3
"""Proves a mutant of gbk_adapt equivalent: `make formal` (proof adapt_m25).

Plants the mutant's row of dv/mutants/mutants.tsv into a copy of rtl/ under
build/formal, renames the copied module to gbk_adapt_m25 and runs the miter
proof of formal/adapt_m25/adapt_m25.sby on it.  A row that no longer matches
its line is an error, never a pass.
"""
import argparse
import os
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/mutants"))
import run_mutants  # noqa: E402

COPY = ROOT / "build/formal/adapt_m25_copy"


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("workdir", help="proof folder, handed to the prover's -d")
    ap.add_argument("--mutant", default="m25")
    ap.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    args = ap.parse_args()

    rows = [m for m in run_mutants.read_mutants(args.table) if m["id"] == args.mutant]
    if len(rows) != 1 or rows[0]["file"] != "rtl/gbk_adapt.sv":
        sys.exit(f"no single row {args.mutant} on rtl/gbk_adapt.sv in the mutant table")
    planted = COPY / "planted"
    if not run_mutants.plant(rows[0], planted):
        sys.exit(f"{args.mutant}: line {rows[0]['line']} no longer reads {rows[0]['old']!r}")

    text = (planted / "rtl/gbk_adapt.sv").read_text()
    if text.count("module gbk_adapt\n") != 1:
        sys.exit("gbk_adapt.sv: module header not found")
    (COPY / "gbk_adapt_m25.sv").write_text(text.replace("module gbk_adapt\n",
                                                        "module gbk_adapt_m25\n"))
    print(f"{args.mutant} planted at line {rows[0]['line']}: {rows[0]['new']}", flush=True)

    os.chdir(ROOT)
    sby = ["sby", "-f", "-d", args.workdir, "formal/adapt_m25/adapt_m25.sby"]
    os.execvp(sby[0], sby)


if __name__ == "__main__":
    main()
