#!/usr/bin/env python3
"""Coverage report of rtl/ by unit, and the testbench cover points"""

import argparse
import collections
import os
import re
import subprocess
import sys

HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: {message}")
    return 1


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1:
                if text != HEADER:
                    raise ValueError(f"{path}:1: not a coverage file")
                continue
            match = RECORD.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, sep, value = item.partition("\002")
                if not sep:
                    raise ValueError(f"{path}:{number}: unparsed field {item!r}")
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise ValueError(f"{path}:{number}: no field {key}")
            points.append((match.group(1), fields, int(match.group(2))))
    return points


def read_exclusions(path):
    exclusions = []
    problems = 0
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where, _, reason = text.partition(" ")
            if not reason.strip():
                print(f"coverage: {path}:{number}: exclusion {where} has no reason")
                problems += 1
                continue
            name, _, lines = where.partition(":")
            first, last = 1, sys.maxsize
            if lines:
                bounds = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
                if not bounds:
                    print(f"coverage: {path}:{number}: unparsed line range {lines}")
                    problems += 1
                    continue
                first = int(bounds.group(1))
                last = int(bounds.group(2) or first)
            if not os.path.isfile(name):
                print(f"coverage: {path}:{number}: no file {name}")
                problems += 1
                continue
            exclusions.append((name, first, last, bool(lines)))
    return exclusions, problems


def unit_of(path, units):
    if path.startswith("rtl/lib/"):
        return "lib"
    name = re.sub(r"\.sv$", "", re.sub(r"^rtl/mrg_", "", path))
    for unit in units:
        if name == unit or name.startswith(unit + "_"):
            return unit
    return "top"


def plain_key(key):
    # Drop the instance and the module from the key, so a line counts once whatever reaches it
    items = []
    for item in key.split("\001")[1:]:
        name, _, value = item.partition("\002")
        if name == "h":
            continue
        if name == "page":
            value = value.split("/")[0]
        items.append(f"{name}\002{value}")
    return "\001" + "\001".join(items)


def summary(tool, path):
    result = subprocess.run([tool, "--report", "summary", path], capture_output=True,
                            text=True, check=False)
    figures = {}
    for text in result.stdout.splitlines():
        match = re.match(r"^\s*(\w+)\s*:\s*([0-9.]+)%\s*\(\s*(\d+)/\s*(\d+)\)\s*$", text)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    if result.returncode != 0:
        raise RuntimeError(f"{tool} --report summary {path} exited {result.returncode}")
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--minimum", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()

    units = args.units.split()
    os.makedirs(args.out, exist_ok=True)
    failed = 0

    # Read the merged runs and the exclusions
    try:
        points = read_points(args.merged)
    except (OSError, ValueError) as error:
        return fail(str(error))
    try:
        exclusions, problems = read_exclusions(args.exclusions)
    except OSError as error:
        return fail(str(error))
    failed |= problems != 0

    # Sort rtl/ line and branch points into units
    by_unit = collections.defaultdict(collections.Counter)
    used = [0] * len(exclusions)
    dropped = 0
    for key, fields, count in points:
        path = fields["f"]
        if not path.startswith("rtl/") or fields["t"] not in ("line", "branch"):
            continue
        line = int(fields["l"])
        hit = [i for i, (name, first, last, _) in enumerate(exclusions)
               if name == path and first <= line <= last]
        if hit:
            for i in hit:
                used[i] += 1
            dropped += 1
            continue
        plain = plain_key(key)
        by_unit[unit_of(path, units)][plain] += count
        by_unit["total"][plain] += count
    print(f"coverage: {len(exclusions)} exclusions drop {dropped} point records")
    # A range must still match points, while a whole file was left out of the build
    for i, (name, first, last, ranged) in enumerate(exclusions):
        if ranged and used[i] == 0:
            print(f"coverage: exclusion {name}:{first}-{last} matches no point")
            failed = 1

    # Figures per unit from the coverage tool's own summary
    rows = [f"{'unit':<8} {'line':<24} {'branch':<24}"]
    for unit in units + ["lib", "top", "total"]:
        if not by_unit[unit]:
            rows.append(f"{unit:<8} no points")
            failed = 1
            continue
        path = os.path.join(args.out, f"{unit}.dat")
        with open(path, "w", encoding="utf-8") as data:
            data.write(HEADER + "\n")
            for key, count in sorted(by_unit[unit].items()):
                data.write(f"C '{key}' {count}\n")

        # List the points never reached, for finding the missing tests
        missed = []
        for key, count in by_unit[unit].items():
            if count == 0:
                fields = dict(item.partition("\002")[::2] for item in key.split("\001")[1:])
                missed.append((fields["f"], int(fields["l"]), int(fields.get("n", 0)),
                               fields["t"], fields.get("o", "")))
        with open(os.path.join(args.out, f"{unit}.missed.txt"), "w", encoding="utf-8") as text:
            for path_name, line, column, kind, comment in sorted(missed):
                text.write(f"{path_name}:{line}:{column} {kind} {comment}\n")
        try:
            figures = summary(args.tool, path)
        except (OSError, RuntimeError) as error:
            rows.append(f"{unit:<8} {error}")
            failed = 1
            continue
        cells = []
        for kind in ("line", "branch"):
            if kind not in figures or figures[kind][1] == 0:
                cells.append("no figure")
                failed = 1
                continue
            covered, total = figures[kind]
            mark = ""
            if covered * 100 < args.minimum * total:
                mark = " below"
                failed = 1
            cells.append(f"{100.0 * covered / total:.1f}% ({covered}/{total}){mark}")
        rows.append(f"{unit:<8} {cells[0]:<24} {cells[1]:<24}")

    # Cover points, every one hit at least once. A cover property of the design
    # counts over every instance of its unit, in every lane and every testbench.
    covers = collections.Counter()
    for key, fields, count in points:
        if fields["t"] == "user":
            where = (fields["f"], int(fields["l"]))
            hierarchy = "every instance" if fields["f"].startswith("rtl/") else fields.get("h", "")
            covers[(where, fields.get("o", ""), hierarchy)] += count
    rows.append("")
    if not covers:
        rows.append("no cover points")
        failed = 1
    else:
        rows.append(f"{'count':>10} {'cover point':<36} where")
        missed = 0
        for ((path, line), label, hierarchy), count in sorted(covers.items()):
            rows.append(f"{count:>10} {label:<36} {path}:{line} {hierarchy}")
            if count == 0:
                print(f"coverage: cover point {hierarchy or label} at {path}:{line} never hit")
                missed += 1
        rows.append(f"{len(covers) - missed} of {len(covers)} cover points hit")
        failed |= missed != 0

    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as text:
        text.write("\n".join(rows) + "\n")
    for row in rows:
        print(row)
    print(f"coverage: minimum {args.minimum}% of lines and branches in each unit and in total")
    print(f"coverage: summary in {os.path.join(args.out, 'summary.txt')}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
