#!/usr/bin/env python3
"""Build and run the reference model's self-test, then replay its logs.

Run from the repository root. Build products go to build/model/selftest.
Exits non-zero when the build, the self-test or either replay fails.
"""

import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "model" / "selftest"
SOURCES = ["dv/tb/gz_regmap_pkg.sv", "dv/tb/gz_model_pkg.sv", "dv/model/gz_model_selftest.sv"]


def run(command, **options):
    print("+", " ".join(str(word) for word in command), flush=True)
    return subprocess.run(command, cwd=ROOT, **options)


def main():
    BUILD.mkdir(parents=True, exist_ok=True)
    build = run(["verilator", "--binary", "--timing", "-Wall", "-Wno-fatal",
                 "--top-module", "gz_model_selftest", "-Mdir", BUILD / "obj", *SOURCES],
                stdout=subprocess.DEVNULL)
    if build.returncode != 0:
        sys.exit("self-test build failed")
    logs = BUILD / "model"
    result = run([BUILD / "obj" / "Vgz_model_selftest", f"+logs={logs}"],
                 capture_output=True, text=True, errors="replace")
    print(result.stdout, end="")
    if result.returncode != 0 or "SELFTEST PASSED" not in result.stdout:
        sys.exit("self-test failed")
    for script, log in (("dleft_check.py", "_inserts.log"), ("txn_check.py", "_txn.log")):
        check = run([sys.executable, ROOT / "dv" / "model" / script, f"{logs}{log}"])
        if check.returncode != 0:
            sys.exit(f"{script} failed")
    print("model self-test and replays passed")


if __name__ == "__main__":
    main()
