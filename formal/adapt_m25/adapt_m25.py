#!/usr/bin/env python3
"""Proves that the adaptation age counter needs no reset: `make formal` (proof adapt_m25).

Writes a copy of gbk_adapt in which every read of age_r goes through
busy_r ? age_r : 0, and proves it equivalent to gbk_adapt with the synthesis
tool's equivalence commands.  The work folder receives PASS or FAIL.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
SOURCES = ["gbk_pkg.sv", "gbk_regs_pkg.sv", "gbk_adapt_pkg.sv", "gbk_adapt_sums.sv",
           "gbk_adapt_gear.sv", "gbk_adapt_burst.sv"]

# Reads of the age that the unit is expected to have; a change of the RTL
# that adds or removes one stops the proof until this figure is checked.
READS = 9

# Nets that read the age without busy_r and are themselves read only under
# busy_r. They differ between the two sides while idle, so they are left
# unmatched; every register and output is still matched and proved.
UNMATCHED = ["done"]


def masked_copy(text):
    """gbk_adapt renamed gbk_adapt_masked, with every read of age_r masked."""
    if text.count("module gbk_adapt\n") != 1:
        sys.exit("gbk_adapt.sv: module header not found")
    declaration = re.compile(r"^(\s*)age_t(\s+)age_r;\n", re.M)
    if len(declaration.findall(text)) != 1:
        sys.exit("gbk_adapt.sv: declaration of age_r not found")
    body = text.split("`ifndef SYNTHESIS")[0]
    checks = text[len(body):]
    head, tail = declaration.split(body, maxsplit=1)[0], declaration.split(body, maxsplit=1)[-1]
    indent, space = declaration.search(body).groups()
    read = re.compile(r"\bage_r\b(?!\s*<=)")
    head, before = read.subn("age_seen", head)
    tail, after = read.subn("age_seen", tail)
    if before + after != READS:
        sys.exit(f"gbk_adapt.sv: {before + after} reads of age_r, expected {READS}")
    body = (f"{head}{indent}age_t{space}age_r;\n{indent}age_t{space}age_seen;\n"
            f"{indent}assign age_seen = busy_r ? age_r : '0;\n{tail}")
    return (body + checks).replace("module gbk_adapt\n", "module gbk_adapt_masked\n")


def script(rtl, copy, params, blacklist):
    files = " ".join(str(rtl / f) for f in SOURCES)
    read = f"read_slang -D SYNTHESIS {params} {files}"
    return "\n".join([
        f"{read} {rtl / 'gbk_adapt.sv'} --top gbk_adapt",
        "hierarchy -top gbk_adapt", "proc", "flatten", "opt_clean",
        "rename gbk_adapt gold", "design -stash gold",
        f"{read} {copy} --top gbk_adapt_masked",
        "hierarchy -top gbk_adapt_masked", "proc", "flatten", "opt_clean",
        "rename gbk_adapt_masked gate", "design -stash gate",
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        f"equiv_make -blacklist {blacklist} gold gate equiv", "hierarchy -top equiv",
        "equiv_struct", "equiv_simple", "equiv_induct -seq 1",
        "equiv_status -assert", ""])


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("workdir", help="work folder, receives PASS or FAIL")
    ap.add_argument("--symbols", type=int, default=16)
    ap.add_argument("--mlse", type=int, default=1)
    ap.add_argument("--rtl", default=str(RTL), help="RTL folder, for a planted copy")
    args = ap.parse_args()

    work = Path(args.workdir).resolve()
    work.mkdir(parents=True, exist_ok=True)
    for name in ("PASS", "FAIL"):
        (work / name).unlink(missing_ok=True)
    copy = work / "gbk_adapt_masked.sv"
    rtl = Path(args.rtl).resolve()
    copy.write_text(masked_copy((rtl / "gbk_adapt.sv").read_text()))
    params = f"-G SYMBOLS={args.symbols} -G HAS_MLSE={args.mlse}"
    blacklist = work / "unmatched.txt"
    blacklist.write_text("".join(f"{name}\n" for name in UNMATCHED))
    (work / "equiv.ys").write_text(script(rtl, copy, params, blacklist))

    with open(work / "equiv.log", "w") as log:
        rc = subprocess.run(["yosys", "-q", "-l", str(work / "yosys.log"), "-s",
                             str(work / "equiv.ys")], stdout=log, stderr=subprocess.STDOUT,
                            cwd=work).returncode
    text = (work / "yosys.log").read_text() if (work / "yosys.log").exists() else ""
    verdict = rc == 0 and "Equivalence successfully proven!" in text
    (work / ("PASS" if verdict else "FAIL")).write_text("")
    print(f"adapt_m25: {'PASS' if verdict else 'FAIL'} (yosys exit {rc}, log {work / 'yosys.log'})")
    sys.exit(0 if verdict else 1)


if __name__ == "__main__":
    main()
