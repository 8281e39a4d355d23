#!/usr/bin/env python3
import json
import os
import random
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import coding  # noqa: E402
import tables  # noqa: E402
import tdec_fixed  # noqa: E402
import turbo  # noqa: E402

LLR_MAX = 31
CAP = 6
SCALE = 6
WATCHDOG = 0xFFFFF
EVENTS = ["none", "parity_input", "parity_ext", "timeout", "kill", "kill_load", "kill_wait",
          "restart", "parity_sys", "kill_last", "slow_out", "kill_tail", "withdraw_input",
          "rearm_input", "withdraw_ext", "rearm_ext", "store_input", "timed_input",
          "timed_rearm_input", "store_ext", "timed_ext", "timed_rearm_ext", "timed_next_input"]
KILL_TIMEOUT = 2
KILL_PARITY = 3
ERROR_REASON = {"parity_input": KILL_PARITY, "parity_ext": KILL_PARITY, "parity_sys": KILL_PARITY,
                "timeout": KILL_TIMEOUT, "rearm_input": KILL_PARITY, "rearm_ext": KILL_PARITY,
                "store_input": KILL_PARITY, "store_ext": KILL_PARITY,
                "timed_rearm_input": KILL_PARITY, "timed_rearm_ext": KILL_PARITY,
                "timed_next_input": KILL_PARITY}
KILLED = ("kill", "kill_load", "kill_wait", "kill_last", "kill_tail")
# events that need the decoder idle when the block arrives
ALONE = ("parity_ext", "kill", "timeout", "kill_last", "withdraw_ext", "rearm_ext", "store_input",
         "timed_input", "timed_rearm_input", "store_ext", "timed_ext", "timed_rearm_ext",
         "timed_next_input")
TABLE_6144 = [(263, 480), (385, 384)]
HIGH = 2.0
N_JOB_SLOTS = 64
ENTRY_LIMIT = 1 << 13


def channel(d, es_n0_db, rng):
    # bpsk, positive llr for bit 0, four units a nat
    sigma2 = 1.0 / (2.0 * 10.0 ** (es_n0_db / 10.0))
    y = (1.0 - 2.0 * d.astype(float)) + rng.normal(0.0, np.sqrt(sigma2), d.shape)
    return np.clip(np.rint(4.0 * 2.0 * y / sigma2), -LLR_MAX, LLR_MAX).astype(int)


def codeword(k, c, filler, table, rng):
    poly = tables.crc_poly_b() if c > 1 else tables.crc_poly_a()
    payload = rng.integers(0, 2, k - coding.CRC_LEN - filler, dtype=np.uint8)
    if c > 1:
        head = np.concatenate([np.zeros(filler, dtype=np.uint8), payload])
        bits = np.concatenate([head, coding.crc_bits(head, poly)])
    else:
        bits = np.concatenate([np.zeros(filler, dtype=np.uint8), payload,
                               coding.crc_bits(payload, poly)])
    return bits, turbo.turbo_encode(bits, *table)


def make(name, k, es_n0_db, seed, c=1, cb=0, filler=0, early=1, cap=CAP, scale=SCALE,
         watchdog=WATCHDOG, event="none", table=None, kind="codeword", full_rate=0,
         kill_delay=0, group="", same_slot=0, barrier=0, timing=0):
    rng = np.random.default_rng([k, seed])
    table = tuple(tables.qpp_params(k)) if table is None else tuple(table)
    bits, streams = codeword(k, c, filler, table, rng)
    if kind == "zero":
        llr = np.zeros((3, k + 4), dtype=int)
    elif kind == "noise":
        # values that fit no codeword and reach the input limits
        llr = rng.choice([-LLR_MAX, -LLR_MAX + 1, LLR_MAX - 1, LLR_MAX], (3, k + 4))
    else:
        llr = np.array([channel(np.asarray(d, dtype=np.uint8), es_n0_db, rng) for d in streams])
    if filler:
        llr[0, :filler] = LLR_MAX
        llr[1, :filler] = 0
    return {
        "name": name, "k": k, "k_idx": tables.block_sizes().index(k), "c": c, "cb": cb,
        "filler": filler, "early": early, "cap": cap, "scale": scale, "watchdog": watchdog,
        "event": event, "f1": table[0], "f2": table[1], "kind": kind, "es_n0_db": es_n0_db,
        "seed": seed, "full_rate": full_rate, "kill_delay": kill_delay, "group": group,
        "same_slot": same_slot, "wait": barrier, "timing": timing,
        "bits": bits, "llr": llr,
    }


def raised(k, table, f1_multiple, f2_multiple):
    """The entry with f1 and f2 raised by multiples of K, where "max" is the largest multiple
    that fits the 13-bit field. The model's permutation must not change."""
    raised_entry = []
    for f, multiple in zip(table, (f1_multiple, f2_multiple)):
        if multiple == "max":
            multiple = (ENTRY_LIMIT - 1 - f) // k
        raised_entry.append(f + multiple * k)
    assert tdec_fixed.qpp_legal(k, *table) and max(raised_entry) < ENTRY_LIMIT
    assert (turbo.qpp(k, *raised_entry) == turbo.qpp(k, *table)).all()
    return tuple(raised_entry)


# table entries with f1 or f2 at or above K, (K, reduced entry or None for the default, the
# multiples of K added to f1 and f2)
RAISED = [
    (40, None, "max", "max"), (40, None, "max", 0), (40, None, 0, "max"), (64, None, "max", "max"),
    (256, None, 0, "max"), (1024, None, "max", 1), (3008, None, 0, 1), (3008, None, 2, 2),
    (3072, None, 1, 1), (3072, None, 0, 2), (6144, (983, 5982), 1, 0),
    (6144, TABLE_6144[0], 0, 1), (6144, TABLE_6144[1], 1, 1),
]


def raised_blocks(add, cases, seed):
    for n, (k, table, f1_multiple, f2_multiple) in enumerate(cases):
        table = tables.qpp_params(k) if table is None else table
        entry = raised(k, table, f1_multiple, f2_multiple)
        add(make("k%d_raised%d" % (k, n), k, -2.5 if k < 1000 else -4.0, seed + n, table=entry))


def block_list():
    blocks = []
    add = blocks.append
    rng = random.Random(0x7DEC)

    # one size per engine count, back to back
    add(make("k40_filler", 40, HIGH, 1, c=1, filler=8))
    add(make("k64_cb1", 64, -1.0, 2, c=2, cb=1))
    add(make("k136", 136, -2.0, 3))
    add(make("k256", 256, -2.5, 4))
    add(make("k528", 528, -3.0, 5, c=3, cb=2))
    add(make("k1024_filler", 1024, -3.5, 6, c=2, cb=0, filler=16))
    add(make("k6144", 6144, -4.2, 7, c=2, cb=1))
    add(make("k6144_first", 6144, HIGH, 8))
    add(make("k48", 48, -1.0, 9, filler=16))
    add(make("k72", 72, -1.5, 10, c=2, cb=0, filler=8))
    add(make("k200", 200, -2.0, 11))
    add(make("k320", 320, -2.5, 12, c=2, cb=1))
    add(make("k1008", 1008, -3.5, 13))
    add(make("k2240", 2240, -3.9, 14, c=4, cb=3))
    add(make("k3136_low", 3136, -6.0, 15))
    add(make("k4032", 4032, -4.0, 16, c=2, cb=0, filler=56))
    add(make("k5952", 5952, -4.1, 17))
    add(make("k64_low", 64, -5.0, 22))
    add(make("k256_low", 256, -5.0, 23))
    add(make("k6144_low", 6144, -5.5, 24))
    add(make("k40_zero", 40, HIGH, 18, filler=8, kind="zero"))
    add(make("k1056_zero", 1056, HIGH, 19, c=2, cb=1, kind="zero"))
    add(make("k512_noise", 512, HIGH, 20, kind="noise"))
    add(make("k104_noise", 104, HIGH, 21, c=2, cb=0, filler=24, kind="noise"))
    # decision reads that end with two output words
    add(make("k88_filler", 88, -1.5, 25, filler=8))
    add(make("k504", 504, -3.0, 26, c=2, cb=1))

    # early stop off, other caps and scales
    add(make("k528_full", 528, -3.0, 30, c=3, cb=1, early=0, cap=3))
    add(make("k2240_full", 2240, -3.9, 31, early=0, cap=3))
    add(make("k256_cap1", 256, -1.0, 32, early=0, cap=1))
    add(make("k1024_cap15", 1024, -5.5, 33, cap=15, scale=15))
    add(make("k136_scale0", 136, 0.0, 34, cap=2, scale=0))
    add(make("k6144_scale8", 6144, -4.3, 35, cap=4, scale=8))

    # other legal tables through i_qpp
    for n, table in enumerate(TABLE_6144):
        add(make("k6144_table%d" % n, 6144, -4.2, 40 + n, table=table))
    for n, k in enumerate([40, 64, 136, 256, 1024, 4096]):
        add(make("k%d_random" % k, k, -2.5 if k < 1000 else -4.0, 50 + n,
                 table=tdec_fixed.random_qpp(k, rng)))

    # entries raised by multiples of K
    raised_blocks(add, RAISED, 500)

    # a spread of the other sizes, back to back, every second one with a random table
    sizes = tables.block_sizes()
    for n, index in enumerate(range(3, len(sizes), 9)):
        k = sizes[index]
        es_n0 = -1.5 if k < 200 else -2.5 if k < 600 else -3.5 if k < 2000 else -4.0
        table = tdec_fixed.random_qpp(k, rng) if n % 2 else None
        add(make("sweep%d" % k, k, es_n0, 100 + n, table=table))

    # error paths, each followed by a clean block
    error_path_blocks(add, 6144, 6144, -4.2)

    # throughput and capacity, six iterations without early stop at full rate
    for n in range(4):
        add(make("tput%d" % n, 6144, -4.2, 80 + n, early=0, full_rate=1, group="6144"))
    others = TABLE_6144 + [tdec_fixed.random_qpp(6144, rng) for _ in range(3)]
    for t, table in enumerate(others):
        for n in range(3):
            add(make("tput_t%d_%d" % (t, n), 6144, -4.2, 300 + 3 * t + n, early=0, full_rate=1,
                     group="6144/%d" % t, table=table))
    for n in range(3):
        add(make("tput_raised%d" % n, 6144, -4.2, 320 + n, early=0, full_rate=1,
                 group="6144/raised", table=raised(6144, TABLE_6144[0], 1, 1)))
    for k in [40, 64, 136, 256, 528, 1024, 2048, 4096]:
        for n in range(3):
            add(make("cap%d_%d" % (k, n), k, -3.0, 90 + n, early=0, full_rate=1, group=str(k)))
    return blocks


def error_path_blocks(add, sys_k, long_k, long_es_n0):
    add(make("parity_input", 528, HIGH, 60, event="parity_input"))
    add(make("after_parity", 528, HIGH, 61, c=2, cb=1))
    add(make("parity_ext", 1008, HIGH, 62, early=0, event="parity_ext"))
    add(make("parity_sys", sys_k, HIGH, 75, early=0, event="parity_sys"))
    add(make("after_parity_sys", 2240, HIGH, 76))
    add(make("timeout", 1008, HIGH, 63, early=0, event="timeout", watchdog=500))
    add(make("kill", 2240, HIGH, 64, early=0, event="kill", kill_delay=600))
    add(make("after_kill", 104, HIGH, 65))
    add(make("kill_load", 1008, HIGH, 66, event="kill_load"))
    add(make("after_load", 528, HIGH, 67, c=2, cb=1))
    add(make("long", long_k, long_es_n0, 68, early=0))
    add(make("kill_wait", 528, HIGH, 69, early=0, event="kill_wait"))
    add(make("after_wait", 40, HIGH, 70, filler=8))
    add(make("before_restart", 3136, HIGH, 71, early=0))
    add(make("restart", 1008, HIGH, 72, early=0, event="restart"))
    add(make("restart_beat", 528, HIGH, 73, early=0, c=2, cb=1, event="restart"))
    add(make("restart_zero", 40, HIGH, 74, early=0, filler=8, kind="zero", event="restart"))
    # a kill that arrives with the last beat of a block
    add(make("kill_last", 1008, HIGH, 77, event="kill_last"))
    add(make("after_kill_last", 528, HIGH, 78))
    # a short block that ends its decode while the block before it still leaves slowly
    add(make("slow_out", 1024, HIGH, 79, event="slow_out"))
    add(make("behind_slow_out", 40, HIGH, 86, filler=8))
    # a block cut short by its kill, then at once the first block of a new job in that slot
    add(make("kill_load_slot", 528, HIGH, 87, c=2, cb=1, event="kill_load", barrier=1))
    add(make("new_job_slot", 1008, HIGH, 88, c=2, cb=0, filler=8, same_slot=1))
    # the rest of a killed block still offered after its kill, then a new job in that slot
    add(make("kill_tail", 1008, HIGH, 89, event="kill_tail"))
    add(make("after_kill_tail", 528, HIGH, 90, same_slot=1))
    # PARITY_INJECT withdrawn before the first write, withdrawn and armed again, and a
    # withdrawal or a write that re-arms placed around the injected store, which the store_
    # block of each memory finds
    add(make("withdraw_input", 40, HIGH, 400, filler=8, early=0, event="withdraw_input"))
    add(make("rearm_input", 40, HIGH, 401, early=0, event="rearm_input"))
    add(make("withdraw_ext", 40, HIGH, 402, early=0, event="withdraw_ext"))
    add(make("rearm_ext", 40, HIGH, 403, early=0, event="rearm_ext"))
    seed = 404
    for memory in ("input", "ext"):
        add(make("store_" + memory, 40, HIGH, seed, early=0, event="store_" + memory))
        seed += 1
        for event, timings in (("timed_", (-2, -1, 0, 1)), ("timed_rearm_", (-1, 0))):
            for timing in timings:
                add(make("%s%s_%d" % (event, memory, timing), 40, HIGH, seed, early=0,
                         event=event + memory, timing=timing))
                seed += 1
        if memory == "input":
            # the second beat right behind the first, so the re-armed write is the next cycle's
            add(make("timed_next_input_0", 40, HIGH, seed, early=0, event="timed_next_input"))
            seed += 1
    add(make("after_timed", 528, HIGH, seed))


# a restarted block first receives part of another codeword
FIRST_PASS = {"restart": (126, 0), "restart_beat": (66, 1), "restart_zero": (5, 1)}


def mark_barriers(blocks):
    current = None
    table_now = {k: tuple(t) for k, *t in tables.qpp_table()}
    for index, block in enumerate(blocks):
        config = (block["cap"], block["scale"], block["early"], block["watchdog"])
        table = (block["f1"], block["f2"])
        block["barrier"] = int(index == 0 or config != current or table_now[block["k"]] != table
                               or block["wait"]
                               or block["event"] in ALONE or blocks[index - 1]["event"] in ALONE)
        current = config
        table_now[block["k"]] = table


def expect(blocks, engines):
    options = tdec_fixed.Options(max_engines=engines)
    for block in blocks:
        block["p"] = tdec_fixed.engine_count(block["k"], engines)
        if block["event"] in KILLED:
            block["outcome"] = "KILL"
            continue
        if block["event"] in ERROR_REASON or (block["event"].startswith("timed_")
                                               and block["timing"] >= 0):
            block["outcome"] = "ERR %d" % ERROR_REASON.get(block["event"], KILL_PARITY)
            continue
        llr = block["llr"]
        result = tdec_fixed.decode(llr[0][None], llr[1][None], llr[2][None], block["f1"],
                                   block["f2"], block["cap"], block["scale"],
                                   bool(block["early"]), block["filler"], block["c"] > 1,
                                   opts=options)
        block["outcome"] = "OUT"
        block["hard"] = result.hard[0]
        block["iterations"] = int(result.iterations[0])
        block["halves"] = int(result.halves[0])
        block["crc_ok"] = int(result.crc_ok[0])
        block["all_zero"] = int(result.all_zero[0])


def injections(block):
    """Injected writes that the block's memory reports, by the rules of PARITY_INJECT."""
    event = block["event"]
    memory = event.rsplit("_", 1)[-1]
    if event in ("parity_input", "parity_ext", "parity_sys", "rearm_input", "rearm_ext",
                 "store_input", "store_ext"):
        return {memory: 1}
    if event.startswith(("timed_rearm_", "timed_next_")):
        return {memory: 2 if block["timing"] == 0 else 1}
    if event.startswith("timed_"):
        return {memory: 1 if block["timing"] >= 0 else 0}
    return {}


def hex_words(bits):
    words = []
    for start in range(0, len(bits), 16):
        chunk = bits[start:start + 16]
        words.append("%04x" % sum(int(b) << j for j, b in enumerate(chunk)))
    return "".join(words)


def write(out_dir, blocks, engines):
    begin = time.time()
    mark_barriers(blocks)
    expect(blocks, engines)

    slot = 0
    with open(os.path.join(out_dir, "tdec_blocks.txt"), "w") as f:
        f.write("%d\n" % len(blocks))
        for index, b in enumerate(blocks):
            restart_beat, with_beat = FIRST_PASS.get(b["name"], (0, 0))
            slot = slot if b["same_slot"] else index % N_JOB_SLOTS
            f.write("%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                b["k"], b["k_idx"], b["c"], b["cb"], b["filler"], b["early"], b["cap"],
                b["scale"], b["watchdog"], EVENTS.index(b["event"]), b["f1"], b["f2"],
                b["barrier"], b["full_rate"], b["kill_delay"], restart_beat, with_beat, slot,
                b["timing"]))
            for step in range(b["k"] + 4):
                f.write("%d %d %d\n" % tuple(int(b["llr"][d][step]) & 0x3F for d in range(3)))
            if b["name"] in FIRST_PASS:
                first = make("first", b["k"], HIGH, 1000 + b["seed"], c=b["c"], cb=b["cb"],
                             filler=b["filler"])
                steps = 4 * (restart_beat + 1)
                assert (first["llr"][:, :steps] != b["llr"][:, :steps]).any()
                for step in range(steps):
                    f.write("%d %d %d\n" % tuple(int(first["llr"][d][step]) & 0x3F
                                                  for d in range(3)))
    with open(os.path.join(out_dir, "qpp.txt"), "w") as f:
        for _, f1, f2 in tables.qpp_table():
            f.write("%d %d\n" % (f1, f2))
    with open(os.path.join(out_dir, "tdec_expect.json"), "w") as f:
        json.dump([{
            "name": b["name"], "k": b["k"], "p": b["p"], "engines": engines, "c": b["c"], "cb": b["cb"],
            "filler": b["filler"], "f1": b["f1"], "f2": b["f2"], "seed": b["seed"],
            "kind": b["kind"], "es_n0_db": b["es_n0_db"], "early": b["early"], "cap": b["cap"],
            "scale": b["scale"], "event": b["event"], "group": b["group"],
            "outcome": b["outcome"], "hard": hex_words(b["hard"]) if "hard" in b else None,
            "sent_errors": int((b["hard"] != b["bits"]).sum()) if "hard" in b else None,
            "iterations": b.get("iterations"), "halves": b.get("halves"),
            "crc_ok": b.get("crc_ok"), "all_zero": b.get("all_zero"),
            "injections": injections(b),
        } for b in blocks], f)
    decoded = [b for b in blocks if b["outcome"] == "OUT"]
    print("gen.py: %d blocks at %d engines (%d decoded, %d passing the crc, iterations %s), "
          "%.0f s" % (len(blocks), engines, len(decoded), sum(b["crc_ok"] for b in decoded),
                      sorted(set(b["iterations"] for b in decoded)), time.time() - begin))


if __name__ == "__main__":
    write(sys.argv[1], block_list(), tdec_fixed.MAX_ENGINES)
