#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the Verilator tests."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
BUILD = ROOT / "build/coverage"
EXCLUSIONS = ROOT / "dv/coverage/exclusions.txt"
RTL_LIST = "rtl/gz_ela.f"
TARGET = 90.0

COVER_FLAGS = ["--coverage-line", "--coverage-user"]

# GUZHENG-LAT
# --block lat or funnel reads that block's file list, tests and exclusions, and
# the named cover points of its test plan must each be hit by the model in some
# test.
PLAN = None
PLAN_SECTION = "Cover points"
MODEL_TOPS = ()
COVER_LINE = re.compile(r"cover:(.*)")


def select_block(block, build=None):
    global BUILD, EXCLUSIONS, RTL_LIST, PLAN, MODEL_TOPS
    if block == "lat":
        BUILD = ROOT / "build/lat-coverage"
        EXCLUSIONS = ROOT / "dv/lat/coverage/exclusions.txt"
        RTL_LIST = "rtl/lat/gz_lat.f"
        PLAN = ROOT / "doc/lat/test_plan.rst"
        MODEL_TOPS = ("tb_lat",)
        run_tests.TESTS = ROOT / "dv/lat/tests/tests.txt"
        run_tests.KNOWN = ROOT / "dv/lat/tests/known_issues.txt"
    if block == "funnel":
        BUILD = ROOT / "build/funnel-coverage"
        EXCLUSIONS = ROOT / "dv/funnel/coverage/exclusions.txt"
        RTL_LIST = "rtl/funnel/gz_funnel.f"
        PLAN = ROOT / "doc/funnel/test_plan.rst"
        MODEL_TOPS = ("tb_funnel",)
        run_tests.TESTS = ROOT / "dv/funnel/tests/tests.txt"
        run_tests.KNOWN = ROOT / "dv/funnel/tests/known_issues.txt"
    if build:
        BUILD = (ROOT / build).resolve()


# EXCLUSIONS
def read_exclusions():
    """Return (rules, errors); a rule is (path pattern, line ranges or None, reason)."""
    rules = []
    errors = []
    if not EXCLUSIONS.exists():
        return rules, [f"{EXCLUSIONS.relative_to(ROOT)} is missing"]
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split(None, 2)
        where = f"{EXCLUSIONS.name}:{number}"
        if len(words) < 3:
            errors.append(f"{where}: expected path, lines or cover point name, and a reason")
            continue
        pattern, span, reason = words
        if span == "*":
            rules.append((pattern, None, reason))
            continue
        ranges = []
        for item in span.split(","):
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", item)
            if match:
                first = int(match.group(1))
                ranges.append((first, int(match.group(2) or first)))
            else:
                ranges.append(item)  # a cover point name
        rules.append((pattern, ranges, reason))
    return rules, errors


def excluded(rules, path, line=None, name=None):
    for pattern, ranges, _ in rules:
        if not fnmatch.fnmatch(path, pattern):
            continue
        if ranges is None:
            return True
        for item in ranges:
            if isinstance(item, tuple):
                if line is not None and item[0] <= line <= item[1]:
                    return True
            elif name is not None and item == name:
                return True
    return False


# BUILD AND RUN
def build(group, folder, jobs):
    _, top, filelist = group
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "build.log"
    log.write_text("")
    try:
        files = run_tests.expand_filelist(filelist)
    except (OSError, ValueError, IndexError) as error:
        return f"file list {filelist}: {error}"
    listing = folder / "files.f"
    listing.write_text("\n".join(files) + "\n")
    command = (
        ["verilator"]
        + run_tests.VERILATOR_FLAGS
        + COVER_FLAGS
        + ["-j", str(jobs), "-Mdir", str(folder / "obj"), "-o", "sim"]
        + ["--top-module", top, "-f", str(listing)]
    )
    code, timed_out = run_tests.run_command(command, folder, log, run_tests.BUILD_TIMEOUT)
    if timed_out or code != 0:
        return f"build failed, see {log.relative_to(ROOT)}"
    return None


def run(test, folder, limit):
    """Run one test; return (verdict, path of its .dat or None)."""
    work = BUILD / "run" / test.name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    log = work / "run.log"
    log.write_text("")
    data = BUILD / "dat" / f"{test.name}.dat"
    if data.exists():
        data.unlink()
    plusargs = [arg.replace("=@", f"={ROOT}/") for arg in test.plusargs]
    plusargs = [arg for arg in plusargs if not arg.startswith("+random_start=")]
    command = [str(folder / "obj" / "sim")] + plusargs
    command += ["+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"]
    command += [f"+verilator+coverage+file+{data}"]
    code, timed_out = run_tests.run_command(command, work, log, limit)
    reason = run_tests.judge(log.read_text(errors="replace"), code, timed_out, limit)
    return reason, data if data.exists() else None


# COVERAGE DATA
def read_points(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    for line in path.read_text(errors="replace").splitlines():
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            continue
        fields = {}
        for part in match.group(1).split("\x01"):
            if "\x02" in part:
                key, value = part.split("\x02", 1)
                fields[key] = value
        yield fields, int(match.group(2))


def line_set(text):
    lines = set()
    for item in filter(None, (text or "").split(",")):
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def summarize(merged, rules, scope):
    """Per RTL file of scope: lines {line: hit}, branches {key: hit}, covers {name: hits}."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    covers = defaultdict(dict)
    for fields, count in read_points(merged):
        try:
            path = str(Path(fields["f"]).resolve().relative_to(ROOT))
        except ValueError:
            continue
        kind = fields.get("t")
        line = int(fields.get("l", "0"))
        if path not in scope:
            continue
        if kind == "user":
            name = fields.get("o", "")
            if not excluded(rules, path, name=name):
                covers[path][name] = covers[path].get(name, 0) + count
            continue
        if not path.startswith("rtl/"):
            continue
        if kind == "branch" and not excluded(rules, path, line=line):
            key = (line, fields.get("n", ""), fields.get("o", ""))
            branches[path][key] = branches[path].get(key, False) or count > 0
        if kind in ("line", "branch"):
            for number in line_set(fields.get("S")):
                if not excluded(rules, path, line=number):
                    lines[path][number] = lines[path].get(number, False) or count > 0
    return lines, branches, covers


def snapshot(groups):
    """Contents of every source the testbenches read, to notice edits made during a run."""
    paths = set()
    for _, _, filelist in groups:
        try:
            words = run_tests.expand_filelist(filelist)
        except (OSError, ValueError, IndexError):
            continue
        paths.update(Path(word) for word in words if not word.startswith(("+", "-")))
    for folder in ("rtl", "dv"):
        paths.update((ROOT / folder).rglob("*.svh"))
    return {path: path.read_bytes() if path.exists() else None for path in sorted(paths)}


def underline(text):
    text = text.strip()
    return len(text) > 2 and set(text) <= set("-=~^")


def plan_points():
    """Cover point names listed in the test plan's section, or (None, error)."""
    name = PLAN.relative_to(ROOT)
    if not PLAN.exists():
        return None, f"{name} is missing"
    lines = PLAN.read_text().splitlines() + [""]
    starts = [
        index + 2
        for index in range(len(lines) - 1)
        if lines[index].strip() == PLAN_SECTION and underline(lines[index + 1])
    ]
    if not starts:
        return None, f"{name} has no section '{PLAN_SECTION}'"
    points = []
    for index in range(starts[0], len(lines) - 1):
        if lines[index].strip() and underline(lines[index + 1]):
            break  # the next heading
        for point in re.findall(r"``([A-Za-z0-9_]+)``", lines[index]):
            if point not in points:
                points.append(point)
    if not points:
        return None, f"no cover point found in section '{PLAN_SECTION}' of {name}"
    return points, None


def model_points(log_text, hits):
    """Add the model's cover lines of one log to hits; return (lines read, errors)."""
    found = 0
    errors = []
    for line in log_text.splitlines():
        match = COVER_LINE.fullmatch(line.strip())
        if not match:
            continue
        found += 1
        for word in match.group(1).split():
            point = re.fullmatch(r"([A-Za-z0-9_]+)=(\d+)", word)
            if not point:
                errors.append(f"cannot parse '{word}' in '{line.strip()[:120]}'")
                continue
            hits[point.group(1)] = hits.get(point.group(1), 0) + int(point.group(2))
    return found, errors


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per test in s")
    parser.add_argument("--only", metavar="PATTERN", help="run tests whose name contains PATTERN")
    parser.add_argument("--report-only", action="store_true", help="merge the .dat files present")
    parser.add_argument("--block", choices=["ela", "lat", "funnel"], default="ela")
    parser.add_argument("--build", type=Path, help="build folder, build/coverage by default")
    args = parser.parse_args()
    select_block(args.block, args.build)

    problems = []
    rules, errors = read_exclusions()
    problems += errors
    planned = []
    if PLAN is not None:
        planned, error = plan_points()
        if error:
            problems.append(error)
            planned = []
    tests, errors = run_tests.read_tests()
    problems += errors
    tests = [test for test in tests if test.simulator == "verilator"]
    if args.only:
        tests = [test for test in tests if args.only in test.name]
    known = run_tests.read_known()
    if not tests:
        problems.append("no Verilator test selected")
    (BUILD / "dat").mkdir(parents=True, exist_ok=True)
    start = time.time()

    # BUILD
    groups = sorted({test.group for test in tests})
    sources = snapshot(groups)
    folders = {
        group: BUILD / "tb" / folder.name for group, folder in run_tests.build_dirs(groups).items()
    }
    broken = {}
    if not args.report_only:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            results = pool.map(lambda group: build(group, folders[group], args.jobs), groups)
            for group, message in zip(groups, results):
                if message:
                    broken[group] = message
                    problems.append(f"{group[1]} ({group[2]}): {message}")

    # RUN
    def task(test):
        if test.group in broken:
            return test, broken[test.group], None
        if args.report_only:
            data = BUILD / "dat" / f"{test.name}.dat"
            return test, "not run", data if data.exists() else None
        return (test,) + run(test, folders[test.group], args.timeout)

    datas = []
    model_hits = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, reason, data in pool.map(task, tests):
            state = "pass" if reason is None else f"fail: {reason}"
            if test.name in known and reason is not None:
                state = f"known issue: {reason}"
            elif reason is not None and not args.report_only:
                problems.append(f"{test.name} failed: {reason}")
            if data is None:
                state += ", no coverage data"
                if test.name not in known:
                    problems.append(f"{test.name} wrote no coverage data")
            else:
                datas.append(data)
            if PLAN is not None and test.top in MODEL_TOPS and test.group not in broken:
                log = BUILD / "run" / test.name / "run.log"
                text = log.read_text(errors="replace") if log.exists() else ""
                found, errors = model_points(text, model_hits)
                problems += [f"{test.name}: {error}" for error in errors]
                if found == 0 and test.name not in known:
                    problems.append(f"{test.name} printed no cover line")
            print(f"{test.name}: {state}")

    # MERGE
    merged = BUILD / "merged.dat"
    if merged.exists():
        merged.unlink()
    if datas:
        log = BUILD / "merge.log"
        log.write_text("")
        command = ["verilator_coverage", "--write", str(merged)] + [str(d) for d in datas]
        code, _ = run_tests.run_command(command, BUILD, log, 600)
        if code != 0 or not merged.exists():
            problems.append(f"verilator_coverage failed, see {log.relative_to(ROOT)}")
        else:
            command = ["verilator_coverage", "--annotate", str(BUILD / "annotated"), str(merged)]
            code, _ = run_tests.run_command(command, BUILD, log, 600)
            if code != 0:
                problems.append(f"annotation failed, see {log.relative_to(ROOT)}")
    if not merged.exists():
        problems.append("no merged coverage data")
        for problem in problems:
            print(f"error: {problem}")
        print("COVERAGE FAILED")
        return 1

    # REPORT
    try:
        listed = [
            str(Path(word).relative_to(ROOT))
            for word in run_tests.expand_filelist(RTL_LIST)
            if not word.startswith(("+", "-"))
        ]
    except (OSError, ValueError) as error:
        listed = []
        problems.append(f"{RTL_LIST}: {error}")
    lines, branches, covers = summarize(merged, rules, set(listed))
    for path in listed:
        if path not in lines and not path.endswith("_pkg.sv") and not excluded(rules, path):
            problems.append(f"{path} has no coverage points")

    report = []
    header = f"{'file':34} {'lines':>15} {'branches':>15}"
    report.append(header)
    total_lines = [0, 0]
    total_branches = [0, 0]
    for path in sorted(set(lines) | set(branches)):
        hit_lines = sum(lines[path].values())
        hit_branches = sum(branches[path].values())
        total_lines[0] += hit_lines
        total_lines[1] += len(lines[path])
        total_branches[0] += hit_branches
        total_branches[1] += len(branches[path])
        report.append(
            f"{path:34} {hit_lines:5}/{len(lines[path]):<5} {percent(hit_lines, len(lines[path])):5.1f}%"
            f" {hit_branches:5}/{len(branches[path]):<5}"
            f" {percent(hit_branches, len(branches[path])):5.1f}%"
        )
    line_pct = percent(*total_lines)
    branch_pct = percent(*total_branches)
    report.append(
        f"{'total':34} {total_lines[0]:5}/{total_lines[1]:<5} {line_pct:5.1f}%"
        f" {total_branches[0]:5}/{total_branches[1]:<5} {branch_pct:5.1f}%"
    )
    report.append("")
    report.append("cover points")
    missed = []
    for path in sorted(covers):
        for name, hits in sorted(covers[path].items()):
            report.append(f"  {path} {name} {hits}")
            if hits == 0:
                missed.append(f"{path} {name}")
    if PLAN is not None:
        report.append("")
        report.append("test-plan cover points")
        for name in planned:
            hits = model_hits.get(name, 0)
            report.append(f"  {name} {hits}")
            if hits == 0:
                missed.append(f"test plan {name}")
        extra = sorted(set(model_hits) - set(planned))
        if extra:
            report.append(f"  not in the test plan: {' '.join(extra)}")

    report.append("")
    report.append("uncovered lines")
    for path in sorted(lines):
        numbers = sorted(number for number, hit in lines[path].items() if not hit)
        if numbers:
            report.append(f"  {path}: {', '.join(str(n) for n in numbers)}")
    (BUILD / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"annotated sources in {(BUILD / 'annotated').relative_to(ROOT)}, "
          f"{time.time() - start:.0f} s in all")

    if not args.report_only:
        changed = [path for path, text in snapshot(groups).items() if sources.get(path) != text]
        for path in changed:
            problems.append(f"{path.relative_to(ROOT)} changed during the run; run again")
    if line_pct < TARGET:
        problems.append(f"line coverage {line_pct:.1f}% is below {TARGET:.0f}%")
    if branch_pct < TARGET:
        problems.append(f"branch coverage {branch_pct:.1f}% is below {TARGET:.0f}%")
    for name in missed:
        problems.append(f"cover point never hit: {name}")
    for problem in problems:
        print(f"error: {problem}")
    print("COVERAGE FAILED" if problems else "COVERAGE PASSED")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
