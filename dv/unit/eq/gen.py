#!/usr/bin/env python3
"""Vectors for tb_eq: data elements with channel and noise, and the numpy MMSE reference."""
import os
import sys

import numpy as np

LEGAL_M = [1, 2, 3, 5, 12, 25, 100, 4]
SLOTS = [5, 17, 5, 40, 63, 0, 21, 9]


def main(out_dir):
    rng = np.random.default_rng(11)
    rows_in = []
    rows_exp = []
    for job, (m, slot) in enumerate(zip(LEGAL_M, SLOTS)):
        n = 12 * m
        snr_db = rng.uniform(-3.0, 35.0)
        sigma2 = 256.0 ** 2 * 10 ** (-snr_db / 10)
        nv = int(min(65535, round(sigma2 / 4)))
        gain = 256.0 * 10 ** rng.uniform(-1.5, 0.6, n) * np.exp(2j * np.pi * rng.random(n))
        h = np.round(16 * gain.real) + 1j * np.round(16 * gain.imag)
        h = np.clip(h.real, -32768, 32767) + 1j * np.clip(h.imag, -32768, 32767)
        if job == 3:
            h[:3] = 0
            nv = 0
        for sym in range(12):
            x = (rng.choice([-3, -1, 1, 3], n) + 1j * rng.choice([-3, -1, 1, 3], n)) / np.sqrt(10)
            noise = np.sqrt(sigma2 / 2) * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
            y = h / 16 * x + noise
            y = np.clip(np.round(y.real), -2048, 2047) + 1j * np.clip(np.round(y.imag), -2048, 2047)
            den = np.abs(h) ** 2 + 1024.0 * nv
            safe = np.where(den == 0, 1.0, den)
            xo = np.where(den == 0, 0, 2 ** 16 * np.conj(h) * y / safe)
            mu = np.where(den == 0, 0, np.abs(h) ** 2 / safe)
            mu_sym = min(65535, int(np.floor(mu.mean() * 65536 + 0.5)))
            for k in range(n):
                first = int(k == 0)
                last = int(k == n - 1)
                last_job = int(last and sym == 11)
                rows_in.append(f"{slot} {m} {sym} {first} {last} {last_job} {int(y[k].real)} "
                               f"{int(y[k].imag)} {int(h[k].real)} {int(h[k].imag)} {nv}")
                re = float(np.clip(xo[k].real, -32768, 32767))
                im = float(np.clip(xo[k].imag, -32768, 32767))
                exact = int(den[k] == 0)
                rows_exp.append(f"{slot} {re:.4f} {im:.4f} {mu_sym if last else 0} {exact}")
    with open(os.path.join(out_dir, "eq_in.txt"), "w") as f:
        f.write(f"{len(rows_in)}\n" + "\n".join(rows_in) + "\n")
    with open(os.path.join(out_dir, "eq_exp.txt"), "w") as f:
        f.write("\n".join(rows_exp) + "\n")


if __name__ == "__main__":
    main(sys.argv[1])
