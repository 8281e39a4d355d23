#!/usr/bin/env python3
"""Compares the generator output with the closed form of the reference signal."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen import cases, prime_below  # noqa: E402

# phase quantized to 2^-12 of a turn (7.7e-4 rad) plus 16-bit amplitude rounding
BOUND = 1.0e-3


def main(build):
    rows = cases()
    got = np.loadtxt(os.path.join(build, "zc_out.txt"), dtype=np.int64, ndmin=2)
    pos = 0
    worst = 0.0
    failures = 0
    for m, q, ncs in rows:
        n = 12 * m
        nzc = prime_below(n)
        k = np.arange(n)
        mm = k % nzc
        ref = np.exp(-1j * np.pi * q * mm * (mm + 1) / nzc) * np.exp(2j * np.pi * ncs * k / 12)
        block = got[pos:pos + n]
        pos += n
        if len(block) != n or np.any(block[:, 0] != k):
            print(f"case M={m} q={q} ncs={ncs}: wrong element count or order")
            failures += 1
            continue
        hw = (block[:, 1] + 1j * block[:, 2]) / 32767.0
        err = np.max(np.abs(hw - ref))
        worst = max(worst, err)
        if err > BOUND:
            print(f"case M={m} q={q} ncs={ncs}: error {err:.2e}")
            failures += 1
    if pos != len(got):
        print(f"{len(got) - pos} extra outputs")
        failures += 1
    print(f"{len(rows)} cases, {pos} elements, largest error {worst:.2e} (bound {BOUND:.1e})")
    if failures:
        print("TEST FAILED")
        sys.exit(1)


if __name__ == "__main__":
    main(sys.argv[1])
