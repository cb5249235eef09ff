#!/usr/bin/env python3
"""Check that every test task of the top-level testbench is kept out of line."""

import re
import sys

TASK_LINE = re.compile(r"^\s*task\s+(?:automatic\s+)?(test_\w+)\b")
MARK = "/*verilator no_inline_task*/"


def main() -> int:
    if len(sys.argv) < 2:
        print("usage: check_test_tasks.py FILE...")
        return 2

    tasks = 0
    missing = []
    for path in sys.argv[1:]:
        # Read one file
        try:
            with open(path, encoding="utf-8") as handle:
                lines = handle.read().splitlines()
        except (OSError, UnicodeDecodeError) as error:
            print(f"test tasks: cannot read {path}: {error}")
            return 1

        # Find each test task and the first line after its header
        for number, line in enumerate(lines):
            match = TASK_LINE.match(line)
            if not match:
                continue
            tasks += 1
            end = number
            while end < len(lines) and not lines[end].rstrip().endswith(";"):
                end += 1
            body = end + 1
            while body < len(lines) and not lines[body].strip():
                body += 1
            if body >= len(lines) or lines[body].strip() != MARK:
                missing.append(f"{path}:{number + 1}: {match.group(1)}")

    # Report
    if tasks == 0:
        print("test tasks: no task named test_* found")
        return 1
    for entry in missing:
        print(f"test tasks: {entry} lacks {MARK} as its first line")
    print(f"test tasks: {tasks - len(missing)} of {tasks} kept out of line")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
