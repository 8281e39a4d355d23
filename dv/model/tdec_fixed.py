#!/usr/bin/env python3
import argparse
import os
import sys
import time
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import coding  # noqa: E402
import tables  # noqa: E402
import turbo  # noqa: E402

WINDOW = 32
METRIC_BITS = 12
KNOWN_OTHER = -512
EXTRINSIC_LIMIT = 127
LLR_MAX = 31
MAX_ENGINES = 16
N_STATES = 8

# branch b = 2*state + u, gamma picked from [s + p, s, p, 0] by 2*u + c
BRANCH_STATE = turbo.BRANCH_STATE
BRANCH_NEXT = turbo.BRANCH_NEXT
BRANCH_GAMMA = 2 * turbo.BRANCH_INPUT + turbo.PARITY.reshape(-1)
INCOMING_A = turbo.INCOMING[:, 0]
INCOMING_B = turbo.INCOMING[:, 1]
TAIL_BRANCH = np.array([2 * m + (((m >> 1) ^ m) & 1) for m in range(N_STATES)])


@dataclass
class Options:
    prologue: bool = True
    handoff_training: bool = True
    rounding: str = "nearest"
    metric_bits: int = METRIC_BITS
    window: int = WINDOW
    max_engines: int = MAX_ENGINES


@dataclass
class Result:
    hard: np.ndarray
    iterations: np.ndarray
    crc_ok: np.ndarray
    all_zero: np.ndarray
    halves: np.ndarray


def engine_count(k, max_engines=MAX_ENGINES):
    return max(p for p in tables.engine_counts(k) if p <= max_engines)


# qpp tables

def qpp_legal(k, f1, f2):
    return tables.check_qpp(k, f1, f2)


def random_qpp(k, rng, tries=2000):
    radical = 1
    for prime in tables.prime_factors(k):
        radical *= prime
    for _ in range(tries):
        f1 = rng.randrange(1, k, 2)
        f2 = radical * rng.randrange(1, max(2, k // radical))
        if np.gcd(f1, k) == 1 and 0 < f2 < k and qpp_legal(k, f1, f2):
            return f1, f2
    raise ValueError("no legal qpp table found for K=%d" % k)


# crc as the xor of one 24-bit syndrome per set bit

_syndromes = {}


def syndromes(length, poly):
    key = (length, poly)
    if key not in _syndromes:
        table = np.zeros(length, dtype=np.int64)
        register = poly
        for position in range(length - 1, -1, -1):
            table[position] = register
            feedback = (register >> 23) & 1
            register = (register << 1) & 0xFFFFFF
            if feedback:
                register ^= poly
        _syndromes[key] = table
    return _syndromes[key]


_start_terms = {}


def start_term(length, poly, init):
    """Register after `length` zero bits from the start value, which every remainder adds."""
    key = (length, poly, init)
    if key not in _start_terms:
        _start_terms[key] = coding.crc_register(np.zeros(length, dtype=np.uint8), poly, init)
    return _start_terms[key]


def crc_pass(hard, multi_block, filler, poly_a, poly_b, init_a=None, init_b=None):
    if multi_block:
        bits, poly = hard, poly_b
        init = tables.crc_init_b() if init_b is None else init_b
    else:
        bits, poly = hard[:, filler:], poly_a
        init = tables.crc_init_a() if init_a is None else init_a
    table = syndromes(bits.shape[1], poly)
    remainder = np.bitwise_xor.reduce(np.where(bits != 0, table, 0), axis=1)
    return (remainder ^ start_term(bits.shape[1], poly, init)) == 0


# metric arithmetic
# Values stay unwrapped in int32 and only comparisons, stores and LLRs are taken modulo
# 2^bits, which gives the results of registers of that width.

class Metrics:
    def __init__(self, bits):
        self.bits = bits
        self.sign = (1 << (bits - 1)) if bits else 0

    def max(self, a, b):
        if self.sign:
            return np.where(((a - b) & self.sign) == 0, a, b)
        return np.maximum(a, b)

    def wrap(self, x):
        if self.sign:
            return ((x + self.sign) & (2 * self.sign - 1)) - self.sign
        return x

    def max8(self, x):
        x = self.max(x[..., :4], x[..., 4:])
        x = self.max(x[..., :2], x[..., 2:])
        return self.max(x[..., 0], x[..., 1])


def known_state(shape):
    metric = np.full(shape + (N_STATES,), KNOWN_OTHER, dtype=np.int32)
    metric[..., 0] = 0
    return metric


def branch_gammas(s, p):
    four = np.stack([s + p, s, p, np.zeros_like(s)], axis=-1)
    return four[..., BRANCH_GAMMA]


def forward_step(metrics, alpha, gamma):
    candidate = alpha[:, BRANCH_STATE] + gamma
    return metrics.max(candidate[:, INCOMING_A], candidate[:, INCOMING_B])


def backward_candidates(beta, gamma):
    return beta[:, BRANCH_NEXT] + gamma


def backward_step(metrics, candidate):
    return metrics.max(candidate[:, 0::2], candidate[:, 1::2])


def tail_beta(tail_sys, tail_par, rows):
    # three termination steps down from the known state at K + 3
    beta = known_state((rows,))
    for step in range(2, -1, -1):
        gamma = branch_gammas(tail_sys[:, step], tail_par[:, step])
        candidate = beta[:, BRANCH_NEXT] + gamma
        beta = candidate[:, TAIL_BRANCH]
    return beta


class KindState:
    """Metrics left by the last half-iteration of one kind, equiprobable at first."""

    def __init__(self, rows, engines, windows):
        self.alpha_in = np.zeros((rows, engines, N_STATES), dtype=np.int32)
        self.store = np.zeros((rows, engines, windows, N_STATES), dtype=np.int32)
        self.segment_end = np.zeros((rows, engines, N_STATES), dtype=np.int32)

    def take(self, rows):
        self.alpha_in = self.alpha_in[rows]
        self.store = self.store[rows]
        self.segment_end = self.segment_end[rows]


def half_iteration(s, p, tail_sys, tail_par, state, k, engines, opts, metrics):
    """One half-iteration in step order; returns L (rows, K) and updates state."""
    rows = s.shape[0]
    m = k // engines
    width = opts.window
    n_windows = -(-m // width)
    gamma = branch_gammas(s, p).reshape(rows, engines, m, 16)

    # forward, engine 0 from the known state
    alpha = state.alpha_in.copy()
    alpha[:, 0] = known_state((rows,))
    alpha = alpha.reshape(rows * engines, N_STATES)
    if opts.prologue and engines > 1:
        left = np.concatenate([gamma[:, -1:], gamma[:, :-1]], axis=1)[:, :, m - width:]
        left = left.reshape(rows * engines, width, 16)
        engine0 = (np.arange(rows * engines) % engines) == 0
        for t in range(width):
            stepped = forward_step(metrics, alpha, left[:, t])
            alpha = np.where(engine0[:, None], alpha, stepped)
    flat_gamma = gamma.reshape(rows * engines, m, 16)
    alphas = np.empty((rows * engines, n_windows * width, N_STATES), dtype=np.int32)
    handoff_at = m - width if opts.prologue else m
    handoff = None
    for t in range(m):
        if t == handoff_at:
            handoff = alpha
        alphas[:, t] = alpha
        alpha = forward_step(metrics, alpha, flat_gamma[:, t])
    if handoff is None:
        handoff = alpha
    handoff = metrics.wrap(handoff.reshape(rows, engines, N_STATES))
    alphas[:, m:] = 0
    alphas = alphas.reshape(rows * engines * n_windows, width, N_STATES)

    # window layout, padded steps leave the metric as it is
    padded = np.zeros((rows, engines, n_windows * width, 16), dtype=np.int32)
    padded[:, :, :m] = gamma
    padded = padded.reshape(rows, engines, n_windows, width, 16)
    valid = (np.arange(n_windows * width) < m).reshape(n_windows, width)

    segment_end = np.zeros((rows, engines, N_STATES), dtype=np.int32)
    segment_end[:, engines - 1] = tail_beta(tail_sys, tail_par, rows)
    if engines > 1 and opts.handoff_training:
        # right neighbour's window 0 trained from the metric at its top
        if n_windows > 1:
            beta = state.store[:, 1:, 1]
        else:
            beta = state.segment_end[:, 1:]
        beta = beta.reshape(rows * (engines - 1), N_STATES)
        right = gamma[:, 1:, :width].reshape(rows * (engines - 1), width, 16)
        for t in range(width - 1, -1, -1):
            beta = backward_step(metrics, backward_candidates(beta, right[:, t]))
        segment_end[:, :engines - 1] = beta.reshape(rows, engines - 1, N_STATES)
    elif engines > 1:
        segment_end[:, :engines - 1] = state.store[:, 1:, 0]
    state.segment_end = metrics.wrap(segment_end)

    # training over window w + 1 for every window w but the last
    start = np.empty((rows, engines, n_windows, N_STATES), dtype=np.int32)
    start[:, :, n_windows - 1] = segment_end
    if n_windows > 1:
        beta = np.empty((rows, engines, n_windows - 1, N_STATES), dtype=np.int32)
        beta[:, :, :n_windows - 2] = state.store[:, :, 2:]
        beta[:, :, n_windows - 2] = segment_end
        lanes = rows * engines * (n_windows - 1)
        beta = beta.reshape(lanes, N_STATES)
        train_gamma = padded[:, :, 1:].reshape(lanes, width, 16)
        train_valid = np.broadcast_to(valid[1:], (rows, engines, n_windows - 1, width))
        train_valid = train_valid.reshape(lanes, width)
        for t in range(width - 1, -1, -1):
            stepped = backward_step(metrics, backward_candidates(beta, train_gamma[:, t]))
            beta = np.where(train_valid[:, t, None], stepped, beta)
        start[:, :, :n_windows - 1] = beta.reshape(rows, engines, n_windows - 1, N_STATES)

    # backward and llr
    lanes = rows * engines * n_windows
    beta = start.reshape(lanes, N_STATES)
    back_gamma = padded.reshape(lanes, width, 16)
    back_valid = np.broadcast_to(valid, (rows, engines, n_windows, width)).reshape(lanes, width)
    llr = np.zeros((lanes, width), dtype=np.int32)
    for t in range(width - 1, -1, -1):
        candidate = backward_candidates(beta, back_gamma[:, t])
        total = candidate + alphas[:, t][:, BRANCH_STATE]
        llr[:, t] = metrics.wrap(metrics.max8(total[:, 0::2]) - metrics.max8(total[:, 1::2]))
        stepped = backward_step(metrics, candidate)
        beta = np.where(back_valid[:, t, None], stepped, beta)

    state.alpha_in[:, 1:] = handoff[:, :engines - 1]
    state.store = metrics.wrap(beta.reshape(rows, engines, n_windows, N_STATES))
    llr = llr.reshape(rows, engines, n_windows * width)[:, :, :m]
    return llr.reshape(rows, k)


def extrinsic(llr, s, scale, rounding):
    x = (llr - s) * scale
    if rounding == "nearest":
        value = (x + 4 - (x < 0)) >> 3
    else:
        value = x >> 3
    return np.clip(value, -EXTRINSIC_LIMIT, EXTRINSIC_LIMIT)


def decode(d0, d1, d2, f1, f2, cap=8, scale=6, early_stop=True, filler=0, multi_block=False,
           poly_a=None, poly_b=None, opts=None):
    """d-stream soft values (B, K+4), 6-bit, positive for bit 0."""
    opts = Options() if opts is None else opts
    poly_a = tables.crc_poly_a() if poly_a is None else poly_a
    poly_b = tables.crc_poly_b() if poly_b is None else poly_b
    metrics = Metrics(opts.metric_bits)
    d0 = np.atleast_2d(np.asarray(d0, dtype=np.int32))
    d1 = np.atleast_2d(np.asarray(d1, dtype=np.int32))
    d2 = np.atleast_2d(np.asarray(d2, dtype=np.int32))
    n, k = d0.shape[0], d0.shape[1] - 4
    engines = engine_count(k, opts.max_engines)
    n_windows = -(-(k // engines) // opts.window)
    pi = turbo.qpp(k, f1, f2)

    # all-zero outside the fillers
    outside = np.concatenate([d0[:, filler:], d1[:, filler:], d2], axis=1)
    all_zero = ~outside.any(axis=1)

    ys = d0[:, :k].copy()
    ys[:, :filler] = LLR_MAX
    yp1 = d1[:, :k]
    yp2 = d2[:, :k]
    (ts1, tp1), (ts2, tp2) = turbo.split_tail(d0, d1, d2, k)
    ys_int = ys[:, pi]

    kinds = [KindState(n, engines, n_windows), KindState(n, engines, n_windows)]
    ext = np.zeros((n, k), dtype=np.int32)
    hard = np.zeros((n, k), dtype=np.uint8)
    out_hard = np.zeros((n, k), dtype=np.uint8)
    iterations = np.full(n, cap, dtype=np.int64)
    halves = np.full(n, 2 * cap, dtype=np.int64)
    crc_ok = np.zeros(n, dtype=bool)
    active = np.arange(n)
    for half in range(1, 2 * cap + 1):
        natural = half % 2 == 1
        kind = kinds[0 if natural else 1]
        if natural:
            s = ys[active] + ext
            p, tail_s, tail_p = yp1[active], ts1[active], tp1[active]
        else:
            s = ys_int[active] + ext[:, pi]
            p, tail_s, tail_p = yp2[active], ts2[active], tp2[active]
        llr = half_iteration(s, p, tail_s, tail_p, kind, k, engines, opts, metrics)
        new_ext = extrinsic(llr, s, scale, opts.rounding)
        decided = (llr < 0).astype(np.uint8)
        if natural:
            ext = new_ext
            hard = decided
        else:
            ext = np.empty_like(new_ext)
            ext[:, pi] = new_ext
            hard = np.empty_like(decided)
            hard[:, pi] = decided
        passed = crc_pass(hard, multi_block, filler, poly_a, poly_b)
        if half == 2 * cap:
            out_hard[active] = hard
            crc_ok[active] = passed & ~all_zero[active]
            break
        if early_stop:
            stop = passed & ~all_zero[active]
            if stop.any():
                rows = active[stop]
                out_hard[rows] = hard[stop]
                crc_ok[rows] = True
                iterations[rows] = (half + 1) // 2
                halves[rows] = half
                keep = ~stop
                active = active[keep]
                ext = ext[keep]
                for each in kinds:
                    each.take(keep)
                if active.size == 0:
                    break
    return Result(out_hard, iterations, crc_ok, all_zero, halves)


# awgn blocks as the decoder's bler measurement draws them

def awgn_block(index, ebn0_db, seed, k=6144, qm=2):
    rng = np.random.default_rng([seed, index])
    f1, f2 = tables.qpp_params(k)
    payload = rng.integers(0, 2, k - coding.CRC_LEN, dtype=np.uint8)
    bits = np.concatenate([payload, coding.crc_bits(payload, tables.crc_poly_a())])
    streams = turbo.turbo_encode(bits, f1, f2)

    # d0, d1, d2 of each step go out together, two bits a symbol
    coded = np.stack(streams, axis=1).reshape(-1)
    rate = k / (3.0 * (k + 4))
    noise_var = 1.0 / (qm * rate * 10.0 ** (ebn0_db / 10.0))
    symbols = coding.modulate(coded, qm)
    noise = rng.normal(0.0, np.sqrt(noise_var / 2.0), (len(symbols), 2))
    received = symbols + noise[:, 0] + 1j * noise[:, 1]
    soft = coding.soft_values(coding.maxlog_llr(received, noise_var, qm))
    return bits, soft.reshape(k + 4, 3)


def bler(args):
    opts = Options(prologue=args.prologue == "on",
                   handoff_training=args.handoff_training == "on", rounding=args.rounding,
                   metric_bits=args.metric_bits, window=args.window, max_engines=args.engines)
    k = args.k
    f1, f2 = tables.qpp_params(k)
    begin = time.time()
    errors = 0
    iterations = 0
    done = 0
    while done < args.blocks:
        count = min(args.batch, args.blocks - done)
        drawn = [awgn_block(done + i, args.ebn0, args.seed, k) for i in range(count)]
        sent = np.array([bits for bits, _ in drawn])
        soft = np.array([values for _, values in drawn])
        result = decode(soft[:, :, 0], soft[:, :, 1], soft[:, :, 2], f1, f2, args.iterations,
                        args.scale, not args.no_early_stop, opts=opts)
        errors += int(np.count_nonzero((result.hard != sent).any(axis=1)))
        iterations += int(result.iterations.sum())
        done += count
        print("%d blocks, %d errors" % (done, errors), file=sys.stderr, flush=True)
    print("K=%d P=%d Eb/N0 %.2f dB seed %d cap %d scale %d/8 early stop %s prologue %s "
          "hand-off training %s rounding %s metric bits %s: %d errors in %d blocks, "
          "mean iterations %.2f, %.0f s"
          % (k, engine_count(k, opts.max_engines), args.ebn0, args.seed, args.iterations,
             args.scale, "off" if args.no_early_stop else "on", args.prologue,
             args.handoff_training, opts.rounding, opts.metric_bits or "unbounded", errors,
             done, iterations / done, time.time() - begin))


def selftest():
    failures = []
    rng = np.random.default_rng(1)
    k = 512
    rows = 3
    s = rng.integers(-158, 159, (rows, k)).astype(np.int32)
    p = rng.integers(-31, 32, (rows, k)).astype(np.int32)
    tail_sys = rng.integers(-31, 32, (rows, 3)).astype(np.int32)
    tail_par = rng.integers(-31, 32, (rows, 3)).astype(np.int32)

    # one window over the whole block is the exact max-log-map of the float model
    reference = turbo.siso(s.astype(float), p.astype(float), np.zeros((rows, k)),
                           tail_sys.astype(float), tail_par.astype(float))
    for bits in (METRIC_BITS, 0):
        opts = Options(window=k, max_engines=1, metric_bits=bits)
        llr = half_iteration(s, p, tail_sys, tail_par, KindState(rows, 1, 1), k, 1, opts,
                             Metrics(bits))
        if not np.array_equal(llr, reference):
            failures.append("full-window llr differs from turbo.siso at %s bits" % bits)

    # 12-bit modular metrics equal unbounded ones over three half-iterations at P = 16
    states = [KindState(rows, 16, 1), KindState(rows, 16, 1)]
    for _ in range(3):
        llr = [half_iteration(s, p, tail_sys, tail_par, state, k, 16, Options(metric_bits=bits),
                              Metrics(bits)) for state, bits in zip(states, (METRIC_BITS, 0))]
        if not np.array_equal(llr[0], llr[1]):
            failures.append("12-bit llr differs from unbounded metrics at P=16")

    # rounding of the extrinsic scaling, ties away from zero
    x = np.array([-13, -12, -11, -4, 0, 4, 11, 12, 13], dtype=np.int32)
    if extrinsic(x, 0, 1, "nearest").tolist() != [-2, -2, -1, -1, 0, 1, 1, 2, 2]:
        failures.append("extrinsic rounding")

    for k_test, f1, f2 in [(6144, 263, 480), (6144, 385, 384)] + tables.qpp_table()[::37]:
        if not qpp_legal(k_test, f1, f2):
            failures.append("qpp table K=%d (%d, %d) not legal" % (k_test, f1, f2))
    for failure in failures:
        print("FAIL", failure)
    print("tdec_fixed selftest: %d failures" % len(failures))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("selftest")
    run = sub.add_parser("bler")
    run.add_argument("--k", type=int, default=6144)
    run.add_argument("--ebn0", type=float, default=0.43)
    run.add_argument("--blocks", type=int, default=300)
    run.add_argument("--seed", type=int, default=6144)
    run.add_argument("--iterations", type=int, default=8)
    run.add_argument("--scale", type=int, default=6)
    run.add_argument("--no-early-stop", action="store_true")
    run.add_argument("--prologue", choices=["on", "off"], default="on")
    run.add_argument("--handoff-training", choices=["on", "off"], default="on")
    run.add_argument("--rounding", choices=["nearest", "floor"], default="nearest")
    run.add_argument("--metric-bits", type=int, default=METRIC_BITS)
    run.add_argument("--engines", type=int, default=MAX_ENGINES)
    run.add_argument("--window", type=int, default=WINDOW)
    run.add_argument("--batch", type=int, default=50)
    args = parser.parse_args()
    if args.command == "bler":
        bler(args)
    else:
        sys.exit(selftest())


if __name__ == "__main__":
    main()
