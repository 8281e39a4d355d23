#!/usr/bin/env python3
"""Stimulus and expected symbols for tb_ingress.

Each carrier stream is modelled from the ingress rules of the interface
specification: windows of 30,720 samples starting TOFF samples after their
marker (predicted from the previous marker for a negative TOFF), cyclic prefix
removal, and derotation by exp(-j*2*pi*phase/2^32) with the phase advancing by
NCO_FREQ on every accepted sample from zero at the first sample after enable.
"""
import json
import os
import sys

import numpy as np

SF = 30720
N = 2048
SEED = 7001
# cycles before a reset in which a completed symbol may still wait in a ring
LOSS_WINDOW = 12000


def cp_lengths(cp_long, cp_short):
    return [cp_long if l in (0, 7) else cp_short for l in range(14)]


class Stream:
    """One enabled stretch of a carrier."""

    def __init__(self, rng, length, markers, lost=(), sigma=3277.0):
        self.length = length
        self.markers = dict(markers)
        self.lost = set(lost)
        re = np.clip(np.round(rng.normal(0, sigma, length)), -32768, 32767).astype(np.int64)
        im = np.clip(np.round(rng.normal(0, sigma, length)), -32768, 32767).astype(np.int64)
        self.x = re + 1j * im

    def tuser(self, i):
        if i in self.markers and i not in self.lost:
            return (self.markers[i] << 1) | 1
        return 0


def derotate(x, freq):
    k = np.arange(len(x), dtype=np.int64)
    phase = (k * freq) % (1 << 32)
    return x * np.exp(-2j * np.pi * phase / 2.0 ** 32)


def windows(stream, toff):
    """Window start sample and subframe number, from the markers actually sent."""
    sent = sorted((i, n) for i, n in stream.markers.items() if i not in stream.lost)
    result = []
    for k, (index, number) in enumerate(sent):
        if toff >= 0:
            result.append((index + toff, number))
            continue
        predicted = sent[k - 1][0] + SF + toff if k > 0 and index - sent[k - 1][0] <= SF else None
        if predicted is not None and predicted <= index:
            result.append((predicted, number))
        elif index + toff >= 0:
            result.append((index + toff, number))
    return result


def symbols(stream, carrier, cfg, start, number, enable_index=0):
    out = []
    offset = start
    for l, cp in enumerate(cp_lengths(cfg["cp_long"], cfg["cp_short"])):
        first = offset + cp
        last = first + N - 1
        offset = last + 1
        if first < enable_index or last >= stream.length:
            continue
        out.append({"carrier": carrier, "subframe": number % 1024, "symbol": l,
                    "first": first, "last": last})
    return out


# phase C: a carrier at one sample per cycle into a stalled output, then at half rate so that
# the ring drains
OVERRUN_PHASE_CYCLES = 4 * (600 + SF + 3 * 2400) + 40000
OVERRUN_STALL_AT = 5000
OVERRUN_STALL = 6000
OVERRUN_DRAIN = 12000


def overrun_times(length, start, ready):
    times = np.empty(length, dtype=np.int64)
    t = start
    for i in range(length):
        if i == OVERRUN_STALL_AT:
            ready[t:t + OVERRUN_STALL] = 0
        times[i] = t
        t += 1 if i < OVERRUN_STALL_AT + OVERRUN_STALL else 2
    return times


def overrun_status(n, s, first):
    """Symbols across the overrun may be dropped, later ones of that subframe are bad."""
    if n != first:
        return "good"
    if s["last"] < OVERRUN_STALL_AT:
        return "good"
    if s["first"] >= OVERRUN_STALL_AT + OVERRUN_STALL + OVERRUN_DRAIN:
        return "bad"
    return "optional"


def main():
    out = sys.argv[1]
    rng = np.random.default_rng(SEED)
    cfgs = [
        {"cp_long": 160, "cp_short": 144, "toff": 37, "df": 7000.0, "gap": 20000},
        {"cp_long": 268, "cp_short": 126, "toff": -200, "df": -12500.0, "gap": 20000},
        {"cp_long": 160, "cp_short": 144, "toff": 50, "df": 2300.0, "gap": 20000},
        {"cp_long": 160, "cp_short": 144, "toff": 0, "df": -900.0, "gap": 256},
    ]
    for cfg in cfgs:
        cfg["nco"] = int(round(cfg["df"] / 30.72e6 * 2 ** 32)) % (1 << 32)

    # phase A streams
    s0 = Stream(rng, 300 + SF + 37 + 3 * 2200, {300: 5, 300 + SF: 6})
    s1 = Stream(rng, 100 + 2 * SF - 200 + 3 * 2300, {100: 1022, 100 + SF: 1023, 100 + 2 * SF: 7})
    s2 = Stream(rng, 200 + 2 * SF + 50 + 3 * 2200, {200: 100, 200 + SF: 101, 200 + 2 * SF: 102},
                lost=[200 + SF])
    c3_short = 1
    m3 = [50, 50 + SF - c3_short, 50 + 2 * SF - c3_short]
    s3 = Stream(rng, m3[2] + 3 * 2200, {m3[0]: 500, m3[1]: 501, m3[2]: 502})
    c3_pause_after = m3[1] + 10000
    # phase B stream of carrier 0 after a disable and enable
    sb = Stream(rng, 40 + SF + 37 + 3 * 2200, {40: 900, 40 + SF: 901})
    # carrier 1 again: its first window starts after the enable, so it is kept
    sb1 = Stream(rng, 600 - 200 + 2 * 2400, {600: 300})
    stall_at = 5000

    streams_a = [s0, s1, s2, s3]
    rates = [0.12, 0.21, 0.21, 0.21]

    cycles = []
    # phase A timeline: per cycle (ready, [enable, valid, data, user] x 4)
    total_a = 0
    times = []
    for c, s in enumerate(streams_a):
        t = 10
        sample_times = np.empty(s.length, dtype=np.int64)
        gaps = rng.geometric(rates[c], s.length)
        for i in range(s.length):
            t += int(gaps[i])
            # exactly GAP idle cycles passes, GAP + 1 is an underrun
            if c == 3 and i == 5000:
                t = int(sample_times[i - 1]) + cfgs[3]["gap"] + 1
            if c == 3 and i == c3_pause_after + 1:
                t = int(sample_times[i - 1]) + cfgs[3]["gap"] + 2
            sample_times[i] = t
        times.append(sample_times)
        total_a = max(total_a, t + 20)
    end_a = total_a + 40000
    length = end_a + 100 + 40 + sb.length + 6000 + 6000 + 30000 + OVERRUN_PHASE_CYCLES
    ready = np.ones(length, dtype=np.int64)
    ready[:end_a] = (rng.random(end_a) >= 0.1).astype(np.int64)
    enable = np.zeros((4, length), dtype=np.int64)
    valid = np.zeros((4, length), dtype=np.int64)
    data = np.zeros((4, length), dtype=np.int64)
    user = np.zeros((4, length), dtype=np.int64)
    for c, s in enumerate(streams_a):
        enable[c, 5:times[c][-1] + 5] = 1
        valid[c, times[c]] = 1
        data[c, times[c]] = ((s.x.imag.astype(np.int64) & 0xFFFF) << 16) | (s.x.real.astype(np.int64) & 0xFFFF)
        user[c, times[c]] = [s.tuser(i) for i in range(s.length)]
    # phase B: carrier 0 at one sample per cycle, output stalled, then a pause
    tb0 = end_a + 100
    # a short enabled stretch without a marker first, so that the NCO phase
    # must restart at the next enable
    enable[0, tb0 - 90:tb0 - 10] = 1
    valid[0, tb0 - 80:tb0 - 20] = 1
    data[0, tb0 - 80:tb0 - 20] = 0x01000100
    enable[0, tb0:] = 1
    t = tb0 + 5
    tb_times = np.empty(sb.length, dtype=np.int64)
    for i in range(sb.length):
        if i == stall_at:
            ready[t:t + 6000] = 0
        if i == stall_at + 6000:
            t += 6000
        tb_times[i] = t
        t += 1
    t1 = tb0 + 20
    tb1_times = np.empty(sb1.length, dtype=np.int64)
    gaps = rng.geometric(0.2, sb1.length)
    for i in range(sb1.length):
        t1 += int(gaps[i])
        tb1_times[i] = t1
    enable[1, tb0:t1 + 5] = 1
    valid[1, tb1_times] = 1
    data[1, tb1_times] = ((sb1.x.imag.astype(np.int64) & 0xFFFF) << 16) | (sb1.x.real.astype(np.int64) & 0xFFFF)
    user[1, tb1_times] = [sb1.tuser(i) for i in range(sb1.length)]
    valid[0, tb_times] = 1
    data[0, tb_times] = ((sb.x.imag.astype(np.int64) & 0xFFFF) << 16) | (sb.x.real.astype(np.int64) & 0xFFFF)
    user[0, tb_times] = [sb.tuser(i) for i in range(sb.length)]
    enable[0, t + 5:] = 0

    # phase C: ring overrun on carriers 1 and 3, one after the other
    phase_c = t + 1000
    overrun_streams = []
    tc = phase_c
    for c, number, marker in ((1, 910, 600), (3, 930, 40)):
        stream = Stream(rng, marker + SF + 3 * 2400, {marker: number, marker + SF: number + 1})
        stream_times = overrun_times(stream.length, tc + 5, ready)
        enable[c, tc:stream_times[-1] + 5] = 1
        valid[c, stream_times] = 1
        data[c, stream_times] = (((stream.x.imag.astype(np.int64) & 0xFFFF) << 16)
                                 | (stream.x.real.astype(np.int64) & 0xFFFF))
        user[c, stream_times] = [stream.tuser(i) for i in range(stream.length)]
        overrun_streams.append((c, number, stream, stream_times))
        tc = int(stream_times[-1]) + 1000
    length = tc + 30000

    # phase D, carrier 1 once more: its first window starts on the first sample after the
    # enable (-TOFF samples before the marker), which is not before the enable, so it is kept
    # after the overrun streams of phase C, so that it adds no ring load to them
    sc1 = Stream(rng, 200 + 2 * 2400, {200: 400})
    tc1 = tc + 2000
    tc1_times = np.empty(sc1.length, dtype=np.int64)
    gaps = rng.geometric(0.2, sc1.length)
    t2 = tc1 + 20
    for i in range(sc1.length):
        t2 += int(gaps[i])
        tc1_times[i] = t2
    grow = t2 + 30000 - enable.shape[1]
    if grow > 0:
        ready = np.pad(ready, (0, grow), constant_values=1)
        enable, valid, data, user = (np.pad(a, ((0, 0), (0, grow))) for a in (enable, valid, data, user))
    length = max(length, t2 + 30000)
    enable[1, tc1:t2 + 5] = 1
    valid[1, tc1_times] = 1
    data[1, tc1_times] = ((sc1.x.imag.astype(np.int64) & 0xFFFF) << 16) | (sc1.x.real.astype(np.int64) & 0xFFFF)
    user[1, tc1_times] = [sc1.tuser(i) for i in range(sc1.length)]

    # phase E, carrier 1 at half rate: the first marker comes too soon after the enable to
    # keep its window, and the second comes early. Its window starts at that marker, with no
    # window before it, and is bad from its start. The stream stops before the window after it.
    early_gap = 20000
    se1 = Stream(rng, 100 + early_gap + cfgs[1]["toff"] + SF, {100: 600, 100 + early_gap: 601})
    te1 = t2 + 2000
    te1_times = te1 + 20 + 2 * np.arange(se1.length, dtype=np.int64)
    t3 = int(te1_times[-1])
    grow = t3 + 30000 - enable.shape[1]
    if grow > 0:
        ready = np.pad(ready, (0, grow), constant_values=1)
        enable, valid, data, user = (np.pad(a, ((0, 0), (0, grow))) for a in (enable, valid, data, user))
    length = max(length, t3 + 30000)
    enable[1, te1:t3 + 5] = 1
    valid[1, te1_times] = 1
    data[1, te1_times] = ((se1.x.imag.astype(np.int64) & 0xFFFF) << 16) | (se1.x.real.astype(np.int64) & 0xFFFF)
    user[1, te1_times] = [se1.tuser(i) for i in range(se1.length)]

    # reset while the last symbols of phase A are streaming, then a sample on
    # carrier 2 in the first cycle after reset
    last_done = 0
    for c, stream in enumerate(streams_a):
        for start, number in windows(stream, cfgs[c]["toff"]):
            for sym in symbols(stream, c, cfgs[c], start, number):
                last_done = max(last_done, int(times[c][sym["last"]]))
    reset_at = last_done + 1200
    rst_n = np.ones(length, dtype=np.int64)
    rst_n[reset_at:reset_at + 4] = 0
    enable[2, reset_at + 4:reset_at + 20] = 1
    valid[2, reset_at + 4:reset_at + 8] = 1
    data[2, reset_at + 4:reset_at + 8] = 0x00010001

    with open(os.path.join(out, "config.txt"), "w") as f:
        for cfg in cfgs:
            f.write(f"{cfg['cp_long']} {cfg['cp_short']} {cfg['toff'] & 0xFFFF:x} {cfg['nco']:x} {cfg['gap']}\n")
    with open(os.path.join(out, "stimulus.txt"), "w") as f:
        f.write(f"{length}\n")
        cols = [rst_n[:length], ready[:length]]
        for c in range(4):
            cols += [enable[c, :length], valid[c, :length], data[c, :length], user[c, :length]]
        table = np.column_stack(cols)
        np.savetxt(f, table, fmt="%x")

    # expected symbols and events
    expected = []

    def add(stream, carrier, cfg, status_of, sample_times, enable_index=0):
        """Symbols completed shortly before the reset may be lost to it."""
        y = derotate(stream.x, cfg["nco"])
        for start, number in windows(stream, cfg["toff"]):
            if start < enable_index:
                continue
            for sym in symbols(stream, carrier, cfg, start, number):
                status = status_of(number % 1024, sym)
                if status is None:
                    continue
                sym["status"] = status
                sym["done_cycle"] = int(sample_times[sym["last"]])
                sym["may_lose"] = reset_at - LOSS_WINDOW <= sym["done_cycle"] < reset_at
                seg = slice(sym["first"], sym["last"] + 1)
                sym["x"] = [stream.x[seg].real.tolist(), stream.x[seg].imag.tolist()]
                sym["y"] = [y[seg].real.tolist(), y[seg].imag.tolist()]
                expected.append(sym)

    add(s0, 0, cfgs[0], lambda n, s: "good", times[0])
    add(s1, 1, cfgs[1], lambda n, s: "good", times[1])
    # lost marker: the window in progress at the 30,721st sample is bad from then on
    long_at = 200 + SF
    add(s2, 2, cfgs[2], lambda n, s: ("bad" if s["last"] >= long_at else "good") if n == 100 else "good",
        times[2])

    # early marker truncates window 500, the gap spoils window 501 from the pause on
    def c3_status(n, s):
        if n == 500:
            return "good" if s["last"] < m3[1] else None
        if n == 501:
            return "bad" if s["last"] > c3_pause_after else "good"
        return "good"
    add(s3, 3, cfgs[3], c3_status, times[3])

    # ring overrun during the stall: symbols across it may be dropped, later ones are bad
    def b_status(n, s):
        if n == 900:
            if s["last"] < stall_at:
                return "good"
            return "bad" if s["first"] >= stall_at + 6000 else "optional"
        return "good"
    add(sb, 0, cfgs[0], b_status, tb_times)
    add(sb1, 1, cfgs[1], lambda n, s: "good", tb1_times)
    for c, number, stream, stream_times in overrun_streams:
        add(stream, c, cfgs[c], lambda n, s, first=number: overrun_status(n, s, first), stream_times)
    add(sc1, 1, cfgs[1], lambda n, s: "good", tc1_times)
    add(se1, 1, cfgs[1], lambda n, s: "bad", te1_times)

    events = {
        "sf_bad": [[2, 100], [3, 500], [3, 501], [0, 900], [1, 910], [3, 930], [1, 601]],
        "overrun_exact": {"1": 0, "2": 1, "3": 0},
        "overrun_min": {"0": 1},
        "underrun_exact": {"0": 0, "1": 0, "2": 0, "3": 2},
        # the exact counts hold before phase C; later phases add overruns on carriers 1 and 3
        # and the early marker of carrier 1
        "exact_until": phase_c,
        "overrun_after": {"1": 1, "3": 1},
        "underrun_after": {"1": 1},
        "subframes": {
            "0": [5, 6, 900, 901],
            "1": [1022, 1023, 7, 300, 910, 911, 400, 600, 601],
            "2": [100, 102],
            "3": [500, 501, 502, 930, 931],
        },
    }
    with open(os.path.join(out, "expected.json"), "w") as f:
        json.dump({"symbols": expected, "events": events, "reset_cycle": reset_at}, f)


if __name__ == "__main__":
    main()
