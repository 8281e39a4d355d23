#!/usr/bin/env python3
"""Rate recovery vectors for tb_rrec.

The forward bit selection is modelled from the rate matching rule of the air
format: three streams of K+4 positions, sub-block interleaving with the column
permutation, ND leading nulls, d2 offset by one position, a circular buffer of
Kw = 96R with the systematic part first and v1/v2 interlaced, start k0 = R*RV_COL[rv]
for a start column of 0 to 95, and nulls skipped. Every transmitted instance gets its
own soft value, and the expected staged sum of a position is the exact sum over its
instances. The selection of every block is also compared with the reference model.
"""
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import coding  # noqa: E402

rng = random.Random(11)
COLPERM = list(range(32))
rng.shuffle(COLPERM)
# keep a non-null column right after the column holding 31, so that the d2 null at the
# end of that column is followed by a position that must not be skipped
_i31 = COLPERM.index(31) % 31
COLPERM[COLPERM.index(31)], COLPERM[_i31] = COLPERM[_i31], 31
_i30 = COLPERM.index(30)
COLPERM[_i30], COLPERM[_i31 + 1] = COLPERM[_i31 + 1], 30
assert sorted(COLPERM) == list(range(32)) and COLPERM[COLPERM.index(31) + 1] == 30
# start column tables: systematic starts, the air format table, odd parity starts (the v2
# half for R odd) and even parity starts including both ends of the parity region
RV_TABLES = [[0, 9, 19, 31], [2, 26, 50, 74], [33, 63, 95, 47], [32, 94, 65, 81]]
assert all(0 <= col < 96 for table in RV_TABLES for col in table)


def circular_buffer(k):
    rows = -(-(k + 4) // 32)
    nd = 32 * rows - (k + 4)
    kpi = 32 * rows

    def y(stream, i):
        return None if i < nd else (stream, i - nd)

    v = [[None] * kpi for _ in range(3)]
    for kk in range(kpi):
        col, row = divmod(kk, rows)
        v[0][kk] = y(0, 32 * row + COLPERM[col])
        v[1][kk] = y(1, 32 * row + COLPERM[col])
        v[2][kk] = y(2, (COLPERM[col] + 32 * row + 1) % kpi)
    w = v[0] + [x for kk in range(kpi) for x in (v[1][kk], v[2][kk])]
    return rows, w


def select(k, start_col, e):
    rows, w = circular_buffer(k)
    kw = len(w)
    k0 = rows * start_col
    out = []
    j = 0
    while len(out) < e:
        x = w[(k0 + j) % kw]
        if x is not None:
            out.append(x)
        j += 1
    return out


def llr_value(mode):
    if mode == "sat":
        return rng.choice([-31, 31])
    return rng.randint(-31, 31)


class Job:
    def __init__(self, slot, qm, rv, k_plus, k_minus=0, c=1, c_minus=0, e_list=None,
                 mode="rand", kill_at=-1, inject=0, stall=0, table=0, withdraw=0, burst=0):
        self.slot, self.qm, self.rv, self.table = slot, qm, rv, table
        self.withdraw, self.burst = withdraw, burst
        self.k_plus, self.k_minus, self.c, self.c_minus = k_plus, k_minus, c, c_minus
        self.e_list = e_list
        self.mode, self.kill_at, self.inject, self.stall = mode, kill_at, inject, stall
        e_small = min(e_list)
        e_large = max(e_list)
        n_small = sum(1 for e in e_list if e == e_small) if e_small != e_large else c
        assert all(e == e_small for e in e_list[:n_small])
        assert all(e == e_large for e in e_list[n_small:])
        self.e_small, self.e_large, self.n_small = e_small, e_large, n_small


def idx_of_k(k):
    if k <= 512:
        return (k - 40) // 8
    if k <= 1024:
        return 60 + (k - 528) // 16
    if k <= 2048:
        return 92 + (k - 1056) // 32
    return 124 + (k - 2112) // 64


def last_group_inject(k, rv, e, qm):
    """Inject point (in groups of qm) whose first value lands in the last group of stream 0."""
    for i, (stream, t) in enumerate(select(k, RV_TABLES[0][rv], e)):
        if stream == 0 and t >= k and i % qm == 0 and i > 0:
            return i // qm
    raise ValueError("no value in the last group")


def main():
    out = Path(sys.argv[1])
    jobs = []
    slot = 1
    # every rv for K = 40, 1,056 and 6,080, with the E of a mid and a low code rate
    for k in (40, 1056, 6080):
        for rv in range(4):
            for qm, e in ((2, 3 * (k + 4) // 2 // 2 * 2), (4, 4 * (((k + 4) * 3 + 200) // 4))):
                jobs.append(Job(slot % 60 + 1, qm, rv, k, e_list=[e], stall=rv % 2))
                slot += 1
    # R = 3, where positions three apart can share a staging macro and the second lane waits
    for rv in range(4):
        jobs.append(Job(44 + rv, 4, rv, 88, e_list=[4 * (3 * 92 + 40)], stall=0))
    # small ND (K = 56 and 120 have four nulls per stream)
    for k in (56, 120):
        for rv in range(4):
            jobs.append(Job(20 + rv, 2, rv, k, e_list=[2 * (3 * (k + 4) + 7)], stall=1))
    # longer than the circular buffer, with saturated values up to the repetition limit
    jobs.append(Job(61, 2, 1, 40, e_list=[96 * 44], mode="sat"))
    jobs.append(Job(62, 8, 3, 1056, e_list=[8 * ((3 * 1060 * 5) // 8)]))
    # back to back through both slots: large, small, large retransmission, and a mixed job
    jobs.append(Job(3, 6, 0, 6144, e_list=[6 * 1500]))
    jobs.append(Job(4, 2, 1, 40, e_list=[200]))
    jobs.append(Job(5, 4, 2, 6144, e_list=[4 * 5000]))
    jobs.append(Job(6, 2, 3, 6144, k_minus=6080, c=4, c_minus=2, e_list=[4000, 4000, 4002, 4002]))
    jobs.append(Job(7, 6, 2, 48, k_minus=40, c=3, c_minus=1, e_list=[600, 600, 606]))
    # killed while accumulating, then a job that must not see its sums
    jobs.append(Job(40, 2, 0, 6144, e_list=[12000], kill_at=7000))
    jobs.append(Job(8, 2, 0, 6144, e_list=[3000]))
    # killed while its first block drains and its second accumulates (kill_at -2)
    jobs.append(Job(42, 4, 2, 1056, c=2, e_list=[3000, 3000], kill_at=-2, stall=1))
    jobs.append(Job(10, 4, 3, 1056, c=2, e_list=[3000, 3000]))
    # parity flipped on the first write of a job; the testbench kills it on the error
    jobs.append(Job(41, 2, 1, 1056, e_list=[4000], inject=1))
    jobs.append(Job(9, 2, 1, 1056, e_list=[4000], stall=1))
    # parity flipped on a write in row 10, which only the drain reads again; the testbench
    # answers with a late kill, and the drain must hold the beat it shows until then
    jobs.append(Job(43, 2, 0, 1056, e_list=[3000], inject=5))
    # the air format table at every rv, R even (K = 40, 1,056) and R odd (K = 64, 1,024, 6,080)
    for k in (40, 64, 1024, 1056, 6080):
        for rv in range(4):
            for qm, e in ((2, 3 * (k + 4) // 2 // 2 * 2), (4, 4 * (((k + 4) * 3 + 200) // 4))):
                jobs.append(Job(slot % 60 + 1, qm, rv, k, e_list=[e], stall=rv % 2, table=1))
                slot += 1
    # odd and even parity start columns, R even (K = 40, 120, 1,056) and odd (K = 64, 1,024,
    # 6,144), with a short E that stops before the buffer wraps and a long one that wraps
    for table in (2, 3):
        for k in (40, 64, 120, 1024, 1056, 6144):
            for rv in range(4):
                for qm, e in ((2, (k + 4) // 2 * 2), (6, 6 * (((k + 4) * 3 + 100) // 6))):
                    jobs.append(Job(slot % 60 + 1, qm, rv, k, e_list=[e], stall=(rv + table) % 2,
                                    table=table))
                    slot += 1
    # a drain parity error with the output ready throughout (stall 2): the beat already formed
    # may be taken, then nothing leaves until the kill
    jobs.append(Job(45, 2, 0, 1056, e_list=[3000], inject=5, stall=2))
    # a parity error in the last row, which holds the last beat, so no beat of that row leaves
    jobs.append(Job(46, 2, 0, 1056, e_list=[3000], inject=last_group_inject(1056, 0, 3000, 2)))
    # the next job is killed in the cycle the drain of its predecessor finds the error
    jobs.append(Job(47, 2, 0, 1056, e_list=[3000], inject=5))
    jobs.append(Job(48, 2, 1, 1056, e_list=[3000], kill_at=-3))
    # R = 33 and R = 34 blocks of one job, back to back through both slots
    jobs.append(Job(11, 2, 2, 1056, k_minus=1024, c=3, c_minus=1, e_list=[3000, 3000, 3002],
                    table=2))
    jobs.append(Job(12, 4, 0, 64, k_minus=56, c=2, c_minus=1, e_list=[300, 300], table=2))
    # killed as soon as it is accepted, while it still waits behind the job before it
    jobs.append(Job(13, 6, 1, 6144, e_list=[6 * 3000], table=2))
    jobs.append(Job(49, 2, 0, 1056, e_list=[3000], kill_at=0, table=2))
    # killed while its full block waits behind the slow drain of the job before it (kill_at -4)
    jobs.append(Job(14, 2, 2, 6144, e_list=[2 * 4000], stall=1, table=2))
    jobs.append(Job(50, 2, 0, 40, e_list=[200], kill_at=-4, stall=1, table=2))
    # PARITY_INJECT withdrawn before the job (withdraw 1), withdrawn and armed again (2), and
    # armed part way through and withdrawn in the pause before the next write (3)
    jobs.append(Job(51, 2, 0, 1056, e_list=[3000], withdraw=1, table=2))
    jobs.append(Job(52, 2, 1, 1056, e_list=[3000], inject=1, withdraw=2, table=2))
    jobs.append(Job(53, 4, 2, 1056, e_list=[4 * 800], withdraw=3, table=2))

    # Small jobs offered back to back while the soft values of the first are held, placed last.
    # The first is killed part way through its block (burst 3), queued jobs at the head, in the
    # middle and at the tail are killed (burst 2), the middle slot takes a new job once it is
    # free again (burst 4), and one queued job is killed in the cycle in which the job after the
    # first leaves the queue (burst 5).
    n_burst = 60
    burst_rng = random.Random(17)
    for b in range(n_burst + 1):
        k = burst_rng.choice((40, 64, 104))
        e = burst_rng.choice((288, 576))
        if b == 0:
            kind, kill_at = 3, 100
        elif b in (1, n_burst // 2, n_burst - 1):
            kind, kill_at = 2, -5
        elif b == n_burst:
            kind, kill_at = 4, -1
        elif b == 45:
            kind, kill_at = 5, -5
        else:
            kind, kill_at = 1, -1
        slot = n_burst // 2 if b == n_burst else b
        jobs.append(Job(slot, 2, burst_rng.randrange(4), k, e_list=[e], kill_at=kill_at,
                        burst=kind))

    with open(out / "rrec_jobs.txt", "w") as fj, open(out / "rrec_llr.txt", "w") as fl, \
            open(out / "rrec_expect.txt", "w") as fe:
        nblocks = 0
        for job in jobs:
            total = sum(job.e_list)
            assert total % job.qm == 0
            fj.write(" ".join(str(v) for v in (
                job.slot, job.qm, job.rv, job.c, job.c_minus, job.k_plus, job.k_minus,
                idx_of_k(job.k_plus), idx_of_k(job.k_minus) if job.k_minus else 0,
                job.e_small, job.e_large, job.n_small, total, job.kill_at, job.inject,
                job.stall, job.table, job.withdraw, job.burst)) + "\n")
            for r in range(job.c):
                k = job.k_minus if r < job.c_minus else job.k_plus
                e = job.e_list[r]
                assert e <= 96 * (k + 4)
                sums = [[0] * (k + 4) for _ in range(3)]
                selection = select(k, RV_TABLES[job.table][job.rv], e)
                reference = coding.selection_map(k, e, job.rv, COLPERM, RV_TABLES[job.table])
                assert [stream * (k + 4) + t for stream, t in selection] == reference.tolist()
                for stream, t in selection:
                    v = llr_value(job.mode)
                    sums[stream][t] += v
                    fl.write(f"{v & 63}\n")
                if job.kill_at == -1 and not job.inject:
                    nblocks += 1
                    fe.write(f"B {job.slot} {r} {k} {int(r == job.c - 1)}\n")
                    for t in range(k + 4):
                        fe.write(f"{sums[0][t]} {sums[1][t]} {sums[2][t]}\n")
    with open(out / "rrec_tables.txt", "w") as ft:
        ft.write(" ".join(str(v) for v in COLPERM) + "\n")
        for table in RV_TABLES:
            ft.write(" ".join(str(v) for v in table) + "\n")
    print(f"gen.py: {len(jobs)} jobs, {nblocks} checked code blocks, "
          f"{sum(sum(job.e_list) for job in jobs)} soft values")


if __name__ == "__main__":
    main()
