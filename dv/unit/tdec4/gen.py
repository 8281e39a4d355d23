#!/usr/bin/env python3
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "tdec"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import gen  # noqa: E402
import tables  # noqa: E402
import tdec_fixed  # noqa: E402
from gen import HIGH, make  # noqa: E402

ENGINES = 4
# entries raised by multiples of K, as in the decoder test at 16 engines
RAISED = [(40, None, "max", "max"), (256, None, 0, "max"), (1024, None, "max", 1),
          (3008, None, 2, 2), (3072, None, 0, 2), (6144, gen.TABLE_6144[0], 1, 1)]


def block_list():
    blocks = []
    add = blocks.append
    rng = random.Random(0x7DE4)

    # one, two and four engines, with segments of every shape that four engines give
    add(make("k40_filler", 40, HIGH, 1, c=1, filler=8))
    add(make("k64_cb1", 64, -1.0, 2, c=2, cb=1))
    add(make("k136", 136, -2.0, 3))
    add(make("k200", 200, -2.0, 11))
    add(make("k1008", 1008, -3.5, 13))
    add(make("k2240", 2240, -3.9, 14, c=4, cb=3))
    add(make("k6144", 6144, -4.2, 7, c=2, cb=1))
    add(make("k6144_first", 6144, HIGH, 8))
    add(make("k1056_zero", 1056, HIGH, 19, c=2, cb=1, kind="zero"))
    add(make("k104_noise", 104, HIGH, 21, c=2, cb=0, filler=24, kind="noise"))
    add(make("k88_filler", 88, -1.5, 25, filler=8))

    # blocks that do not converge, whose decisions depend on the segment boundaries
    add(make("k136_low", 136, -5.0, 22))
    add(make("k200_low", 200, -5.0, 23, early=0))
    add(make("k1008_low", 1008, -6.0, 24, early=0))
    add(make("k3136_low", 3136, -6.0, 15))
    add(make("k6144_low", 6144, -5.5, 26, early=0))

    # early stop off, another cap and scale, other legal tables
    add(make("k528_full", 528, -3.0, 30, c=3, cb=1, early=0, cap=3))
    add(make("k1024_cap15", 1024, -5.5, 33, cap=15, scale=15))
    for n, k in enumerate([256, 4096]):
        add(make("k%d_random" % k, k, -2.5 if k < 1000 else -4.0, 50 + n,
                 table=tdec_fixed.random_qpp(k, rng)))

    # entries raised by multiples of K
    gen.raised_blocks(add, RAISED, 500)

    # a spread of the other sizes, back to back, every second one with a random table
    sizes = tables.block_sizes()
    for n, index in enumerate(range(5, len(sizes), 11)):
        k = sizes[index]
        es_n0 = -3.0 if k < 200 else -4.0 if k < 600 else -4.5 if k < 2000 else -5.0
        table = tdec_fixed.random_qpp(k, rng) if n % 2 else None
        add(make("sweep%d" % k, k, es_n0, 100 + n, table=table))

    # error paths, each followed by a clean block
    gen.error_path_blocks(add, 3136, 2240, -3.9)

    # period at six iterations without early stop, back to back at full rate
    for n in range(3):
        add(make("tput%d" % n, 6144, -4.2, 80 + n, early=0, full_rate=1, group="6144"))
    return blocks


if __name__ == "__main__":
    gen.write(sys.argv[1], block_list(), ENGINES)
