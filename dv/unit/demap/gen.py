#!/usr/bin/env python3
"""Random equalized symbols for the demapper testbench, with a brute-force max-log reference."""
import os
import sys

import numpy as np

SEED = 20261221
NC = 1600
ELEMENTS = 24
SYMBOLS = 12
SINR_DB = [-20, -12, -6, -3, 0, 2, 4, 6, 8, 10, 12, 15, 18, 22, 27, 33]
C_INITS = [0, 1, 0x7FFFFFFF, 0x2AAAAAAA, 12345678]


def constellation(qm):
    """All points of the Gray-mapped constellation, index v has bit i = (v >> i) & 1."""
    norm = {2: np.sqrt(2), 4: np.sqrt(10), 6: np.sqrt(42), 8: np.sqrt(170)}[qm]
    points = []
    for v in range(2**qm):
        bits = [(v >> i) & 1 for i in range(qm)]
        dims = []
        for d in range(2):
            b = bits[d::2]
            amp = 1
            for j in range(len(b) - 1, 0, -1):
                amp = 2 ** (len(b) - j) - (1 - 2 * b[j]) * amp
            dims.append((1 - 2 * b[0]) * amp)
        points.append((dims[0] + 1j * dims[1]) / norm)
    return np.array(points)


def gold(c_init, length):
    total = NC + length
    x1 = np.zeros(total + 31, dtype=np.uint8)
    x2 = np.zeros(total + 31, dtype=np.uint8)
    x1[0] = 1
    for i in range(31):
        x2[i] = (c_init >> i) & 1
    for n in range(total):
        x1[n + 31] = x1[n + 3] ^ x1[n]
        x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    return (x1[NC:NC + length] ^ x2[NC:NC + length]).astype(int)


def max_log(y, mu, qm):
    if mu == 0:
        return np.zeros(qm, dtype=int)
    m = mu / 65536
    xhat = y / m
    sinr = m / (1 - m)
    pts = constellation(qm)
    dist = np.abs(xhat - pts) ** 2
    out = []
    for i in range(qm):
        sel = ((np.arange(2**qm) >> i) & 1).astype(bool)
        llr = 4 * sinr * (dist[sel].min() - dist[~sel].min())
        out.append(int(np.clip(np.round(llr), -31, 31)))
    return np.array(out)


def main(out_dir, enable_256=True):
    rng = np.random.default_rng(SEED)
    jobs = []
    for modulation in range(4 if enable_256 else 3):
        for c_init in C_INITS:
            jobs.append((modulation, c_init))
    rng.shuffle(jobs)
    fin = open(os.path.join(out_dir, "demap_in.txt"), "w")
    fexp = open(os.path.join(out_dir, "demap_exp.txt"), "w")
    fin.write(f"{len(jobs) * SYMBOLS * ELEMENTS}\n")
    for job, (modulation, c_init) in enumerate(jobs):
        qm = 2 * modulation + 2
        slot = job % 64
        c = gold(c_init, SYMBOLS * ELEMENTS * qm)
        pts = constellation(qm)
        for symbol in range(SYMBOLS):
            if job == 0 and symbol == 5:
                mu = 0
            else:
                s = 10 ** (rng.choice(SINR_DB) / 10)
                mu = int(np.clip(round(s / (1 + s) * 65536), 1, 65535))
            # zero SINR on samples that are not zero: every LLR is zero
            zero_sinr = job == 1 and symbol == 7
            if zero_sinr:
                mu = 0
            m = mu / 65536
            for k in range(ELEMENTS):
                x = pts[rng.integers(0, 2**qm)]
                noise = (rng.standard_normal() + 1j * rng.standard_normal()) * np.sqrt(m * (1 - m) / 2)
                y = x if zero_sinr else m * x + noise
                re = int(np.clip(round(y.real * 4096), -32768, 32767))
                im = int(np.clip(round(y.imag * 4096), -32768, 32767))
                llr = max_log((re + 1j * im) / 4096, mu, qm)
                base = (symbol * ELEMENTS + k) * qm
                llr = np.where(c[base:base + qm] == 1, -llr, llr)
                first = int(k == 0)
                last = int(k == ELEMENTS - 1)
                last_job = int(last and symbol == SYMBOLS - 1)
                fin.write(
                    f"{re & 0xFFFF:04x} {im & 0xFFFF:04x} {mu} {slot} {modulation} {c_init} "
                    f"{symbol} {first} {last} {last_job}\n"
                )
                full = list(llr) + [0] * (8 - qm)
                fexp.write(f"{slot} {qm} {last_job} " + " ".join(str(v) for v in full) + "\n")
    fin.close()
    fexp.close()


if __name__ == "__main__":
    main(sys.argv[1])
