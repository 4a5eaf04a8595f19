#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

REQUIRED_CORNERS = ("WC", "BC")
FLOORPLAN_KEYS = ("die_area_um2", "core_area_um2", "cell_area_um2", "macro_area_um2",
                  "utilization_percent", "cells", "macros", "physical_cells")
ROUTING_KEYS = ("signal_nets", "unrouted_nets", "design_is_routed")
TIMING_KEYS = ("setup_worst_slack_ps", "setup_tns_ps", "hold_worst_slack_ps", "hold_tns_ps",
               "input_hold_worst_slack_ps")


class CheckError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text()


def number(text, where):
    try:
        return float(text)
    except ValueError:
        raise CheckError(f"{where}: '{text}' is not a number") from None


# SIGN-OFF REPORT
def read_signoff(path):
    sections = {}
    current = None
    for count, line in enumerate(read_text(path).splitlines(), 1):
        where = f"{path}:{count}"
        line = line.strip()
        if not line:
            continue
        heading = re.fullmatch(r"\[(\w+)\]", line)
        if heading:
            current = heading.group(1)
            if current in sections:
                raise CheckError(f"{where}: section [{current}] given twice")
            sections[current] = {}
            continue
        words = line.split()
        if current == "floorplan" and len(words) == 2 and words[0] in FLOORPLAN_KEYS:
            sections[current][words[0]] = number(words[1], where)
        elif current == "routing" and len(words) == 2 and words[0] in ROUTING_KEYS:
            sections[current][words[0]] = number(words[1], where)
        elif current == "timing" and len(words) == 2 and words[0] == "recovery_removal_checks":
            sections[current][words[0]] = number(words[1], where)
        elif current == "timing" and len(words) == 3 and words[1] in TIMING_KEYS:
            sections[current][(words[0], words[1])] = number(words[2], where)
        else:
            raise CheckError(f"{where}: line not understood: {line}")

    for name, keys in (("floorplan", FLOORPLAN_KEYS), ("routing", ROUTING_KEYS)):
        if name not in sections:
            raise CheckError(f"{path}: section [{name}] is missing")
        for key in keys:
            if key not in sections[name]:
                raise CheckError(f"{path}: [{name}] has no {key}")
    if "timing" not in sections:
        raise CheckError(f"{path}: section [timing] is missing")
    for corner in REQUIRED_CORNERS:
        for key in TIMING_KEYS:
            if (corner, key) not in sections["timing"]:
                raise CheckError(f"{path}: [timing] has no {key} for corner {corner}")
    if sections["timing"].get("recovery_removal_checks") != 1:
        raise CheckError(f"{path}: recovery and removal checks were not on")
    if "end" not in sections:
        raise CheckError(f"{path}: the report is cut short (no [end])")
    return sections


# ROUTER DRC REPORT
def count_drc(path):
    violations = 0
    for count, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            violations += 1
        elif not re.match(r"(srcs:|congestion information:|bbox\s*=|comment:)", text):
            raise CheckError(f"{path}:{count}: line not understood: {text}")
    return violations


# PORTS AND PORT DELAYS
def read_ports(path, top):
    # The netlist can hold more modules than the top, so the top is found by name.
    text = read_text(path)
    module = re.search(r"^module\s+" + re.escape(top) + r"\s*\((.*?)\);(.*?)^endmodule",
                       text, re.S | re.M)
    if not module:
        raise CheckError(f"{path}: no module {top} found")
    ports = {}
    for match in re.finditer(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(.+?);",
                             module.group(2), re.M):
        direction, high, low, names = match.groups()
        for name in names.split(","):
            name = name.strip()
            if high is None:
                ports[name] = direction
            else:
                step = 1 if int(low) <= int(high) else -1
                for bit in range(int(low), int(high) + step, step):
                    ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise CheckError(f"{path}: no ports found")
    return ports


def expand_objects(text, ports, where):
    match = re.fullmatch(r"\[\s*(get_ports|all_inputs|all_outputs)\s*(.*?)\s*\]", text.strip(), re.S)
    if not match:
        raise CheckError(f"{where}: object list not understood: {text}")
    command, argument = match.groups()
    if command == "all_inputs":
        return {name for name, direction in ports.items() if direction != "output"}
    if command == "all_outputs":
        return {name for name, direction in ports.items() if direction != "input"}
    argument = argument.strip()
    if argument.startswith("{") and argument.endswith("}"):
        argument = argument[1:-1]
    names = set()
    for pattern in argument.split():
        pattern = pattern.replace("\\", "")
        regex = re.compile("^" + re.escape(pattern).replace(r"\*", ".*") + "$")
        found = {name for name in ports if regex.match(name)}
        if not found:
            raise CheckError(f"{where}: no port matches {pattern}")
        names |= found
    return names


def split_command(line, where):
    # Bracketed object lists are kept whole, the rest is split as words.
    words = []
    depth = 0
    current = ""
    for character in line:
        if character == "[":
            depth += 1
        elif character == "]":
            depth -= 1
        if character.isspace() and depth == 0:
            if current:
                words.append(current)
            current = ""
        else:
            current += character
    if depth != 0:
        raise CheckError(f"{where}: unbalanced brackets")
    if current:
        words.append(current)
    return words


def read_port_delays(path, ports):
    clocks = set()
    delays = {name: set() for name in ports}
    text = read_text(path).replace("\\\n", " ")
    for count, line in enumerate(text.splitlines(), 1):
        where = f"{path}:{count}"
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = split_command(line, where)
        command = words[0]
        if command == "create_clock":
            # A virtual clock has no port.
            if words[-1].startswith("["):
                clocks |= expand_objects(words[-1], ports, where)
            continue
        if command not in ("set_input_delay", "set_output_delay"):
            continue
        kinds = {word for word in words if word in ("-min", "-max")} or {"-min", "-max"}
        for name in expand_objects(words[-1], ports, where):
            for kind in kinds:
                delays[name].add((command, kind))
    if not clocks:
        raise CheckError(f"{path}: no clock port found")
    missing = []
    for name, direction in sorted(ports.items()):
        if name in clocks:
            continue
        command = "set_input_delay" if direction == "input" else "set_output_delay"
        for kind in ("-min", "-max"):
            if (command, kind) not in delays[name]:
                missing.append(f"{name} {kind}")
    return clocks, missing


# RUN TIME
def run_time(log_dir):
    if not log_dir.is_dir():
        raise CheckError(f"missing log folder {log_dir}")
    total = 0.0
    logs = 0
    for log in sorted(log_dir.glob("*.log")):
        times = re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec",
                           log.read_text(errors="replace"), re.M)
        if not times:
            raise CheckError(f"{log}: no elapsed time")
        for hours, minutes, seconds in times:
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
        logs += 1
    if logs == 0:
        raise CheckError(f"{log_dir}: no logs")
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", type=Path, required=True)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--top", required=True)
    args = parser.parse_args()

    misses = []
    try:
        signoff = read_signoff(args.reports / "6_signoff.rpt")
        drc = count_drc(args.reports / "5_route_drc.rpt")
        ports = read_ports(args.results / "6_final.v", args.top)
        clocks, missing_delays = read_port_delays(args.results / "6_final.sdc", ports)
        seconds = run_time(args.logs)
    except CheckError as error:
        print(f"FAIL: {error}")
        return 1

    floorplan = signoff["floorplan"]
    routing = signoff["routing"]
    timing = signoff["timing"]
    print(f"die area            {floorplan['die_area_um2']:.1f} um2")
    print(f"core area           {floorplan['core_area_um2']:.1f} um2")
    print(f"utilization         {floorplan['utilization_percent']:.1f} % "
          f"(cells {floorplan['cell_area_um2']:.1f} um2, macros {floorplan['macro_area_um2']:.1f} um2)")
    print(f"cells               {floorplan['cells']:.0f} "
          f"(and {floorplan['physical_cells']:.0f} fillers, decaps and taps)")
    print(f"macros              {floorplan['macros']:.0f}")
    for corner in REQUIRED_CORNERS:
        setup = timing[(corner, "setup_worst_slack_ps")]
        hold = timing[(corner, "hold_worst_slack_ps")]
        input_hold = timing[(corner, "input_hold_worst_slack_ps")]
        print(f"corner {corner}: setup WNS {min(setup, 0.0):.2f} ps (worst slack {setup:.2f} ps), "
              f"setup TNS {timing[(corner, 'setup_tns_ps')]:.2f} ps, "
              f"hold WNS {min(hold, 0.0):.2f} ps (worst slack {hold:.2f} ps), "
              f"input hold worst slack {input_hold:.2f} ps")
        if setup < 0:
            misses.append(f"setup slack {setup:.2f} ps at corner {corner}")
        if hold < 0:
            misses.append(f"hold slack {hold:.2f} ps at corner {corner}")
        if input_hold < 0:
            misses.append(f"input hold slack {input_hold:.2f} ps at corner {corner}")
    print(f"signal nets         {routing['signal_nets']:.0f}, unrouted {routing['unrouted_nets']:.0f}")
    print(f"router DRC          {drc}")
    print(f"ports               {len(ports)} (clock {' '.join(sorted(clocks))}), "
          f"{len(missing_delays)} min or max delays missing")
    print(f"run time            {seconds / 60:.1f} min (sum of the stages)")

    if routing["unrouted_nets"] != 0 or routing["design_is_routed"] != 1:
        misses.append(f"{routing['unrouted_nets']:.0f} nets unrouted")
    if drc != 0:
        misses.append(f"{drc} router DRC violations")
    for entry in missing_delays[:20]:
        misses.append(f"port {entry} delay missing")
    if len(missing_delays) > 20:
        misses.append(f"and {len(missing_delays) - 20} more port delays missing")

    for miss in misses:
        print(f"FAIL: {miss}")
    if misses:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
