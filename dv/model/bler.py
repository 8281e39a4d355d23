#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tables  # noqa: E402
import turbo  # noqa: E402


def run_point(k, ebn0_db, blocks, iterations, ext_scale, seed, batch=25):
    f1, f2 = tables.qpp_params(k)
    rate = k / (3.0 * (k + 4))
    sigma2 = 1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))
    rng = np.random.default_rng(seed)
    errors = 0
    done = 0
    while done < blocks:
        n = min(batch, blocks - done)
        bits = rng.integers(0, 2, (n, k), dtype=np.uint8)
        streams = [np.stack(s) for s in zip(*[turbo.turbo_encode(b, f1, f2) for b in bits])]

        # gray qpsk on awgn is two independent bpsk channels per symbol
        llrs = [2.0 * ((1.0 - 2.0 * s) + rng.normal(0.0, np.sqrt(sigma2), s.shape)) / sigma2
                for s in streams]
        hard, _ = turbo.maxlog_decode(*llrs, f1, f2, iterations, ext_scale)
        errors += int(np.count_nonzero((hard != bits).any(axis=1)))
        done += n
    return errors, done


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--k", type=int, default=6144)
    parser.add_argument("--ebn0", type=float, nargs="+", default=[0.4, 0.6, 0.8, 1.0])
    parser.add_argument("--blocks", type=int, default=100)
    parser.add_argument("--iterations", type=int, default=8)
    parser.add_argument("--ext-scale", type=float, default=0.75)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    print("K=%d rate 1/3 QPSK AWGN, %d iterations, extrinsic scale %.3f, seed %d"
          % (args.k, args.iterations, args.ext_scale, args.seed))
    print("Eb/N0 dB  errors  blocks  BLER")
    for point, ebn0 in enumerate(args.ebn0):
        errors, blocks = run_point(args.k, ebn0, args.blocks, args.iterations,
                                   args.ext_scale, args.seed + point)
        print("%7.2f %7d %7d  %.3f" % (ebn0, errors, blocks, errors / blocks), flush=True)


if __name__ == "__main__":
    main()
