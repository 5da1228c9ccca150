#!/usr/bin/env python3
"""Judge the failure counts of the error-rate run against binomial predictions."""

import argparse
import math
import sys

from scipy import stats

# Code of each half at t=2: codeword length and correctable bits
HALVES = {
    "odd": (275, 1),
    "even": (274, 2),
}


def read_counts(path):
    counts = {}
    with open(path, encoding="ascii") as results:
        for number, line in enumerate(results, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2:
                raise ValueError(f"{path}:{number}: expected 'name value', got {line.strip()!r}")
            counts[fields[0]] = float(fields[1]) if fields[0] == "raw_ber" else int(fields[1])
    for name in ("raw_ber", "lines", "odd_fail", "even_fail", "mismatches"):
        if name not in counts:
            raise ValueError(f"{path}: no {name} line")
    return counts


def block_failure_rate(bits, correctable, ber):
    # Probability of more than t errors in N bits, as in "Multi-tiered
    # reliability of MLC PRAM", section 6.1
    return float(stats.binom.sf(correctable, bits, ber))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("results", help="counts written by the error_rate test")
    args = parser.parse_args()

    try:
        counts = read_counts(args.results)
    except (OSError, ValueError) as error:
        print(f"FAIL: error-rate check: {error}")
        return 1

    lines = counts["lines"]
    ber = counts["raw_ber"]
    failed = counts["mismatches"] != 0
    if failed:
        print(f"the block disagreed with the reference decoder on {counts['mismatches']} lines")

    print(f"{lines} lines at a raw bit error rate of {ber:.3e}")
    print(f"{'half':6} {'N':>4} {'t':>2} {'BFR':>10} {'expected':>9} {'3 sigma range':>15} "
          f"{'measured':>9} {'ports only':>10}")
    for half, (bits, correctable) in HALVES.items():
        rate = block_failure_rate(bits, correctable, ber)
        expected = lines * rate
        sigma = math.sqrt(lines * rate * (1.0 - rate))
        low = expected - 3.0 * sigma
        high = expected + 3.0 * sigma
        measured = counts[f"{half}_fail"]
        ports = counts.get(f"{half}_port", "-")
        inside = low <= measured <= high
        range_text = f"{max(low, 0.0):.1f} to {high:.1f}"
        print(f"{half:6} {bits:4} {correctable:2} {rate:10.4e} {expected:9.1f} {range_text:>15} "
              f"{measured:9} {ports:>10}  {'inside' if inside else 'OUTSIDE'}")
        failed = failed or not inside

    print("FAIL: error-rate counts" if failed else "PASS: error-rate counts within three sigma")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
