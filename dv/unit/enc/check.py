#!/usr/bin/env python3
import os
import re
import sys

K_PERF = 6144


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
    for pattern in (r"^killed job \d+", r"^error job \d+: status 11", r"^error job \d+: status 9"):
        if not re.search(pattern, text, re.M):
            print(f"check: FAILED, no line matching '{pattern}'")
            sys.exit(1)


if __name__ == "__main__":
    main()
