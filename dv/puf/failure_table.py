#!/usr/bin/env python3
"""Binomial reconstruction failure rates of the PUF fuzzy extractor, checked against the
interface specification's "Reliability" tables and against Monte Carlo counts of the model."""
import argparse
import math
import sys

REPEATS = (5, 7, 9, 11)
RS_TS = range(2, 9)
BOUND = 1e-6
RATE = 0.10
# the largest R that fits a slot at each RS_T (R x W + 4 at most 127)
SLOT_WORDS = 127

# Reliability tables of the interface specification, None where the point is not allowed
SPEC_FAILURE = {
    2: (4.3e-1, 4.2e-2, 2.1e-3, 8.9e-5),
    3: (2.4e-1, 9.0e-3, 1.6e-4, 2.2e-6),
    4: (1.2e-1, 1.7e-3, 9.7e-6, 4.5e-8),
    5: (5.8e-2, 2.7e-4, 5.4e-7, 8.5e-10),
    6: (2.5e-2, 4.2e-5, 2.8e-8, 1.5e-11),
    7: (1.0e-2, 6.0e-6, 1.3e-9, None),
    8: (4.0e-3, 8.1e-7, 6.0e-11, None),
}
SPEC_RATE = {
    2: (1.9, 3.8, 5.8, 7.6),
    3: (2.9, 5.3, 7.6, 9.7),
    4: (3.9, 6.6, 9.0, 11.2),
    5: (4.7, 7.6, 10.2, 12.5),
    6: (5.5, 8.6, 11.2, 13.5),
    7: (6.2, 9.4, 12.1, None),
    8: (6.8, 10.1, 12.8, None),
}


def record_words(rs_t):
    return (32 + 2 * rs_t + 3) // 4


def allowed(repeat, rs_t):
    return repeat * record_words(rs_t) + 4 <= SLOT_WORDS


def bit_failure(repeat, rate):
    """More than half of the R copies differ between enrollment and boot."""
    return sum(math.comb(repeat, k) * rate**k * (1 - rate) ** (repeat - k) for k in range(repeat // 2 + 1, repeat + 1))


def byte_failure(repeat, rate):
    return 1 - (1 - bit_failure(repeat, rate)) ** 8


def boot_failure(repeat, rs_t, rate):
    """More than RS_T of the 32 + 2 RS_T code bytes fail."""
    p = byte_failure(repeat, rate)
    n = 32 + 2 * rs_t
    return sum(math.comb(n, j) * p**j * (1 - p) ** (n - j) for j in range(rs_t + 1, n + 1))


def highest_rate(repeat, rs_t, bound=BOUND):
    low, high = 0.0, 0.5
    for _ in range(80):
        middle = (low + high) / 2
        if boot_failure(repeat, rs_t, middle) <= bound:
            low = middle
        else:
            high = middle
    return low


def two_digits(value):
    if value == 0:
        return 0.0
    return float(f"{value:.1e}")


def log_binomial(n, k, p):
    if p <= 0:
        return 0.0 if k == 0 else -math.inf
    if p >= 1:
        return 0.0 if k == n else -math.inf
    return math.lgamma(n + 1) - math.lgamma(k + 1) - math.lgamma(n - k + 1) + k * math.log(p) + (n - k) * math.log1p(-p)


def tails(n, k, p):
    """P(X <= k) and P(X >= k) for X ~ Bin(n, p)."""
    terms = [math.exp(log_binomial(n, j, p)) for j in range(n + 1)]
    return sum(terms[: k + 1]), sum(terms[k:])


def print_failure_table():
    print(f"Failure probability per boot at a {100 * RATE:.0f}% read-to-read bit error rate")
    print("RS_T " + "".join(f"{'R = ' + str(r):>12}" for r in REPEATS))
    mismatches = []
    for rs_t in RS_TS:
        cells = []
        for column, repeat in enumerate(REPEATS):
            spec = SPEC_FAILURE[rs_t][column]
            if not allowed(repeat, rs_t):
                cells.append(f"{'not allowed':>12}")
                if spec is not None:
                    mismatches.append(f"R {repeat} RS_T {rs_t}: the specification gives {spec:.1e}, the slot does not fit")
                continue
            value = boot_failure(repeat, rs_t, RATE)
            cells.append(f"{value:12.1e}")
            if spec is None or two_digits(value) != spec:
                mismatches.append(f"R {repeat} RS_T {rs_t}: computed {value:.2e}, specification {spec}")
        print(f"{rs_t:4} " + "".join(cells))
    return mismatches


def print_rate_table():
    print(f"Highest read-to-read bit error rate that meets {BOUND:.0e} per boot")
    print("RS_T " + "".join(f"{'R = ' + str(r):>12}" for r in REPEATS))
    mismatches = []
    for rs_t in RS_TS:
        cells = []
        for column, repeat in enumerate(REPEATS):
            spec = SPEC_RATE[rs_t][column]
            if not allowed(repeat, rs_t):
                cells.append(f"{'not allowed':>12}")
                continue
            value = 100 * highest_rate(repeat, rs_t)
            cells.append(f"{value:11.2f}%")
            if spec is None or round(value, 1) != spec:
                mismatches.append(f"R {repeat} RS_T {rs_t}: computed {value:.2f}%, specification {spec}%")
        print(f"{rs_t:4} " + "".join(cells))
    return mismatches


def compare_monte_carlo(path, significance):
    """Lines 'montecarlo R r RS_T t rate e q q trials n failures f' from the C++ program."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        print(f"cannot read {path}: {error}")
        return ["Monte Carlo results missing"]
    problems = []
    rows = 0
    print(f"Monte Carlo boots through the model's fuzzy extractor (two-sided test at {significance:g})")
    print(f"{'R':>3} {'RS_T':>4} {'rate':>7} {'q':>8} {'boots':>9} {'failed':>8} {'observed':>10} "
          f"{'binomial':>10} {'P(X<=k)':>9} {'P(X>=k)':>9}  result")
    for line in lines:
        words = line.split()
        if not words or words[0] != "montecarlo":
            continue
        try:
            fields = dict(zip(words[1::2], words[2::2]))
            repeat, rs_t = int(fields["R"]), int(fields["RS_T"])
            rate, q = float(fields["rate"]), float(fields["q"])
            trials, failures = int(fields["trials"]), int(fields["failures"])
        except (KeyError, ValueError):
            problems.append(f"line not parsed: {line}")
            continue
        rows += 1
        expected = boot_failure(repeat, rs_t, rate)
        below, above = tails(trials, failures, expected)
        ok = min(below, above) >= significance / 2
        print(f"{repeat:3} {rs_t:4} {100 * rate:6.1f}% {q:8.5f} {trials:9} {failures:8} {failures / trials:10.3e} "
              f"{expected:10.3e} {below:9.2e} {above:9.2e}  {'consistent' if ok else 'OUTSIDE'}")
        if not ok:
            problems.append(f"R {repeat} RS_T {rs_t} rate {rate}: {failures} of {trials} against {expected:.3e}")
    if rows == 0:
        problems.append(f"no Monte Carlo line in {path}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--monte-carlo", help="output of the Monte Carlo program")
    parser.add_argument("--significance", type=float, default=1e-3)
    args = parser.parse_args()

    problems = print_failure_table()
    print()
    problems += print_rate_table()
    if args.monte_carlo:
        print()
        problems += compare_monte_carlo(args.monte_carlo, args.significance)
    print()
    for problem in problems:
        print("MISMATCH " + problem)
    print(f"{0 if problems else 1} passed, {1 if problems else 0} failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
