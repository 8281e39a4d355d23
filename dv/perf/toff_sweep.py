#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import air  # noqa: E402
import mkcase  # noqa: E402
import rx  # noqa: E402

CARRIERS = 4
LOADED = 4
SAMPLE_PERIOD = 6
JOBS_PER_SUBFRAME = 8
LEGAL = [m for m in range(1, 101) if air.is_legal_num_rb(m)]
SMALL = (1, 1, 1, 2, 2, 3, 4, 5, 6, 8)
LARGE = [m for m in LEGAL if m > 8]
RUN_ARGS = ("+verilator+rand+reset+2", "+verilator+seed+1")


def carrier_layouts(rng, large):
    """One large job and small ones up to 100 resource blocks and eight jobs."""
    layout = [large]
    small = list(rng.permutation(SMALL))
    while small and len(layout) < JOBS_PER_SUBFRAME:
        m = small.pop()
        if sum(layout) + m <= 100:
            layout.append(int(m))
    return [int(m) for m in rng.permutation(layout)]


def build(index, seed, levels_db):
    """Clean QPSK jobs of every size on four carriers; level and phase drawn per subframe."""
    rng = np.random.default_rng(seed)
    b = mkcase.CaseBuilder("toff_sweep_%d" % index, seed)
    b.params["SAMPLE_PERIOD"] = SAMPLE_PERIOD

    # carriers 0 and 1 undelayed, 2 and 3 a few samples late; 1 and 3 with the cases' noise
    delays = [0, 0] + [int(d) for d in rng.integers(1, 9, 2)]
    for carrier in range(CARRIERS):
        snr = mkcase.SNR_DB if carrier % 2 else None
        channel = air.Channel(((0, 1.0),), delay=delays[carrier], snr_db=snr,
                              seed=seed * CARRIERS + carrier)
        b.add_carrier(carrier, int(rng.integers(0, 1024)), LOADED + 1, channel)

    # the large sizes in turn over the cases, one for each carrier and subframe
    fillers = LOADED * CARRIERS
    large = [LARGE[(index * fillers + k) % len(LARGE)] for k in range(fillers)]
    info = {}
    levels = {}
    for stream in range(1, LOADED + 1):
        for carrier in range(CARRIERS):
            layout = carrier_layouts(rng, large.pop())
            start = int(rng.integers(0, 101 - sum(layout)))
            level = float(rng.uniform(*levels_db))
            for m in layout:
                count = len(b.entries)
                n_zc = air.largest_prime_below(12 * m)
                desc = rx.Descriptor(carrier=carrier, ndi=(count // 64) % 2, harq_proc=count % 64,
                                     seed_idx=count % 16, rb_start=start, num_rb=m,
                                     zc_root=int(rng.integers(1, n_zc)),
                                     n_cs=int(rng.integers(0, 12)),
                                     tb_size=8 * max(1, (48 * m - 24) // 8))
                b.post(desc, after_sf=stream, stream_index=stream)
                info[count] = (m, level, delays[carrier])
                start += m
            levels[carrier, stream] = level

    for entry in b.entries:
        b.transmit(entry)
    for (carrier, stream), level in levels.items():
        gain = 10 ** (level / 20) * np.exp(2j * np.pi * rng.random())
        b.carriers[carrier].grids[stream].grid *= gain
    b.render()

    grids = {}
    definition = {}
    for line, entry in enumerate(b.entries):
        if not b.admit(entry) or b.complete(entry).status != rx.OK:
            raise AssertionError("%s: job %d does not pass in the model" % (b.name, line))
        key = (entry.desc.carrier, entry.stream_index)
        if key not in grids:
            grids[key] = b.grid(entry)
        definition[line] = rx.estimates(grids[key], entry.desc)[1]
    b.notes.append("timing-offset sweep: %d clean QPSK jobs on four carriers, M 1 to %d, levels"
                   " %g to %g dB about nominal, delays %s"
                   % (len(b.entries), max(m for m, _, _ in info.values()), levels_db[0],
                      levels_db[1], delays))
    return b, info, definition


def run(task):
    index, seed, levels_db, out, simulator = task
    folder = os.path.join(out, "case%d" % index)
    b, info, definition = build(index, seed, levels_db)
    b.write(folder)
    dump = os.path.join(folder, "completions.txt")
    with open(os.path.join(folder, "sim.log"), "w") as log:
        code = subprocess.call([simulator, *RUN_ARGS, "+case=" + folder, "+ref_dump=" + dump],
                               stdout=log, stderr=subprocess.STDOUT)
    text = open(os.path.join(folder, "sim.log")).read()
    if code or "TEST PASSED" not in text or "TEST FAILED" in text or "%Error" in text:
        raise RuntimeError("%s: simulation failed, see %s" % (b.name, folder))

    rows = []
    seen = set()
    for record in open(dump).read().split("\n"):
        if not record.strip():
            continue
        fields = record.split()
        line, status, estimates = int(fields[0]), int(fields[1]), int(fields[6], 16)
        if status != rx.OK or line not in info or line in seen:
            raise RuntimeError("%s: unexpected completion %r" % (b.name, record))
        seen.add(line)
        timing = (estimates >> 16) - ((estimates >> 16 & 0x8000) << 1)
        m, level, delay = info[line]
        rows.append((m, level, delay, timing, definition[line]))
    if len(seen) != len(info):
        raise RuntimeError("%s: %d of %d completions" % (b.name, len(seen), len(info)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("simulator")
    parser.add_argument("out")
    parser.add_argument("--cases", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--levels", type=float, nargs=2, default=(-6.0, 6.0))
    args = parser.parse_args()

    tasks = [(index, args.seed * 1000 + index, tuple(args.levels), args.out,
              os.path.abspath(args.simulator)) for index in range(args.cases)]
    with multiprocessing.Pool(args.workers) as pool:
        rows = [row for part in pool.map(run, tasks, chunksize=1) for row in part]

    with open(os.path.join(args.out, "jobs.txt"), "w") as handle:
        handle.write("".join("%d %.2f %d %d %.3f\n" % row for row in rows))
    error = {m: [] for m in LEGAL}
    for m, level, delay, timing, exact in rows:
        error[m].append((abs(timing - exact), level))

    missing = [m for m in LEGAL if not error[m]]
    if missing:
        sys.exit("no job measured at M %s" % missing)

    print("%4s %6s %8s %12s %12s" % ("M", "jobs", "largest", "below 0 dB", "0 dB and up"))
    for m in LEGAL:
        below = [e for e, level in error[m] if level < 0] or [0.0]
        above = [e for e, level in error[m] if level >= 0] or [0.0]
        print("%4d %6d %8.2f %12.2f %12.2f" % (m, len(error[m]), max(below + above), max(below),
                                              max(above)))
    worst = {m: max(e for e, _ in error[m]) for m in LEGAL}
    outside = [m for m in LEGAL if worst[m] > 2]
    if outside and outside[-1] == LEGAL[-1]:
        sys.exit("more than 2 steps at M %d" % LEGAL[-1])
    first = LEGAL[LEGAL.index(outside[-1]) + 1] if outside else 1
    print("%d jobs, levels %g to %g dB about nominal, delays %s samples"
          % (len(rows), args.levels[0], args.levels[1],
             " ".join(str(d) for d in sorted({row[2] for row in rows}))))
    if outside:
        print("within 2 steps from M %d; largest error below it %.2f steps (M %d)"
              % (first, max(worst[m] for m in LEGAL if m < first),
                 max((m for m in LEGAL if m < first), key=lambda m: worst[m])))
    else:
        print("within 2 steps at every M")


if __name__ == "__main__":
    main()
