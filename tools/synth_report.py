#!/usr/bin/env python3
"""Check the reports of synthesis, layout and equivalence runs."""

import argparse
import json
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?(?:e[+-]?\d+)?"
UNTIMED = 1e29


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text(errors="replace").splitlines()


def read_json(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON ({error})") from error


def unparsed(path, number, line):
    raise ReportError(f"{path}:{number}: unparsed line: {line.strip()[:160]}")


def check_status(folder, what):
    """Read the exit status and wall time that the make recipe recorded."""
    path = folder / "status.txt"
    lines = read_lines(path)
    match = re.fullmatch(r"exit (\d+) seconds (\d+)", lines[0].strip()) if len(lines) == 1 else None
    if not match:
        raise ReportError(f"{path}: unparsed status")
    status, seconds = int(match[1]), int(match[2])
    if status == 124:
        raise ReportError(f"{what} timed out after {seconds} s")
    return status, seconds


def unit_of(name):
    """Name the unit that holds a register or pin of the flat netlist."""
    if not name.startswith("u_top."):
        return "port"
    for part in re.split(r"[./]", name[len("u_top."):]):
        match = re.match(r"u_([a-z_]+?)(?:\[|$)", part)
        if match:
            return "mrg_" + match[1]
        if not part.startswith("g_"):
            break
    return "mrg_top"


# Synthesis

def parse_results(path):
    keys = {
        "cells": int,
        "registers": int,
        "area": float,
        "worst slack": str,
        "total negative slack": float,
    }
    values = {}
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("# generated-by:") or line.startswith("slacks are by ideal clocks"):
            continue
        match = re.fullmatch(r"(cells|registers|area|worst slack|total negative slack) (\S+)", line)
        if match:
            values[match[1]] = keys[match[1]](match[2])
            continue
        match = re.fullmatch(r"cpu (" + NUMBER + r") s", line)
        if match:
            values["cpu"] = float(match[1])
            continue
        match = re.fullmatch(r"peak memory (\d+) MB", line)
        if match:
            values["memory"] = int(match[1])
            continue
        unparsed(path, number, line)
    missing = [key for key in list(keys) + ["cpu", "memory"] if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def parse_estimate(path):
    paths = []
    operators = 0
    row = re.compile(r"\s+" + NUMBER + r"\s+" + NUMBER + r"\s+" + NUMBER + r"\s+\d+\s+\S+ \(.*\)")
    operator = re.compile(r"\s+" + NUMBER + r"\s+" + NUMBER + r"\s+" + NUMBER + r"\s+\d+ bits, .*")
    header = re.compile(r"Path from (\S+) to (\S+): starts at (" + NUMBER + r"), arrives at (" + NUMBER +
                        r"), is needed at (" + NUMBER + r"), slack (" + NUMBER + r")")
    for number, line in enumerate(read_lines(path), 1):
        match = header.fullmatch(line)
        if match:
            paths.append({"from": match[1], "to": match[2], "slack": float(match[6])})
        elif operator.fullmatch(line):
            operators += 1
        elif not line.strip() or row.fullmatch(line) or re.fullmatch(r"\s+arrival\s+load\s+slew\s+pins\s+cell", line):
            continue
        elif re.match(r"(Module \S+: period |Figures \(ps, fF\): |Times count from the edge at the registers\. |"
                      r"Operators that were built whole|Cells have no names here: )", line):
            continue
        else:
            unparsed(path, number, line)
    if not paths:
        raise ReportError(f"{path}: no timed path")
    return paths


def parse_endpoints(path):
    endpoints = []
    pattern = re.compile(r"Endpoint (\S+), slack (" + NUMBER + r"), from (\S+)")
    for number, line in enumerate(read_lines(path), 1):
        match = pattern.fullmatch(line)
        if not match:
            unparsed(path, number, line)
        endpoints.append({"to": match[1], "slack": float(match[2]), "from": match[3]})
    return endpoints


def parse_cells(path, top):
    """Take the totals of the top, or of the whole hierarchy where modules were kept."""
    sections = {}
    section = None
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or line.startswith("# generated-by:"):
            continue
        match = re.fullmatch(r"=== (.+) ===", line)
        if match:
            section = sections.setdefault(match[1], {"cells": None, "area": None, "macros": {}})
            continue
        if section is None:
            unparsed(path, number, line)
        if re.fullmatch(r"\s+\d+\s+-\s+(ports|port bits|submodules|\S+)", line):
            continue
        if re.fullmatch(r"\s+of which used for sequential elements: " + NUMBER + r" \(" + NUMBER + r"%\)", line):
            continue
        match = re.fullmatch(r"\s+Chip area for (?:top )?module '\\(\S+)': (" + NUMBER + r")", line)
        if match:
            section["area"] = float(match[2])
            continue
        match = re.fullmatch(r"\s+(\d+)\s+(" + NUMBER + r")\s+(\S+)", line)
        if match:
            if match[3] == "cells":
                section["cells"] = int(match[1])
            elif match[3].startswith("fake"):
                section["macros"][match[3]] = int(match[1])
            continue
        unparsed(path, number, line)
    totals = sections.get("design hierarchy", sections.get(top))
    if totals is None or totals["cells"] is None or totals["area"] is None:
        raise ReportError(f"{path}: no total for {top}")
    return totals


def parse_memories(path):
    count = 0
    pattern = re.compile(r"\S+ \S+: \d+ x \d+ = \d+ bits, \d+ read and \d+ write ports")
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("# generated-by:"):
            continue
        if not pattern.fullmatch(line):
            unparsed(path, number, line)
        count += 1
    return count


def parse_self_check(path):
    verdict = None
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("# generated-by:") or re.fullmatch(r"part\s+proved\s+simulated\s+open", line):
            continue
        match = re.fullmatch(r"self-check (proved|simulated|open)", line)
        if match:
            verdict = match[1]
            continue
        if not re.fullmatch(r"\s*\S+(?: \S+)*\s+\d+\s+\d+\s+\d+", line):
            unparsed(path, number, line)
    if verdict is None:
        raise ReportError(f"{path}: no verdict")
    return verdict


def parse_synth_log(path):
    """Find the closing timing note and refuse any error."""
    estimate = None
    known = re.compile(r"(generated-by: |synth: |Warning: \[|Note: \[|Command being timed|\s)")
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("ERROR:") or line.startswith("Error:"):
            raise ReportError(f"{path}:{number}: {line.strip()}")
        match = re.match(r"Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area (" + NUMBER +
                         r"); the clock of (\d+) ps is (met with|missed by) (" + NUMBER + r") ps", line)
        if match:
            slack = float(match[6]) * (1 if match[5] == "met with" else -1)
            estimate = {"cells": int(match[1]), "registers": int(match[2]), "period": int(match[4]), "slack": slack}
            continue
        # With goal=speed the note gives the shortest period instead of the slack
        match = re.match(r"Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area (" + NUMBER +
                         r"); the period comes to (" + NUMBER + r") ps under a clock of (\d+) ps", line)
        if match:
            slack = int(match[5]) - float(match[4])
            estimate = {"cells": int(match[1]), "registers": int(match[2]), "period": int(match[5]), "slack": slack}
        elif line.startswith("Note: [FLOW-040]"):
            unparsed(path, number, line)
        elif line and not known.match(line):
            unparsed(path, number, line)
    if estimate is None:
        raise ReportError(f"{path}: no FLOW-040 timing note")
    return estimate


def check_synth(folder, top):
    status, seconds = check_status(folder, "synthesis")
    record = read_json(folder / "run.json")
    estimate = parse_synth_log(folder / "synth.log")
    if status != 0 or record.get("end") != "pass" or record.get("exit_code") != 0:
        raise ReportError(f"synthesis ended with exit {status}, run record {record.get('end')}")
    results = parse_results(folder / "results.rpt")
    paths = parse_estimate(folder / "estimate.rpt")
    endpoints = parse_endpoints(folder / "endpoints.rpt")
    cells = parse_cells(folder / "cells.rpt", top)
    memories = parse_memories(folder / "memories.rpt")
    self_check = parse_self_check(folder / "self_check.rpt")
    if not (folder / f"{top}.v").is_file():
        raise ReportError(f"{folder / (top + '.v')}: missing")

    summary = [
        f"design {top}",
        f"cells {results['cells']} registers {results['registers']} area {results['area']:.1f} um2",
        "macros " + (" ".join(f"{name} {count}" for name, count in sorted(cells["macros"].items())) or "none"),
        f"flop memories {memories}",
        f"estimate slack {estimate['slack']:.1f} ps at {estimate['period']} ps",
        f"ideal wns {results['worst slack']} tns {results['total negative slack']:.1f} ps",
        f"self-check {self_check}",
        f"cpu {results['cpu']:.0f} s wall {seconds} s memory {results['memory']} MB",
        "worst paths by the estimate (unit, slack ps, from, to):",
    ]
    for path in sorted(paths, key=lambda item: item["slack"])[:8]:
        summary.append(f"  {unit_of(path['to'])} {path['slack']:.1f} {path['from']} {path['to']}")
    summary.append("worst endpoints with ideal clocks and unbuffered nets (unit, slack ps, from, to):")
    for endpoint in endpoints[:8]:
        summary.append(f"  {unit_of(endpoint['to'])} {endpoint['slack']:.1f} {endpoint['from']} {endpoint['to']}")
    (folder / "summary.txt").write_text("\n".join(summary) + "\n")
    print("\n".join(f"synth: {line}" for line in summary))
    if estimate["slack"] < 0:
        raise ReportError(f"{top} misses the clock by {-estimate['slack']:.1f} ps")


# Layout

def parse_signoff(path):
    corners = {}
    nets = None
    ended = False
    corner = re.compile(r"corner (\S+) setup_worst (" + NUMBER + r") setup_total (" + NUMBER +
                        r") hold_worst (" + NUMBER + r") hold_total (" + NUMBER + r")")
    for number, line in enumerate(read_lines(path), 1):
        match = corner.fullmatch(line)
        if match:
            corners[match[1]] = [float(value) for value in match.groups()[1:]]
            continue
        match = re.fullmatch(r"nets (\d+) routed (\d+) unrouted (\d+)", line)
        if match:
            nets = [int(value) for value in match.groups()]
            continue
        if line == "end":
            ended = True
            continue
        unparsed(path, number, line)
    if not ended or nets is None or set(corners) != {"WC", "BC"}:
        raise ReportError(f"{path}: incomplete")
    return corners, nets


def count_route_violations(path):
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("violation type: "):
            count += 1
        elif not re.match(r"\t(srcs: |bbox = )", line):
            unparsed(path, number, line)
    return count


def check_pnr(work, top):
    status, seconds = check_status(work, "layout")
    if status != 0:
        raise ReportError(f"layout flow ended with exit {status}, see {work / 'flow.log'}")
    reports = work / "reports" / "asap7" / top / "base"
    logs = work / "logs" / "asap7" / top / "base"
    results = work / "results" / "asap7" / top / "base"
    corners, (needed, routed, unrouted) = parse_signoff(reports / "6_signoff.rpt")
    route = read_json(logs / "5_2_route.json")
    if "detailedroute__route__drc_errors" not in route:
        raise ReportError(f"{logs / '5_2_route.json'}: no router violation count")
    violations = int(route["detailedroute__route__drc_errors"])
    listed = count_route_violations(reports / "5_route_drc.rpt")
    finish = read_json(logs / "6_report.json")
    for name in ("6_final.v", "6_final.gds"):
        if not (results / name).is_file():
            raise ReportError(f"{results / name}: missing")

    summary = [
        f"design {top}",
        f"cells {finish.get('finish__design__instance__count__stdcell')} "
        f"macros {finish.get('finish__design__instance__count__macros')} "
        f"core area {finish.get('finish__design__core__area')} um2",
        f"nets {needed} routed {routed} unrouted {unrouted}",
        f"router violations {violations} (report lists {listed})",
    ]
    for name, (setup_worst, setup_total, hold_worst, hold_total) in sorted(corners.items(), reverse=True):
        summary.append(f"{name} setup wns {setup_worst:.2f} tns {setup_total:.2f} "
                       f"hold wns {hold_worst:.2f} tns {hold_total:.2f} ps")
    summary.append(f"wall {seconds} s")
    (work / "summary.txt").write_text("\n".join(summary) + "\n")
    print("\n".join(f"pnr: {line}" for line in summary))

    faults = []
    if unrouted or routed != needed or needed == 0:
        faults.append(f"{unrouted} nets unrouted")
    if violations or listed:
        faults.append(f"{max(violations, listed)} router violations")
    for name, values in corners.items():
        if any(abs(value) >= UNTIMED for value in values):
            faults.append(f"{name} not timed")
        if values[0] < 0 or values[1] < 0:
            faults.append(f"{name} setup slack {values[0]:.2f} ps")
        if values[2] < 0 or values[3] < 0:
            faults.append(f"{name} hold slack {values[2]:.2f} ps")
    if faults:
        raise ReportError("; ".join(faults))


# Equivalence

EQ_EXITS = {
    1: "not equivalent",
    2: "no answer",
    3: "the netlist was refused",
    4: "the job, a library or the reference was refused",
    5: "the checker could not run",
}


def check_eq(folder):
    status, seconds = check_status(folder, "equivalence check")
    report = read_json(folder / "report.json")
    for key in ("verdict", "end", "exit_code"):
        if key not in report:
            raise ReportError(f"{folder / 'report.json'}: no {key}")
    summary = f"verdict {report['verdict']} exit {status} wall {seconds} s"
    (folder / "summary.txt").write_text(summary + "\n")
    print(f"eqcheck: {folder.name}: {summary}")
    if status != 0 or report["exit_code"] != 0 or report["end"] != "pass":
        reason = EQ_EXITS.get(status, f"exit {status}")
        raise ReportError(f"equivalence check: {reason}: {report.get('why', '')}, see {folder / 'eqcheck.log'}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    synth = commands.add_parser("synth")
    synth.add_argument("folder", type=Path)
    synth.add_argument("top")
    pnr = commands.add_parser("pnr")
    pnr.add_argument("work", type=Path)
    pnr.add_argument("top")
    eq = commands.add_parser("eq")
    eq.add_argument("folder", type=Path)
    arguments = parser.parse_args()
    try:
        if arguments.command == "synth":
            check_synth(arguments.folder, arguments.top)
        elif arguments.command == "pnr":
            check_pnr(arguments.work, arguments.top)
        else:
            check_eq(arguments.folder)
    except ReportError as error:
        print(f"{arguments.command}: FAILED: {error}")
        return 1
    print(f"{arguments.command}: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
