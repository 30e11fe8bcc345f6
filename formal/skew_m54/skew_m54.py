#!/usr/bin/env python3
"""Proves mutant m54 of the skew clip count unobservable: `make formal` (proof skew_m54).

Plants the row's change in copies of gbk_cal_skew_clip and gbk_cal_skew
(renamed gbk_cal_skew_clip_m54 and gbk_cal_skew_m54), lists the registers of
gbk_cal_skew with the synthesis tool, writes the start-state assumptions and
the register checks of the miter, and runs SymbiYosys on the miter.  The work
folder receives PASS or FAIL.
"""
import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from run_mutants import read_mutants  # noqa: E402

MUTANT = "m54"
PACKAGES = ["gbk_pkg.sv", "gbk_regs_pkg.sv", "gbk_cal_skew_pkg.sv"]
UNITS = ["gbk_cal_skew_dd.sv", "gbk_cal_skew_solve.sv"]
MITER = HERE / "gbk_skew_m54_miter.sv"

# The mutated register, free at the start in both copies, and the registers
# that may differ after the reset cycle. The miter bounds their difference.
MUTATED = "u_clip.clip_count_r"
MAY_DIFFER = [MUTATED, "u_clip.heavy_r"]

# Depth of the k-induction. The miter's checks are one-step inductive.
DEPTH = 3
SOLVER = "boolector"


def planted(rtl, row):
    """gbk_cal_skew_clip with the row's line changed, module renamed."""
    path = rtl / Path(row["file"]).name
    lines = path.read_text().splitlines(keepends=True)
    at = row["line"] - 1
    if not (0 <= at < len(lines) and lines[at].strip() == row["old"]):
        sys.exit(f"{path.name}:{row['line']} no longer reads '{row['old']}'; "
                 "the row and this proof need a look")
    indent = lines[at][:len(lines[at]) - len(lines[at].lstrip())]
    lines[at] = indent + row["new"] + "\n"
    text = "".join(lines)
    if text.count("module gbk_cal_skew_clip\n") != 1:
        sys.exit("gbk_cal_skew_clip.sv: module header not found")
    return text.replace("module gbk_cal_skew_clip\n", "module gbk_cal_skew_clip_m54\n")


def enclosing(rtl):
    """gbk_cal_skew renamed, with its clip unit the mutant."""
    text = (rtl / "gbk_cal_skew.sv").read_text()
    if text.count("module gbk_cal_skew\n") != 1:
        sys.exit("gbk_cal_skew.sv: module header not found")
    instance = re.compile(r"^(\s*)gbk_cal_skew_clip(\s*#\()", re.M)
    text, count = instance.subn(r"\1gbk_cal_skew_clip_m54\2", text)
    if count != 1:
        sys.exit(f"gbk_cal_skew.sv: {count} instances of gbk_cal_skew_clip, expected 1")
    return text.replace("module gbk_cal_skew\n", "module gbk_cal_skew_m54\n")


def registers(rtl, work, symbols):
    """Register names of gbk_cal_skew, as hierarchical paths below it."""
    files = " ".join(str(rtl / f) for f in PACKAGES + ["gbk_cal_skew_clip.sv"] + UNITS
                     + ["gbk_cal_skew.sv"])
    listing = work / "registers.txt"
    script = work / "registers.ys"
    script.write_text("\n".join([
        f"read_slang -D SYNTHESIS -G SYMBOLS={symbols} {files} --top gbk_cal_skew",
        "hierarchy -top gbk_cal_skew", "proc", "flatten", "opt_clean",
        f"tee -q -o {listing} select -list t:$*dff* %x:+[Q] t:$*dff* %d", ""]))
    rc = subprocess.run(["yosys", "-q", "-l", str(work / "registers.log"), "-s", str(script)],
                        stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, cwd=work).returncode
    if rc != 0 or not listing.exists():
        sys.exit(f"register list failed (yosys exit {rc}, {work / 'registers.log'})")
    names = sorted({line.strip().split("/", 1)[-1] for line in listing.read_text().splitlines()
                    if line.strip()})
    for name in MAY_DIFFER:
        if name not in names:
            sys.exit(f"gbk_cal_skew has no register {name}; the miter needs a look")
    for name in names:
        if not re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*(\.[A-Za-z_][A-Za-z0-9_]*)*", name):
            sys.exit(f"register name '{name}' cannot be written as a path")
    return names


def state_checks(names):
    """Start-state assumptions and register checks, included by the miter."""
    lines = ["// Written by formal/skew_m54/skew_m54.py from the registers of gbk_cal_skew.",
             "always_comb begin", "  if (!started_r) begin"]
    lines += [f"    assume (u_original.{n} == u_mutant.{n});" for n in names if n != MUTATED]
    lines += ["  end", "end", "", "always_comb begin"]
    lines += [f"  assert (u_original.{n} == u_mutant.{n});" for n in names
              if n not in MAY_DIFFER]
    lines += ["end", ""]
    return "\n".join(lines)


def sby_file(rtl, work, symbols, solver, bmc):
    sources = ([rtl / f for f in PACKAGES + ["gbk_cal_skew_clip.sv"] + UNITS + ["gbk_cal_skew.sv"]]
               + [work / "gbk_cal_skew_clip_m54.sv", work / "gbk_cal_skew_m54.sv", MITER,
                  work / "gbk_skew_m54_state.svh"])
    reads = " ".join(Path(s).name for s in sources if not str(s).endswith(".svh"))
    return "\n".join([
        "[options]", "mode bmc" if bmc else "mode prove", f"depth {bmc or DEPTH}", "",
        "[engines]", f"smtbmc {solver}", "",
        "[script]",
        f"read_slang -D SYNTHESIS -G SYMBOLS={symbols} -I . {reads} --top gbk_skew_m54_miter",
        "prep -top gbk_skew_m54_miter", "",
        "[files]"] + [str(s) for s in sources] + [""])


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("workdir", help="work folder, receives PASS or FAIL")
    ap.add_argument("--symbols", type=int, default=8)
    ap.add_argument("--solver", default=SOLVER, help="solver of the SMT engine")
    ap.add_argument("--bmc", type=int, default=0, metavar="CYCLES",
                    help="a bounded search for a trace instead of the proof")
    ap.add_argument("--rtl", default=str(ROOT / "rtl"), help="RTL folder, for a planted copy")
    args = ap.parse_args()

    work = Path(args.workdir).resolve()
    work.mkdir(parents=True, exist_ok=True)
    for name in ("PASS", "FAIL"):
        (work / name).unlink(missing_ok=True)
    rtl = Path(args.rtl).resolve()
    rows = [m for m in read_mutants(ROOT / "dv" / "mutants" / "mutants.tsv") if m["id"] == MUTANT]
    if len(rows) != 1:
        sys.exit(f"mutants.tsv: {len(rows)} rows {MUTANT}, expected 1")

    (work / "gbk_cal_skew_clip_m54.sv").write_text(planted(rtl, rows[0]))
    (work / "gbk_cal_skew_m54.sv").write_text(enclosing(rtl))
    names = registers(rtl, work, args.symbols)
    (work / "gbk_skew_m54_state.svh").write_text(state_checks(names))
    (work / "skew_m54.sby").write_text(sby_file(rtl, work, args.symbols, args.solver, args.bmc))

    run = work / "sby"
    if run.exists():
        shutil.rmtree(run)
    with open(work / "sby.log", "w") as log:
        rc = subprocess.run(["sby", "-f", "-d", str(run), str(work / "skew_m54.sby")],
                            stdout=log, stderr=subprocess.STDOUT, cwd=work).returncode
    verdict = rc == 0 and (run / "PASS").exists()
    (work / ("PASS" if verdict else "FAIL")).write_text("")
    kind = f"bounded, {args.bmc} cycles" if args.bmc else f"k-induction, depth {DEPTH}"
    print(f"skew_m54: {'PASS' if verdict else 'FAIL'} ({len(names)} registers, {kind}, "
          f"sby exit {rc}, log {work / 'sby.log'})")
    sys.exit(0 if verdict else 1)


if __name__ == "__main__":
    main()
