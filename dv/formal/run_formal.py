#!/usr/bin/env python3
"""Run every proof of a formal folder with SymbiYosys, then each harness in the simulator."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

# The folder, its build folder and the proof time limit are set in main(); the
# defaults serve dv/formal.
ROOT = Path(__file__).resolve().parent.parent.parent
HERE = ROOT / "dv/formal"
BUILD = ROOT / "build/formal"
TESTBENCH = ROOT / "dv/formal/tb_formal.sv"  # random inputs, shared by every folder
KNOWN = HERE / "known_issues.txt"
SBY_TIMEOUT = 2400
SIM_TIMEOUT = 900
SEEDS = (1, 2)
CYCLES = 20000

sys.path.insert(0, str(ROOT / "scripts"))
import run_tests  # noqa: E402


def configure(folder, build, sby_timeout):
    global HERE, BUILD, KNOWN, SBY_TIMEOUT
    HERE = (ROOT / folder).resolve()
    BUILD = (ROOT / build).resolve()
    KNOWN = HERE / "known_issues.txt"
    SBY_TIMEOUT = sby_timeout


def read_known():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                known[words[0]] = " ".join(words[1:])
    return known


def sby_tasks(path):
    """Task names of a .sby file, or [''] when it has no tasks section."""
    tasks = []
    section = None
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"\[(\w+)\]\s*", line)
        if match:
            section = match.group(1)
            continue
        if section == "tasks" and line.strip():
            tasks.append(line.split()[0])
    return tasks or [""]


def sby_sources(path):
    """Source files of a .sby file, relative to the repository root, in order."""
    sources = []
    section = None
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"\[(\w+)\]\s*", line)
        if match:
            section = match.group(1)
            continue
        words = line.split()
        if section == "files" and words:
            source = (HERE / words[-1]).resolve()
            if source.suffix == ".sv":
                sources.append(source)
    return sources


def run(command, cwd, log, timeout):
    with open(log, "w") as out:
        out.write("$ " + shlex.join(command) + "\n")
        out.flush()
        try:
            process = subprocess.run(
                command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL, timeout=timeout, check=False,
            )
        except subprocess.TimeoutExpired:
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
            return None
        except OSError as error:
            out.write(f"cannot start: {error}\n")
            return 127
    return process.returncode


def prove(path, task):
    """Run one sby task; return (name, status, detail)."""
    name = f"{path.stem}:{task}" if task else path.stem
    # Each task gets a work folder of its own, named with -d: tasks of one file that
    # share a prefix also share a status database, which parallel runs corrupt.
    workdir = BUILD / (f"{path.stem}_{task}" if task else path.stem)
    log = BUILD / f"{path.stem}_{task or 'all'}.log"
    command = ["sby", "-f", "-d", str(workdir), path.name] + ([task] if task else [])
    began = time.time()
    code = run(command, HERE, log, SBY_TIMEOUT)
    seconds = time.time() - began
    status_file = workdir / "status"
    if code is None:
        return name, "TIMEOUT", f"no answer within {SBY_TIMEOUT} s"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    detail = f"{seconds:.0f} s, log {log.relative_to(ROOT)}"
    if status == "FAIL":
        failed = re.findall(r"failed assertion (\S+) .* step (\d+)", log.read_text(errors="replace"))
        if failed:
            detail = ", ".join(f"{prop} at step {step}" for prop, step in failed) + f"; {detail}"
    return name, status, detail


def simulate(harness, sources, seed):
    """Run one harness in the simulator; return (name, failure reason or None)."""
    name = f"{harness}_s{seed}"
    work = BUILD / "sim" / name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    listing = work / "files.f"
    lines = [f"+incdir+{ROOT / 'rtl'}", f"+define+FV_TOP={harness}"]
    lines += [str(source) for source in sources] + [str(TESTBENCH)]
    listing.write_text("\n".join(lines) + "\n")
    template = os.environ.get("GZ_SIM_RUN")
    if not template:
        return name, "GZ_SIM_RUN is not set (make formal sets it from tools/tools.mk)"
    command = shlex.split(template.format(filelist=listing, top="tb_formal", seed=seed))
    command += [f"+cycles={CYCLES}"]
    log = work / "run.log"
    code = run(command, work, log, SIM_TIMEOUT)
    text = log.read_text(errors="replace")
    return name, run_tests.judge(text, code if code is not None else -1, code is None, SIM_TIMEOUT)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", metavar="PATTERN", help="run proofs and harnesses matching PATTERN")
    parser.add_argument("--no-sim", action="store_true", help="skip the simulator runs")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--dir", type=Path, default=HERE,
                        help="folder of .sby files, harnesses and known_issues.txt")
    parser.add_argument("--build", type=Path, default=BUILD, help="build folder")
    parser.add_argument("--sby-timeout", type=int, default=SBY_TIMEOUT, metavar="SECONDS",
                        help="wall-clock limit of one proof")
    args = parser.parse_args()
    configure(args.dir, args.build, args.sby_timeout)

    BUILD.mkdir(parents=True, exist_ok=True)
    known = read_known()
    problems = []
    for tool in ("sby", "yosys", "yosys-smtbmc", "yosys-abc"):
        if shutil.which(tool) is None:
            problems.append(f"missing tool: {tool}")
    files = sorted(HERE.glob("*.sby"))
    if args.only:
        files = [path for path in files if args.only in path.stem]
    if not files:
        problems.append("no proof selected")
    if problems:
        for problem in problems:
            print(f"error: {problem}")
        print("FORMAL FAILED")
        return 1

    # PROOFS
    jobs = [(path, task) for path in files for task in sby_tasks(path)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, status, detail in pool.map(lambda job: prove(*job), jobs):
            if status == "PASS":
                print(f"PASS {name} ({detail})")
                if name in known:
                    print(f"  listed as a known issue but passed: {name}")
            elif name in known and status == "FAIL":
                print(f"KNOWN {name}: {detail}")
            else:
                print(f"{status} {name}: {detail}")
                problems.append(f"{name}: {status}")

    # SIMULATION
    if args.no_sim:
        print("simulator runs skipped (--no-sim)")
        problems.append("simulator runs skipped")
    else:
        runs = []
        for path in files:
            harness = f"fv_{path.stem}"
            if not (HERE / f"{harness}.sv").exists():
                problems.append(f"{path.name} has no harness {harness}.sv")
                continue
            runs += [(harness, sby_sources(path), seed) for seed in SEEDS]
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for name, reason in pool.map(lambda job: simulate(*job), runs):
                if reason is None:
                    print(f"PASS sim {name}")
                else:
                    print(f"FAIL sim {name}: {reason}")
                    problems.append(f"sim {name}: {reason}")

    for problem in problems:
        print(f"error: {problem}")
    print("FORMAL FAILED" if problems else "FORMAL PASSED")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
