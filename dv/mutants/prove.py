#!/usr/bin/env python3
"""Prove a mutant row equivalent to the RTL, with the row's own eqy, Yosys or SymbiYosys set-ups in
dv/mutants/ID/ (dv/lat/mutants/ID/ for gz_lat's table); a row with more than one must pass them all."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
SETUPS = {"ela": HERE, "lat": ROOT / "dv/lat/mutants"}
sys.path.insert(0, str(ROOT / "scripts"))
import mutants  # noqa: E402


def gate_copy(row):
    """The row's file with its fault applied and its module renamed NAME_mutant."""
    path = ROOT / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = mutants.locate(row, lines, mutants.drawn_at(row["id"]))
    if index is None:
        raise SystemExit(f"error: {row['file']}:{row['line']} no longer reads as drawn")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    text, count = re.subn(r"^module (\w+)", r"module \1_mutant", "".join(lines), flags=re.M)
    if count != 1:
        raise SystemExit(f"error: {row['file']} holds {count} modules")
    return text


def sby_file(row_id, folder):
    """The row's .sby with every [files] entry given its source path."""
    out, section = [], None
    for line in (HERE / row_id / f"{row_id}.sby").read_text().splitlines():
        match = re.fullmatch(r"\[(\w+)\]\s*", line)
        if match:
            section = match.group(1)
        elif section == "files" and line.strip():
            name = line.split()[0]
            if name == "gate.sv":
                source = folder / "gate.sv"
            elif name.startswith("rtl/"):
                source = ROOT / name
            else:
                source = HERE / row_id / name
            if not source.exists():
                raise SystemExit(f"error: {source} is missing")
            line = f"{name} {source}"
        out.append(line)
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", help="row id, such as m10")
    parser.add_argument("--block", choices=sorted(SETUPS), default="ela")
    parser.add_argument("--build", help="proof folder, by default proofs/ in the block's mutant build")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit in s")
    parser.add_argument("-j", "--jobs", type=int, default=4, help="eqy partitions run at once")
    args = parser.parse_args()
    global HERE
    HERE = SETUPS[args.block]
    mutants.select_block(args.block)
    build = args.build or mutants.BUILD / "proofs"

    rows = {row["id"]: row for row in mutants.read_table()}
    if args.row not in rows:
        raise SystemExit(f"error: no row {args.row} in the table")
    folder = Path(build).resolve() / args.row
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    (folder / "gate.sv").write_text(gate_copy(rows[args.row]))
    places = {"root": ROOT, "here": HERE / args.row, "gate": folder / "gate.sv"}
    eqy = HERE / args.row / f"{args.row}.eqy"
    script = HERE / args.row / f"{args.row}.ys"
    sby = HERE / args.row / f"{args.row}.sby"
    commands = []
    if eqy.exists():
        (folder / eqy.name).write_text(eqy.read_text().format(**places))
        commands.append(["eqy", "-f", "-j", str(args.jobs), eqy.name])
    if script.exists():
        (folder / script.name).write_text(script.read_text().format(**places))
        commands.append(["yosys", "-q", "-l", "yosys.log", script.name])
    if sby.exists() or not commands:
        (folder / f"{args.row}.sby").write_text(sby_file(args.row, folder))
        commands.append(["sby", "-f", f"{args.row}.sby"])

    # A row may hold more than one proof; every one must pass. A time-out, an error, a failed
    # partition or an unknown result is no proof.
    passed_all = True
    for command in commands:
        try:
            result = subprocess.run(
                command, cwd=folder, capture_output=True, text=True, timeout=args.timeout
            )
        except subprocess.TimeoutExpired:
            print(f"{args.row}: no proof, {command[0]} hit the wall-clock limit of {args.timeout} s")
            return 1
        log = folder / f"{command[0]}.out"
        log.write_text(result.stdout + result.stderr)
        if command[0] == "eqy":
            passed = result.returncode == 0 and "DONE (PASS" in result.stdout
            verdict = "PASS" if passed else "FAIL or ERROR"
        elif command[0] == "yosys":
            text = (folder / "yosys.log").read_text() if (folder / "yosys.log").exists() else ""
            passed = result.returncode == 0 and "Equivalence successfully proven!" in text
            verdict = "PASS" if passed else "FAIL or ERROR"
        else:
            status = folder / args.row / "status"
            verdict = status.read_text().split()[0] if status.exists() else "ERROR"
            passed = result.returncode == 0 and verdict == "PASS"
        print(f"{args.row}: {verdict} (log in {log})")
        passed_all &= passed
    return 0 if passed_all else 1

if __name__ == "__main__":
    sys.exit(main())
