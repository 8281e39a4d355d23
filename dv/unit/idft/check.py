#!/usr/bin/env python3
"""Write queue bound of the IDFT stage buffers, checked against the peaks of the unit test.

A queue takes at most one write a cycle and drains in every cycle in which the reader leaves
its bank free. Its backlog is then at most one more than the largest excess, over any window
of cycles, of writes to the bank plus reads of the bank over the window length. That excess is
at most the largest bank imbalance of any run of written addresses plus that of any run of
read addresses. Every symbol has half of its elements in each bank, so a run over several
symbols is at worst the end of one symbol followed by the start of another. Gaps and stalls
only lower the excess, so the bound holds for any traffic.
"""
import math
import pathlib
import re
import sys

import gen
from gen import legal_m

STAGES = 6
BANK_MASK = 0x061


def radix_order(n):
    """Stage radices of gen.py, with bypassed stages as radix 1."""
    r = gen.radix_order(n)
    return r + [1] * (STAGES - len(r))


def stage_order(r, s, n):
    """In-place decimation in frequency: stage s reads groups at the stride of its radix."""
    span = math.prod(r[s:])
    stride = span // r[s]
    return [base + k1 + k2 * stride for base in range(0, n, span) for k1 in range(stride) for k2 in range(r[s])]


def output_order(r, n):
    """Natural order: the output digit of the first stage is the fastest."""
    weight = [math.prod(r[s + 1 :]) for s in range(STAGES)]
    out = []
    for k in range(n):
        addr = 0
        for s in range(STAGES):
            addr += (k % r[s]) * weight[s]
            k //= r[s]
        out.append(addr)
    return out


def bank(addr):
    return bin(addr & BANK_MASK).count("1") & 1


def imbalance(order, b):
    """Largest (2 * count in bank b - length) over a run inside, at the start and at the end."""
    level = [0]
    for addr in order:
        level.append(level[-1] + (1 if bank(addr) == b else -1))
    assert level[-1] == 0, "a symbol must have half of its elements in each bank"
    inside, low = 0, 0
    for x in level:
        low = min(low, x)
        inside = max(inside, x - low)
    return inside, max(level), max(level[-1] - x for x in level)


def buffer_orders(m):
    n = 12 * m
    r = radix_order(n)
    reads = [stage_order(r, s, n) for s in range(STAGES)] + [output_order(r, n)]
    writes = [list(range(n))] + reads[:STAGES]
    return writes, reads


def run_excess(stats):
    """Largest doubled imbalance over a run through any sequence of symbols."""
    inside = max(x[0] for x in stats)
    start = max(x[1] for x in stats)
    end = max(x[2] for x in stats)
    return max(inside, start + end)


def bounds():
    per_buffer = []
    orders = {m: buffer_orders(m) for m in legal_m()}
    for k in range(STAGES + 1):
        worst = 0
        for b in range(2):
            w = run_excess([imbalance(orders[m][0][k], b) for m in orders])
            r = run_excess([imbalance(orders[m][1][k], b) for m in orders])
            worst = max(worst, (w + r) // 2 + 1)
        per_buffer.append(worst)
    return per_buffer


def package_value(root, name):
    text = (root / "rtl" / "idft" / "mh_idft_pkg.sv").read_text()
    found = re.search(rf"localparam int {name} = (\d+);", text)
    if not found:
        sys.exit(f"check FAILED: {name} not found in mh_idft_pkg")
    return int(found.group(1))


def main(out_dir):
    root = pathlib.Path(__file__).resolve().parents[3]
    log = (pathlib.Path(out_dir) / "sim.log").read_text()
    found = re.search(r"write queue peak depth over the whole run:((?: \d+)+)", log)
    if not found and re.search(r"^write queue peaks not measured$", log, re.M):
        # the netlist build has no queue counts to read
        print("write queue check NOT RUN, the testbench did not measure the peaks in this build")
        return
    if not found:
        sys.exit("check FAILED: no write queue peaks in sim.log")
    peaks = [int(x) for x in found.group(1).split()]
    bound = bounds()
    depth = package_value(root, "IDFT_QUEUE_DEPTH")
    asserted = package_value(root, "IDFT_QUEUE_BOUND")
    print("write queue bound per buffer (stage buffers 0 to 5, output buffer):", *bound)
    print("write queue peak per buffer in the unit test:                       ", *peaks)
    print(f"largest bound {max(bound)}, asserted bound {asserted}, queue depth {depth}")
    failed = len(peaks) != len(bound) or any(p > b for p, b in zip(peaks, bound))
    failed = failed or max(bound) > asserted or asserted >= depth
    if failed:
        sys.exit("check FAILED: write queue peak above its bound, or the bound does not fit the queue")
    print("write queue check passed")


if __name__ == "__main__":
    main(sys.argv[1])
