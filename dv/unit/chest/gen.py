#!/usr/bin/env python3
"""Vectors for tb_chest: synthetic subframes, jobs and the model's expected results."""
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import model  # noqa: E402

N_USED = 1200
SCALE = 256.0
# the five-element smoother follows the true channel only for a short delay at a good SNR
TRACK_DELAY = 16.0
TRACK_SNR = 10.0

# (slot, carrier, subframe, rb_start, M, root, n_cs, snr_db, delay, kill_after, phase)
# phase 0 runs while carrier 1 writes its other half, 1 while carrier 0 overwrites the job's
# subframe, 2 is killed during its estimation, 3 follows it, 4 starts while carrier 1
# overwrites the job's first reference symbol. Phase 7 runs on subframe 103, stored after
# that: slot 14 has a delay of 800 samples, so that the phase turns by more than a quarter
# turn per subcarrier, and slot 15 a noise estimate past the 16-bit report. Phases 5 and 6
# are the stale-symbol trials that follow: 5 is a data pass that finds its first data symbol
# overwritten, 6 an estimation, started one cycle later in each trial, that finds its first
# reference symbol overwritten.
JOBS = [
    (3, 0, 100, 0, 25, 17, 0, 30.0, 1.5, -1, 0),
    (9, 1, 7, 5, 1, 3, 7, 35.0, 0.0, -1, 0),
    (12, 0, 100, 30, 48, 200, 11, 20.0, 3.0, -1, 0),
    (20, 1, 7, 10, 90, 1000, 4, 25.0, 2.25, 2000, 0),
    (33, 0, 100, 80, 20, 150, 2, 15.0, 0.75, -1, 0),
    (47, 0, 101, 0, 100, 1192, 9, 28.0, 5.0, -1, 0),
    (58, 0, 100, 25, 5, 50, 5, 30.0, 1.0, -1, 1),
    (60, 0, 101, 0, 100, 7, 3, 28.0, 5.0, -1, 2),
    (61, 1, 7, 0, 4, 20, 6, 25.0, 0.5, -1, 3),
    (62, 1, 7, 10, 90, 1000, 4, 25.0, 2.25, -1, 4),
    (14, 0, 103, 10, 40, 13, 2, 30.0, 800.0, -1, 7),
    (15, 0, 103, 50, 45, 29, 8, -3.0, 2.0, -1, 7),
    (21, 0, 103, 0, 2, 5, 0, 30.0, 1.0, -1, 5),
    (22, 1, 11, 0, 1, 7, 3, 30.0, 0.0, -1, 6),
]
STALE_TRIALS = 24


def channel(rng, delay, n):
    taps = [(delay, 1.0), (delay + 2.5, 0.4), (delay + 6.0, 0.2)]
    gain = rng.uniform(0.6, 1.3) * np.exp(2j * np.pi * rng.random())
    k = np.arange(n)
    bins = (k - 600) % 2048
    h = sum(a * np.exp(2j * np.pi * rng.random()) * np.exp(-2j * np.pi * bins * t / 2048) for t, a in taps)
    return gain * h / np.sqrt(1 + 0.16 + 0.04)


def subframe(rng, jobs):
    """Store values (14 x 1200 complex ints) of one subframe holding the given jobs."""
    grid = SCALE * ((rng.choice([-1, 1], (14, N_USED)) + 1j * rng.choice([-1, 1], (14, N_USED))) / np.sqrt(2))
    grid = grid + 8 * (rng.standard_normal((14, N_USED)) + 1j * rng.standard_normal((14, N_USED)))
    truth = {}
    for job in jobs:
        slot, _, _, rb, m, q, ncs, snr, delay, _, _ = job
        n = 12 * m
        k0 = 12 * rb
        h = channel(rng, delay, N_USED)[k0:k0 + n]
        sigma2 = SCALE ** 2 * 10 ** (-snr / 10)
        r = model.reference(m, q, ncs)
        for sym in range(14):
            x = r if sym in (3, 10) else (rng.choice([-1, 1], n) + 1j * rng.choice([-1, 1], n)) / np.sqrt(2)
            w = np.sqrt(sigma2 / 2) * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
            grid[sym, k0:k0 + n] = SCALE * h * x + w
        truth[slot] = (h, sigma2)
    grid = np.clip(np.round(grid.real), -2048, 2047) + 1j * np.clip(np.round(grid.imag), -2048, 2047)
    return grid, truth


def bin_lines(carrier, sf, grid, bad_symbol=-1):
    out = []
    for sym in range(14):
        lines = []
        for k in range(N_USED):
            lines.append(f"{carrier} {sf} {sym} {int(sym == bad_symbol)} {int(k == 0)} "
                         f"{int(k == N_USED - 1)} {k} {int(grid[sym, k].real)} {int(grid[sym, k].imag)}")
        out.append(lines)
    return out


def main(build):
    rng = np.random.default_rng(7)
    grids = {}
    truth = {}
    for key in [(0, 100), (1, 7), (0, 101)]:
        # the jobs that end before their estimate reuse other jobs' allocations
        members = [j for j in JOBS if (j[1], j[2]) == key and j[10] not in (2, 4)]
        grids[key], t = subframe(rng, members)
        truth.update(t)
    grids[(1, 8)], _ = subframe(rng, [])
    grids[(0, 102)], _ = subframe(rng, [])
    grids[(1, 9)], _ = subframe(rng, [])
    grids[(0, 103)], t = subframe(rng, [j for j in JOBS if (j[1], j[2]) == (0, 103)])
    truth.update(t)
    grids[(0, 105)], _ = subframe(rng, [])

    main_syms = [bin_lines(c, s, grids[(c, s)]) for c, s in [(0, 100), (1, 7), (0, 101)]]
    with open(os.path.join(build, "bins_main.txt"), "w") as f:
        for sym in range(14):
            for lines in main_syms:
                f.write("\n".join(lines[sym]) + "\n")
    for name, key, bad in [("bins_during.txt", (1, 8), 5), ("bins_hazard.txt", (0, 102), -1),
                           ("bins_reference.txt", (1, 9), -1)]:
        with open(os.path.join(build, name), "w") as f:
            for lines in bin_lines(key[0], key[1], grids[key], bad):
                f.write("\n".join(lines) + "\n")
    with open(os.path.join(build, "bins_late.txt"), "w") as f:
        for lines in bin_lines(0, 103, grids[(0, 103)]):
            f.write("\n".join(lines) + "\n")
    # only the first symbol of subframe 105, so that subframe 103 keeps its reference symbols
    with open(os.path.join(build, "bins_stale.txt"), "w") as f:
        f.write("\n".join(bin_lines(0, 105, grids[(0, 105)])[0]) + "\n")
    with open(os.path.join(build, "trials.txt"), "w") as f:
        f.write(f"{STALE_TRIALS}\n")

    expected = {"events": [[0, 100, 0], [1, 7, 0], [0, 101, 0], [1, 8, 1], [0, 102, 0], [1, 9, 0],
                           [0, 103, 0]],
                "jobs": [], "trials": STALE_TRIALS}
    with open(os.path.join(build, "jobs.txt"), "w") as f:
        for job in JOBS:
            slot, car, sf, rb, m, q, ncs, snr, delay, kill_after, phase = job
            mod = slot % 4
            c_init = (slot * 2654435761) % 2 ** 31
            f.write(f"{slot} {car} {sf} {mod} {rb} {m} {q} {ncs} {c_init} {kill_after} {phase}\n")
            # the phase 6 job names a subframe that the store no longer holds
            grid = grids.get((car, sf), np.zeros((14, N_USED), dtype=complex))
            h, noise, timing = model.estimate(grid, rb, m, q, ncs)
            n = 12 * m
            y = grid[model.DATA_SYMBOLS, 12 * rb:12 * rb + n]
            expected["jobs"].append({
                "slot": slot, "carrier": car, "subframe": sf, "mod": mod, "c_init": c_init, "m": m,
                "kill_after": kill_after, "phase": phase,
                "y_re": y.real.astype(int).tolist(), "y_im": y.imag.astype(int).tolist(),
                "h_re": h.real.tolist(), "h_im": h.imag.tolist(), "noise": noise, "timing": timing,
                "true_h_re": (truth[slot][0] * SCALE * model.H_SCALE).real.tolist() if slot in truth else [],
                "true_h_im": (truth[slot][0] * SCALE * model.H_SCALE).imag.tolist() if slot in truth else [],
                "true_noise": truth[slot][1] if slot in truth else 0.0, "true_delay": delay * 16,
                "tracks": delay <= TRACK_DELAY and snr >= TRACK_SNR})
    with open(os.path.join(build, "chest_expected.json"), "w") as f:
        json.dump(expected, f)


if __name__ == "__main__":
    main(sys.argv[1])
