#!/usr/bin/env python3
"""Share Verilator's run-time objects between the coverage models."""

import argparse
import os
import shutil
import subprocess
import sys

from coverage_cold import read_lists


def global_classes(model, prefix):
    # Read the run-time classes that the model's makefile compiles
    path = os.path.join(model, f"{prefix}_classes.mk")
    with open(path, encoding="utf-8") as handle:
        lists = read_lists(handle.read().splitlines())
    return lists.get("VM_GLOBAL_FAST", []) + lists.get("VM_GLOBAL_SLOW", [])


def compile_command(folder, prefix, name, make_args):
    # Ask make for the command that compiles one object, without running it
    result = subprocess.run(
        ["make", "-s", "--no-print-directory", "-n", "-B", "-C", folder, "-f", f"{prefix}.mk"]
        + make_args + [name + ".o"],
        capture_output=True, text=True, check=False)
    if result.returncode != 0:
        return None
    return result.stdout


def record(runtime, prefix, names, make_args):
    # Write the command of each object beside it
    for name in names:
        command = compile_command(runtime, prefix, name, make_args)
        if command is None or not os.path.isfile(os.path.join(runtime, name + ".o")):
            print(f"coverage: no run-time object {name}.o in {runtime}")
            return 1
        with open(os.path.join(runtime, name + ".command"), "w", encoding="utf-8") as handle:
            handle.write(command)
    print(f"coverage: recorded {len(names)} run-time objects")
    return 0


def take(runtime, model, prefix, make_args):
    # Copy each object that the model would compile with the same command.
    # The copy is newer than the model's makefile, so make takes it as built.
    names = global_classes(model, prefix)
    taken = []
    for name in names:
        recorded = os.path.join(runtime, name + ".command")
        if not os.path.isfile(recorded):
            continue
        with open(recorded, encoding="utf-8") as handle:
            wanted = handle.read()
        if compile_command(model, prefix, name, make_args) != wanted:
            continue
        shutil.copyfile(os.path.join(runtime, name + ".o"), os.path.join(model, name + ".o"))
        taken.append(name)
    left = [name for name in names if name not in taken]
    print(f"coverage: took {len(taken)} of {len(names)} run-time objects"
          + (f", compiling {' '.join(left)}" if left else ""))
    return 0


def main():
    # Variables for the model's make follow a lone --
    argv = sys.argv[1:]
    make_args = []
    if "--" in argv:
        make_args = argv[argv.index("--") + 1:]
        argv = argv[:argv.index("--")]
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["record", "take"])
    parser.add_argument("runtime", help="folder of the shared run-time objects")
    parser.add_argument("--model", help="folder of the Verilated model, to take the objects")
    parser.add_argument("--classes", default="", help="run-time classes, to record them")
    parser.add_argument("--prefix", default="Vmodel")
    args = parser.parse_args(argv)
    if args.mode == "record":
        return record(args.runtime, args.prefix, args.classes.split(), make_args)
    if not args.model:
        print("coverage: take needs --model")
        return 1
    return take(args.runtime, args.model, args.prefix, make_args)


if __name__ == "__main__":
    sys.exit(main())
