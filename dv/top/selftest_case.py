#!/usr/bin/env python3
"""Write the case folder used by the testbench self-check against its stand-in block.

The stand-in copies TB_SIZE/8 bytes from IN_ADDR to OUT_ADDR, so the expected output
of each job is its own input. Usage: selftest_case.py <out-dir> [--reset | --halt].
"""
import os
import random
import sys

DESC_BASE = 0xF000000000
CPL_BASE = 0xF000100000
IN_BASE = 0x0000100000
OUT_BASE = 0x0000200000


def beat_line(addr, data):
    return "%010x %s" % (addr, data[::-1].hex())


def main():
    out = sys.argv[1]
    reset = "--reset" in sys.argv[2:]
    halt = "--halt" in sys.argv[2:]
    rng = random.Random(7)
    os.makedirs(out, exist_ok=True)

    # after_cpl, after_sf, deadline_rel, opcode, bytes, in offset, out offset
    jobs = [
        (0, 0, 0, 1, 1, 0x0000, 0x0000),
        (0, 0, 0, 1, 32, 0x0100, 0x0100),
        (0, 0, 0, 1, 100, 0x0200, 0x0FC0),
        (0, 0, 0, 1, 16, 0x0400, 0x2000),
        (0, 0, 0, 0, 0, 0x0000, 0x0000),
        (0, 0, 0, 1, 4800, 0x1F00, 0x3F80),
        (0, 2, 0, 1, 8, 0x4000, 0x6000),
        (5, 0, 1000, 1, 40, 0x4100, 0x6100),
        (0, 0, 0, 1, 64, 0x4200, 0x6200),
        (0, 0, 0, 1, 3, 0x4300, 0x6300),
        (0, 4, 0, 1, 33, 0x4400, 0x6400),
        (0, 0, 0, 1, 500, 0x5000, 0x7000),
    ]
    desc_error = 3 if not reset else -1
    retried = 1 if not reset else -1

    # with a reset, jobs 3 and 4 are in flight when it hits and later jobs wait for markers
    # after it; job 3 is expected to end without a completion, job 4 is posted again
    lost = 3 if reset else -1
    if reset:
        jobs = [job if i < 5 else (job[0], max(job[1], 8)) + job[2:] for i, job in enumerate(jobs)]

    dram, descs, expect = [], [], []
    for i, (after_cpl, after_sf, deadline_rel, opcode, nbytes, src, dst) in enumerate(jobs):
        data = bytes(rng.randrange(256) for _ in range(nbytes))
        padded = data + bytes((-len(data)) % 32)
        for b in range(0, len(padded), 32):
            dram.append(beat_line(IN_BASE + src + b, padded[b:b + 32]))
        in_addr, out_addr = IN_BASE + src, OUT_BASE + dst
        words = [
            opcode | (i << 16),
            (i * 3) | ((i + 100) << 16),
            0,
            nbytes * 8,
            0,
            out_addr & 0xFFFFFFFF,
            (out_addr >> 32) | ((in_addr >> 32) << 8),
            in_addr & 0xFFFFFFFF,
        ]
        descs.append("%d %d %d %s" % (after_cpl, after_sf, deadline_rel,
                                      " ".join("%08x" % w for w in words)))
        if i == lost:
            expect.append("255 0 0 0 0 0")
        elif i == desc_error:
            expect.append("4 0 0 0 0 0")
        elif opcode not in (1, 2):
            expect.append("2 7f 0 0 0 0")
        else:
            flags = 0x20 if i == retried else 0
            expect.append("0 7f %x 1 1 %d" % (flags, nbytes))
            with open(os.path.join(out, "out%d.txt" % i), "w") as f:
                f.write("".join("%02x\n" % b for b in data))

    with open(os.path.join(out, "dram.txt"), "w") as f:
        f.write("# inputs of the copy jobs\n" + "\n".join(dram) + "\n")
    with open(os.path.join(out, "descs.txt"), "w") as f:
        f.write("\n".join(descs) + "\n")
    with open(os.path.join(out, "expect.txt"), "w") as f:
        f.write("\n".join(expect) + "\n")

    with open(os.path.join(out, "setup.txt"), "w") as f:
        f.write("W DEC_CTRL 0 00010606\nW SEED 3 12345678\nW QPP 17 00a10025\n"
                "W COLPERM 1f 0000001f\nW RV_COL 2 00000011\nW CAR_CP 0 009000a0\n"
                "W CAR_TOFF 2 000007f0\nW HARQ_STRIDE 0 00007000\nW CAR_CTRL 0 00000001\n")

    for c in (0, 2):
        with open(os.path.join(out, "carrier%d.txt" % c), "w") as f:
            for n in range(4000):
                marker = n % 200 == 0
                sf = (n // 200) & 0x3FF
                f.write("%08x %03x\n" % (rng.getrandbits(32), (sf << 1) | 1 if marker else 0))

    with open(os.path.join(out, "actions.txt"), "w") as f:
        f.write("# host actions\n2 0 0 W CAR_GAP 0 00000200\n0 3 0 P 50\n0 0 3000 W IRQ_ENABLE 0 0000007d\n")

    params = ["SAMPLE_PERIOD 2", "MAX_CYCLES 20000", "DRAM_LATENCY 120", "BACKPRESSURE 30",
              "DESC_BASE %x" % DESC_BASE, "CPL_BASE %x" % CPL_BASE, "DESC_LOG2 2", "CPL_LOG2 2",
              "CASE_NOTE copy jobs on the stand-in"]
    if reset:
        params.append("RESET_AT_CYCLE 2150")
        params.append("RESET_WHEN_BUSY 1")
    else:
        params.append("ERR_READ_ADDR %x" % (DESC_BASE + 32 * desc_error))
        params.append("ERR_WRITE_ADDR %x" % (CPL_BASE + 32 * retried))
        params.append("ERR_WRITE_COUNT %d" % (5 if halt else 2))
        params.append("CAR_MUTE 2")
    with open(os.path.join(out, "params.txt"), "w") as f:
        f.write("\n".join(params) + "\n")


if __name__ == "__main__":
    main()
