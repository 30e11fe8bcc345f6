#!/usr/bin/env python3
# =============================================================================
# coverage.py : RTL line, branch and cover-point summary
# =============================================================================
"""RTL coverage summary of the merged Verilator data of every test."""
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

from run_tests import read_known

ROOT = Path(__file__).resolve().parent.parent
RTL = "rtl/"
KINDS = ("line", "branch")
NAMES = {"line": "lines", "branch": "branches"}


# -----------------------------------------------------------------------------
# Coverage points
# -----------------------------------------------------------------------------
def read_points(path):
    """Points of a coverage .dat file, as (fields, count)."""
    points = []
    for text in Path(path).read_text(encoding="latin-1").splitlines():
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    lines = ["# SystemC::Coverage-3"]
    for fields, count in points:
        body = "".join(f"\x01{key}\x02{value}" for key, value in fields.items())
        lines.append(f"C '{body}' {count}")
    Path(path).write_text("\n".join(lines) + "\n", encoding="latin-1")


def rtl_points(points):
    """Line and branch points of rtl/, one per source location.

    Instances, parameter sets and testbenches of one module share a source
    location, so a location is covered if any of them reached it.
    """
    merged = {}
    for fields, count in points:
        if not fields.get("f", "").startswith(RTL) or fields.get("t") not in KINDS:
            continue
        key = tuple(fields.get(k, "") for k in ("f", "l", "n", "t", "o"))
        if key in merged:
            merged[key][1] += count
        else:
            merged[key] = [dict(fields, h=fields["f"]), count]
    return [tuple(value) for value in merged.values()]


# -----------------------------------------------------------------------------
# Waivers
# -----------------------------------------------------------------------------
def read_waivers(path):
    """Lines `<file>:<first>[-<last>] <line|branch|all> <reason>`, for points not hit."""
    waivers = []
    if not Path(path).exists():
        return waivers
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        match = re.fullmatch(r"\s*(\S+):(\d+)(?:-(\d+))?\s+(line|branch|all)\s+(\S.*)", text)
        if not match:
            sys.exit(f"{path}:{number}: expected `<file>:<line>[-<line>] <kind> <reason>`")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        waivers.append(dict(file=match.group(1), first=first, last=last, kind=match.group(4),
                            reason=match.group(5), used=0))
    return waivers


def waived(fields, waivers):
    for waiver in waivers:
        if (fields["f"] == waiver["file"] and waiver["first"] <= int(fields["l"]) <= waiver["last"]
                and waiver["kind"] in ("all", fields["t"])):
            waiver["used"] += 1
            return True
    return False


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def where(fields):
    """Source lines of a point: the statement lines of a block, else its line."""
    if fields["t"] == "line" and fields.get("S"):
        return fields["S"]
    return f"{fields['l']}({fields.get('o', '')})"


def report_files(points):
    table = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    for fields, count in points:
        cell = table[fields["f"]][fields["t"]]
        cell[0] += count > 0
        cell[1] += 1
    total = {kind: [sum(table[f][kind][i] for f in table) for i in (0, 1)] for kind in KINDS}

    print(f"{'File':<26}{'Lines':>9}{'Branches':>27}")
    for name in sorted(table) + ["total"]:
        row = total if name == "total" else table[name]
        cells = "".join(f"{row[k][0]:>5} / {row[k][1]:<5}{percent(*row[k]):>6.1f}%      " for k in KINDS)
        print(f"{name:<26}{cells}".rstrip())
    return {kind: percent(*total[kind]) for kind in KINDS}


def report_uncovered(points):
    missed = defaultdict(list)
    for fields, count in sorted(points, key=lambda p: (p[0]["f"], int(p[0]["l"]))):
        if count == 0:
            missed[fields["f"]].append(where(fields))
    print("\nUncovered points by unit (statement lines of a block, or line(branch)):")
    for name, places in sorted(missed.items()):
        print(f"  {Path(name).stem}: {' '.join(places)}")
    if not missed:
        print("  none")


def report_bins(points):
    coverpoints = defaultdict(lambda: [0, 0, []])
    for fields, count in points:
        if fields.get("t") != "covergroup":
            continue
        group = fields.get("h", "").replace("__vlAnonCG_", "").rsplit(".", 1)[0]
        entry = coverpoints[group]
        entry[0] += count > 0
        entry[1] += 1
        if count == 0:
            entry[2].append(fields.get("bin", "?"))
    hit, total = (sum(e[i] for e in coverpoints.values()) for i in (0, 1))
    print(f"\nCover points: {hit} of {total} bins hit ({percent(hit, total):.1f}%)")
    for name, (hit, total, missing) in sorted(coverpoints.items()):
        print(f"  {name:<32}{hit:>4} / {total:<4}" + (f" missing {' '.join(missing)}" if missing else ""))


def report_tests(runs):
    """Points that one test alone reaches, from each test's own data."""
    reached = {}
    for dat in sorted(Path(runs).glob("*.dat")):
        reached[dat.stem] = {tuple(fields.get(k, "") for k in ("f", "l", "n", "t", "o"))
                             for fields, count in rtl_points(read_points(dat)) if count > 0}
    holders = defaultdict(int)
    for keys in reached.values():
        for key in keys:
            holders[key] += 1
    own = {name: sum(holders[key] == 1 for key in keys) for name, keys in reached.items()}
    print(f"\nPoints that one test alone reaches, of {len(reached)} tests with data:")
    for name, count in sorted(own.items(), key=lambda item: -item[1]):
        if count:
            print(f"  {name:<40}{count:>6}")
    print(f"Tests that reach no point of their own: "
          f"{' '.join(sorted(n for n, c in own.items() if not c)) or 'none'}")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", help="merged coverage .dat of all tests")
    parser.add_argument("--goal", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("--waivers", default=str(ROOT / "dv/coverage_waivers.txt"))
    parser.add_argument("--annotate", help="folder for the annotated RTL sources")
    parser.add_argument("--runs", help="folder of the test logs, to list tests without data")
    parser.add_argument("--per-test", action="store_true",
                        help="with --runs, the points that each test alone reaches")
    parser.add_argument("--known", default=str(ROOT / "dv/tests/known_issues.txt"),
                        help="known issues, where coverage_line and coverage_branch excuse a miss")
    args = parser.parse_args()

    if not Path(args.merged).is_file():
        print(f"coverage: {args.merged} does not exist")
        return 1
    points = read_points(args.merged)
    waivers = read_waivers(args.waivers)
    measured = rtl_points(points)
    kept = [p for p in measured if p[1] > 0 or not waived(p[0], waivers)]
    if not kept:
        print(f"coverage: no RTL line or branch point in {args.merged}")
        return 1

    # The tool's own summary and annotation, of the RTL points kept
    rtl_dat = Path(args.merged).with_name("rtl.dat")
    write_points(rtl_dat, kept)
    subprocess.run(["verilator_coverage", "--report", "summary", str(rtl_dat)], cwd=ROOT,
                   check=True)
    if args.annotate:
        subprocess.run(["verilator_coverage", "--annotate", args.annotate, "--annotate-points",
                        str(rtl_dat)], cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    print()

    figures = report_files(kept)
    report_uncovered(kept)
    report_bins(points)

    unwaived = {kind: percent(sum(p[1] > 0 for p in measured if p[0]["t"] == kind),
                              sum(p[0]["t"] == kind for p in measured)) for kind in KINDS}
    print(f"\nWaived points: {sum(w['used'] for w in waivers)}, without them lines "
          f"{unwaived['line']:.1f}% and branches {unwaived['branch']:.1f}%")
    for waiver in waivers:
        state = f"{waiver['used']} points" if waiver["used"] else "stale, no point left to waive"
        print(f"  {waiver['file']}:{waiver['first']}-{waiver['last']} {waiver['kind']}, {state}")
        print(f"    {waiver['reason']}")
    failed = False
    if args.runs and args.per_test:
        report_tests(args.runs)
    if args.runs:
        runs = Path(args.runs)
        silent = sorted(log.stem for log in runs.glob("*.log")
                        if not log.with_suffix(".dat").exists())
        print(f"\nTests without coverage data (failed before $finish): {' '.join(silent) or 'none'}")
        # A test that passed and left no data would drop its points unseen
        lost = [name for name in silent
                if re.search(r"^TEST PASSED", (runs / f"{name}.log").read_text(errors="replace"),
                             re.M)]
        if lost:
            print(f"coverage: FAILED, passing tests without coverage data: {' '.join(lost)}")
            failed = True

    # Both figures, before and after the waivers, must reach the goal; a figure
    # below it fails unless the known-issues list names it
    known = read_known(args.known)
    print(f"\n{'Figure':<10}{'Raw':>8}{'Waived':>10}{'Goal':>8}")
    for kind in KINDS:
        print(f"{NAMES[kind]:<10}{unwaived[kind]:>7.1f}%{figures[kind]:>9.1f}%{args.goal:>7g}%")
    print()
    for kind in KINDS:
        for name, value, label in ((f"coverage_{kind}_raw", unwaived[kind], "without waivers"),
                                   (f"coverage_{kind}", figures[kind], "with waivers")):
            figure = f"{NAMES[kind]} {label} {value:.1f}% against the goal of {args.goal:g}%"
            if value >= args.goal:
                note = " -- listed as a known issue, take it off the list" if name in known else ""
                print(f"PASS   {name}: {figure}{note}")
            elif name in known:
                print(f"KNOWN  {name}: {figure} (known issue: {known[name]})")
            else:
                print(f"FAIL   {name}: {figure}")
                failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
