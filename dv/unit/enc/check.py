#!/usr/bin/env python3
import os
import re
import sys

K_PERF = 6144
# selected bits a block of the two perf jobs of the period measurement
PERIOD_E = (10800, 28800)


def main():
    log = os.path.join(sys.argv[1], "sim.log")
    with open(log) as f:
        text = f.read()
    figures = [(int(c), int(k)) for c, k in re.findall(r"^PERF cycles_per_block (\d+) k (\d+)$",
                                                        text, re.M)]
    if figures:
        worst = max(c for c, k in figures if k == K_PERF)
        print(f"check: back-to-back K = {K_PERF} blocks take at most {worst} cycles each")
        if worst > K_PERF:
            print(f"check: FAILED, more than {K_PERF} cycles per block")
            sys.exit(1)
    elif re.search(r"^PERF not measured$", text, re.M):
        # the netlist build has no block-end signal to count
        print("check: throughput NOT CHECKED, the testbench did not measure it in this build")
    else:
        print("check: no throughput figure in sim.log")
        sys.exit(1)
    periods = {}
    for c, k, e in re.findall(r"^PERF period (\d+) k (\d+) e (\d+)$", text, re.M):
        if int(k) == K_PERF:
            periods[int(e)] = max(periods.get(int(e), 0), int(c))
    missing = [e for e in PERIOD_E if e not in periods]
    if missing:
        print(f"check: FAILED, no K = {K_PERF} period measured at E_r "
              f"{', '.join(str(e) for e in missing)}")
        sys.exit(1)
    print(f"check: back-to-back K = {K_PERF} blocks, done to done: "
          + ", ".join(f"{periods[e]} cycles a block at E_r {e}" for e in PERIOD_E))
    for pattern in (r"^killed job \d+", r"^error job \d+: status 11", r"^error job \d+: status 9"):
        if not re.search(pattern, text, re.M):
            print(f"check: FAILED, no line matching '{pattern}'")
            sys.exit(1)


if __name__ == "__main__":
    main()
