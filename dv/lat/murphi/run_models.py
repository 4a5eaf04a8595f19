#!/usr/bin/env python3

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent

# name, model file, constant overrides
RUNS = [
    ("messages", "lat_messages.m", {}),
    ("table_full", "lat_table.m", {"Others": "true", "Scanner": "false"}),
    ("table_scan", "lat_table.m", {"Others": "false", "Scanner": "true"}),
]

CFLAGS = ["-O2", "-mcx16"]


def configure(text, overrides, name):
    for const, value in overrides.items():
        pattern = re.compile(rf"^(  {const}: )\w+;", re.M)
        text, count = pattern.subn(rf"\g<1>{value};", text)
        if count != 1:
            raise SystemExit(f"{name}: constant {const} not found once in the model")
    return text


def run_one(name, source, overrides, build, limit):
    model = build / f"{name}.m"
    csource = build / f"{name}.c"
    binary = build / name
    log = build / f"{name}.log"

    model.write_text(configure((HERE / source).read_text(), overrides, name))
    subprocess.run(["rumur", "--deadlock-detection", "stuck", "--quiet",
                    "--output", str(csource), str(model)], check=True)
    subprocess.run(["cc", *CFLAGS, "-o", str(binary), str(csource), "-lpthread"], check=True)

    start = time.monotonic()
    try:
        result = subprocess.run([str(binary)], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, timeout=limit)
        output = result.stdout
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout.decode() if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        log.write_text(output)
        print(f"{name}: FAIL, not complete after {limit} s (log {log})")
        return False
    seconds = time.monotonic() - start
    log.write_text(output)

    states = re.search(r"^\s*(\d+) states, (\d+) rules fired", output, re.M)
    clean = re.search(r"^\s*No error found\.", output, re.M)
    if code != 0 or not states or not clean:
        print(f"{name}: FAIL, exit {code} (log {log})")
        trace = re.search(r"error trace for the error:\s*\n\s*(.*)", output)
        if trace:
            print(f"  {trace.group(1).strip()}")
        return False
    print(f"{name}: pass, {states.group(1)} states, {states.group(2)} rules fired, {seconds:.1f} s")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/model")
    parser.add_argument("--limit", type=int, default=300, help="seconds a run may take")
    args = parser.parse_args()

    if shutil.which("rumur") is None:
        sys.exit("rumur not found: install the apt package rumur")
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    passed = [run_one(name, source, overrides, build, args.limit) for name, source, overrides in RUNS]
    if not all(passed):
        sys.exit(1)


if __name__ == "__main__":
    main()
