#!/usr/bin/env python3
"""Error statistics of tb_fft output against the unrounded DFT."""
import os
import sys
from collections import defaultdict

import numpy as np

N_USED = 1200
# per-component error power budget in LSB^2 (ideal rounding alone gives 1/12)
MAX_MSE = 0.25
RESET_SYMBOL = 11
MAX_ABS = 1
MIN_SNR = {"qam_m26": 50.0, "qam_m12": 60.0, "noise_m12": 60.0}


def main():
    build = sys.argv[1]
    kinds = []
    ideal = []
    with open(os.path.join(build, "ideal.txt")) as f:
        lines = f.read().split("\n")
    i = 0
    while i < len(lines) and lines[i].strip():
        kinds.append(lines[i].strip())
        block = np.array([[float(v) for v in ln.split()] for ln in lines[i + 1:i + 1 + N_USED]])
        ideal.append(block[:, 0] + 1j * block[:, 1])
        i += 1 + N_USED
    out = np.loadtxt(os.path.join(build, "output.txt"), dtype=int, ndmin=2)
    got = {}
    for s in np.unique(out[:, 0]):
        rows = out[out[:, 0] == s]
        if rows.shape[0] == N_USED and (rows[:, 1] == np.arange(N_USED)).all():
            got[int(s)] = rows[:, 2] + 1j * rows[:, 3]
    # the testbench resets inside RESET_SYMBOL, so it and up to two symbols before may be lost
    lost = set(range(RESET_SYMBOL - 2, RESET_SYMBOL + 1))
    missing = [s for s in range(len(kinds)) if s not in got and s not in lost]
    if missing:
        print(f"CHECK FAILED: symbols {missing} incomplete or missing")
        return 1
    failed = False
    stats = defaultdict(list)
    for s, kind in enumerate(kinds):
        if s not in got:
            print(f"symbol {s} {kind}: lost to the reset")
            continue
        ref = ideal[s]
        clipped = np.clip(ref.real, -2048, 2047) + 1j * np.clip(ref.imag, -2048, 2047)
        rounded = (np.clip(np.floor(ref.real + 0.5), -2048, 2047)
                   + 1j * np.clip(np.floor(ref.imag + 0.5), -2048, 2047))
        unsat = (np.abs(ref.real) < 2047) & (np.abs(ref.imag) < 2047)
        err = got[s] - clipped
        max_abs = max(np.max(np.abs((got[s] - rounded).real)), np.max(np.abs((got[s] - rounded).imag)))
        mse = np.mean(np.concatenate([err.real[unsat], err.imag[unsat]]) ** 2) if unsat.any() else 0.0
        power = np.sum(np.abs(ref[unsat]) ** 2)
        # a saturated tone leaves almost nothing below full scale to measure against
        snr = 10 * np.log10(power / max(np.sum(np.abs(err[unsat]) ** 2), 1e-12)) if power > 1e3 else float("nan")
        stats[kind].append((max_abs, mse, snr))
        if max_abs > MAX_ABS or mse > MAX_MSE or (kind in MIN_SNR and not snr >= MIN_SNR[kind]):
            print(f"symbol {s} {kind}: max abs {max_abs:.0f} LSB, mse {mse:.3f} LSB^2, snr {snr:.1f} dB")
            failed = True
    for kind, rows in stats.items():
        rows = np.array(rows)
        print(f"{kind:16s} symbols {len(rows):2d}  max abs error {rows[:, 0].max():.0f} LSB  "
              f"mse {rows[:, 1].max():.3f} LSB^2  min snr {np.min(rows[:, 2]):.1f} dB")
    if failed:
        print("CHECK FAILED")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
