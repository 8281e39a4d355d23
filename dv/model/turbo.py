import numpy as np

N_STATES = 8


def qpp(k, f1, f2):
    i = np.arange(k, dtype=np.int64)
    return (f1 * i + f2 * ((i * i) % k)) % k


# trellis, state = 4*s1 + 2*s2 + s3 with s1 the newest register

def _trellis():
    next_state = np.zeros((N_STATES, 2), dtype=np.int64)
    parity = np.zeros((N_STATES, 2), dtype=np.int64)
    for state in range(N_STATES):
        s1, s2, s3 = (state >> 2) & 1, (state >> 1) & 1, state & 1
        for u in range(2):
            a = u ^ s2 ^ s3
            parity[state, u] = a ^ s1 ^ s3
            next_state[state, u] = (a << 2) | (s1 << 1) | s2
    return next_state, parity


NEXT_STATE, PARITY = _trellis()

# branch b = 2*state + u
BRANCH_STATE = np.repeat(np.arange(N_STATES), 2)
BRANCH_INPUT = np.tile(np.arange(2), N_STATES)
BRANCH_NEXT = NEXT_STATE.reshape(-1)
BRANCH_SIGN_U = 1.0 - 2.0 * BRANCH_INPUT
BRANCH_SIGN_P = 1.0 - 2.0 * PARITY.reshape(-1)
# tail steps allow only the branch whose feedback bit is zero
BRANCH_TAIL_OK = np.array([((s >> 1) & 1) ^ (s & 1) == u
                           for s, u in zip(BRANCH_STATE, BRANCH_INPUT)])

# the two branches entering each state
INCOMING = np.zeros((N_STATES, 2), dtype=np.int64)
for _next in range(N_STATES):
    INCOMING[_next] = np.nonzero(BRANCH_NEXT == _next)[0]


def rsc_encode(bits):
    state = 0
    parity = np.zeros(len(bits), dtype=np.uint8)
    for i, u in enumerate(bits):
        parity[i] = PARITY[state, u]
        state = NEXT_STATE[state, u]
    tail_x = []
    tail_z = []
    for _ in range(3):
        u = ((state >> 1) & 1) ^ (state & 1)
        tail_x.append(u)
        tail_z.append(PARITY[state, u])
        state = NEXT_STATE[state, u]
    assert state == 0
    return parity, tail_x, tail_z


def turbo_encode(bits, f1, f2):
    bits = np.asarray(bits, dtype=np.uint8)
    k = len(bits)
    pi = qpp(k, f1, f2)
    z1, x1, t1 = rsc_encode(bits)
    z2, x2, t2 = rsc_encode(bits[pi])
    d0 = np.zeros(k + 4, dtype=np.uint8)
    d1 = np.zeros(k + 4, dtype=np.uint8)
    d2 = np.zeros(k + 4, dtype=np.uint8)
    d0[:k] = bits
    d1[:k] = z1
    d2[:k] = z2

    # tail arrangement
    d0[k:] = [x1[0], t1[1], x2[0], t2[1]]
    d1[k:] = [t1[0], x1[2], t2[0], x2[2]]
    d2[k:] = [x1[1], t1[2], x2[1], t2[2]]
    return d0, d1, d2


def split_tail(l0, l1, l2, k):
    # per encoder: systematic and parity LLRs of the three tail steps
    sys1 = np.stack([l0[..., k], l2[..., k], l1[..., k + 1]], axis=-1)
    par1 = np.stack([l1[..., k], l0[..., k + 1], l2[..., k + 1]], axis=-1)
    sys2 = np.stack([l0[..., k + 2], l2[..., k + 2], l1[..., k + 3]], axis=-1)
    par2 = np.stack([l1[..., k + 2], l0[..., k + 3], l2[..., k + 3]], axis=-1)
    return (sys1, par1), (sys2, par2)


def _gamma(systematic, parity):
    return 0.5 * (systematic[..., None] * BRANCH_SIGN_U + parity[..., None] * BRANCH_SIGN_P)


def siso(systematic, parity, apriori, tail_sys, tail_par):
    # max-log-MAP over a batch (n, k); returns a-posteriori LLRs (n, k)
    n, k = systematic.shape
    gamma = _gamma(systematic + apriori, parity)
    gamma_tail = np.where(BRANCH_TAIL_OK, _gamma(tail_sys, tail_par), -np.inf)

    alpha = np.empty((n, k + 1, N_STATES))
    alpha[:, 0] = -np.inf
    alpha[:, 0, 0] = 0.0
    for t in range(k):
        cand = alpha[:, t, BRANCH_STATE] + gamma[:, t]
        row = np.maximum(cand[:, INCOMING[:, 0]], cand[:, INCOMING[:, 1]])
        alpha[:, t + 1] = row - row[:, :1]

    beta_next = np.full((n, N_STATES), -np.inf)
    beta_next[:, 0] = 0.0
    for t in range(2, -1, -1):
        beta_next = _beta_step(beta_next, gamma_tail[:, t])
    beta = np.empty((n, k + 1, N_STATES))
    beta[:, k] = beta_next
    for t in range(k - 1, -1, -1):
        beta[:, t] = _beta_step(beta[:, t + 1], gamma[:, t])

    metric = alpha[:, :k, BRANCH_STATE] + gamma + beta[:, 1:, BRANCH_NEXT]
    best0 = metric[:, :, BRANCH_INPUT == 0].max(axis=2)
    best1 = metric[:, :, BRANCH_INPUT == 1].max(axis=2)
    return best0 - best1


def _beta_step(beta_next, gamma_t):
    cand = beta_next[:, BRANCH_NEXT] + gamma_t
    row = np.maximum(cand[:, 0::2], cand[:, 1::2])
    top = row.max(axis=1, keepdims=True)
    return row - top


def maxlog_decode(l0, l1, l2, f1, f2, iterations, ext_scale=0.75, crc_check=None):
    """d-stream LLRs (positive = bit 0), one block (K+4,) or a batch (n, K+4)."""
    single = np.ndim(l0) == 1
    l0 = np.atleast_2d(np.asarray(l0, dtype=float))
    l1 = np.atleast_2d(np.asarray(l1, dtype=float))
    l2 = np.atleast_2d(np.asarray(l2, dtype=float))
    n = l0.shape[0]
    k = l0.shape[1] - 4
    pi = qpp(k, f1, f2)
    (ts1, tp1), (ts2, tp2) = split_tail(l0, l1, l2, k)
    systematic = l0[:, :k]
    systematic_int = systematic[:, pi]

    apriori1 = np.zeros((n, k))
    hard = np.zeros((n, k), dtype=np.uint8)
    runs = np.zeros(n, dtype=int)
    active = np.ones(n, dtype=bool)
    for iteration in range(1, iterations + 1):
        rows = np.nonzero(active)[0]
        app1 = siso(systematic[rows], l1[rows, :k], apriori1[rows], ts1[rows], tp1[rows])
        extrinsic1 = ext_scale * (app1 - systematic[rows] - apriori1[rows])
        apriori2 = extrinsic1[:, pi]
        app2 = siso(systematic_int[rows], l2[rows, :k], apriori2, ts2[rows], tp2[rows])
        extrinsic2 = ext_scale * (app2 - systematic_int[rows] - apriori2)
        apriori1[rows[:, None], pi[None, :]] = extrinsic2
        posterior = np.empty_like(app2)
        posterior[:, pi] = app2
        hard[rows] = (posterior < 0).astype(np.uint8)
        runs[rows] = iteration
        if crc_check is not None:
            for row in rows:
                if crc_check(hard[row]):
                    active[row] = False
            if not active.any():
                break
    if single:
        return hard[0], int(runs[0])
    return hard, runs
