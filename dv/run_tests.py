#!/usr/bin/env python3
"""Test runner of Grosbeak-RXDSP: `make test [TESTS=pattern]`.

Reads dv/tests/tests.txt, one test a line:
    <name> <top> <filelist> <seed> <params> [plusargs...]
runs each in the simulator from the repo root, in parallel, and logs to
build/test/<name>.log.  A test passes only if the simulator exits 0, the log
has a line starting "TEST PASSED" with checks=<n>, n > 0, and no line of
"TEST FAILED" nor an error of an assertion, $error or $fatal.  A wall-clock
timeout is a failure.  Tests listed in dv/tests/known_issues.txt
(`<name> <reason>`) that fail do not fail the run.  The simulator command
comes from tools/tools.mk (--sim or GBK_SIM).
"""
import argparse
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
ERROR_LINE = re.compile(r"^\s*(%Error|%Fatal|ERROR:|Error:|FATAL:|Fatal:)")
BUILD_ERROR = 125
PASS_LINE = re.compile(r"^TEST PASSED\b.*\bchecks=(\d+)")
# Processor seconds of each run, by log path
PROCESSOR = {}


def read_table(path, min_fields):
    """Non-comment lines of a whitespace table, as (line number, fields)."""
    rows = []
    for no, line in enumerate(Path(path).read_text().splitlines(), 1):
        if line.strip() and not line.lstrip().startswith("#"):
            fields = line.split()
            if len(fields) < min_fields:
                sys.exit(f"{path}:{no}: expected at least {min_fields} fields: {line!r}")
            rows.append((no, fields))
    return rows


def read_tests(path):
    tests = {}
    for no, f in read_table(path, 5):
        name, top, flist, seed, params, plusargs = f[0], f[1], f[2], f[3], f[4], f[5:]
        if name in tests:
            sys.exit(f"{path}:{no}: test {name} is listed twice")
        if not re.fullmatch(r"\d+", seed):
            sys.exit(f"{path}:{no}: seed {seed!r} is not a number")
        params = [] if params == "-" else params.split(",")
        tests[name] = dict(name=name, top=top, filelist=flist, seed=seed,
                           params=params, plusargs=plusargs)
    return tests


def expected_cost(t):
    """Rough run length: symbols a word times the longest cycle count given."""
    symbols = next((int(p.split("=")[1]) for p in t["params"] if p.startswith("SYMBOLS=")), 16)
    counts = {m.group(1): int(m.group(2)) for m in
              (re.match(r"\+(WORDS|CAL_CYCLES|MAX_CYCLES)=(\d+)$", a) for a in t["plusargs"]) if m}
    # MAX_CYCLES is a watchdog, often far above the run
    cycles = max(counts.get("WORDS", 2000), counts.get("CAL_CYCLES", 0),
                 counts.get("MAX_CYCLES", 0) // 4)
    return symbols * cycles


def read_known(path):
    if not Path(path).exists():
        return {}
    return {f[0]: " ".join(f[1:]) for _, f in read_table(path, 1)}


def remap_filelist(flist, rtl_dir, out_dir, defines=()):
    """Copy of a .f list (and the lists it names) with rtl/ paths moved to rtl_dir.

    defines go at the head of the top list as +define+NAME.
    """
    src, rtl = (ROOT / flist).resolve(), (ROOT / "rtl").resolve()
    out = Path(out_dir) / ("f_" + "_".join(src.relative_to(ROOT).parts))
    words, base = [f"+define+{name}" for name in defines], src.parent

    def path(p, rel_to):
        full = (rel_to / p).resolve()
        if rtl_dir and (full == rtl or rtl in full.parents):
            full = Path(rtl_dir).resolve() / full.relative_to(rtl)
        return str(full)

    tokens = [w for line in src.read_text().splitlines()
              for w in shlex.split(re.sub(r"//.*", "", line), comments=True)]
    i = 0
    while i < len(tokens):
        w = tokens[i]
        if w in ("-f", "-F"):
            i += 1
            nested = (ROOT / tokens[i]) if w == "-f" else (base / tokens[i])
            words += ["-f", str(remap_filelist(os.path.relpath(nested.resolve(), ROOT),
                                               rtl_dir, out_dir))]
        elif w.startswith("+incdir+"):
            words.append("+incdir+" + "+".join(path(d, ROOT) for d in w[8:].split("+") if d))
        elif w in ("-I", "-y", "-v"):
            i += 1
            words += [w, path(tokens[i], ROOT)]
        elif w.startswith(("-", "+")):
            words.append(w)
        else:
            words.append(path(w, ROOT))
        i += 1
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(words) + "\n")
    return out


def run_test(t, sim, timeout, logdir, rtl_dir=None, defines=()):
    """Runs one test; returns (kind, reason), kind in pass/fail/build/timeout."""
    logdir = Path(logdir)
    logdir.mkdir(parents=True, exist_ok=True)
    log = logdir / f"{t['name']}.log"
    flist = t["filelist"]
    if rtl_dir or defines:
        flist = str(remap_filelist(flist, rtl_dir, logdir / "filelists", defines))
    cmd = shlex.split(sim) + ["-f", flist, "--top", t["top"], "--seed", t["seed"]]
    for p in t["params"]:
        cmd += ["-G", p]
    cmd += t["plusargs"]
    # The simulator command learns the test's name and log folder from these,
    # and exits with BUILD_ERROR when it cannot build the sources.
    env = dict(os.environ, GBK_TEST_NAME=t["name"], GBK_TEST_LOGDIR=str(logdir.resolve()))
    start = time.monotonic()
    with open(log, "w") as fh:
        fh.write("# " + shlex.join(cmd) + "\n")
        fh.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, start_new_session=True, env=env)
        # Reaped with wait4 so that the run's processor time, its children's
        # included, can be logged: wall-clock times mean little on a shared
        # machine.
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                rc = proc.returncode = os.waitstatus_to_exitcode(status)
                break
            if time.monotonic() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                return "timeout", f"wall-clock timeout after {timeout} s"
            time.sleep(0.2)
    secs = time.monotonic() - start
    cpu = PROCESSOR[str(log)] = usage.ru_utime + usage.ru_stime
    with open(log, "a") as fh:
        fh.write(f"# wall-clock {secs:.1f} s, processor {cpu:.1f} s, exit code {rc}\n")
    lines = log.read_text(errors="replace").splitlines()[1:]
    if rc == BUILD_ERROR:
        return "build", "build error: the simulator could not build the sources"
    errors = [l.strip() for l in lines if ERROR_LINE.match(l) or "TEST FAILED" in l]
    passes = [int(m.group(1)) for m in map(PASS_LINE.match, lines) if m]
    if errors:
        return "fail", errors[0][:120]
    if rc != 0:
        return "fail", f"simulator exit code {rc}"
    if not passes:
        return "fail", "no 'TEST PASSED ... checks=<n>' line"
    if max(passes) <= 0:
        return "fail", "TEST PASSED with checks=0"
    return "pass", f"checks={max(passes)}, {secs:.1f} s, {cpu:.1f} s processor"


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--tests", default="", help="regular expression on test names")
    ap.add_argument("--list", default=str(ROOT / "dv/tests/tests.txt"))
    ap.add_argument("--known", default=str(ROOT / "dv/tests/known_issues.txt"))
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    ap.add_argument("--timeout", type=float, default=300.0, help="seconds per test")
    ap.add_argument("--sim", default=os.environ.get("GBK_SIM"), help="simulator command")
    ap.add_argument("--logdir", default=str(ROOT / "build/test"))
    args = ap.parse_args()
    if not args.sim:
        sys.exit("no simulator command: run `make test`, or give --sim / GBK_SIM")

    tests = read_tests(args.list)
    known = read_known(args.known)
    for name in known.keys() - tests.keys():
        print(f"note: known issue {name} names no test in {args.list}")
    chosen = [t for t in tests.values() if re.search(args.tests, t["name"])]
    # Longest first, so that no long test starts last and sets the run's length
    chosen.sort(key=expected_cost, reverse=True)
    results = {}
    logs = os.path.relpath(args.logdir, ROOT)
    started = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futs = {pool.submit(run_test, t, args.sim, args.timeout, args.logdir): t["name"]
                for t in chosen}
        for fut in as_completed(futs):
            name = futs[fut]
            kind, reason = results[name] = fut.result()
            if kind == "pass" and name in known:
                print(f"PASS   {name}: {reason} -- listed as a known issue, take it off "
                      f"dv/tests/known_issues.txt", flush=True)
            elif kind == "pass":
                print(f"PASS   {name}: {reason}", flush=True)
            elif name in known:
                print(f"KNOWN  {name}: {reason} (known issue: {known[name]}) "
                      f"log {logs}/{name}.log", flush=True)
            else:
                print(f"FAIL   {name}: {reason} -- log {logs}/{name}.log", flush=True)

    failed = [n for n, (k, _) in results.items() if k != "pass"]
    known_failed = [n for n in failed if n in known]
    processor = sum(PROCESSOR.get(str(Path(args.logdir) / f"{n}.log"), 0) for n in results)
    print(f"{len(results) - len(failed)} passed, {len(failed)} failed, "
          f"{time.monotonic() - started:.0f} s with {args.jobs} jobs, {processor:.0f} s processor")
    print(f"{len(known_failed)} of the {len(failed)} failures are listed known issues")
    if not results:
        print(f"no test ran (pattern {args.tests!r}, list {args.list})")
        return 1
    return 1 if len(known_failed) < len(failed) else 0


if __name__ == "__main__":
    sys.exit(main())
