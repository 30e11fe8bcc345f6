#!/usr/bin/env python3
# =============================================================================
# layout_table.py : layout results of each unit as an RST table
# =============================================================================

import argparse
import pathlib
import re
import sys

NAMES = {
    "align": "Alignment",
    "corr": "Correction",
    "ffe": "FFE",
    "dfe": "DFE",
    "symout": "Symbol output",
    "cal_og": "Offset and gain calibration",
    "cal_skew": "Skew calibration",
    "cdr": "CDR",
    "adapt": "Adaptation",
    "mon": "Link monitor",
    "regs": "Register file",
    "coef": "Coefficient bank",
    "seq": "Sequencer",
    "dec_y_delay": "Decision and sample delay",
    "dec_delay": "Decision delay",
    "soft_reset": "Soft-reset copies",
    "mlse_tree": "MLSE tree",
    "mlse_tree_end": "MLSE tree, end given",
    "mlse_block": "MLSE block",
    "mlse_front": "MLSE front",
}

COLUMNS = ["Unit", "WC setup", "WC hold", "BC setup", "BC hold",
           "Routing", "DRC", "Area, um2", "Equivalence", "Result"]

GL_COLUMNS = ["Gate-level check", "Result", "Checks"]

GL_CHECKS = [
    ("gl_smoke", "Smoke test, 500 words"),
    ("gl_reset_from_x", "Reset from X"),
]

# Groups of the block assembled from the routed units, and the other
# entries of its check
CROSSING_GROUPS = ["block", "crossing", "crossing_reg", "penable_seq", "set_ahead_cdr",
                   "restart_adapt", "residue_corr", "set_ahead_cdr_reg", "restart_adapt_reg",
                   "residue_corr_reg"]

# Entries that fail the table
FAILED = ("FAIL", "not run", "not read")


def read_summary(path):
    fields = {}
    if not path.is_file():
        return fields
    for line in path.read_text().splitlines():
        match = re.match(r"(\S+(?: (?:WC|BC))?(?: (?:setup|hold))?)\s{2,}(.*)$", line)
        if match:
            fields[match.group(1)] = match.group(2).strip()
    return fields


def failed(value):
    return value.startswith("FAIL")


def slack(value):
    if value is None:
        return "not run"
    match = re.search(r"WNS (-?[0-9.]+) ps", value)
    if not match:
        return "FAIL" if failed(value) else "not read"
    figure = f"{float(match.group(1)):+.1f}"
    return figure + (" FAIL" if failed(value) or float(match.group(1)) < 0 else "")


def routing(nets, wiring):
    if nets is None or wiring is None:
        return "not run"
    if failed(nets):
        match = re.search(r"(\d+) of \d+ nets unrouted", nets)
        return f"{match.group(1)} unrouted FAIL" if match else "FAIL"
    if failed(wiring):
        match = re.search(r"(\d+) opens", wiring)
        return f"{match.group(1)} opens FAIL" if match else "FAIL"
    return "routed"


def drc(value):
    if value is None:
        return "not run"
    match = re.search(r"(\d+) violations", value)
    if failed(value):
        return f"{match.group(1)} FAIL" if match else "FAIL"
    return match.group(1) if match else "not read"


def area(value):
    if value is None:
        return "not run"
    try:
        return f"{float(value):,.0f}"
    except ValueError:
        return "not read"


def equivalence(value):
    if value is None:
        return "not run"
    if failed(value):
        match = re.search(r"exit ([1-9]\d*|none),", value)
        return f"FAIL (exit {match.group(1)})" if match else "FAIL"
    return "equivalent"


def result(value):
    if value is None:
        return "not run"
    return "pass" if value == "pass" else "FAIL"


def simulation(value):
    if value is None:
        return ["not run", "-"]
    if failed(value):
        return ["FAIL", "-"]
    match = re.search(r"TEST PASSED\b.*\bchecks=(\d+)", value)
    if not match:
        return ["not read", "-"]
    return ["pass", f"{int(match.group(1)):,}"]


def table(rows, columns=COLUMNS, right=(1, 2, 3, 4, 6, 7)):
    widths = [max(len(row[i]) for row in rows + [columns])
              for i in range(len(columns))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule,
             "  ".join(c.ljust(w) for c, w in zip(columns, widths)).rstrip(),
             rule]
    for row in rows:
        cells = [c.rjust(w) if i in right else c.ljust(w)
                 for i, (c, w) in enumerate(zip(row, widths))]
        lines.append("  ".join(cells).rstrip())
    lines.append(rule)
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pnr", default="build/pnr")
    parser.add_argument("--out", default="build/pnr/layout_table.rst")
    parser.add_argument("--state", default="build/pnr/rtl/state.txt")
    parser.add_argument("--target", default="make pnr")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    for unit in args.units:
        fields = read_summary(pathlib.Path(args.pnr) / "units" / unit / "summary.txt")
        rows.append([
            NAMES.get(unit, unit),
            slack(fields.get("WC setup")),
            slack(fields.get("WC hold")),
            slack(fields.get("BC setup")),
            slack(fields.get("BC hold")),
            routing(fields.get("routing"), fields.get("wiring")),
            drc(fields.get("router_drc")),
            area(fields.get("area_um2")),
            equivalence(fields.get("equivalence")),
            result(fields.get("result")),
        ])

    # The block assembled from the routed units, whose nets between the units
    # are not laid out: its slack over every path, and the result of every
    # crossing check
    top = read_summary(pathlib.Path(args.pnr) / "summary.txt")
    crossing = {key: value for key, value in top.items()
                if key.startswith("cross_") or key.rsplit(" ", 2)[0] in CROSSING_GROUPS}
    if not crossing:
        crossing_result = "not run"
    elif any(failed(value) for value in crossing.values()):
        crossing_result = "FAIL"
    else:
        crossing_result = "pass"
    rows.append([
        "Assembled block",
        slack(top.get("block WC setup")),
        slack(top.get("block WC hold")),
        slack(top.get("block BC setup")),
        slack(top.get("block BC hold")),
        "-", "-", "-", "-",
        crossing_result,
    ])

    text = table(rows)

    # Gate-level benches of the whole-block netlist
    gl_rows = [[name] + simulation(top.get(key)) for key, name in GL_CHECKS]
    text += "\n" + table(gl_rows, GL_COLUMNS, right=[2])

    misses = []
    for columns, entries in ((COLUMNS, rows), (GL_COLUMNS, gl_rows)):
        for row in entries:
            misses += [f"{row[0]}, {column}: {entry}"
                       for column, entry in zip(columns[1:], row[1:])
                       if entry.startswith(FAILED) or entry.endswith(FAILED)]

    state = pathlib.Path(args.state)
    if state.is_file():
        lines = state.read_text().splitlines()
        changed = len(lines) - 2
        source = "as committed" if changed == 0 else f"with {changed} files changed"
        text = (f"{args.target} on commit {lines[1][:7]}, rtl/ {source}, "
                f"started {lines[0]}.\n\n" + text)
    pathlib.Path(args.out).write_text(text)
    sys.stdout.write(text)
    for miss in misses:
        sys.stderr.write(f"layout_table: {miss}\n")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
