#!/usr/bin/env python3
"""Store bank load at the per-position ruleset limits."""

import sys
from math import factorial

LANES = 4
INDEX_ROWS = 6
LIT_WORDS = 2
RULE_WORDS = 6
CYCLES = 3


def product(a, b, n):
    out = [0.0] * (n + 1)
    for i, x in enumerate(a):
        if x:
            for j in range(n + 1 - i):
                out[i + j] += x * b[j]
    return out


# Place n reads on m banks independently and uniformly, which is slightly
# pessimistic because the words of one placement block never share a bank.
# P(busiest <= k) is n!/m^n times the x^n coefficient of (sum_{j<=k} x^j/j!)^m.
def busiest_at_most(n, m, k):
    term = [1.0 / factorial(j) if j <= k else 0.0 for j in range(n + 1)]
    result = [1.0] + [0.0] * n
    power = m
    while power:
        if power & 1:
            result = product(result, term, n)
        term = product(term, term, n)
        power >>= 1
    return result[n] * factorial(n) / m ** n


def report(store, reads, banks):
    below = [busiest_at_most(reads, banks, k) for k in range(reads + 1)]
    expected = sum(1.0 - p for p in below)
    tail = "  ".join(f"P(>{k}) {1.0 - below[k]:.4f}" for k in (2, 3, 4, 5))
    print(f"{store:8} {reads:3} reads {banks:4} banks  mean {reads / banks:.3f}  "
          f"busiest {expected:.2f}  {tail}")
    return expected


def main():
    lit_reads = LANES * (INDEX_ROWS + LIT_WORDS)
    rule_reads = LANES * RULE_WORDS
    print(f"busiest bank per position, {LANES} lanes, budget {CYCLES} reads a bank")
    worst = 0.0
    for banks in (16, 32, 64):
        lit = report("literal", lit_reads, banks)
        rule = report("rule", rule_reads, banks)
        if banks == 64:
            worst = max(lit, rule)
    margin = CYCLES - worst
    print(f"64 banks: busiest expected {worst:.2f} reads, margin {margin:.2f} of {CYCLES}")
    return 0 if margin > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
