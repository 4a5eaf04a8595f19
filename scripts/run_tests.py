#!/usr/bin/env python3
"""Build and run the tests listed in a test table (dv/tests/tests.txt by default)."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv/tests/tests.txt"
KNOWN = ROOT / "dv/tests/known_issues.txt"
BUILD = ROOT / "build/test"
SIMULATORS = ("verilator", "sim")
BUILD_TIMEOUT = 1800

PASS_LINE = re.compile(r"\bTEST PASSED\b")
FAIL_LINES = [
    re.compile(r"\bTEST FAILED\b"),
    re.compile(r"%Error"),
    re.compile(r"%Fatal"),
    re.compile(r"\berror\s*:", re.IGNORECASE),
    re.compile(r"\bfatal\s*:", re.IGNORECASE),
    re.compile(r"\bassertion failed\b", re.IGNORECASE),
    re.compile(r"AssertFail"),
]

VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "-Wall",
    "-Wno-fatal",
    "-O3",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]


class Test:
    def __init__(self, name, simulator, top, filelist, plusargs):
        self.name = name
        self.simulator = simulator
        self.top = top
        self.filelist = filelist
        self.plusargs = plusargs

    @property
    def group(self):
        return (self.simulator, self.top, self.filelist)

    @property
    def seed(self):
        for arg in self.plusargs:
            match = re.fullmatch(r"\+seed=(\d+)", arg)
            if match:
                return match.group(1)
        return "1"


def read_table(path):
    """Return the non-comment lines of a table as (line number, words)."""
    rows = []
    if not path.exists():
        return rows
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if words:
            rows.append((number, words))
    return rows


def read_tests():
    tests = []
    errors = []
    names = set()
    if not TESTS.exists():
        errors.append(f"{TESTS} is missing")
    for number, words in read_table(TESTS):
        where = f"tests.txt:{number}"
        if len(words) < 4:
            errors.append(f"{where}: expected name simulator tb_top filelist [plusargs]")
            continue
        name, simulator, top, filelist = words[:4]
        if simulator not in SIMULATORS:
            errors.append(f"{where}: unknown simulator '{simulator}'")
            continue
        if name in names:
            errors.append(f"{where}: test '{name}' is listed twice")
            continue
        bad = [word for word in words[4:] if not word.startswith("+")]
        if bad:
            errors.append(f"{where}: plusargs must start with '+': {' '.join(bad)}")
            continue
        names.add(name)
        tests.append(Test(name, simulator, top, filelist, words[4:]))
    return tests, errors


def read_known():
    known = {}
    for _, words in read_table(KNOWN):
        known[words[0]] = " ".join(words[1:])
    return known


def expand_filelist(path, seen=()):
    """Flatten a file list, with paths made absolute from the repository root."""
    if path in seen:
        raise ValueError(f"{path} includes itself")
    text = (ROOT / path).read_text()
    words = shlex.split(re.sub(r"//[^\n]*", "", text))
    out = []
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            index += 1
            out += expand_filelist(words[index], seen + (path,))
        elif word.startswith("+incdir+"):
            dirs = [d for d in word[len("+incdir+"):].split("+") if d]
            out += ["+incdir+" + str(ROOT / d) for d in dirs]
        elif word in ("-y", "-v", "-I"):
            out += [word, str(ROOT / words[index + 1])]
            index += 1
        elif word.startswith(("+", "-")):
            out.append(word)
        else:
            out.append(str(ROOT / word))
        index += 1
    return out


def run_command(command, cwd, log, timeout, env=None):
    """Run command with its output in log; return (exit code, timed out)."""
    with open(log, "a") as out:
        out.write("$ " + shlex.join(command) + "\n")
        out.flush()
        try:
            process = subprocess.Popen(
                command,
                cwd=cwd,
                stdout=out,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                start_new_session=True,
                env=env,
            )
        except OSError as error:
            out.write(f"cannot start: {error}\n")
            return 127, False
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
            return -1, True


def sim_template(key):
    template = os.environ.get(key)
    if not template:
        raise KeyError(f"{key} is not set (make test sets it from tools/tools.mk)")
    return template


def build_dirs(groups):
    """One folder per testbench, named by the file list too where a top has several."""
    folders = {}
    for simulator, top, filelist in groups:
        lists = {group[2] for group in groups if group[:2] == (simulator, top)}
        name = top if len(lists) == 1 else f"{top}.{Path(filelist).stem}"
        folders[(simulator, top, filelist)] = BUILD / simulator / name
    return folders


def build(group, folder, jobs):
    """Build one testbench; return (ok, message)."""
    simulator, top, filelist = group
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "build.log"
    log.write_text("")
    try:
        files = expand_filelist(filelist)
    except (OSError, ValueError, IndexError) as error:
        log.write_text(f"file list {filelist}: {error}\n")
        return False, f"file list {filelist}: {error}"
    listing = folder / "files.f"
    listing.write_text("\n".join(files) + "\n")

    if simulator == "verilator":
        command = (
            ["verilator"]
            + VERILATOR_FLAGS
            + ["-j", str(jobs), "-Mdir", str(folder / "obj"), "-o", "sim"]
            + ["--top-module", top, "-f", str(listing)]
        )
    else:
        try:
            template = sim_template("GZ_SIM_BUILD")
        except KeyError as error:
            return False, error.args[0]
        command = shlex.split(template.format(filelist=listing, top=top))

    code, timed_out = run_command(command, folder, log, BUILD_TIMEOUT)
    if timed_out:
        return False, f"build exceeded {BUILD_TIMEOUT} s, see {log}"
    if code != 0:
        return False, f"build failed (exit {code}), see {log}"
    return True, ""


def judge(log_text, code, timed_out, limit):
    if timed_out:
        return f"wall-clock limit of {limit} s reached"
    for line in log_text.splitlines():
        if line.startswith("$ "):
            continue
        for pattern in FAIL_LINES:
            if pattern.search(line):
                return line.strip()[:200]
    if code != 0:
        return f"exit code {code}"
    if not any(PASS_LINE.search(line) for line in log_text.splitlines()):
        return "no TEST PASSED line"
    return None


def run_test(test, folder, limit):
    """Run one built test; return a failure reason, or None if it passed."""
    work = BUILD / "run" / test.name
    work.mkdir(parents=True, exist_ok=True)
    log = BUILD / "logs" / f"{test.name}.log"
    log.write_text("")
    plusargs = [arg.replace("=@", f"={ROOT}/") for arg in test.plusargs]

    if test.simulator == "verilator":
        plusargs = [arg for arg in plusargs if not arg.startswith("+random_start=")]
        command = [str(folder / "obj" / "sim")] + plusargs
        command += ["+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"]
    else:
        try:
            template = sim_template("GZ_SIM_RUN")
        except KeyError as error:
            return error.args[0]
        listing = folder / "files.f"
        command = shlex.split(template.format(filelist=listing, top=test.top, seed=test.seed))
        # +random_start=MODULE runs that module from random register contents
        for arg in [arg for arg in plusargs if arg.startswith("+random_start=")]:
            plusargs.remove(arg)
            option = sim_template("GZ_SIM_RANDOM")
            command += shlex.split(option.format(seed=test.seed, module=arg.split("=", 1)[1]))
        command += plusargs

    code, timed_out = run_command(command, work, log, limit)
    return judge(log.read_text(errors="replace"), code, timed_out, limit)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", metavar="PATTERN", help="run tests whose name contains PATTERN")
    parser.add_argument("--sim", choices=SIMULATORS, help="run tests of one simulator")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit per test in s")
    parser.add_argument("--list", action="store_true", help="list the selected tests and stop")
    parser.add_argument("--tests", type=Path, help="test table, dv/tests/tests.txt by default")
    parser.add_argument("--known", type=Path, help="known issues, known_issues.txt beside the table by default")
    parser.add_argument("--build", type=Path, help="build folder, build/test by default")
    args = parser.parse_args()

    global TESTS, KNOWN, BUILD
    if args.tests:
        TESTS = (ROOT / args.tests).resolve()
        KNOWN = TESTS.parent / "known_issues.txt"
    if args.known:
        KNOWN = (ROOT / args.known).resolve()
    if args.build:
        BUILD = (ROOT / args.build).resolve()

    tests, errors = read_tests()
    for error in errors:
        print(f"error: {error}")
    if errors:
        print("0 passed, 0 failed")
        return 1

    known = read_known()
    for name in sorted(set(known) - {test.name for test in tests}):
        print(f"warning: {KNOWN.name} names '{name}', which {TESTS.name} does not list")
    if args.only:
        tests = [test for test in tests if args.only in test.name]
    if args.sim:
        tests = [test for test in tests if test.simulator == args.sim]
    if args.list:
        for test in tests:
            print(f"{test.name} {test.simulator} {test.top} {test.filelist} {' '.join(test.plusargs)}")
        return 0
    if not tests:
        print("no test selected")
        print("0 passed, 0 failed")
        return 1

    (BUILD / "logs").mkdir(parents=True, exist_ok=True)
    jobs = max(1, args.jobs)
    start = time.time()

    # BUILD
    groups = sorted({test.group for test in tests})
    folders = build_dirs(groups)
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = pool.map(lambda group: build(group, folders[group], jobs), groups)
        for group, (ok, message) in zip(groups, results):
            built[group] = (ok, message)
            if not ok:
                print(f"BUILD FAILED {group[0]} {group[1]}: {message}")

    # RUN
    def task(test):
        ok, message = built[test.group]
        if not ok:
            return test, message
        began = time.time()
        reason = run_test(test, folders[test.group], args.timeout)
        return test, reason if reason is None else f"{reason} ({time.time() - began:.0f} s)"

    passed, failed, known_failed, known_passed = [], [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for test, reason in pool.map(task, tests):
            if reason is None:
                passed.append(test.name)
                note = "  (listed as a known issue)" if test.name in known else ""
                print(f"PASS {test.name}{note}")
                if test.name in known:
                    known_passed.append(test.name)
            elif test.name in known:
                known_failed.append(test.name)
                print(f"KNOWN {test.name}: {reason}")
            else:
                failed.append(test.name)
                print(f"FAIL {test.name}: {reason}")

    print(f"logs in {(BUILD / 'logs').relative_to(ROOT)}, {time.time() - start:.0f} s in all")
    if failed:
        print("failed: " + " ".join(failed))
    if known_failed or known_passed:
        line = f"known issues: {len(known_failed)} still failing"
        if known_passed:
            line += f", {len(known_passed)} now passing ({' '.join(known_passed)})"
        print(line)
    print(f"{len(passed)} passed, {len(failed)} failed")
    broken = any(not ok for ok, _ in built.values())
    return 1 if failed or broken or not (passed or known_failed) else 0


if __name__ == "__main__":
    sys.exit(main())
