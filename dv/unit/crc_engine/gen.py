#!/usr/bin/env python3
import os
import random
import sys

POLY_A = 0x864CFB
POLY_B = 0x800063

def crc_bitwise(bits, poly):
    state = 0
    for b in bits:
        feedback = ((state >> 23) & 1) ^ b
        state = (state << 1) & 0xFFFFFF
        if feedback:
            state ^= poly
    return state

def main():
    out_dir = sys.argv[1]
    rng = random.Random(0x435243)
    cases = []
    polys = [(POLY_A, POLY_B)] * 3 + [(rng.getrandbits(24), rng.getrandbits(24)) for _ in range(5)]
    polys += [(POLY_A, POLY_B), (0x000001, 0xFFFFFF)]
    for poly_a, poly_b in polys:
        for _ in range(4):
            n_bytes = rng.choice([1, 2, 3, 5, 8, 33, 64, 100, 768])
            bits = [rng.getrandbits(1) for _ in range(8 * n_bytes)]
            # append the crc so that the remainder check sees zero for some cases
            select = rng.getrandbits(1)
            poly = poly_b if select else poly_a
            if rng.random() < 0.3:
                crc = crc_bitwise(bits, poly)
                bits += [(crc >> (23 - i)) & 1 for i in range(24)]
            cases.append((poly_a, poly_b, select, bits, crc_bitwise(bits, poly)))
    with open(os.path.join(out_dir, "crc_cases.txt"), "w") as f:
        f.write("%d\n" % len(cases))
        for poly_a, poly_b, select, bits, expected in cases:
            words = []
            for i in range(0, len(bits), 16):
                chunk = bits[i:i + 16]
                value = sum(b << j for j, b in enumerate(chunk))
                words.append((value, 1 if len(chunk) == 8 else 0))
            f.write("%06x %06x %d %d %06x\n" % (poly_a, poly_b, select, len(words), expected))
            for value, half in words:
                f.write("%04x %d\n" % (value, half))

if __name__ == "__main__":
    main()
