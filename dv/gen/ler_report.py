#!/usr/bin/env python3
import argparse
import math
import re
import sys
from pathlib import Path

SETTINGS = ["off", "osd", "grow"]
ENGINES = {"fixed": "fixed point", "double": "double"}
LIMIT = 0.15
CONFIDENCE = 0.95


class Run:
    def __init__(self, path):
        self.failed = set()
        self.experiments = None
        self.osd = None
        text = path.read_text()
        for line in text.splitlines():
            if line.startswith("# failure "):
                ctx, index = line.split()[2:4]
                self.failed.add((int(ctx), int(index)))
            elif line.startswith("# experiments "):
                match = re.fullmatch(r"# experiments (\d+) logical_failures (\d+)", line)
                if not match:
                    raise ValueError(f"{path}: unparsed line: {line}")
                self.experiments, self.failures = int(match[1]), int(match[2])
            elif line.startswith("# osd windows "):
                match = re.fullmatch(r"# osd windows (\d+) solved (\d+) overflow (\d+) failed (\d+) "
                                     r"flips (\d+) committed (\d+)", line)
                if not match:
                    raise ValueError(f"{path}: unparsed line: {line}")
                self.osd = [int(value) for value in match.groups()]
        if self.experiments is None or self.osd is None:
            raise ValueError(f"{path}: no failure count or post-processor line")
        if len(self.failed) != self.failures:
            raise ValueError(f"{path}: {len(self.failed)} failures listed, {self.failures} counted")


# STATISTICS

def binomial_tail(k, n, p, upper):
    """P(X >= k) when upper, else P(X <= k), for X ~ Bin(n, p)."""
    terms = range(k, n + 1) if upper else range(0, k + 1)
    return sum(math.comb(n, i) * p ** i * (1 - p) ** (n - i) for i in terms)


def clopper_pearson(k, n, confidence=CONFIDENCE):
    alpha = (1 - confidence) / 2

    def solve(target, upper):
        low, high = 0.0, 1.0
        for _ in range(60):
            middle = (low + high) / 2
            tail = binomial_tail(k, n, middle, upper)
            # the upper tail grows with p, the lower tail falls
            if (tail < target) == upper:
                low = middle
            else:
                high = middle
        return (low + high) / 2

    lower = 0.0 if k == 0 else solve(alpha, True)
    upper = 1.0 if k == n else solve(alpha, False)
    return lower, upper


def paired(test, reference):
    """Relative difference of two runs on the same experiments, with its interval.

    Only experiments that fail in exactly one run carry the difference, so the
    interval comes from the exact binomial interval of how those split, and is
    scaled by the reference count.
    """
    only_test = len(test.failed - reference.failed)
    only_reference = len(reference.failed - test.failed)
    split = only_test + only_reference
    base = reference.failures
    if base == 0:
        return None
    if split == 0:
        return 0.0, 0.0, 0.0, only_test, only_reference
    low, high = clopper_pearson(only_test, split)
    return ((only_test - only_reference) / base, split * (2 * low - 1) / base, split * (2 * high - 1) / base,
            only_test, only_reference)


def percent(value):
    return f"{100 * value:+.1f}%"


# REPORT

def report(folder, case):
    runs = {(engine, setting): Run(folder / f"{case}.{engine}_{setting}.txt")
            for engine in ENGINES for setting in SETTINGS}
    experiments = {run.experiments for run in runs.values()}
    if len(experiments) != 1:
        raise ValueError(f"{case}: runs over different experiment counts {sorted(experiments)}")
    print(f"ler {case}: {experiments.pop()} experiments")

    missed = False
    for setting in SETTINGS:
        fixed, double = runs["fixed", setting], runs["double", setting]
        result = paired(fixed, double)
        if result is None:
            raise ValueError(f"{case} {setting}: no double-precision failure to compare with")
        relative, low, high, _, _ = result
        inside = -LIMIT <= low and high <= LIMIT
        print(f"  {setting}: logical failures fixed point {fixed.failures}, double {double.failures}, "
              f"relative difference {percent(relative)} (95% interval {percent(low)} to {percent(high)}, "
              f"{'inside' if inside else 'not inside'} the 15% bound; target at most 15%)")
        missed |= abs(relative) > LIMIT
        for engine, name in ENGINES.items():
            windows, solved, overflow, failed, flips, committed = runs[engine, setting].osd
            if windows:
                print(f"    {name} post-processor: {windows} windows, {solved} solved, {overflow} overflow, "
                      f"{failed} failed, {flips} flips of which {committed} in committed rounds")

    for setting in SETTINGS[1:]:
        for engine, name in ENGINES.items():
            on, off = runs[engine, setting], runs[engine, "off"]
            result = paired(on, off)
            if result is None:
                print(f"  {setting} against off, {name}: no failure with the post-processor off")
                continue
            relative, low, high, only_on, only_off = result
            if only_on + only_off == 0:
                print(f"  {setting} against off, {name}: {off.failures} to {on.failures} failures, "
                      f"the same experiments fail in both runs")
                continue
            beyond = high < 0 or low > 0
            print(f"  {setting} against off, {name}: {off.failures} to {on.failures} failures "
                  f"({only_off} fail only off, {only_on} only on), {percent(relative)} "
                  f"(95% interval {percent(low)} to {percent(high)}, "
                  f"{'beyond' if beyond else 'within'} the binomial noise)")
    return missed


def main():
    parser = argparse.ArgumentParser(description="Compare the logical failures of the ler runs.")
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("cases", nargs="+")
    args = parser.parse_args()
    missed = False
    for case in args.cases:
        try:
            missed |= report(args.dir, case)
        except (OSError, ValueError) as error:
            print(f"ler {case}: {error}")
            return 1
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
