#!/usr/bin/env python3
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import tables  # noqa: E402

try:
    import turbo as model_turbo  # noqa: E402
    MODEL = hasattr(model_turbo, "turbo_encode") and hasattr(model_turbo, "maxlog_decode")
except ImportError:
    MODEL = False

POLY_A = 0x864CFB
POLY_B = 0x800063
LLR_MAX = 31
SCALE_EIGHTHS = 6
ITERATION_CAP = 6
WATCHDOG = 0xFFFFF
EVENTS = ["none", "parity_input", "parity_ext", "timeout", "kill", "kill_load", "kill_wait", "restart"]


def block_size_index(k):
    sizes = [k for k, _, _ in tables.qpp_table()]
    return sizes.index(k)


def qpp_params(k):
    for size, f1, f2 in tables.qpp_table():
        if size == k:
            return f1, f2
    raise KeyError(k)


def crc24(bits, poly):
    state = 0
    for b in bits:
        feedback = ((state >> 23) & 1) ^ int(b)
        state = (state << 1) & 0xFFFFFF
        if feedback:
            state ^= poly
    return state


def with_crc(bits, poly):
    crc = crc24(bits, poly)
    return list(bits) + [(crc >> (23 - i)) & 1 for i in range(24)]


def channel(d, es_n0_db, rng):
    # bpsk, positive llr means bit 0, one unit is 0.25 nat
    sigma2 = 1.0 / (2.0 * 10.0 ** (es_n0_db / 10.0))
    y = (1.0 - 2.0 * d.astype(float)) + rng.normal(0.0, np.sqrt(sigma2), d.shape)
    llr = np.rint(4.0 * 2.0 * y / sigma2)
    return np.clip(llr, -LLR_MAX, LLR_MAX).astype(int)


def make_block(name, k, c, cb, filler, es_n0_db, seed, early_stop=1, zero=False, cap=ITERATION_CAP,
               event="none", watchdog=WATCHDOG):
    rng = np.random.default_rng(seed)
    f1, f2 = qpp_params(k)
    poly = POLY_B if c > 1 else POLY_A
    payload = [int(b) for b in rng.integers(0, 2, k - 24 - filler)]
    # fillers lead and do not change a crc that starts from zero
    bits = np.array([0] * filler + with_crc(payload, poly), dtype=np.uint8)
    assert crc24(bits, poly) == 0
    d0, d1, d2 = model_turbo.turbo_encode(bits, f1, f2)
    llr = [channel(np.asarray(d, dtype=np.uint8), es_n0_db, rng) for d in (d0, d1, d2)]
    if zero:
        llr = [np.zeros(k + 4, dtype=int) for _ in range(3)]
    elif cb == 0 and filler:
        # fillers go over the air as 0
        llr[0][:filler] = 0
        llr[1][:filler] = 0
    return {
        "name": name, "k": k, "k_idx": block_size_index(k), "c": c, "cb": cb,
        "filler": filler, "es_n0_db": es_n0_db, "early_stop": early_stop, "cap": cap,
        "zero": zero, "bits": bits.tolist(), "llr": [x.tolist() for x in llr],
        "event": event, "watchdog": watchdog,
    }


def reference(block):
    # float max-log-MAP on the same soft values, fillers forced as the decoder does
    k = block["k"]
    l0, l1, l2 = (np.array(x, dtype=float) for x in block["llr"])
    if block["cb"] == 0 and block["filler"]:
        l0[:block["filler"]] = LLR_MAX
        l1[:block["filler"]] = 0
    f1, f2 = qpp_params(k)
    hard, _ = model_turbo.maxlog_decode(l0, l1, l2, f1, f2, block["cap"], SCALE_EIGHTHS / 8.0)
    return [int(b) for b in hard]


def main():
    out_dir = sys.argv[1]
    if not MODEL:
        print("gen.py: dv/model/turbo.py lacks turbo_encode or maxlog_decode")
        sys.exit(1)
    blocks = []
    high = 1.0
    # decisions must equal the sent bits
    blocks.append(make_block("k40_filler", 40, 1, 0, 8, high, 1))
    blocks.append(make_block("k104", 104, 2, 1, 0, high, 2))
    blocks.append(make_block("k528", 528, 3, 1, 0, high, 3))
    blocks.append(make_block("k1008", 1008, 2, 0, 0, high, 4))
    blocks.append(make_block("k2240", 2240, 1, 0, 16, high, 5))
    blocks.append(make_block("k6144", 6144, 2, 1, 0, high, 6))
    blocks.append(make_block("k6144_full", 6144, 2, 0, 0, high, 7, early_stop=0))
    blocks.append(make_block("k40_zero", 40, 1, 0, 8, high, 8, zero=True))
    blocks.append(make_block("k3136_cap2", 3136, 3, 2, 0, high, 9, early_stop=0, cap=2))
    # against the float reference
    for n in range(8):
        blocks.append(make_block("k528_mid%d" % n, 528, 3, 2, 0, -4.6, 100 + n, early_stop=0))
    for n in range(4):
        blocks.append(make_block("k1504_mid%d" % n, 1504, 2, 1, 0, -4.8, 200 + n, early_stop=0))
    # error paths, each followed by a clean block
    blocks.append(make_block("parity_input", 528, 2, 0, 0, high, 10, event="parity_input"))
    blocks.append(make_block("after_parity", 528, 2, 1, 0, high, 11))
    blocks.append(make_block("parity_ext", 1008, 2, 0, 0, high, 12, early_stop=0, event="parity_ext"))
    blocks.append(make_block("timeout", 1008, 2, 1, 0, high, 13, event="timeout", watchdog=500))
    blocks.append(make_block("kill", 2240, 2, 0, 0, high, 14, early_stop=0, event="kill"))
    blocks.append(make_block("after_kill", 104, 1, 0, 0, high, 15))
    blocks.append(make_block("kill_load", 1008, 2, 0, 0, high, 16, event="kill_load"))
    blocks.append(make_block("after_load", 528, 2, 1, 0, high, 17))
    blocks.append(make_block("long", 3136, 2, 0, 0, high, 18, early_stop=0))
    blocks.append(make_block("kill_wait", 528, 2, 1, 0, high, 19, event="kill_wait"))
    blocks.append(make_block("after_wait", 40, 1, 0, 8, high, 20))
    # a partial load that is thrown away, then the block again with other values, while the
    # decoder works on the other buffer
    blocks.append(make_block("before_restart", 3136, 2, 1, 0, high, 21, early_stop=0))
    blocks.append(make_block("restart", 1008, 2, 0, 0, high, 22, event="restart"))
    blocks.append(make_block("restart_beat", 528, 2, 1, 0, high, 23, event="restart"))
    blocks.append(make_block("restart_zero", 40, 1, 0, 8, high, 24, zero=True, event="restart"))
    # first pass: soft values of another codeword, restart beat, beat taken in the restart cycle
    first_pass = {
        "restart": (make_block("first", 1008, 2, 0, 0, high, 32), 126, 0),
        "restart_beat": (make_block("first", 528, 2, 1, 0, high, 33), 66, 1),
        "restart_zero": (make_block("first", 40, 1, 0, 8, high, 34), 5, 1),
    }
    for block in blocks:
        block["mode"] = "mid" if "_mid" in block["name"] else "high"
        block["reference"] = reference(block) if block["mode"] == "mid" else None

    with open(os.path.join(out_dir, "tdec_blocks.txt"), "w") as f:
        f.write("%d\n" % len(blocks))
        for b in blocks:
            f.write("%d %d %d %d %d %d %d %d %d %d\n" % (
                b["k"], b["k_idx"], b["c"], b["cb"], b["filler"], b["early_stop"], b["cap"],
                SCALE_EIGHTHS, b["watchdog"], EVENTS.index(b["event"])))
            l0, l1, l2 = b["llr"]
            for step in range(b["k"] + 4):
                f.write("%d %d %d\n" % (l0[step] & 0x3F, l1[step] & 0x3F, l2[step] & 0x3F))
    with open(os.path.join(out_dir, "tdec_first.txt"), "w") as f:
        f.write("%d\n" % len(first_pass))
        for index, b in enumerate(blocks):
            if b["name"] not in first_pass:
                continue
            first, restart_beat, with_beat = first_pass[b["name"]]
            f.write("%d %d %d\n" % (index, restart_beat, with_beat))
            l0, l1, l2 = first["llr"]
            assert any(first["llr"][d][:4 * restart_beat] != b["llr"][d][:4 * restart_beat] for d in range(3))
            for step in range(4 * (restart_beat + 1)):
                f.write("%d %d %d\n" % (l0[step] & 0x3F, l1[step] & 0x3F, l2[step] & 0x3F))
    with open(os.path.join(out_dir, "qpp.txt"), "w") as f:
        for k, f1, f2 in tables.qpp_table():
            f.write("%d %d\n" % (f1, f2))
    with open(os.path.join(out_dir, "tdec_expect.json"), "w") as f:
        json.dump([{key: b[key] for key in ("name", "k", "c", "cb", "filler", "mode", "zero",
                                              "early_stop", "cap", "bits", "reference", "event")}
                   for b in blocks], f)
    print("gen.py: %d blocks, reference dv/model/turbo.py" % len(blocks))


if __name__ == "__main__":
    main()
