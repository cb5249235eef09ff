#!/usr/bin/env python3
"""Volatility and square-root cross-check against double precision."""

import argparse
import sys

import numpy as np

SQRT_HEADER = ["x", "r"]
VOL_HEADER = ["instrument", "k", "price", "variance"]

# With a status column, a row is a trade when status is 0 and otherwise a
# status message with that state (k, price and variance then 0)
VOL_STATUS_HEADER = VOL_HEADER + ["status"]
NONE, CONTINUOUS, AUCTION, HALTED = 1, 2, 3, 4


class CheckError(Exception):
    pass


def parse_int(text):
    text = text.strip()
    if text.lower().startswith("0x"):
        return int(text, 16)
    return int(text, 10)


def read_rows(path, header, *others):
    """Return the rows of a CSV of integers, failing on anything unparsed.

    The first line decides between header and others by its number of fields.
    Each row is returned with its line number in front.
    """
    try:
        with open(path, encoding="ascii") as handle:
            lines = handle.read().splitlines()
    except (OSError, UnicodeDecodeError) as error:
        raise CheckError(f"{path}: cannot read ({error})")

    rows = []
    first = True
    for number, line in enumerate(lines, 1):
        stripped = line.strip()
        if not stripped or stripped.startswith("#"):
            continue
        fields = [field.strip() for field in stripped.split(",")]
        if first:
            first = False
            for candidate in others:
                if len(fields) == len(candidate):
                    header = candidate
            if fields == header:
                continue
        if len(fields) != len(header):
            raise CheckError(f"{path}:{number}: expected {len(header)} fields: {line!r}")
        try:
            rows.append([number] + [parse_int(field) for field in fields])
        except ValueError:
            raise CheckError(f"{path}:{number}: not an integer line: {line!r}")
    if not rows:
        raise CheckError(f"{path}: no data lines")
    return rows


def check_sqrt(path):
    rows = [row[1:] for row in read_rows(path, SQRT_HEADER)]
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


class Instrument:
    """Double-precision state of one instrument."""

    def __init__(self):
        self.last = None
        self.gap = False
        self.reopened = False
        self.n = 0
        self.kw = 0
        self.ew = False
        self.total = 0.0
        self.total_squares = 0.0
        self.mean = 0.0
        self.msq = 0.0
        self.variance = None

    def status(self, state):
        # AUCTION and HALTED open a gap and forget the last price
        if state in (AUCTION, HALTED):
            self.gap = True
            self.reopened = True
            self.last = None
        else:
            self.gap = False

    def trade(self, price, k):
        """Apply a trade and return True when it entered the variance."""
        if self.gap or self.last is None:
            self.last = None if self.gap else price
            return False

        change = float(min(max(price - self.last, -32768), 32767))
        self.last = price
        if not self.ew:
            if self.n == 0:
                self.kw = k
            self.n += 1
            self.total += change
            self.total_squares += change * change
            self.mean = self.total / self.n
            self.msq = self.total_squares / self.n
            if self.n == 1 << self.kw:
                self.ew = True
        else:
            alpha = 2.0 ** -k
            self.mean += alpha * (change - self.mean)
            self.msq += alpha * (change * change - self.msq)
        return True

    def sigma(self):
        return np.sqrt(max(self.msq - self.mean * self.mean, 0.0))


def check_vol(path):
    rows = read_rows(path, VOL_HEADER, VOL_STATUS_HEADER)
    statuses = sum(1 for row in rows if len(row) == 6 and row[5] != 0)
    print(f"vol: {len(rows) - statuses} trades and {statuses} statuses from {path}")

    # Recompute each instrument in double precision
    state = {}
    checked = []
    errors = 0
    held = 0
    moved = 0
    for row in rows:
        number, instrument, k, price, variance = row[:5]
        status = row[5] if len(row) == 6 else 0
        entry = state.setdefault(instrument, Instrument())

        if status:
            if not NONE <= status <= HALTED:
                print(f"  line {number}: status {status} is not a state")
                errors += 1
                continue
            entry.status(status)
            continue

        if not 4 <= k <= 10:
            print(f"  line {number}: k={k} is not an effective exponent")
            errors += 1
            continue
        if not (0 < price < 1 << 32 and 0 <= variance < 1 << 48):
            print(f"  line {number}: price {price} or variance {variance} out of range")
            errors += 1
            continue

        # A trade that does not enter the variance leaves the gate's exactly as it was
        before = entry.variance
        entry.variance = variance
        if not entry.trade(price, k):
            if entry.reopened and before is not None:
                held += 1
                if variance != before:
                    if moved < 10:
                        print(f"  line {number}: instrument {instrument} variance {variance} moved from {before} "
                              f"on a trade outside the variance")
                    moved += 1
            continue

        if entry.ew:
            checked.append((number, instrument, entry.sigma(), np.floor(np.sqrt(float(variance))) / 256.0,
                            entry.reopened))

    if not checked:
        print("vol: no trade after warm-up, nothing to compare")
        return errors + 1

    # Compare sigma within 1% or one tick
    table = np.array([(reference, gate) for _, _, reference, gate, _ in checked], dtype=np.float64)
    reference = table[:, 0]
    gate = table[:, 1]
    difference = np.abs(gate - reference)
    allowed = np.maximum(0.01 * reference, 1.0)
    failing = np.nonzero(difference > allowed)[0]
    for index in failing[:10]:
        number, instrument, _, _, _ = checked[index]
        print(f"  line {number}: instrument {instrument} sigma {gate[index]:.4f}, "
              f"double {reference[index]:.4f}")

    worst = int(np.argmax(difference / allowed))
    number, instrument, _, _, _ = checked[worst]
    print(f"vol: worst case line {number}, instrument {instrument}: sigma {gate[worst]:.4f} ticks, "
          f"double {reference[worst]:.4f}, off by {difference[worst]:.4f} "
          f"({100.0 * difference[worst] / allowed[worst]:.1f}% of the allowance)")
    print(f"vol: {len(checked) - len(failing)} of {len(checked)} post-warm-up trades on "
          f"{len(state)} instruments within 1% or one tick")

    # Series with auctions must reach past a reopening
    if statuses:
        after = np.array([reopened for _, _, _, _, reopened in checked], dtype=bool)
        reopenings = int(np.count_nonzero(after))
        print(f"vol: {reopenings - int(np.count_nonzero(after[failing]))} of {reopenings} post-warm-up trades "
              f"after a reopening within 1% or one tick")
        print(f"vol: {held - moved} of {held} prints in a gap or at a reopening left the variance as it was")
        if reopenings == 0:
            print("vol: no trade after warm-up follows a reopening, nothing to compare across an auction")
            errors += 1
    return errors + moved + len(failing)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sqrt", metavar="FILE", help="CSV of x,r from the square root")
    parser.add_argument("--vol", metavar="FILE",
                        help="CSV of instrument,k,price,variance after each trade, with an optional status column")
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
