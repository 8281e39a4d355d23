#!/usr/bin/env python3
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from coding import crc_register  # noqa: E402

POLY_A = 0x864CFB
POLY_B = 0x800063
INIT_RESET = 0xFFFFFF
MAX_LEAD_BYTES = 7


def main():
    out_dir = sys.argv[1]
    rng = random.Random(0x435243)
    cases = []
    # polynomials with the D^0 term, as every crc generator has
    settings = [(POLY_A, POLY_B, INIT_RESET, INIT_RESET)] * 3
    settings += [(POLY_A, POLY_B, 0, 0)]
    settings += [(rng.getrandbits(24) | 1, rng.getrandbits(24) | 1, rng.getrandbits(24), rng.getrandbits(24))
                 for _ in range(5)]
    settings += [(POLY_A, POLY_B, INIT_RESET, INIT_RESET), (0x000001, 0xFFFFFF, 0x000001, 0x800000)]
    for poly_a, poly_b, init_a, init_b in settings:
        for n in range(6):
            n_bytes = rng.choice([1, 2, 3, 5, 8, 33, 64, 100, 768])
            select = rng.getrandbits(1)
            poly, init = (poly_b, init_b) if select else (poly_a, init_a)
            kind = ("zero", "lead", "plain", "plain", "plain", "plain")[n]
            if kind == "zero":
                # an all-zero block, crc bits included, passes only from a zero start
                bits = [0] * (8 * n_bytes + 24)
            else:
                bits = [rng.getrandbits(1) for _ in range(8 * n_bytes)]
                # append the crc so that the remainder check sees zero for some cases
                if kind == "lead" or rng.random() < 0.3:
                    crc = crc_register(bits, poly, init)
                    bits += [(crc >> (23 - i)) & 1 for i in range(24)]
            # leading zero bytes that the engine reads but the message does not contain
            lead = rng.randint(1, MAX_LEAD_BYTES) if kind == "lead" else 0
            expected = crc_register(bits, poly, init)
            cases.append((poly_a, poly_b, init_a, init_b, select, lead, [0] * (8 * lead) + bits, expected))
    with open(os.path.join(out_dir, "crc_cases.txt"), "w") as f:
        f.write("%d\n" % len(cases))
        for poly_a, poly_b, init_a, init_b, select, lead, bits, expected in cases:
            words = []
            for i in range(0, len(bits), 16):
                chunk = bits[i:i + 16]
                value = sum(b << j for j, b in enumerate(chunk))
                words.append((value, 1 if len(chunk) == 8 else 0))
            zero_block = int(not any(bits))
            f.write("%06x %06x %06x %06x %d %d %d %d %06x\n"
                    % (poly_a, poly_b, init_a, init_b, select, lead, zero_block, len(words), expected))
            for value, half in words:
                f.write("%04x %d\n" % (value, half))


if __name__ == "__main__":
    main()
