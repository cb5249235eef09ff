#!/usr/bin/env python3
"""Move the test tasks of a Verilated model into its slow classes."""

import argparse
import os
import re
import sys

# A test task kept out of line becomes a coroutine of its own, whose name ends
# in the task's name
TEST_COROUTINE = re.compile(r"^VlCoroutine \w+::__VnoInFunc_\w+__DOT__test_\w+\(", re.M)
LIST_START = re.compile(r"^(VM_CLASSES_FAST|VM_CLASSES_SLOW) \+= \\$")
ANY_LIST = re.compile(r"^(VM_\w+) \+= \\$")


def read_lists(lines):
    # Find each list of Verilator's class makefile and the names in it
    lists = {}
    index = 0
    while index < len(lines):
        match = ANY_LIST.match(lines[index])
        index += 1
        if not match:
            continue
        names = []
        while index < len(lines) and lines[index].startswith("  "):
            names.append(lines[index].strip().rstrip("\\").strip())
            index += 1
        lists[match.group(1)] = names
    return lists


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("model", help="folder of the Verilated model")
    parser.add_argument("--prefix", default="Vmodel")
    args = parser.parse_args()

    # Read the class lists
    path = os.path.join(args.model, f"{args.prefix}_classes.mk")
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        print(f"coverage: cannot read {path}: {error}")
        return 1
    lists = read_lists(lines)
    if "VM_CLASSES_FAST" not in lists or "VM_CLASSES_SLOW" not in lists:
        print(f"coverage: {path} lacks VM_CLASSES_FAST or VM_CLASSES_SLOW")
        return 1

    # Pick the fast classes that hold a test task
    cold = []
    for name in lists["VM_CLASSES_FAST"]:
        source = os.path.join(args.model, name + ".cpp")
        try:
            with open(source, encoding="utf-8", errors="replace") as handle:
                text = handle.read()
        except OSError as error:
            print(f"coverage: cannot read {source}: {error}")
            return 1
        if TEST_COROUTINE.search(text):
            cold.append(name)

    # Write both lists again with those classes moved
    fast = [name for name in lists["VM_CLASSES_FAST"] if name not in cold]
    slow = lists["VM_CLASSES_SLOW"] + cold
    out = []
    index = 0
    while index < len(lines):
        match = LIST_START.match(lines[index])
        if not match:
            out.append(lines[index])
            index += 1
            continue
        out.append(lines[index])
        index += 1
        while index < len(lines) and lines[index].startswith("  "):
            index += 1
        names = fast if match.group(1) == "VM_CLASSES_FAST" else slow
        out.extend(f"  {name} \\" for name in names)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")
    print(f"coverage: {len(cold)} of {len(lists['VM_CLASSES_FAST'])} fast classes hold test tasks"
          " and are compiled as slow code")
    return 0


if __name__ == "__main__":
    sys.exit(main())
