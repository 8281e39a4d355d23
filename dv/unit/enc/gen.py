#!/usr/bin/env python3
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import coding  # noqa: E402
import tables  # noqa: E402
import turbo  # noqa: E402

SEED = 0x454E43
QM = {0: 2, 1: 4, 2: 6, 3: 8}
IN_BASE = 0x10_0000_0000
OUT_BASE = 0x20_0000_0000
K_PERF = 6144
# kill codes below this one count cycles of waiting in the encoder queue
KILL_WAITED = -100
ENTRY_LIMIT = 1 << 13

# table entries raised by multiples of K for the jobs of the second phase, K: (reduced entry or
# None for the default, the multiples added to f1 and f2), "max" the largest that fits 13 bits
RAISED = {
    40: (None, "max", "max"),
    256: (None, 0, "max"),
    1024: (None, "max", 1),
    3008: (None, 0, 1),
    3072: (None, 1, 0),
    3264: (None, 1, 1),
    3328: (None, "max", "max"),
    6144: ((263, 480), 1, 1),
}

# job kinds
NORMAL, READ_ERROR, WRITE_ERROR, KILL, PERF = range(5)

# phases: random memory on the normal table, random memory on the raised table, and a memory
# without backpressure at a fixed latency on the normal table
MAIN, RAISED_TABLE, STEADY = range(3)

# where a kill at a fixed delay must find the job's block, anywhere or waiting behind another job's
# block in the encoder queue or the selection queue
ANYWHERE, ENCODER_QUEUE, SELECTION_QUEUE = range(3)


def allocations():
    def smooth(m):
        for p in (2, 3, 5):
            while m % p == 0:
                m //= p
        return m == 1
    return [m for m in range(1, 101) if smooth(m)]


def segment_or_none(tb, mod, m):
    try:
        seg = coding.segment(tb, QM[mod], m)
    except ValueError:
        return None
    if seg.num_cb > 32:
        return None
    for r in range(seg.num_cb):
        if seg.e[r] > 96 * (seg.sizes[r] + 4):
            return None
    return seg


def closest_allocation(tb, target, rng):
    """(mod, m) whose largest E_r is nearest the target, among legal ones."""
    best = None
    for mod in range(4):
        for m in allocations():
            seg = segment_or_none(tb, mod, m)
            if seg is None:
                continue
            score = abs(max(seg.e) - target) + rng.random()
            if best is None or score < best[0]:
                best = (score, mod, m)
    return best[1], best[2]


def near_buffer_cases():
    """E_r one step below and one step above 3(K+4) for some code block."""
    below, above = None, None
    for mod in range(4):
        for m in allocations():
            for c in (1, 2, 3):
                base = 6120 * (c - 1)
                for tb in range(max(8, base), base + 6144, 8):
                    seg = segment_or_none(tb, mod, m)
                    if seg is None or seg.num_cb != c:
                        continue
                    for r in range(c):
                        limit = 3 * (seg.sizes[r] + 4)
                        gap = seg.e[r] - limit
                        if -16 <= gap < 0 and below is None:
                            below = (tb, mod, m)
                        if 0 < gap <= 16 and above is None:
                            above = (tb, mod, m)
                    if below and above:
                        return below, above
    return below, above


def add_groups(jobs, groups, phase, **extra):
    """Jobs of groups that each start from an idle unit, numbered from 1."""
    for group, entries in enumerate(groups, start=1):
        for tb, mod, m, rv, kill_after, queue in entries:
            jobs.append(dict(kind=KILL if kill_after else NORMAL, tb=tb, mod=mod, m=m, rv=rv,
                             kill_after=kill_after, queue=queue, phase=phase, group=group,
                             **extra))


def raised_table():
    table = {k: tuple(tables.qpp_params(k)) for k in tables.block_sizes()}
    for k, (reduced, f1_multiple, f2_multiple) in RAISED.items():
        reduced = table[k] if reduced is None else reduced
        entry = []
        for f, multiple in zip(reduced, (f1_multiple, f2_multiple)):
            if multiple == "max":
                multiple = (ENTRY_LIMIT - 1 - f) // k
            entry.append(f + multiple * k)
        assert tables.check_qpp(k, *reduced) and k <= max(entry) < ENTRY_LIMIT
        assert (turbo.qpp(k, *entry) == turbo.qpp(k, *reduced)).all()
        table[k] = tuple(entry)
    return table


def encode(tb_bits, qm, num_rb, rv, perm, rv_col, table):
    """The model's transport block encode with the qpp entries of the table."""
    seg = coding.segment(len(tb_bits), qm, num_rb)
    out = []
    for r, block in enumerate(coding.code_blocks(tb_bits)):
        streams = turbo.turbo_encode(block, *table[len(block)])
        out.append(coding.rate_match(streams, seg.e[r], rv, perm, rv_col))
    return np.concatenate(out), seg


def main():
    out = sys.argv[1]
    rng = random.Random(SEED)
    sizes = tables.block_sizes()
    perm = list(range(32))
    rng.shuffle(perm)
    # a systematic column, odd parity columns and the last column
    rv_col = [2, 33, 62, 95]

    jobs = []

    # every block size once with C = 1 and no fillers, E_r spread around the buffer size
    for i, k in enumerate(sizes):
        ratio = [0.45, 0.9, 1.1, 2.5][i % 4]
        mod, m = closest_allocation(k - 24, ratio * 3 * (k + 4), rng)
        jobs.append(dict(kind=NORMAL, tb=k - 24, mod=mod, m=m, rv=(i // 4) % 4))

    # fillers, K = 40 included, and several code blocks
    for tb in (8, 96, 1000, 1008, 6200, 9000, 12000, 20000, 33000):
        mod, m = closest_allocation(tb, rng.choice([0.6, 1.5]) * 3 * 6148, rng)
        jobs.append(dict(kind=NORMAL, tb=tb, mod=mod, m=m, rv=rng.randrange(4)))
    below, above = near_buffer_cases()
    for case in (below, above):
        if case is None:
            print("gen: no near-buffer case found")
            sys.exit(1)
        for rv in range(4):
            jobs.append(dict(kind=NORMAL, tb=case[0], mod=case[1], m=case[2], rv=rv))

    # bus errors and a kill between normal jobs
    jobs.append(dict(kind=READ_ERROR, tb=30000, mod=2, m=100, rv=0, error_at=40))
    jobs.append(dict(kind=READ_ERROR, tb=9000, mod=1, m=50, rv=3, error_at=1))
    jobs.append(dict(kind=NORMAL, tb=4000, mod=1, m=20, rv=1))
    jobs.append(dict(kind=WRITE_ERROR, tb=20000, mod=2, m=100, rv=2, error_at=3))
    jobs.append(dict(kind=NORMAL, tb=3000, mod=0, m=30, rv=3))
    jobs.append(dict(kind=WRITE_ERROR, tb=600, mod=0, m=4, rv=1, error_at=-1))
    jobs.append(dict(kind=KILL, tb=40000, mod=2, m=100, rv=1, kill_after=4500))
    jobs.append(dict(kind=KILL, tb=6000, mod=2, m=100, rv=2, kill_after=-3))
    jobs.append(dict(kind=KILL, tb=30000, mod=1, m=100, rv=0, kill_after=-4))
    jobs.append(dict(kind=KILL, tb=2000, mod=0, m=10, rv=1, kill_after=-5))
    jobs.append(dict(kind=READ_ERROR, tb=12000, mod=2, m=40, rv=2, error_at=2, kill_after=-6))
    jobs.append(dict(kind=NORMAL, tb=6120 * 2 - 24, mod=3, m=100, rv=1))
    jobs.append(dict(kind=KILL, tb=1000, mod=0, m=5, rv=3, kill_after=-7))
    jobs.append(dict(kind=NORMAL, tb=1504, mod=1, m=6, rv=0))
    jobs.append(dict(kind=NORMAL, tb=5000, mod=3, m=50, rv=0))

    # kills of a job whose block waits behind a block of the job before it, in the encoder
    # queue (-1) or the selection queue (-2)
    for mode in (-1, -2):
        jobs.append(dict(kind=NORMAL, tb=6120 * 2 - 24, mod=3, m=100, rv=3))
        jobs.append(dict(kind=KILL, tb=400, mod=0, m=2, rv=0, kill_after=mode))
        jobs.append(dict(kind=NORMAL, tb=800, mod=1, m=3, rv=2))

    # kills once the killed block has waited 1 to 9 cycles in the encoder queue, while the entry
    # of its K is looked up and reduced, and the block behind it lands in the freed buffer
    for waited in (1, 2, 4, 6, 9):
        jobs.append(dict(kind=NORMAL, tb=6120 * 2 - 24, mod=3, m=100, rv=3))
        jobs.append(dict(kind=KILL, tb=400, mod=0, m=2, rv=0, kill_after=KILL_WAITED - waited))
        jobs.append(dict(kind=NORMAL, tb=800, mod=1, m=3, rv=2))

    # the same queue cases killed at fixed delays after the take, which need no probe and so run
    # in the netlist build too; here they come before the killed job's read is issued (40), while
    # it is under way (100) and after its beats are back behind those of the job before it (200)
    for delay in (40, 100, 200):
        jobs.append(dict(kind=NORMAL, tb=6120 * 2 - 24, mod=3, m=100, rv=3))
        jobs.append(dict(kind=KILL, tb=400, mod=0, m=2, rv=0, kill_after=delay))
        jobs.append(dict(kind=NORMAL, tb=800, mod=1, m=3, rv=2))

    # C = 7, which never divides 144 M, so the last code block takes the larger E
    jobs.append(dict(kind=NORMAL, tb=40000, mod=2, m=100, rv=2))

    # back-to-back K = 6144 blocks, at rate about 1/2 and with repetition
    jobs.append(dict(kind=PERF, tb=6120 * 8 - 24, mod=2, m=100, rv=0))
    jobs.append(dict(kind=PERF, tb=6120 * 4 - 24, mod=3, m=100, rv=2))

    # second phase, on the table with raised entries
    table = raised_table()
    for tb, mod, m, rv in ((16, 0, 1, 0), (232, 0, 4, 1), (1000, 1, 10, 2), (2984, 1, 16, 0),
                           (3000, 1, 16, 0), (6504, 0, 50, 3), (6120, 2, 50, 1),
                           (6120 * 2 - 24, 3, 100, 2)):
        jobs.append(dict(kind=NORMAL, tb=tb, mod=mod, m=m, rv=rv, table=table,
                         phase=RAISED_TABLE))
    jobs.append(dict(kind=PERF, tb=6120 * 4 - 24, mod=3, m=100, rv=2, table=table,
                     phase=RAISED_TABLE))

    # each group below starts from an idle unit, so the delay of a kill after its job's take finds
    # the killed block in the same queue in both builds. The delays lie inside the waits seen on
    # the RTL, about 900 to 4,000 cycles after the take in the encoder queue and 4,500 to 9,000
    # in the selection queue, and the RTL build checks the queue at each kill.
    # a job is (tb, mod, m, rv, kill delay, queue)
    groups = [
        # a running K = 6144 block, the killed block waiting behind it and a block of another K
        # from another slot in its place, larger than the killed one and then smaller than a
        # killed block of the running block's K
        [(6120, 2, 12, 0, 0, ANYWHERE), (400, 0, 2, 0, 1500, ENCODER_QUEUE),
         (6120, 1, 20, 1, 0, ANYWHERE)],
        [(6120, 2, 12, 3, 0, ANYWHERE), (6120, 1, 20, 2, 2500, ENCODER_QUEUE),
         (16, 0, 1, 1, 0, ANYWHERE)],
        # a kill late in the wait, so the K = 3072 block is filled after the running block ends
        [(6120, 2, 12, 1, 0, ANYWHERE), (2000, 1, 8, 3, 3850, ENCODER_QUEUE),
         (3000, 1, 16, 2, 0, ANYWHERE)],
        # selection queue, behind a block of 57,600 bits
        [(6120, 3, 50, 2, 0, ANYWHERE), (1000, 1, 10, 0, 6000, SELECTION_QUEUE),
         (4000, 1, 20, 3, 0, ANYWHERE)],
        # blocks of 256 and 40 bits behind a K = 6144 block, each queued while the one before runs
        [(6120, 2, 12, 0, 0, ANYWHERE), (232, 0, 4, 1, 0, ANYWHERE), (16, 0, 1, 2, 0, ANYWHERE),
         (6120, 1, 20, 3, 0, ANYWHERE)],
    ]
    raised_groups = [
        [(6120, 2, 12, 0, 0, ANYWHERE), (3304, 1, 16, 1, 2000, ENCODER_QUEUE),
         (16, 0, 1, 2, 0, ANYWHERE)],
        [(6120, 2, 12, 2, 0, ANYWHERE), (232, 0, 4, 3, 2500, ENCODER_QUEUE),
         (3048, 1, 16, 0, 0, ANYWHERE)],
        [(6120, 2, 12, 1, 0, ANYWHERE), (232, 0, 4, 2, 0, ANYWHERE), (16, 0, 1, 3, 0, ANYWHERE),
         (1000, 1, 10, 0, 0, ANYWHERE)],
    ]
    add_groups(jobs, raised_groups, RAISED_TABLE, table=table)

    # third phase, the period from the done of a K = 6144 job to the done of the next one alike,
    # at 10,800 and at 28,800 selected bits a block, then the groups on the normal table
    for tb, mod, rv in ((6120 * 8 - 24, 2, 0), (6120 * 4 - 24, 3, 2)):
        for _ in range(2):
            jobs.append(dict(kind=PERF, tb=tb, mod=mod, m=100, rv=rv, phase=STEADY, align=True))
    add_groups(jobs, groups, STEADY)

    in_bytes = bytearray()
    exp_bytes = bytearray()
    lines = []
    in_addr = IN_BASE
    out_addr = OUT_BASE
    for n, job in enumerate(jobs):
        tb = job["tb"]
        if tb % 8 != 0:
            print(f"gen: job {n} has a transport block of {tb} bits, not whole bytes")
            sys.exit(1)
        seg = segment_or_none(tb, job["mod"], job["m"])
        if seg is None:
            print(f"gen: job {n} has no legal segmentation")
            sys.exit(1)
        if job["kind"] == PERF and (seg.k_plus != K_PERF or seg.c_minus != 0 or seg.filler != 0):
            print(f"gen: perf job {n} is not all K = {K_PERF}")
            sys.exit(1)
        bits = np.array([rng.getrandbits(1) for _ in range(tb)], dtype=np.uint8)
        if "table" in job:
            coded, _ = encode(bits, QM[job["mod"]], job["m"], job["rv"], perm, rv_col, job["table"])
        else:
            coded, _ = coding.encode_tb(bits, QM[job["mod"]], job["m"], job["rv"], perm, rv_col)
        tb_data = np.packbits(bits).tobytes()
        out_data = np.packbits(coded).tobytes()
        gamma = (144 * job["m"]) % seg.num_cb
        k_idx = {k: i for i, k in enumerate(sizes)}
        in_addr += 32 * rng.randrange(0, 16)
        out_addr += 32 * rng.randrange(0, 16)
        if job.get("align"):
            # the same bursts for every job of the period measurement
            in_addr = (in_addr + 4095) // 4096 * 4096
            out_addr = (out_addr + 4095) // 4096 * 4096
        if job.get("kill_after") == -3:
            # a one-beat first burst, so the second can be queued behind its held aw
            out_addr = (out_addr + 511) // 512 * 512 + 480
        fields = [
            job["kind"], tb, in_addr, out_addr, job["rv"], seg.num_cb, seg.c_minus, seg.k_plus,
            seg.k_minus, k_idx[seg.k_plus], k_idx.get(seg.k_minus, 0), seg.filler,
            seg.e[0], seg.e[-1], seg.num_cb - gamma, len(in_bytes), len(tb_data),
            len(exp_bytes), len(out_data), job.get("error_at", 0), job.get("kill_after", 0),
            job.get("phase", MAIN), job.get("group", 0), job.get("queue", ANYWHERE),
        ]
        lines.append(" ".join(str(v) for v in fields))
        in_bytes += tb_data
        exp_bytes += out_data
        in_addr += (len(tb_data) + 31) // 32 * 32 + 64
        out_addr += (len(out_data) + 31) // 32 * 32 + 64

    with open(os.path.join(out, "jobs.txt"), "w") as f:
        f.write(f"{len(jobs)}\n")
        f.write("\n".join(lines) + "\n")
    with open(os.path.join(out, "tables.txt"), "w") as f:
        for k in sizes:
            f1, f2 = tables.qpp_params(k)
            f.write(f"{f1} {f2}\n")
        f.write(" ".join(str(p) for p in perm) + "\n")
        f.write(" ".join(str(c) for c in rv_col) + "\n")
        f.write(f"{tables.crc_poly_a()} {tables.crc_poly_b()}\n")
    with open(os.path.join(out, "raised.txt"), "w") as f:
        for k in sizes:
            f.write("%d %d\n" % table[k])
    for name, data in (("in.hex", in_bytes), ("exp.hex", exp_bytes)):
        with open(os.path.join(out, name), "w") as f:
            f.write("\n".join(f"{b:02x}" for b in data) + "\n")
    raised = sum(job.get("phase") == RAISED_TABLE for job in jobs)
    steady = sum(job.get("phase") == STEADY for job in jobs)
    print(f"gen: {len(jobs)} jobs, {raised} of them on the raised table and {steady} on the memory "
          f"without backpressure, {len(in_bytes)} input bytes, {len(exp_bytes)} output bytes")


if __name__ == "__main__":
    main()
