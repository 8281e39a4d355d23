#!/usr/bin/env python3
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from coding import crc_register  # noqa: E402
from tables import block_sizes  # noqa: E402

POLY_A = 0x864CFB
POLY_B = 0x800063
INIT_A = 0xFFFFFF
INIT_B = 0xFFFFFF
Z = 6144


def crc_bits(bits, poly, init):
    crc = crc_register(bits, poly, init)
    return [(crc >> (23 - i)) & 1 for i in range(24)]


def segment(tb_size):
    # code block segmentation with Z = 6144
    b = tb_size + 24
    sizes = block_sizes()
    if b <= Z:
        c = 1
        b_prime = b
    else:
        c = -(-b // (Z - 24))
        b_prime = b + 24 * c
    k_plus = min(k for k in sizes if c * k >= b_prime)
    if c == 1:
        return [k_plus], k_plus - b_prime
    k_minus = max(k for k in sizes if k < k_plus)
    delta = k_plus - k_minus
    c_minus = (c * k_plus - b_prime) // delta
    c_plus = c - c_minus
    filler = c_plus * k_plus + c_minus * k_minus - b_prime
    return [k_minus] * c_minus + [k_plus] * c_plus, filler


# kill points: none, in the input stream, as the last burst address is shown, after the last
# write data beat, just after the last input beat; then with every beat of the job still sent:
# before its first beat, in the middle of a block, with the last beat, and after the last beat
# while the output writes are held back, in the cycle of its first beat, and after the last
# beat while its burst waits behind a held burst of the job before it
KILLS = ["none", "input", "last_aw", "last_w", "input_done", "first", "middle", "last_beat",
         "before_write", "with_first", "queued"]


def make_job(rng, slot, tb_size, out_addr, corrupt=False, all_zero_cb=None, error_burst=None,
             kill="none", zero_decisions=False, idle_after=False, race=False, skip_first=False):
    tb = [rng.getrandbits(1) for _ in range(tb_size)]
    stream = tb + crc_bits(tb, POLY_A, INIT_A)
    sizes, filler = segment(tb_size)
    c = len(sizes)
    blocks = []
    pos = 0
    for r, k in enumerate(sizes):
        lead = filler if r == 0 else 0
        take = k - lead - (24 if c > 1 else 0)
        bits = [0] * lead + stream[pos:pos + take]
        pos += take
        if c > 1:
            bits += crc_bits(bits, POLY_B, INIT_B)
        assert len(bits) == k
        blocks.append(bits)
    assert pos == len(stream)
    if zero_decisions:
        # every decision zero, the code block and TB CRCs included
        blocks = [[0] * len(bits) for bits in blocks]
    if corrupt:
        # one wrong decision in the middle of the last code block
        blocks[-1][len(blocks[-1]) // 2] ^= 1
    results = []
    for r, bits in enumerate(blocks):
        # the decoder's own check: the CB CRC, or the TB CRC after the fillers
        if c > 1:
            ok = crc_register(bits, POLY_B, INIT_B) == 0
        else:
            ok = crc_register(bits[filler:], POLY_A, INIT_A) == 0
        results.append((int(ok), int(all_zero_cb == r), rng.randint(1, 6)))
    assembled = []
    for r, bits in enumerate(blocks):
        lead = filler if r == 0 else 0
        assembled += bits[lead:len(bits) - (24 if c > 1 else 0)]
    tb_ok = int(crc_register(assembled, POLY_A, INIT_A) == 0)
    written = assembled[:tb_size]
    out_bytes = [int("".join(str(b) for b in written[8 * j:8 * j + 8]), 2) for j in range(tb_size // 8)]
    cb_ok = sum(ok << r for r, (ok, _, _) in enumerate(results))
    return {
        "slot": slot, "tb_size": tb_size, "out_addr": out_addr, "c": c, "filler": filler,
        "sizes": sizes, "blocks": blocks, "results": results, "tb_ok": tb_ok, "cb_ok": cb_ok,
        "max_iter": max(it for _, _, it in results), "all_zero": int(all_zero_cb is not None),
        "bytes": out_bytes, "error_burst": -1 if error_burst is None else error_burst,
        "kill": KILLS.index(kill), "idle_after": int(idle_after), "race": int(race),
        "skip_first": int(skip_first),
    }


def main():
    out_dir = sys.argv[1]
    rng = random.Random(0x4D43)
    jobs = [
        make_job(rng, 3, 608, 0x0100000000),
        make_job(rng, 9, 15000, 0x0100010F80),
        make_job(rng, 12, 2000, 0x0100020FE0, corrupt=True),
        make_job(rng, 20, 16, 0x0100030000, all_zero_cb=0, error_burst=0),
        make_job(rng, 33, 15000, 0x0100041000, error_burst=2),
        make_job(rng, 40, 4584, 0x0100050020),
        make_job(rng, 41, 15000, 0x0100060000, kill="input"),
        make_job(rng, 42, 608, 0x0100070000),
        make_job(rng, 50, 15000, 0x0100080000, kill="last_aw"),
        make_job(rng, 51, 608, 0x0100090000),
        make_job(rng, 52, 4584, 0x01000A0FC0, kill="last_w"),
        make_job(rng, 53, 2000, 0x01000B0000),
        make_job(rng, 54, 608, 0x01000C0000, kill="input_done"),
        make_job(rng, 55, 16, 0x01000D0000),
        make_job(rng, 56, 608, 0x01000E0000, zero_decisions=True),
        make_job(rng, 57, 15000, 0x01000F0000, zero_decisions=True),
        # the last TB byte alone in the last beat, packed with the end of the beat before it
        make_job(rng, 58, 13320, 0x0100100000),
        make_job(rng, 59, 13320, 0x0100110FC0),
        # an all-zero block ahead of normal blocks in one job
        make_job(rng, 60, 15000, 0x0100120000, all_zero_cb=0),
        # a one-block all-zero job and a one-block job straight after it
        make_job(rng, 61, 16, 0x0100130000, all_zero_cb=0),
        make_job(rng, 62, 16, 0x0100140000),
        # killed jobs whose beats all arrive, each followed by nothing until its slot is free,
        # then the same orders with the next job's beats directly behind
        make_job(rng, 0, 608, 0x0100150000, kill="first", idle_after=True),
        make_job(rng, 1, 15000, 0x0100160000, kill="first", idle_after=True),
        make_job(rng, 2, 608, 0x0100170000, kill="middle", idle_after=True),
        make_job(rng, 4, 15000, 0x0100180000, kill="middle", idle_after=True),
        make_job(rng, 5, 608, 0x0100190000, kill="last_beat", idle_after=True),
        make_job(rng, 6, 4584, 0x01001A0000, kill="last_beat", idle_after=True),
        make_job(rng, 7, 608, 0x01001B0000, kill="before_write", idle_after=True),
        make_job(rng, 8, 15000, 0x01001C0000, kill="before_write", idle_after=True),
        make_job(rng, 10, 2000, 0x01001D0000),
        make_job(rng, 11, 15000, 0x01001E0000, kill="first"),
        make_job(rng, 13, 608, 0x01001F0000),
        make_job(rng, 14, 608, 0x0100200000, kill="middle"),
        make_job(rng, 15, 4584, 0x0100210000),
        make_job(rng, 16, 4584, 0x0100220000, kill="last_beat"),
        make_job(rng, 17, 16, 0x0100230000),
        make_job(rng, 18, 15000, 0x0100240000, kill="before_write"),
        make_job(rng, 19, 2000, 0x0100250000),
        make_job(rng, 21, 4584, 0x0100260000, kill="with_first", idle_after=True),
        make_job(rng, 22, 15000, 0x0100270000, kill="with_first"),
        make_job(rng, 23, 608, 0x0100280000),
        # a job whose burst is queued behind the held burst of the job before it when killed
        make_job(rng, 24, 608, 0x0100290000),
        make_job(rng, 25, 608, 0x01002A0000, kill="queued"),
        make_job(rng, 26, 2000, 0x01002B0000),
        # two code blocks of K = 6,144 with an error on the first burst, then a job behind it
        make_job(rng, 27, 12216, 0x01002C0000, error_burst=0),
        make_job(rng, 28, 608, 0x01002D0000),
        # the error answers the first burst in the cycle in which the address channel takes the
        # second and the third, the job's last, waits to be issued
        make_job(rng, 29, 10752, 0x01002E0000, error_burst=0, race=True),
        make_job(rng, 30, 608, 0x01002F0000),
        # The slot of a job ended by an output error takes a job whose first code block never
        # arrives, as when the decoder drops it, and which is killed after its last beat; then a
        # whole job. A job in the slot of a job killed in the middle of a block follows.
        make_job(rng, 31, 12216, 0x0100300000, error_burst=0, idle_after=True),
        make_job(rng, 31, 12216, 0x0100310000, kill="input_done", idle_after=True,
                 skip_first=True),
        make_job(rng, 31, 12216, 0x0100340000),
        make_job(rng, 34, 12216, 0x0100320000, kill="middle", idle_after=True),
        make_job(rng, 34, 2000, 0x0100330000),
    ]
    # all-zero decisions pass a crc that starts from zero, and must fail here
    for j in jobs[14:16]:
        assert j["tb_ok"] == 0 and j["cb_ok"] == 0 and not any(j["bytes"])
        assert crc_register([0] * (j["tb_size"] + 24), POLY_A, 0) == 0
    assert jobs[0]["c"] == 1 and jobs[0]["filler"] > 0
    assert jobs[1]["c"] == 3 and jobs[1]["filler"] > 0
    for j in jobs[16:18]:
        assert j["c"] == 3 and j["sizes"] == [4480] * 3 and j["filler"] == 24
        assert len(j["bytes"]) % 32 == 1
    assert jobs[18]["c"] == 3 and jobs[18]["all_zero"] == 1
    assert jobs[19]["c"] == 1 and jobs[19]["all_zero"] == 1 and jobs[20]["all_zero"] == 0
    assert jobs[44]["c"] == 2 and jobs[44]["sizes"] == [6144] * 2
    assert len(jobs[46]["bytes"]) == 2 * 512 + 320
    assert jobs[48]["slot"] == jobs[49]["slot"] == jobs[50]["slot"]
    assert jobs[48]["sizes"] == jobs[49]["sizes"] == [6144] * 2
    assert jobs[51]["slot"] == jobs[52]["slot"]
    with open(os.path.join(out_dir, "crc_jobs.txt"), "w") as f:
        f.write("%d\n" % len(jobs))
        for j in jobs:
            f.write("%d %d %x %d %d %d %d %x %d %d %d %d %d %d %d\n" % (
                j["slot"], j["tb_size"], j["out_addr"], j["c"], j["filler"], j["tb_ok"],
                j["max_iter"], j["cb_ok"], j["all_zero"], j["error_burst"], len(j["bytes"]),
                j["kill"], j["idle_after"], j["race"], j["skip_first"]))
            for r, (k, bits, result) in enumerate(zip(j["sizes"], j["blocks"], j["results"])):
                f.write("%d %d %d %d\n" % (k, result[0], result[1], result[2]))
                words = []
                for i in range(0, k, 16):
                    chunk = bits[i:i + 16]
                    words.append(sum(b << n for n, b in enumerate(chunk)))
                f.write(" ".join("%04x" % w for w in words) + "\n")
            f.write(" ".join("%02x" % b for b in j["bytes"]) + "\n")
    print("gen.py: %d jobs, C = %s, F = %s" % (len(jobs), [j["c"] for j in jobs],
                                               [j["filler"] for j in jobs]))


if __name__ == "__main__":
    main()
