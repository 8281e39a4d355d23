#!/usr/bin/env python3
"""Segmentation vectors for tb_seg from the LTE rule with Z = 6144."""
import random
import sys
from pathlib import Path

Z = 6144
SIZES = ([40 + 8 * i for i in range(60)] + [528 + 16 * i for i in range(32)] +
         [1056 + 32 * i for i in range(32)] + [2112 + 64 * i for i in range(64)])
QM = [2, 4, 6, 8]
NUM_RB = sorted({2**a * 3**b * 5**c for a in range(7) for b in range(5) for c in range(3)
                 if 2**a * 3**b * 5**c <= 100})


def segment(tb_size, modulation, num_rb):
    b = tb_size + 24
    if b <= Z:
        c, b_prime = 1, b
    else:
        c = -(-b // (Z - 24))
        b_prime = b + 24 * c
    k_plus = min(k for k in SIZES if c * k >= b_prime)
    ip = SIZES.index(k_plus)
    if c == 1:
        c_minus, k_minus, im = 0, 0, 0
    else:
        k_minus = max(k for k in SIZES if k < k_plus)
        im = SIZES.index(k_minus)
        c_minus = (c * k_plus - b_prime) // (k_plus - k_minus)
    c_plus = c - c_minus
    filler = c_plus * k_plus + c_minus * k_minus - b_prime
    qm = QM[modulation]
    g_prime = 144 * num_rb
    gamma = g_prime % c
    e_small = qm * (g_prime // c)
    e_large = qm * (-(-g_prime // c))
    n_small = c - gamma
    legal = tb_size >= 8 and tb_size % 8 == 0 and c <= 32
    for r in range(c):
        k = k_minus if r < c_minus else k_plus
        e = e_small if r < n_small else e_large
        if e > 96 * (k + 4):
            legal = False
    return legal, (c, c_minus, k_plus, k_minus, ip, im, filler, e_small, e_large, n_small)


def main():
    out = Path(sys.argv[1])
    rng = random.Random(7)
    cases = []
    edges = [0, 1, 7, 8, 16, 24, 32, 40, 48, 56, 64, 6096, 6112, 6120, 6128, 6136, 6144,
             6152, 12216, 12224, 12240, 12264, 12272, 12288, 183_264, 195_816, 195_824,
             195_840, 195_848, 196_000, 262_136, 262_143, 100, 1001, 6119]
    for tb in edges:
        for m in range(4):
            for rb in (1, 2, 15, 50, 75, 100):
                cases.append((tb, m, rb))
    # every allocation up to the 100 resource blocks that the unit accepts, with one code block
    # at the largest K (the largest E) and with several code blocks
    for rb in range(101):
        for m in range(4):
            for tb in (6120, 6096, 24_496, 75_376):
                cases.append((tb, m, rb))
    # E exactly at the repetition limit, and one step above it
    for tb, m, rb in ((32, 0, 20), (32, 1, 10), (32, 3, 5), (80, 2, 12), (152, 3, 15),
                      (272, 0, 100), (32, 0, 24), (80, 3, 10)):
        cases.append((tb, m, rb))
    for _ in range(2500):
        kind = rng.random()
        if kind < 0.5:
            tb = 8 * rng.randrange(1, 25_000)
        elif kind < 0.8:
            tb = 8 * rng.randrange(1, 1_000)
        elif kind < 0.9:
            tb = rng.randrange(0, 2**18)
        else:
            tb = 8 * rng.randrange(24_000, 2**15)
        cases.append((tb, rng.randrange(4), rng.choice(NUM_RB)))
    nlegal = 0
    with open(out / "seg_vectors.txt", "w") as f:
        for tb, m, rb in cases:
            legal, fields = segment(tb, m, rb)
            nlegal += legal
            f.write(" ".join(str(v) for v in (tb, m, rb, int(legal)) + fields) + "\n")
    # back to back, alternating one code block and several
    single = [case for case in cases if segment(*case)[0] and segment(*case)[1][0] == 1]
    several = [case for case in cases if segment(*case)[0] and segment(*case)[1][0] > 1]
    with open(out / "seg_back_to_back.txt", "w") as f:
        for _ in range(200):
            for tb, m, rb in (rng.choice(single), rng.choice(several)):
                legal, fields = segment(tb, m, rb)
                f.write(" ".join(str(v) for v in (tb, m, rb, int(legal)) + fields) + "\n")
    print(f"gen.py: {len(cases)} segmentation cases, {nlegal} legal, 400 back to back")


if __name__ == "__main__":
    main()
