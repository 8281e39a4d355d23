#!/usr/bin/env python3
"""Random transform-precoded symbols for the IDFT testbench, with scipy.fft expectations."""
import os
import sys

import numpy as np
from scipy import fft

SEED = 20261220
SCALE = 4096
SYMBOLS_PER_JOB = 3
# size steps, driven back to back; the repeated sizes give the same-size reference
STEP_SIZES = [1, 1, 100, 100, 1, 2, 50, 4, 75, 96, 96, 3, 60, 100, 5, 1]


def legal_m():
    out = []
    for m in range(1, 101):
        r = m
        for p in (2, 3, 5):
            while r % p == 0:
                r //= p
        if r == 1:
            out.append(m)
    return out


def qam(rng, qm, n):
    levels = 2 ** (qm // 2)
    norm = {2: np.sqrt(2), 4: np.sqrt(10), 6: np.sqrt(42), 8: np.sqrt(170)}[qm]
    i = 2 * rng.integers(0, levels, n) - (levels - 1)
    q = 2 * rng.integers(0, levels, n) - (levels - 1)
    return (i + 1j * q) / norm


def main(out_dir):
    rng = np.random.default_rng(SEED)
    jobs = []
    for phase in range(2):
        order = legal_m()
        rng.shuffle(order)
        jobs += [(m, phase, 0) for m in order]
    # kill phase: every other job is killed while its second symbol is coming in
    order = legal_m()
    rng.shuffle(order)
    jobs += [(m, 2, i % 2) for i, m in enumerate(order[:16])]
    jobs += [(m, 3, 0) for m in STEP_SIZES]
    with open(os.path.join(out_dir, "idft_in.txt"), "w") as fin, open(
        os.path.join(out_dir, "idft_exp.txt"), "w"
    ) as fexp:
        fin.write(f"{len(jobs) * SYMBOLS_PER_JOB}\n")
        for job, (m, phase, kill) in enumerate(jobs):
            n = 12 * m
            modulation = int(rng.integers(0, 4))
            slot = job % 64
            c_init = int(rng.integers(0, 2**31))
            for symbol in range(SYMBOLS_PER_JOB):
                mu = int(rng.integers(30000, 65000))
                x = qam(rng, 2 * modulation + 2, n)
                noise = (rng.standard_normal(n) + 1j * rng.standard_normal(n)) * 0.05
                z = fft.fft(x * mu / 65536 + noise, norm="ortho")
                re = np.clip(np.round(z.real * SCALE), -32768, 32767).astype(int)
                im = np.clip(np.round(z.imag * SCALE), -32768, 32767).astype(int)
                d = fft.ifft(re + 1j * im, norm="ortho")
                last_job = symbol == SYMBOLS_PER_JOB - 1
                fin.write(
                    f"{n} {m} {slot} {modulation} {c_init} {symbol} {int(last_job)} {mu} {phase} {kill}\n"
                )
                for k in range(n):
                    fin.write(f"{re[k] & 0xFFFF:04x} {im[k] & 0xFFFF:04x}\n")
                for k in range(n):
                    fexp.write(f"{d[k].real:.4f} {d[k].imag:.4f}\n")


if __name__ == "__main__":
    main(sys.argv[1])
