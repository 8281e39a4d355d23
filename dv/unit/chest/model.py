"""Reference model of the channel estimator, written from the front-end formats document."""
import numpy as np

DATA_SYMBOLS = [0, 1, 2, 4, 5, 6, 7, 8, 9, 11, 12, 13]
H_SCALE = 16.0


def prime_below(n):
    return max(c for c in range(2, n) if all(c % d for d in range(2, int(c ** 0.5) + 1)))


def reference(m, q, ncs):
    n = 12 * m
    nzc = prime_below(n)
    k = np.arange(n)
    mm = k % nzc
    return np.exp(2j * np.pi * ncs * k / 12) * np.exp(-1j * np.pi * q * mm * (mm + 1) / nzc)


def smooth(h):
    n = len(h)
    out = np.empty_like(h)
    length = np.empty(n)
    for i in range(n):
        lo, hi = max(0, i - 2), min(n - 1, i + 2)
        out[i] = h[lo:hi + 1].mean()
        length[i] = hi - lo + 1
    return out, length


def estimate(grid, rb_start, m, q, ncs):
    """grid: 14 x 1200 complex store values of the subframe. Returns H per data symbol
    (h units), noise variance (store units squared) and timing offset (1/16 sample)."""
    n = 12 * m
    k0 = 12 * rb_start
    r = reference(m, q, ncs)
    smoothed = []
    energy = 0.0
    norm = 0.0
    corr = 0.0
    for sym in (3, 10):
        ls = grid[sym, k0:k0 + n] * np.conj(r) * H_SCALE
        hs, length = smooth(ls)
        smoothed.append(hs)
        energy += np.sum(np.abs(ls - hs) ** 2) / H_SCALE ** 2
        norm += np.sum(1 - 1 / length)
        corr += np.sum(ls[1:] * np.conj(ls[:-1]))
    noise = energy / norm
    timing = -np.angle(corr) / (2 * np.pi) * 32768
    h3, h10 = smoothed
    h = np.array([h3 + (sym - 3) / 7 * (h10 - h3) for sym in DATA_SYMBOLS])
    return h, noise, timing
