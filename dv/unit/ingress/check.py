#!/usr/bin/env python3
"""Compare tb_ingress output with the symbols and events that gen.py expects."""
import json
import math
import os
import sys
from collections import Counter, defaultdict

import numpy as np

N = 2048
# phase rounded to 4,096 points, Q1.14 table, output rounding
PHASE_ERR = math.pi / 4096
TABLE_ERR = math.sqrt(2) * 0.5 / 16384
ROUND_ERR = 0.75
MIN_SNR_DB = 60.0
# cycles between sample and ring commit, plus one registration slot per carrier
ORDER_SLACK = 8


def main():
    build = sys.argv[1]
    with open(os.path.join(build, "expected.json")) as f:
        spec = json.load(f)
    reset_cycle = spec["reset_cycle"]
    expected = {}
    for sym in spec["symbols"]:
        expected[(sym["carrier"], sym["subframe"], sym["symbol"])] = sym
    # split the output into symbols by their first flag; a reset may cut one short
    blocks = []
    current = []
    segment = 0
    with open(os.path.join(build, "samples.txt")) as f:
        for line in f:
            if line.startswith("reset"):
                if current:
                    blocks.append((segment, np.array(current, dtype=np.int64)))
                current = []
                segment += 1
                continue
            row = [int(v) for v in line.split()]
            if row[4] and current:
                blocks.append((segment, np.array(current, dtype=np.int64)))
                current = []
            current.append(row)
    if current:
        blocks.append((segment, np.array(current, dtype=np.int64)))
    failures = []
    seen = Counter()
    worst_excess = -1e9
    sig_power = 0.0
    err_power = 0.0
    max_err = 0.0
    order = []
    partial = 0
    for segment, block in blocks:
        key = tuple(int(v) for v in block[0, :3])
        bad = int(block[0, 3])
        if key not in expected:
            failures.append(f"unexpected symbol {key} bad={bad}")
            continue
        exp = expected[key]
        if segment > 0 and exp["done_cycle"] < reset_cycle:
            failures.append(f"symbol {key} from before the reset seen after it")
        if block.shape[0] != N or not block[0, 4] or not block[-1, 5]:
            if exp["may_lose"] and segment == 0:
                partial += 1
                continue
            failures.append(f"symbol {key} has {block.shape[0]} samples")
            continue
        if not (block[:, :4] == block[0, :4]).all():
            failures.append(f"tags change inside symbol {key}")
        seen[key] += 1
        order.append(key)
        status = exp["status"]
        if status == "good" and bad:
            failures.append(f"symbol {key} marked bad")
        if status == "bad" and not bad:
            failures.append(f"symbol {key} not marked bad")
        x = np.array(exp["x"][0]) + 1j * np.array(exp["x"][1])
        y = np.array(exp["y"][0]) + 1j * np.array(exp["y"][1])
        got = block[:, 6] + 1j * block[:, 7]
        err = np.abs(got - y)
        bound = np.abs(x) * (PHASE_ERR + TABLE_ERR) + ROUND_ERR
        worst_excess = max(worst_excess, float(np.max(err - bound)))
        max_err = max(max_err, float(np.max(err)))
        if (err > bound).any():
            i = int(np.argmax(err - bound))
            failures.append(f"symbol {key} sample {i}: error {err[i]:.2f} above bound {bound[i]:.2f}")
        sig_power += float(np.sum(np.abs(y) ** 2))
        err_power += float(np.sum(err ** 2))

    # oldest complete symbol first; completions a few cycles apart may swap
    done = [expected[k]["done_cycle"] for k in order]
    for a, b in zip(done, done[1:]):
        if a > b + ORDER_SLACK:
            failures.append(f"symbol completed at cycle {a} streamed before one completed at {b}")
    for key, count in seen.items():
        if count > 1:
            failures.append(f"symbol {key} seen {count} times")
    for key, exp in expected.items():
        if exp["status"] in ("good", "bad") and not exp["may_lose"] and seen[key] == 0:
            failures.append(f"symbol {key} missing")
    snr = 10 * math.log10(sig_power / max(err_power, 1e-9)) if sig_power else 0.0
    if snr < MIN_SNR_DB:
        failures.append(f"derotation snr {snr:.1f} dB below {MIN_SNR_DB}")

    # events
    counts = defaultdict(Counter)
    late_counts = defaultdict(Counter)
    sf_bad = []
    subframes = defaultdict(list)
    with open(os.path.join(build, "events.txt")) as f:
        for line in f:
            parts = line.split()
            if parts[0] in ("overrun", "underrun"):
                if int(parts[2]) < spec["events"].get("exact_until", 1 << 62):
                    counts[parts[0]][parts[1]] += 1
                else:
                    late_counts[parts[0]][parts[1]] += 1
            elif parts[0] == "sf_bad":
                sf_bad.append([int(parts[1]), int(parts[2])])
            elif parts[0] == "subframe":
                subframes[parts[1]].append(int(parts[2]))
            else:
                failures.append(f"unparsed event line {line.strip()}")
    events = spec["events"]
    if sorted(sf_bad) != sorted(events["sf_bad"]):
        failures.append(f"sf_bad events {sf_bad}, expected {events['sf_bad']}")
    for kind in ("overrun", "underrun"):
        for c, n in events.get(f"{kind}_exact", {}).items():
            if counts[kind][c] != n:
                failures.append(f"{kind} pulses on carrier {c}: {counts[kind][c]}, expected {n}")
        for c, n in events.get(f"{kind}_min", {}).items():
            if counts[kind][c] < n:
                failures.append(f"{kind} pulses on carrier {c}: {counts[kind][c]}, expected at least {n}")
        for c, n in events.get(f"{kind}_after", {}).items():
            if late_counts[kind][c] < n:
                failures.append(f"{kind} pulses on carrier {c} from phase C on: {late_counts[kind][c]}, "
                                f"expected at least {n}")
        for c, n in late_counts[kind].items():
            if c not in events.get(f"{kind}_after", {}):
                failures.append(f"{n} {kind} pulses on carrier {c} from phase C on, expected none")
    for c, numbers in events["subframes"].items():
        if subframes[c] != numbers:
            failures.append(f"carrier {c} subframe numbers {subframes[c]}, expected {numbers}")

    required = sum(1 for e in expected.values() if e["status"] in ("good", "bad") and not e["may_lose"])
    lost = sum(1 for k, e in expected.items() if e["may_lose"] and seen[k] == 0)
    print(f"symbols out {sum(seen.values())}, expected {len(expected)} ({required} required), "
          f"{lost} lost to the reset ({partial} of them cut short)")
    print(f"derotation: max abs error {max_err:.2f} LSB, worst margin to bound {-worst_excess:.2f} LSB, "
          f"snr {snr:.1f} dB")
    print(f"overrun {dict(counts['overrun'])} underrun {dict(counts['underrun'])} sf_bad {sf_bad}")
    print(f"from phase C on: overrun {dict(late_counts['overrun'])} underrun {dict(late_counts['underrun'])}")
    for line in failures[:30]:
        print(line)
    if failures:
        print(f"CHECK FAILED: {len(failures)} problems")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
