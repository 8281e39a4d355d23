#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import air  # noqa: E402
import coding  # noqa: E402
import mkcase  # noqa: E402
import rx  # noqa: E402

SAMPLE_PERIOD = 13
LOADED = 8
CARRIERS = 4
NUM_RB = 100
MODULATION = 2
TB_SIZE = 80352
CYCLES_PER_MS = 399360
SUBFRAME_CYCLES = air.SUBFRAME_SAMPLES * SAMPLE_PERIOD
LATENCY_LIMIT = 2 * CYCLES_PER_MS
READ_DELAY = 2000
QUEUES = (("job slots", 0, 0x7F), ("staging slots", 8, 0x3), ("decoder input buffers", 12, 0x3),
          ("completions", 16, 0x7))
FIRST_SUBFRAMES = (100, 350, 600, 1020)

builder = None


def build(name, early_stop, seed=1):
    """Four carriers at 64QAM, one full-band job each on subframes 1 to 8 of the stream."""
    b = mkcase.CaseBuilder(name, seed)
    b.params["SAMPLE_PERIOD"] = SAMPLE_PERIOD
    b.config.early_stop = early_stop
    seg = coding.segment(TB_SIZE, coding.QM[MODULATION], NUM_RB)
    b.config.harq_stride = -(-seg.num_cb * rx.CB_BYTES // 512) * 512
    b.config.harq_size = LOADED * CARRIERS * b.config.harq_stride
    for carrier in range(CARRIERS):
        channel = mkcase.default_channel(seed * 11 + carrier, cfo_hz=-900.0 + 600.0 * carrier,
                                         delay=carrier)
        b.add_carrier(carrier, FIRST_SUBFRAMES[carrier], LOADED + 1, channel)
    rng = np.random.default_rng(seed)
    for stream in range(1, LOADED + 1):
        for carrier in range(CARRIERS):
            desc = rx.Descriptor(carrier=carrier, modulation=MODULATION, ndi=1,
                                 harq_proc=CARRIERS * (stream - 1) + carrier,
                                 seed_idx=(stream + carrier) % 16, rb_start=0, num_rb=NUM_RB,
                                 zc_root=int(rng.integers(1, air.largest_prime_below(1200))),
                                 n_cs=int(rng.integers(0, 12)), tb_size=TB_SIZE)

            # posted as the subframe before starts, so it waits one subframe for its own
            b.post(desc, after_sf=stream, stream_index=stream)
    for entry in b.entries:
        b.transmit(entry)
    b.render()
    for entry in b.entries:
        if not b.admit(entry):
            raise AssertionError("%s: job %d not admitted" % (name, entry.desc.tag))

    b.actions.extend(boundary_actions())

    # every job must be done 2 ms after the last subframe ends, so the run needs no more
    b.params["MAX_CYCLES"] = (LOADED + 2) * SUBFRAME_CYCLES + LATENCY_LIMIT + 100000
    b.notes.append("four carriers at 64QAM with one job of M 100 and TB %d bits (C %d) on each of"
                   " subframes 1 to %d of the stream, sample period %d (air time), early stop %s"
                   % (TB_SIZE, seg.num_cb, LOADED, SAMPLE_PERIOD, "on" if early_stop else "off"))
    return b


def boundary_actions():
    """TIME and QUEUE_LEVEL at each subframe boundary, and QUEUE_LEVEL again a quarter later.

    The boundary reading shows the backlog, and the later one, taken while the jobs of the
    subframe just ended are decoded, shows that each field moves at all, because a field that
    never leaves 0 would pass the backlog check unseen."""
    actions = []
    for markers in range(1, LOADED + 3):
        actions.append("0 %d 0 R STATUS 0" % markers)
        actions.append("0 0 0 P %d" % READ_DELAY)
        actions.append("0 0 0 R QUEUE_LEVEL 0")
        actions.append("0 0 0 P %d" % (SUBFRAME_CYCLES // 4 - READ_DELAY))
        actions.append("0 0 0 R QUEUE_LEVEL 0")
    return actions


def decode_one(index):
    entry = builder.entries[index]
    soft = builder.receive(entry)
    return rx.decode_soft(entry.desc, soft, builder.config, entry.mode, None, entry.flags)


def expect(b, workers):
    global builder
    builder = b
    with multiprocessing.get_context("fork").Pool(workers) as pool:
        results = pool.map(decode_one, range(len(b.entries)))
    for entry, result in zip(b.entries, results):
        if result.status != rx.OK or not np.array_equal(result.tb_bits, entry.tx.tb_bits):
            raise AssertionError("%s: job %d does not decode in the model" % (b.name,
                                                                            entry.desc.tag))
        entry.out = coding.bits_to_bytes(result.tb_bits)
        entry.expect = (result.status, entry.flags_mask, result.flags & entry.flags_mask,
                        result.num_cb, result.cb_crc_ok, len(entry.out))


def write(folder, early_stop, workers):
    b = build("fullload_es_%s" % ("on" if early_stop else "off"), early_stop)
    expect(b, workers)
    b.write(folder)
    with open(os.path.join(folder, "jobs.txt"), "w") as handle:
        for entry in b.entries:
            handle.write("%d %d %d\n" % (entry.desc.tag, entry.stream_index, entry.desc.carrier))


# results

def parse(run_dir):
    """Completions, boundary times and queue levels from one run's log."""
    log = os.path.join(run_dir, "sim.log")
    jobs = {}
    with open(os.path.join(run_dir, "case", "jobs.txt")) as handle:
        for line in handle:
            tag, stream, carrier = (int(word) for word in line.split())
            jobs[tag] = stream
    finish = {}
    status = {}
    boundary = {}
    levels = {}
    busy = {}
    verdict = None
    reasons = []
    completion = re.compile(r"descriptor (\d+) \(index \w+\): status (\d+) .* finish (\d+)")
    reading = re.compile(r"read: (\w+)\[0\] = ([0-9a-f]+) at TIME (\d+) after (\d+) markers")
    with open(log) as handle:
        for line in handle:
            match = completion.search(line)
            if match:
                tag = int(match.group(1))
                status[tag] = int(match.group(2))
                finish[tag] = int(match.group(3))
                continue
            match = reading.search(line)
            if match:
                name, value, time, markers = match.groups()
                if name == "STATUS":
                    boundary[int(markers)] = int(time)
                elif name == "QUEUE_LEVEL" and int(markers) not in levels:
                    levels[int(markers)] = int(value, 16)
                elif name == "QUEUE_LEVEL":
                    busy[int(markers)] = int(value, 16)
                continue
            if line.startswith("TEST PASSED") or line.startswith("TEST FAILED"):
                verdict = line.split()[1]
            if line.startswith("reason:"):
                reasons.append(line.strip())
    return jobs, finish, status, boundary, levels, busy, verdict, reasons


def check(run_dir):
    jobs, finish, status, boundary, levels, busy, verdict, reasons = parse(run_dir)
    problems = []
    if verdict != "PASSED":
        problems.append("testbench: %s" % (verdict or "no verdict"))
    latency = {}
    for tag, stream in sorted(jobs.items()):
        end = boundary.get(stream + 2)
        if tag not in finish:
            problems.append("job %d has no completion" % tag)
            continue
        if end is None:
            problems.append("no time for the end of subframe %d" % stream)
            continue
        latency[tag] = finish[tag] - end
        if status[tag] != rx.OK:
            problems.append("job %d ended with status %d" % (tag, status[tag]))
    worst = max(latency.values()) if latency else None
    if worst is None:
        problems.append("no latency measured")
    elif worst > LATENCY_LIMIT:
        late = sum(1 for value in latency.values() if value > LATENCY_LIMIT)
        problems.append("%d jobs complete later than 2 ms after their subframe" % late)

    # the levels seen at the ends of the loaded subframes must not rise
    high = {}
    peak = {}
    for name, shift, mask in QUEUES:
        peak[name] = max(((value >> shift) & mask for value in busy.values()), default=0)
        if peak[name] == 0 and name != "completions":
            problems.append("%s never leaves 0, even while jobs decode, so its backlog is not"
                            " seen" % name)
        series = [(markers, (levels[markers] >> shift) & mask)
                  for markers in sorted(levels) if 3 <= markers <= LOADED + 2]
        if len(series) < LOADED:
            problems.append("%s: %d of %d boundary readings" % (name, len(series), LOADED))
        high[name] = max((value for _, value in series), default=None)
        for (_, before), (markers, value) in zip(series, series[1:]):
            if value > before:
                problems.append("%s rises from %d to %d at boundary %d"
                                % (name, before, value, markers))
                break
    return latency, worst, high, peak, levels, problems, reasons


def report(run_dirs):
    failed = False
    for run_dir in run_dirs:
        latency, worst, high, peak, levels, problems, reasons = check(run_dir)
        print("%s:" % run_dir)
        if worst is not None:
            print("  worst completion latency %d cycles (%.3f ms) after the subframe end, over %d"
                  " jobs" % (worst, worst / float(CYCLES_PER_MS), len(latency)))
        for name, value in high.items():
            print("  %s: high-water mark %s at the subframe boundaries, %s a quarter later"
                  % (name, value, peak[name]))
        series = " ".join("%x" % levels[markers] for markers in sorted(levels))
        print("  QUEUE_LEVEL at boundaries 1 to %d: %s" % (max(levels) if levels else 0, series))
        for line in reasons[:5]:
            print("  " + line)
        for problem in problems:
            print("  FAIL: " + problem)
        if problems:
            failed = True
    print("FULL LOAD %s" % ("FAILED" if failed else "PASSED"))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+")
    parser.add_argument("--check", action="store_true",
                        help="check the runs in the folders instead of writing the cases")
    parser.add_argument("--workers", type=int, default=3)
    args = parser.parse_args()
    if args.check:
        return report(args.folders)
    for folder, early_stop in zip(args.folders, (True, False)):
        write(folder, early_stop, args.workers)
    return 0


if __name__ == "__main__":
    sys.exit(main())
