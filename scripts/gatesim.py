#!/usr/bin/env python3
"""Run the gate-level tests of a test table (dv/gate/tests.txt by default) on a netlist."""

import argparse
import shlex
import sys
import time
from pathlib import Path

import run_tests

ROOT = run_tests.ROOT
TESTS = ROOT / "dv/gate/tests.txt"


def read_gate_tests(table):
    tests = []
    errors = []
    if not table.exists():
        errors.append(f"{table.relative_to(ROOT)} is missing")
    for number, words in run_tests.read_table(table):
        if len(words) < 3 or any(not word.startswith("+") for word in words[3:]):
            errors.append(f"{table.name}:{number}: expected name top filelist [+plusargs]")
            continue
        tests.append(run_tests.Test(words[0], "sim", words[1], words[2], words[3:]))
    return tests, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="flat netlist of the top")
    parser.add_argument("--tests", type=Path, help="test table, dv/gate/tests.txt by default")
    parser.add_argument("--cells", required=True, help="cell models, separated by blanks")
    parser.add_argument("--out", default=str(ROOT / "build/gatesim"))
    parser.add_argument("--only", metavar="PATTERN", help="run tests whose name contains PATTERN")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit per test in s")
    args = parser.parse_args()

    # INPUTS
    missing = []
    netlist = Path(args.netlist).resolve()
    cells = [Path(path).resolve() for path in args.cells.split()]
    if not cells:
        missing.append("no cell models given")
    for path in [netlist] + cells:
        if not path.is_file() or path.stat().st_size == 0:
            missing.append(f"{path} is missing or empty")
    table = (ROOT / args.tests).resolve() if args.tests else TESTS
    tests, errors = read_gate_tests(table)
    if args.only:
        tests = [test for test in tests if args.only in test.name]
    if not tests and not errors:
        errors.append("no test selected")
    try:
        template = run_tests.sim_template("GZ_GATE_SIM")
    except KeyError as error:
        errors.append(error.args[0])
    for line in missing + errors:
        print(f"error: {line}")
    if missing or errors:
        print("0 passed, 0 failed")
        return 1

    # RUN
    out = Path(args.out).resolve()
    passed, failed = [], []
    start = time.time()
    for test in tests:
        work = out / test.name
        work.mkdir(parents=True, exist_ok=True)
        log = work / "sim.log"
        log.write_text("")
        reason = None
        try:
            files = [str(path) for path in cells + [netlist]]
            files += run_tests.expand_filelist(test.filelist)
        except (OSError, ValueError, IndexError) as error:
            reason = f"file list {test.filelist}: {error}"
        if reason is None:
            listing = work / "files.f"
            listing.write_text("\n".join(files) + "\n")
            command = shlex.split(template.format(filelist=listing, top=test.top, seed=test.seed))
            command += test.plusargs
            began = time.time()
            code, timed_out = run_tests.run_command(command, work, log, args.timeout)
            reason = run_tests.judge(log.read_text(errors="replace"), code, timed_out, args.timeout)
            seconds = time.time() - began
        if reason is None:
            passed.append(test.name)
            print(f"PASS {test.name} ({seconds:.0f} s)")
        else:
            failed.append(test.name)
            print(f"FAIL {test.name}: {reason}, see {log}")

    print(f"netlist {netlist}, {time.time() - start:.0f} s in all")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
