#!/usr/bin/env python3
"""Volatility and square-root cross-check against double precision."""

import argparse
import sys

import numpy as np

SQRT_HEADER = ["x", "r"]
VOL_HEADER = ["instrument", "k", "price", "variance"]


class CheckError(Exception):
    pass


def parse_int(text):
    text = text.strip()
    if text.lower().startswith("0x"):
        return int(text, 16)
    return int(text, 10)


def read_rows(path, header):
    """Return the rows of a CSV of integers, failing on anything unparsed."""
    try:
        with open(path, encoding="ascii") as handle:
            lines = handle.read().splitlines()
    except (OSError, UnicodeDecodeError) as error:
        raise CheckError(f"{path}: cannot read ({error})")

    rows = []
    for number, line in enumerate(lines, 1):
        stripped = line.strip()
        if not stripped or stripped.startswith("#"):
            continue
        fields = [field.strip() for field in stripped.split(",")]
        if not rows and fields == header:
            continue
        if len(fields) != len(header):
            raise CheckError(f"{path}:{number}: expected {len(header)} fields: {line!r}")
        try:
            rows.append([parse_int(field) for field in fields])
        except ValueError:
            raise CheckError(f"{path}:{number}: not an integer line: {line!r}")
    if not rows:
        raise CheckError(f"{path}: no data lines")
    return rows


def check_sqrt(path):
    rows = read_rows(path, SQRT_HEADER)
    print(f"sqrt: {len(rows)} lines from {path}")

    # Check ranges before the exact integer test
    bad_range = [(x, r) for x, r in rows if not (0 <= x < 1 << 48 and 0 <= r < 1 << 24)]
    for x, r in bad_range[:10]:
        print(f"  out of range: x={x} r={r}")

    data = np.array(rows, dtype=np.int64)
    x = data[:, 0]
    r = data[:, 1]
    low_ok = r * r <= x
    high_ok = x < (r + 1) * (r + 1)
    failing = np.nonzero(~(low_ok & high_ok))[0]
    for index in failing[:10]:
        print(f"  wrong root: x={x[index]} r={r[index]}, r^2={r[index] * r[index]}")

    errors = len(failing) + len(bad_range)
    print(f"sqrt: r^2 <= x < (r+1)^2 on {len(rows) - len(failing)} of {len(rows)} lines")
    return errors


def check_vol(path):
    rows = read_rows(path, VOL_HEADER)
    print(f"vol: {len(rows)} trades from {path}")

    # Recompute each instrument in double precision
    state = {}
    checked = []
    errors = 0
    for number, (instrument, k, price, variance) in enumerate(rows, 1):
        if not 4 <= k <= 10:
            print(f"  line {number}: k={k} is not an effective exponent")
            errors += 1
            continue
        if not (0 < price < 1 << 32 and 0 <= variance < 1 << 48):
            print(f"  line {number}: price {price} or variance {variance} out of range")
            errors += 1
            continue

        entry = state.get(instrument)
        if entry is None:
            state[instrument] = {"last": price, "n": 0, "kw": 0, "ew": False, "sum": 0.0, "sumsq": 0.0,
                                 "mean": 0.0, "msq": 0.0}
            continue

        change = float(min(max(price - entry["last"], -32768), 32767))
        entry["last"] = price
        if not entry["ew"]:
            if entry["n"] == 0:
                entry["kw"] = k
            entry["n"] += 1
            entry["sum"] += change
            entry["sumsq"] += change * change
            entry["mean"] = entry["sum"] / entry["n"]
            entry["msq"] = entry["sumsq"] / entry["n"]
            if entry["n"] == 1 << entry["kw"]:
                entry["ew"] = True
        else:
            alpha = 2.0 ** -k
            entry["mean"] += alpha * (change - entry["mean"])
            entry["msq"] += alpha * (change * change - entry["msq"])

        if entry["ew"]:
            var_double = max(entry["msq"] - entry["mean"] * entry["mean"], 0.0)
            checked.append((number, instrument, np.sqrt(var_double), np.floor(np.sqrt(float(variance))) / 256.0))

    if not checked:
        print("vol: no trade after warm-up, nothing to compare")
        return errors + 1

    # Compare sigma within 1% or one tick
    table = np.array([(reference, gate) for _, _, reference, gate in checked], dtype=np.float64)
    reference = table[:, 0]
    gate = table[:, 1]
    difference = np.abs(gate - reference)
    allowed = np.maximum(0.01 * reference, 1.0)
    failing = np.nonzero(difference > allowed)[0]
    for index in failing[:10]:
        number, instrument, _, _ = checked[index]
        print(f"  line {number}: instrument {instrument} sigma {gate[index]:.4f}, "
              f"double {reference[index]:.4f}")

    worst = int(np.argmax(difference / allowed))
    number, instrument, _, _ = checked[worst]
    print(f"vol: worst case line {number}, instrument {instrument}: sigma {gate[worst]:.4f} ticks, "
          f"double {reference[worst]:.4f}, off by {difference[worst]:.4f} "
          f"({100.0 * difference[worst] / allowed[worst]:.1f}% of the allowance)")
    print(f"vol: {len(checked) - len(failing)} of {len(checked)} post-warm-up trades on "
          f"{len(state)} instruments within 1% or one tick")
    return errors + len(failing)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sqrt", metavar="FILE", help="CSV of x,r from the square root")
    parser.add_argument("--vol", metavar="FILE", help="CSV of instrument,k,price,variance after each trade")
    args = parser.parse_args()
    if not args.sqrt and not args.vol:
        parser.error("give --sqrt FILE, --vol FILE or both")

    errors = 0
    try:
        if args.sqrt:
            errors += check_sqrt(args.sqrt)
        if args.vol:
            errors += check_vol(args.vol)
    except CheckError as error:
        print(f"error: {error}")
        return 2

    print("PASS" if errors == 0 else f"FAIL: {errors} violations")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
