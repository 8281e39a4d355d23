#!/usr/bin/env python3
"""Random transform-precoded symbols for the IDFT testbench, with scipy.fft expectations, the
exact twiddle factors of every stage size, the rounded ideal butterfly coefficients and the
mean error that the rounding of ties gives per M."""
import math
import os
import sys

import numpy as np
from scipy import fft

SEED = 20261220
SCALE = 4096
SYMBOLS_PER_JOB = 3
# size steps, driven back to back; the repeated sizes give the same-size reference
STEP_SIZES = [1, 1, 100, 100, 1, 2, 50, 4, 75, 96, 96, 3, 60, 100, 5, 1]
# queue phase: every size in turn, long enough that each stage reads and writes the same size
# for a read delay and three symbols
READ_DELAY = 1200
QUEUE_JOB_SYMBOLS = 12
# epoch phase, in its own slots: a live job, a job killed once it is in, short jobs of the
# same slot each killed as soon as its symbol is in, then a live job in that slot
EPOCH_SLOTS = (40, 41)
EPOCH_SHORT_JOBS = 7
# cut-short phase: one-symbol jobs each killed after its first element, one per cycle, more
# than the arrival-time queue holds, then live jobs behind them in their own slots
CUT_SHORT_JOBS = 120
CUT_SHORT_SLOTS = 50
CUT_SHORT_LIVE = ((100, 60), (5, 61))
# long-job phase: a job whose symbols come in at a random rate for longer than the read delays
# of the seven buffers, so an early symbol of the job leaves while later ones come in
LONG_JOB = (50, 16, 52)
# epoch wrap phase: a live symbol holds the output while one-symbol jobs of one slot are each
# killed once their symbol is queued, so the slot's epoch advances many times while its first
# killed symbol waits behind the live one; then a live job in that slot
EPOCH_WRAP_BLOCK_SLOT = 44
EPOCH_WRAP_SLOT = 43
EPOCH_WRAP_KILLS = 1100
# kill at an arrival's due cycle: cut-short jobs fill the arrival count of the first stage, the
# next symbol waits in the input register and is killed in the cycle in which the oldest
# arrival of the first stage falls due, then live jobs of the largest and smallest M
DUE_KILL_CUTS = 110
DUE_KILL_SLOTS = 50
DUE_KILL_JOB = (100, 55)
DUE_KILL_LIVE = ((100, 56), (1, 57))
# reset phase: jobs at full rate into an empty unit, a reset of one cycle once the output has
# started, and jobs at full rate from the first cycle after the reset, small M to large
RESET_BEFORE = [1, 100, 2, 96, 4, 75, 1, 50, 5, 100, 3, 60, 1, 1]
RESET_AFTER = [1, 100, 1, 2, 100]
COEF_FRAC = 14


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


def radix_order(n):
    """Stage radices of a 12*M-point transform: fours, then a two, threes and fives."""
    count = {}
    for p in (2, 3, 5):
        count[p] = 0
        while n % p == 0:
            n //= p
            count[p] += 1
    return [4] * (count[2] // 2) + [2] * (count[2] % 2) + [3] * count[3] + [5] * count[5]


def twiddle_spans():
    spans = set()
    for m in legal_m():
        r = radix_order(12 * m)
        spans.update(math.prod(r[s:]) for s in range(len(r)))
    return sorted(spans)


def write_twiddles(path):
    """Phase words of m/span turns with the exact cos and sin in units of 2^-14."""
    with open(path, "w") as f:
        lines = []
        for span in twiddle_spans():
            step = round(2**32 / span) % 2**32
            for m in range(span):
                angle = 2 * math.pi * m / span
                re = math.cos(angle) * 2**COEF_FRAC
                im = math.sin(angle) * 2**COEF_FRAC
                lines.append(f"{(m * step) % 2**32:08x} {re:.6f} {im:.6f}")
        f.write(f"{len(lines)}\n" + "\n".join(lines) + "\n")


def write_bfly_coefficients(path):
    """Rounded ideal radix-r roots of unity exp(2*pi*j*i/r) at 2^-14."""
    with open(path, "w") as f:
        for r in range(1, 6):
            for i in range(r):
                angle = 2 * math.pi * i / r
                c = round(math.cos(angle) * 2**COEF_FRAC)
                s = round(math.sin(angle) * 2**COEF_FRAC)
                f.write(f"{r} {i} {c} {s}\n")


def tie_bias(m):
    """Mean output error that rounding half up gives where a butterfly halves a sum of integers.

    A halved sum drops one bit, which is 1 for half of the values, so the rounding adds a quarter
    of a data LSB on average: on every output of a radix-2 or radix-4 stage, on the first output
    of a radix-3 or radix-5 stage. The mean of the final outputs sees the error of a stage halved
    by every later stage, and one data LSB is 2^a / (8 sqrt(12 M)) output LSB for a active
    stages with three guard bits.
    """
    r = radix_order(12 * m)
    a = len(r)
    per_stage = [0.25 if x in (2, 4) else 0.25 / x for x in r]
    bias = sum(b * 2.0 ** -(a - 1 - s) for s, b in enumerate(per_stage))
    return bias * 2**a / (8 * math.sqrt(12 * m))


def write_bias(path):
    with open(path, "w") as f:
        for m in legal_m():
            f.write(f"{m} {tie_bias(m):.6f}\n")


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
    queue_jobs = []
    for m in legal_m():
        count = -(-2 * READ_DELAY // (12 * m)) + 3
        while count > 0:
            queue_jobs.append((m, 4, 0, min(count, QUEUE_JOB_SYMBOLS)))
            count -= QUEUE_JOB_SYMBOLS
    live_slot, dead_slot = EPOCH_SLOTS
    epoch_jobs = [(4, 5, 0, 2, live_slot), (2, 5, 2, 2, dead_slot)]
    epoch_jobs += [(1, 5, 2, 1, dead_slot)] * EPOCH_SHORT_JOBS
    epoch_jobs += [(3, 5, 0, SYMBOLS_PER_JOB, dead_slot)]
    cut_jobs = [(1, 6, 3, 1, i % CUT_SHORT_SLOTS) for i in range(CUT_SHORT_JOBS)]
    cut_jobs += [(m, 6, 0, SYMBOLS_PER_JOB, slot) for m, slot in CUT_SHORT_LIVE]
    jobs = [(m, phase, kill, SYMBOLS_PER_JOB, None) for m, phase, kill in jobs]
    jobs += [(m, phase, kill, count, None) for m, phase, kill, count in queue_jobs]
    long_m, long_symbols, long_slot = LONG_JOB
    jobs += [(long_m, 7, 0, long_symbols, long_slot)]
    jobs += cut_jobs
    jobs += epoch_jobs
    jobs += [(1, 8, 0, 1, EPOCH_WRAP_BLOCK_SLOT)]
    jobs += [(1, 8, 4, 1, EPOCH_WRAP_SLOT)] * EPOCH_WRAP_KILLS
    jobs += [(2, 8, 0, SYMBOLS_PER_JOB, EPOCH_WRAP_SLOT)]
    jobs += [(1, 11, 3, 1, i % DUE_KILL_SLOTS) for i in range(DUE_KILL_CUTS)]
    jobs += [(DUE_KILL_JOB[0], 11, 5, 1, DUE_KILL_JOB[1])]
    jobs += [(m, 11, 0, SYMBOLS_PER_JOB, slot) for m, slot in DUE_KILL_LIVE]
    jobs += [(m, 9, 0, SYMBOLS_PER_JOB, None) for m in RESET_BEFORE]
    jobs += [(m, 10, 0, SYMBOLS_PER_JOB, None) for m in RESET_AFTER]
    write_twiddles(os.path.join(out_dir, "idft_twiddle.txt"))
    write_bfly_coefficients(os.path.join(out_dir, "idft_bfly_coef.txt"))
    write_bias(os.path.join(out_dir, "idft_bias.txt"))
    with open(os.path.join(out_dir, "idft_in.txt"), "w") as fin, open(
        os.path.join(out_dir, "idft_exp.txt"), "w"
    ) as fexp:
        fin.write(f"{sum(job[3] for job in jobs)}\n")
        for job, (m, phase, kill, count, slot) in enumerate(jobs):
            n = 12 * m
            modulation = int(rng.integers(0, 4))
            if slot is None:
                slot = job % 64
            c_init = int(rng.integers(0, 2**31))
            for symbol in range(count):
                mu = int(rng.integers(30000, 65000))
                x = qam(rng, 2 * modulation + 2, n)
                noise = (rng.standard_normal(n) + 1j * rng.standard_normal(n)) * 0.05
                z = fft.fft(x * mu / 65536 + noise, norm="ortho")
                re = np.clip(np.round(z.real * SCALE), -32768, 32767).astype(int)
                im = np.clip(np.round(z.imag * SCALE), -32768, 32767).astype(int)
                d = fft.ifft(re + 1j * im, norm="ortho")
                last_job = symbol == count - 1
                fin.write(
                    f"{n} {m} {slot} {modulation} {c_init} {symbol} {int(last_job)} {mu} {phase} {kill} {job}\n"
                )
                for k in range(n):
                    fin.write(f"{re[k] & 0xFFFF:04x} {im[k] & 0xFFFF:04x}\n")
                for k in range(n):
                    fexp.write(f"{d[k].real:.4f} {d[k].imag:.4f}\n")


if __name__ == "__main__":
    main(sys.argv[1])
