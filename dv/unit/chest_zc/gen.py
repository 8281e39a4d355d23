#!/usr/bin/env python3
"""Cases for tb_chest_zc: every legal M, several roots and cyclic shifts."""
import os
import sys

import numpy as np

def is_legal(m):
    for p in (2, 3, 5):
        while m % p == 0:
            m //= p
    return m == 1


LEGAL_M = [m for m in range(1, 101) if is_legal(m)]


def prime_below(n):
    return max(c for c in range(2, n) if all(c % d for d in range(2, int(c ** 0.5) + 1)))


def cases():
    rng = np.random.default_rng(3)
    out = []
    for m in LEGAL_M:
        nzc = prime_below(12 * m)
        roots = sorted({1, nzc - 1, int(rng.integers(1, nzc)), int(rng.integers(1, nzc))})
        for q in roots:
            for ncs in (0, int(rng.integers(1, 11)), 11):
                out.append((m, q, ncs))
    return out


if __name__ == "__main__":
    rows = cases()
    with open(os.path.join(sys.argv[1], "zc_cases.txt"), "w") as f:
        f.write(f"{len(rows)}\n")
        for m, q, ncs in rows:
            f.write(f"{m} {q} {ncs}\n")
