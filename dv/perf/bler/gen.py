#!/usr/bin/env python3
import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import coding  # noqa: E402
import tables  # noqa: E402
import tdec_fixed  # noqa: E402
import turbo  # noqa: E402

K = 6144
QM = 2
BLOCKS = 300
SEED = 6144
# float decoder reaches 10 % here at eight iterations
EBN0_DB = 0.43
ITERATION_CAP = 8
SCALE_EIGHTHS = 6
BATCH = 25
FIXED_BATCH = 100


def make_block(index, ebn0_db, seed):
    return tdec_fixed.awgn_block(index, ebn0_db, seed, K, QM)


def float_decode(soft):
    f1, f2 = tables.qpp_params(K)
    poly = tables.crc_poly_a()
    hard, runs = turbo.maxlog_decode(soft[:, :, 0], soft[:, :, 1], soft[:, :, 2], f1, f2,
                                     ITERATION_CAP, SCALE_EIGHTHS / 8.0,
                                     crc_check=lambda decided: coding.crc_ok(decided, poly))
    return hard, runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir")
    parser.add_argument("--ebn0", type=float, default=EBN0_DB)
    parser.add_argument("--blocks", type=int, default=BLOCKS)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()

    sent = []
    soft = []
    for index in range(args.blocks):
        bits, values = make_block(index, args.ebn0, args.seed)
        sent.append(bits)
        soft.append(values)
    sent = np.array(sent)
    soft = np.array(soft)

    # float reference on the same soft values
    reference = []
    runs = []
    for start in range(0, args.blocks, BATCH):
        hard, used = float_decode(soft[start:start + BATCH].astype(float))
        reference.append(hard)
        runs.append(used)
    reference = np.concatenate(reference)
    runs = np.concatenate(runs)

    # the decoder's own fixed-point model, bit for bit
    f1, f2 = tables.qpp_params(K)
    parts = [tdec_fixed.decode(part[:, :, 0], part[:, :, 1], part[:, :, 2], f1, f2,
                               ITERATION_CAP, SCALE_EIGHTHS, True)
             for part in np.array_split(soft, -(-args.blocks // FIXED_BATCH))]
    fixed_hard = np.concatenate([part.hard for part in parts])
    fixed_iterations = np.concatenate([part.iterations for part in parts])
    fixed_crc_ok = np.concatenate([part.crc_ok for part in parts])

    k_idx = tables.block_sizes().index(K)
    with open(os.path.join(args.out_dir, "bler_blocks.txt"), "w") as f:
        f.write("%d %d %d %d %d\n" % (args.blocks, K, k_idx, ITERATION_CAP, SCALE_EIGHTHS))
        for values in soft:
            for step in values:
                f.write("%d %d %d\n" % tuple(int(v) & 0x3F for v in step))
    with open(os.path.join(args.out_dir, "qpp.txt"), "w") as f:
        for _, f1, f2 in tables.qpp_table():
            f.write("%d %d\n" % (f1, f2))
    with open(os.path.join(args.out_dir, "bler_expect.json"), "w") as f:
        json.dump({
            "k": K, "ebn0_db": args.ebn0, "seed": args.seed, "cap": ITERATION_CAP,
            "scale_eighths": SCALE_EIGHTHS,
            "sent": ["".join(map(str, b)) for b in sent.tolist()],
            "reference": ["".join(map(str, b)) for b in reference.tolist()],
            "reference_iterations": runs.tolist(),
            "fixed": ["".join(map(str, b)) for b in fixed_hard.tolist()],
            "fixed_iterations": fixed_iterations.tolist(),
            "fixed_crc_ok": fixed_crc_ok.astype(int).tolist(),
        }, f)

    saturated = np.mean(np.abs(soft) == coding.LLR_MAX)
    errors = int(np.count_nonzero((reference != sent).any(axis=1)))
    fixed_errors = int(np.count_nonzero((fixed_hard != sent).any(axis=1)))
    print("gen.py: %d blocks, K %d, Eb/N0 %.2f dB, seed %d, %.2f %% of soft values saturated, "
          "float BLER %d/%d, fixed-point BLER %d/%d" % (args.blocks, K, args.ebn0, args.seed,
                                                     100.0 * saturated, errors, args.blocks,
                                                     fixed_errors, args.blocks))


if __name__ == "__main__":
    main()
