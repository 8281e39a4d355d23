#!/usr/bin/env python3
import math
import os
import random
import sys

import numpy as np

QPP_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "qpp_table.txt")
QPP_COMMAND = "python3 dv/model/tables.py --rebuild"
QPP_CANDIDATES = 400
MIN_STEPS_PER_ENGINE = 32
MAX_ENGINES = 16


def block_sizes():
    sizes = []
    for i in range(188):
        if i < 60:
            sizes.append(40 + 8 * i)
        elif i < 92:
            sizes.append(528 + 16 * (i - 60))
        elif i < 124:
            sizes.append(1056 + 32 * (i - 92))
        else:
            sizes.append(2112 + 64 * (i - 124))
    return sizes


def colperm():
    return [int(format(i, "05b")[::-1], 2) for i in range(32)]


def rv_columns():
    # a quarter of the 96 columns apart, starting past the first two systematic columns
    return [2, 26, 50, 74]


def crc_poly_a():
    return 0x864CFB


def crc_poly_b():
    return 0x800063


# start values of the crc register, the CRC_INIT_A and CRC_INIT_B reset values
def crc_init_a():
    return 0xFFFFFF


def crc_init_b():
    return 0xFFFFFF


def seeds():
    generator = random.Random(0x4D484244)
    return [generator.getrandbits(31) for _ in range(16)]


# qpp search

def prime_factors(n):
    factors = []
    p = 2
    while p * p <= n:
        if n % p == 0:
            factors.append(p)
            while n % p == 0:
                n //= p
        p += 1
    if n > 1:
        factors.append(n)
    return factors


def qpp_permutation(k, f1, f2):
    i = np.arange(k, dtype=np.int64)
    return (f1 * i + f2 * ((i * i) % k)) % k


def engine_counts(k):
    counts = []
    p = 1
    while p <= MAX_ENGINES:
        if k % p == 0 and k // p >= MIN_STEPS_PER_ENGINE:
            counts.append(p)
        p *= 2
    return counts


def is_permutation(pi):
    return np.array_equal(np.sort(pi), np.arange(len(pi)))


def is_contention_free(pi, p):
    k = len(pi)
    m = k // p
    banks = np.sort((pi.reshape(p, m) // m), axis=0)
    return bool(np.all(np.diff(banks, axis=0) != 0)) if p > 1 else True


def spread(pi):
    # min of |pi(i)-pi(j)| + |i-j| over all pairs; any permutation has a spread
    # below sqrt(2K), so pairs further apart than that cannot set the minimum
    k = len(pi)
    reach = int(math.isqrt(2 * k)) + 2
    best = k
    count = 0
    for d in range(1, min(reach, k - 1) + 1):
        dist = np.abs(pi[d:] - pi[:-d]) + d
        low = int(dist.min())
        if low < best:
            best, count = low, int(np.count_nonzero(dist == low))
        elif low == best:
            count += int(np.count_nonzero(dist == low))
    assert best <= reach
    return best, count


def check_qpp(k, f1, f2):
    pi = qpp_permutation(k, f1, f2)
    if not is_permutation(pi):
        return False
    return all(is_contention_free(pi, p) for p in engine_counts(k))


def event_weight(span):
    # parity weight of the constituent code for the input 1 + D^(7*span)
    state = 0
    weight = 0
    for u in [1] + [0] * (7 * span - 1) + [1]:
        s1, s2, s3 = state >> 2, (state >> 1) & 1, state & 1
        a = u ^ s2 ^ s3
        weight += a ^ s1 ^ s3
        state = (a << 2) | (s1 << 1) | s2
    assert state == 0
    return weight


EVENT_SPAN = 4
EVENT_WEIGHTS = [0] + [event_weight(span) for span in range(1, EVENT_SPAN + 1)]


def low_weight(pi):
    # smallest codeword weight among weight-2 inputs and weight-4 rectangles whose
    # four constituent error events each span at most 7*EVENT_SPAN steps
    k = len(pi)
    inverse = np.empty(k, dtype=np.int64)
    inverse[pi] = np.arange(k)
    best = 1 << 30
    for a in range(1, EVENT_SPAN + 1):
        step = 7 * a
        if step >= k:
            break
        x = np.arange(k - step)
        gap = np.abs(pi[x + step] - pi[x])
        hit = (gap % 7 == 0) & (gap <= 7 * EVENT_SPAN)
        if hit.any():
            b = int(gap[hit].min()) // 7
            best = min(best, 2 + EVENT_WEIGHTS[a] + EVENT_WEIGHTS[b])
        for b in range(1, EVENT_SPAN + 1):
            x = np.arange(k - step)
            target = pi[x] + 7 * b
            keep = target < k
            x = x[keep]
            y = inverse[target[keep]]
            keep = (y + step < k) & (y != x + step) & (x != y + step)
            x, y = x[keep], y[keep]
            gap = np.abs(pi[y + step] - pi[x + step])
            hit = (gap % 7 == 0) & (gap > 0) & (gap <= 7 * EVENT_SPAN)
            if hit.any():
                c = int(gap[hit].min()) // 7
                best = min(best, 4 + 2 * EVENT_WEIGHTS[a] + EVENT_WEIGHTS[b] + EVENT_WEIGHTS[c])
    return best


def search_qpp(k):
    radical = math.prod(prime_factors(k))
    f1_choices = [f for f in range(3, k, 2) if math.gcd(f, k) == 1]
    f2_choices = list(range(radical, k, radical))
    generator = random.Random(k)
    best = None
    for _ in range(QPP_CANDIDATES):
        f1 = generator.choice(f1_choices)
        f2 = generator.choice(f2_choices)
        if not check_qpp(k, f1, f2):
            continue
        pi = qpp_permutation(k, f1, f2)
        weight = low_weight(pi)
        value, count = spread(pi)
        score = (weight, value, -count, -f1, -f2)
        if best is None or score > best[0]:
            best = (score, f1, f2, weight, value)
    return best[1:]


def rebuild_qpp_table(path=QPP_FILE):
    lines = ["# generated by %s, do not edit" % QPP_COMMAND,
             "# K f1 f2 low_weight spread"]
    for k in block_sizes():
        f1, f2, weight, value = search_qpp(k)
        shown = "none" if weight >= 1 << 30 else str(weight)
        lines.append("%d %d %d %s %d" % (k, f1, f2, shown, value))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


_qpp_cache = None


def qpp_table():
    global _qpp_cache
    if _qpp_cache is None:
        rows = []
        with open(QPP_FILE) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                k, f1, f2 = (int(x) for x in line.split()[:3])
                rows.append((k, f1, f2))
        if [row[0] for row in rows] != block_sizes():
            raise ValueError("qpp table does not list the 188 block sizes in order")
        _qpp_cache = rows
    return list(_qpp_cache)


def qpp_params(k):
    for size, f1, f2 in qpp_table():
        if size == k:
            return f1, f2
    raise KeyError(k)


def qpp_register(k):
    f1, f2 = qpp_params(k)
    return (f2 << 16) | f1


def check_table():
    failures = []
    for k, f1, f2 in qpp_table():
        if f1 % 2 == 0 or math.gcd(f1, k) != 1:
            failures.append("K=%d f1=%d not odd and coprime" % (k, f1))
        if any(f2 % p for p in prime_factors(k)) or not 0 < f2 < k:
            failures.append("K=%d f2=%d misses a prime factor" % (k, f2))
        pi = qpp_permutation(k, f1, f2)
        if not is_permutation(pi):
            failures.append("K=%d not a permutation" % k)
            continue
        for p in engine_counts(k):
            if not is_contention_free(pi, p):
                failures.append("K=%d not contention-free at P=%d" % (k, p))
    return failures


if __name__ == "__main__":
    if "--rebuild" in sys.argv[1:]:
        rebuild_qpp_table()
    problems = check_table()
    for problem in problems:
        print(problem)
    print("%d sizes, %d problems" % (len(block_sizes()), len(problems)))
    sys.exit(1 if problems else 0)
