#!/usr/bin/env python3
"""Stimulus and expected bins for tb_fft."""
import os
import sys

import numpy as np
from scipy import fft as sfft

N = 2048
N_USED = 1200
SCALE = 2.0 ** -9
FULL = 32767.0
SEED = 20261


def bins_of(x):
    """Ideal output of the used subcarriers, k = 0..1199 (unrounded)."""
    spectrum = sfft.fft(x.astype(np.complex128)) * SCALE
    k = np.arange(N_USED)
    return spectrum[(k - 600) % N]


def quantize(values):
    return np.clip(np.round(values), -32768, 32767)


def tone(bin_frac, amplitude):
    n = np.arange(N)
    return quantize(amplitude * np.exp(2j * np.pi * bin_frac * n / N))


def qam_symbol(rng, order, dbfs):
    levels = int(np.sqrt(order))
    points = 2 * np.arange(levels) - (levels - 1)
    norm = np.sqrt(2 * np.mean(points.astype(float) ** 2))
    freq = np.zeros(N, dtype=np.complex128)
    k = np.arange(N_USED)
    freq[(k - 600) % N] = (rng.choice(points, N_USED) + 1j * rng.choice(points, N_USED)) / norm
    x = sfft.ifft(freq)
    rms = np.sqrt(np.mean(x.real ** 2 + x.imag ** 2) / 2)
    target = FULL * 10 ** (dbfs / 20)
    x = x * target / rms
    return quantize(x.real) + 1j * quantize(x.imag)


def noise_symbol(rng, dbfs):
    target = FULL * 10 ** (dbfs / 20)
    return quantize(rng.normal(0, target, N)) + 1j * quantize(rng.normal(0, target, N))


def main():
    out = sys.argv[1]
    rng = np.random.default_rng(SEED)
    symbols = []
    symbols.append(("tone_on_bin", tone(37, 400.0)))
    symbols.append(("tone_edge", tone(-600, 300.0) + tone(599, 200.0)))
    symbols.append(("tone_off_bin", tone(123.37, 450.0)))
    symbols.append(("tone_saturating", tone(-5, 11585.0)))
    for _ in range(6):
        symbols.append(("qam_m26", qam_symbol(rng, 16, -26.0)))
    for _ in range(4):
        symbols.append(("qam_m12", qam_symbol(rng, 64, -12.0)))
    for _ in range(2):
        symbols.append(("noise_m12", noise_symbol(rng, -12.0)))
    symbols.append(("qam_m26", qam_symbol(rng, 64, -26.0)))
    symbols.append(("qam_m12", qam_symbol(rng, 16, -12.0)))

    with open(os.path.join(out, "input.txt"), "w") as fin, \
            open(os.path.join(out, "expected.txt"), "w") as fexp, \
            open(os.path.join(out, "ideal.txt"), "w") as fideal:
        fexp.write(f"{len(symbols)}\n")
        for index, (kind, x) in enumerate(symbols):
            carrier = int(rng.integers(0, 4))
            subframe = int(rng.integers(0, 1024))
            symbol = int(rng.integers(0, 14))
            bad = int(rng.integers(0, 2))
            # gap pattern: back to back, sparse gaps, dense gaps, long idle before and inside
            mode = index % 4
            gaps = np.zeros(N, dtype=int)
            if mode == 1:
                gaps = np.where(rng.random(N) < 0.05, rng.integers(1, 4, N), 0)
            elif mode == 2:
                gaps = np.where(rng.random(N) < 0.5, rng.integers(1, 3, N), 0)
            elif mode == 3:
                gaps[0] = 3000 + int(rng.integers(0, 500))
                gaps[int(rng.integers(1, N))] = 2500
            bad_at = int(rng.integers(0, N)) if bad else -1
            for n in range(N):
                sample_bad = 1 if (bad and n == bad_at) else 0
                fin.write(f"{gaps[n]} {carrier} {subframe} {symbol} {sample_bad} "
                          f"{int(x[n].real)} {int(x[n].imag)}\n")
            ideal = bins_of(x)
            expected_re = np.clip(np.floor(ideal.real + 0.5), -2048, 2047).astype(int)
            expected_im = np.clip(np.floor(ideal.imag + 0.5), -2048, 2047).astype(int)
            fexp.write(f"{carrier} {subframe} {symbol} {bad}\n")
            for k in range(N_USED):
                fexp.write(f"{expected_re[k]} {expected_im[k]}\n")
            fideal.write(f"{kind}\n")
            np.savetxt(fideal, np.column_stack([ideal.real, ideal.imag]), fmt="%.6f")


if __name__ == "__main__":
    main()
