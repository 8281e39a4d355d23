#!/usr/bin/env python3
import argparse
import os
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import air  # noqa: E402
import coding  # noqa: E402
import rx  # noqa: E402
import tables  # noqa: E402

SAMPLE_PERIOD = 2
TRAIL_SAMPLES = 160 + 2048
DEADLINE_REL = 3000000
OUT_BASE = 0x20000000
OUT_STRIDE = 0x10000
SNR_DB = 30.0


@dataclass
class Entry:
    desc: rx.Descriptor
    after_cpl: int = 0
    after_sf: int = 0
    deadline_rel: int = DEADLINE_REL
    tx: object = None
    stream_index: int = 0
    mode: str = None
    flags: int = 0
    expect: tuple = None
    out: bytes = b""


class CarrierPlan:
    def __init__(self, first_subframe, num_subframes, channel):
        self.first_subframe = first_subframe
        self.grids = [air.SubframeGrid() for _ in range(num_subframes)]
        self.channel = channel
        self.i = None
        self.q = None

    def subframe_number(self, index):
        return (self.first_subframe + index) % 1024


class CaseBuilder:
    def __init__(self, name, seed):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.config = rx.Config()
        self.carriers = {}
        self.entries = []
        self.table = rx.ProcessTable()
        self.params = {"SAMPLE_PERIOD": SAMPLE_PERIOD, "DRAM_LATENCY": 120, "BACKPRESSURE": 0}
        self.notes = []

    # stimulus

    def add_carrier(self, carrier, first_subframe, num_subframes, channel):
        self.carriers[carrier] = CarrierPlan(first_subframe, num_subframes, channel)
        enabled = list(self.config.enabled_carriers)
        enabled[carrier] = True
        self.config.enabled_carriers = tuple(enabled)

    def post(self, desc, after_cpl=0, after_sf=0, stream_index=0):
        desc.tag = len(self.entries)
        if desc.out_addr == 0:
            desc.out_addr = OUT_BASE + OUT_STRIDE * len(self.entries)
        if desc.carrier in self.carriers:
            desc.subframe = self.carriers[desc.carrier].subframe_number(stream_index)
        entry = Entry(desc, after_cpl, after_sf, stream_index=stream_index)
        self.entries.append(entry)
        return entry

    def transmit(self, entry, tb_bits=None):
        desc = entry.desc
        if tb_bits is None:
            tb_bits = self.rng.integers(0, 2, desc.tb_size, dtype=np.uint8)
        entry.tx = rx.transmit(desc, tb_bits)
        grid = self.carriers[desc.carrier].grids[entry.stream_index]
        grid.place_job(desc.rb_start, desc.num_rb, entry.tx.symbols, desc.zc_root, desc.n_cs)
        return entry.tx

    def render(self):
        for plan in self.carriers.values():
            body = np.concatenate([grid.time_signal() for grid in plan.grids])
            signal = np.concatenate([body, np.zeros(TRAIL_SAMPLES, dtype=complex)])
            plan.i, plan.q = air.quantize(plan.channel.apply(signal))

    # expectations

    def reject(self, entry, status):
        entry.expect = (status, rx.FLAG_MASK, 0, 0, 0, 0)

    def admit(self, entry):
        """Validation and acquire; returns True when the job is admitted."""
        reason = rx.illegal_reason(entry.desc, self.config)
        if reason is not None:
            self.reject(entry, rx.ILLEGAL)
            return False
        status, mode, flags = self.table.acquire(entry.desc, entry)
        if status is not None:
            self.reject(entry, status)
            return False
        entry.mode = mode
        entry.flags = flags
        return True

    def expect_illegal(self, entry, reason_expected):
        reason = rx.illegal_reason(entry.desc, self.config, self.table)
        if reason != reason_expected:
            raise AssertionError("%s: descriptor %d breaks %r, wanted %r"
                                 % (self.name, len(self.entries), reason, reason_expected))
        self.reject(entry, rx.ILLEGAL)

    def complete(self, entry, compare_output=True):
        desc = entry.desc
        if entry.mode is None:
            raise AssertionError("%s: descriptor with tag %d was not admitted" % (self.name, desc.tag))
        plan = self.carriers[desc.carrier]
        grid = air.receive_grid(plan.i, plan.q, entry.stream_index,
                                nco_freq=plan.channel.nco_freq())
        symbols, noise = rx.equalize(grid, desc, plan.channel.noise_var_bin())
        soft = rx.soft_bits(symbols, noise, desc)
        stored = None
        if entry.mode == "RETX":
            stored = self.table.entries[desc.harq_proc].buffers
        result = rx.decode_soft(desc, soft, self.config, entry.mode, stored, entry.flags)
        self.table.release(desc, entry.mode, result.buffers)
        ok = result.status == rx.OK
        if ok and not np.array_equal(result.tb_bits, entry.tx.tb_bits):
            raise AssertionError("%s: model decoded wrong bits with a passing CRC" % self.name)
        out_bytes = desc.tb_size // 8 if ok and compare_output else 0
        entry.out = coding.bits_to_bytes(result.tb_bits) if out_bytes else b""
        entry.expect = (result.status, rx.FLAG_MASK, result.flags, result.num_cb,
                        result.cb_crc_ok, out_bytes)
        return result

    # files

    def setup_lines(self):
        lines = []

        def write(name, index, value):
            lines.append("W %s %x %08x" % (name, index, value & 0xFFFFFFFF))

        write("CRC_POLY_A", 0, tables.crc_poly_a())
        write("CRC_POLY_B", 0, tables.crc_poly_b())
        for index, k in enumerate(tables.block_sizes()):
            write("QPP", index, tables.qpp_register(k))
        for index, value in enumerate(tables.colperm()):
            write("COLPERM", index, value)
        for index, value in enumerate(tables.rv_columns()):
            write("RV_COL", index, value)
        for index, value in enumerate(tables.seeds()):
            write("SEED", index, value)
        write("DEC_CTRL", 0, self.config.dec_ctrl())
        write("HARQ_BASE_LO", 0, self.config.harq_base & 0xFFFFFFFF)
        write("HARQ_BASE_HI", 0, self.config.harq_base >> 32)
        write("HARQ_STRIDE", 0, self.config.harq_stride)
        write("HARQ_SIZE", 0, self.config.harq_size)
        for carrier in sorted(self.carriers):
            plan = self.carriers[carrier]
            write("CAR_CP", carrier, (144 << 16) | 160)
            write("CAR_TOFF", carrier, 0)
            write("CAR_NCO", carrier, plan.channel.nco_freq())
            write("CAR_GAP", carrier, 0x100)
            write("CAR_CTRL", carrier, 1)
        return lines

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        missing = [index for index, entry in enumerate(self.entries) if entry.expect is None]
        if missing:
            raise AssertionError("%s: no expectation for descriptors %s" % (self.name, missing))

        with open(os.path.join(folder, "setup.txt"), "w") as handle:
            handle.write("# %s\n" % self.name)
            handle.write("\n".join(self.setup_lines()) + "\n")

        longest = 0
        for carrier, plan in self.carriers.items():
            subframes = [plan.subframe_number(index) for index in range(len(plan.grids) + 1)]
            tdata, tuser = air.stream_words(plan.i, plan.q, subframes)
            longest = max(longest, len(tdata))
            with open(os.path.join(folder, "carrier%d.txt" % carrier), "w") as handle:
                handle.write("".join("%08x %03x\n" % pair for pair in zip(tdata, tuser)))

        with open(os.path.join(folder, "descs.txt"), "w") as handle:
            for entry in self.entries:
                words = " ".join("%08x" % word for word in entry.desc.words())
                handle.write("%d %d %d %s\n" % (entry.after_cpl, entry.after_sf,
                                                entry.deadline_rel, words))

        with open(os.path.join(folder, "expect.txt"), "w") as handle:
            for index, entry in enumerate(self.entries):
                status, mask, flags, num_cb, cb_ok, out_bytes = entry.expect
                handle.write("%d %02x %02x %d %08x %d\n" % (status, mask, flags, num_cb,
                                                           cb_ok, out_bytes))
                if out_bytes:
                    with open(os.path.join(folder, "out%d.txt" % index), "w") as out:
                        out.write("".join("%02x\n" % byte for byte in entry.out))

        period = int(self.params["SAMPLE_PERIOD"])
        self.params.setdefault("MAX_CYCLES", period * longest + 400000)
        with open(os.path.join(folder, "params.txt"), "w") as handle:
            for key, value in self.params.items():
                handle.write("%s %s\n" % (key, value))
            if self.notes:
                handle.write("CASE_NOTE %s\n" % " ".join(self.notes))


def default_channel(seed, snr_db=SNR_DB, cfo_hz=1200.0, delay=3):
    taps = ((0, 0.85), (4, 0.4 + 0.25j), (11, -0.15j))
    power = sum(abs(gain) ** 2 for _, gain in taps)
    taps = tuple((d, g / np.sqrt(power)) for d, g in taps)
    return air.Channel(taps, cfo_hz=cfo_hz, delay=delay, snr_db=snr_db, seed=seed)


def decode_job(builder, carrier=0, stream_index=1, tb_size=8, num_rb=1, rb_start=0,
               modulation=0, rv=0, ndi=0, proc=0, root=1, n_cs=0, seed_idx=0,
               after_cpl=0, after_sf=0):
    desc = rx.Descriptor(carrier=carrier, modulation=modulation, rv=rv, ndi=ndi,
                         harq_proc=proc, seed_idx=seed_idx, rb_start=rb_start,
                         num_rb=num_rb, zc_root=root, n_cs=n_cs, tb_size=tb_size)
    return builder.post(desc, after_cpl, after_sf, stream_index)


# cases

def case_qpsk_k40(seed):
    b = CaseBuilder("qpsk_k40", seed)
    b.add_carrier(0, 40, 2, default_channel(seed))
    job = decode_job(b, tb_size=8, num_rb=1, rb_start=17, proc=3, root=5, n_cs=2, seed_idx=1)
    b.transmit(job)
    b.render()
    b.admit(job)
    b.complete(job)
    b.notes.append("one QPSK job, TB 8 bits, K 40 with 8 fillers, M 1, E 288 wraps the"
                   " circular buffer of 132 bits; stream is subframes 40 and 41 and one"
                   " symbol of 42; the job is on subframe 41")
    return b


def case_qpsk_small(seed):
    b = CaseBuilder("qpsk_small", seed)
    b.add_carrier(0, 200, 2, default_channel(seed))
    job = decode_job(b, tb_size=976, num_rb=6, rb_start=30, proc=7, root=37, n_cs=5, seed_idx=2)
    b.transmit(job)
    b.render()
    b.admit(job)
    b.complete(job)
    b.notes.append("one QPSK job, TB 976 bits, K 1008 with 8 fillers, M 6")
    return b


def case_qpsk_multi_cb(seed):
    b = CaseBuilder("qpsk_multi_cb", seed)
    b.add_carrier(0, 1022, 2, default_channel(seed))
    job = decode_job(b, tb_size=8000, num_rb=50, rb_start=25, proc=12, root=101, n_cs=9,
                     seed_idx=3, rv=1)
    b.transmit(job)
    b.render()
    b.admit(job)
    b.complete(job)
    b.notes.append("one QPSK job with two code blocks (K 4032 and 4096, 56 fillers), M 50,"
                   " rv 1, subframe numbers 1022 and 1023 then marker 0")
    return b


def case_qpsk_retx(seed):
    b = CaseBuilder("qpsk_retx", seed)
    b.add_carrier(0, 300, 3, default_channel(seed))
    first = decode_job(b, stream_index=1, tb_size=2000, num_rb=3, rb_start=4, proc=21,
                       ndi=1, rv=0, root=11, seed_idx=4)
    second = decode_job(b, stream_index=2, tb_size=2000, num_rb=12, rb_start=50, proc=21,
                        ndi=1, rv=2, root=61, n_cs=3, seed_idx=4, after_cpl=1)
    tx = b.transmit(first)
    b.transmit(second, tx.tb_bits)
    b.render()
    b.admit(first)
    result = b.complete(first)
    if result.status != rx.CRC_FAIL:
        raise AssertionError("qpsk_retx: first transmission must fail")
    b.admit(second)
    result = b.complete(second)
    if result.status != rx.OK or not result.flags & rx.RETX:
        raise AssertionError("qpsk_retx: retransmission must combine and pass")
    b.notes.append("TB 2000 bits on process 21: rv 0 at M 3 (rate 2.3) fails and leaves the"
                   " process VALID; rv 2 at M 12 on the next subframe, posted after the first"
                   " completion, runs RETX and passes")
    return b


def case_illegal(seed):
    b = CaseBuilder("illegal", seed)
    b.add_carrier(0, 500, 2, default_channel(seed))

    # a waiting job owns process 5
    owner = decode_job(b, tb_size=480, num_rb=4, rb_start=0, proc=5, root=7, seed_idx=5)
    b.transmit(owner)
    b.render()
    b.admit(owner)

    legal = dict(tb_size=64, num_rb=2, rb_start=10, root=3, seed_idx=0)
    kinds = [
        ("opcode", dict(opcode=0)),
        ("opcode", dict(opcode=5)),
        ("carrier disabled", dict(carrier=3)),
        ("allocation", dict(num_rb=7)),
        ("allocation", dict(num_rb=0)),
        ("allocation", dict(num_rb=101)),
        ("allocation", dict(rb_start=96, num_rb=5)),
        ("reference signal", dict(zc_root=0)),
        ("reference signal", dict(zc_root=23)),
        ("reference signal", dict(n_cs=12)),
        ("tb size", dict(tb_size=0)),
        ("tb size", dict(tb_size=68)),
        ("too many code blocks", dict(tb_size=200000, num_rb=100, rb_start=0)),
        ("repetition", dict(tb_size=16, num_rb=15, rb_start=0)),
        ("alignment", dict(out_addr=OUT_BASE + 0x10)),
        ("harq region", dict(tb_size=30000, num_rb=100, rb_start=0)),
        ("harq region", dict(harq_proc=64)),
    ]
    proc = 30
    for reason, fields in kinds:
        values = dict(legal)
        values.update(fields)
        desc = rx.Descriptor(opcode=values.pop("opcode", rx.OP_DECODE),
                             carrier=values.pop("carrier", 0),
                             harq_proc=values.pop("harq_proc", proc),
                             zc_root=values.pop("zc_root", values.pop("root")),
                             out_addr=values.pop("out_addr", 0), **values)
        proc += 1
        entry = b.post(desc, 0, 0, 1)
        b.expect_illegal(entry, reason)

    busy = decode_job(b, tb_size=480, num_rb=4, rb_start=0, proc=5, root=7, seed_idx=5)
    b.admit(busy)
    if busy.expect[0] != rx.PROCESS_BUSY:
        raise AssertionError("illegal: expected PROCESS_BUSY")

    # owner decodes, leaving process 5 VALID with NDI 0 and TB 480
    b.complete(owner)
    late = decode_job(b, tb_size=488, num_rb=4, rb_start=0, proc=5, root=7, seed_idx=5,
                      after_cpl=len(b.entries))
    b.expect_illegal(late, "tb size differs from the stored one")
    b.notes.append("job 0 waits on process 5, then one descriptor per ILLEGAL rule of the"
                   " default build, then a descriptor on process 5 gets PROCESS_BUSY; the"
                   " last descriptor is posted"
                   " after every earlier completion and reuses process 5 with the same NDI"
                   " and another TB_SIZE; carrier 3 is not enabled; the rules for builds"
                   " without the encoder or 256QAM do not apply to the default build")
    return b


def case_qpsk_4car(seed):
    b = CaseBuilder("qpsk_4car", seed)

    # four carriers at one sample every two cycles would exceed the FFT's one sample per cycle
    b.params["SAMPLE_PERIOD"] = 6
    layouts = [
        dict(tb_size=1000, num_rb=8, rb_start=0, root=13, n_cs=0),
        dict(tb_size=3000, num_rb=16, rb_start=40, root=89, n_cs=4),
        dict(tb_size=152, num_rb=2, rb_start=98, root=19, n_cs=11),
        dict(tb_size=6000, num_rb=30, rb_start=60, root=300, n_cs=7),
    ]
    entries = []
    for carrier, layout in enumerate(layouts):
        channel = default_channel(seed + carrier, cfo_hz=-800.0 + 700.0 * carrier,
                                  delay=2 * carrier)
        b.add_carrier(carrier, 100 + 250 * carrier, 2, channel)
        entry = decode_job(b, carrier=carrier, proc=40 + carrier, seed_idx=6 + carrier,
                           **layout)
        b.transmit(entry)
        entries.append(entry)
    b.render()
    for entry in entries:
        b.admit(entry)
    for entry in entries:
        b.complete(entry)
    b.notes.append("one QPSK job on each carrier, each carrier with its own subframe numbers,"
                   " frequency offset and delay")
    return b


def case_reset_mid(seed):
    b = CaseBuilder("reset_mid", seed)
    b.add_carrier(0, 600, 5, default_channel(seed))
    first = decode_job(b, stream_index=1, tb_size=1496, num_rb=10, rb_start=0, proc=10,
                       ndi=1, root=29, seed_idx=7)
    waiting = decode_job(b, stream_index=4, tb_size=400, num_rb=4, rb_start=20, proc=11,
                         ndi=1, root=31, seed_idx=7)
    retx = decode_job(b, stream_index=4, tb_size=1496, num_rb=10, rb_start=40, proc=10,
                      ndi=1, rv=1, root=29, seed_idx=8, after_cpl=1, after_sf=5)
    tx = b.transmit(first)
    b.transmit(waiting)
    b.transmit(retx, tx.tb_bits)
    b.render()

    # process 10 holds the first transmission and process 11 is owned when the reset comes
    b.admit(first)
    b.complete(first)
    b.admit(waiting)
    b.table.reset()

    # the testbench posts the unfinished descriptors again after the reset
    b.admit(waiting)
    b.admit(retx)
    b.complete(waiting)
    result = b.complete(retx)
    if result.status != rx.OK or result.flags & (rx.RETX | rx.NO_STORED_DATA):
        raise AssertionError("reset_mid: retransmission must run NEW and pass")
    b.params["RESET_AT_CYCLE"] = 200000
    b.notes.append("job 0 (process 10, NDI 1, subframe 601) completes before the reset and"
                   " leaves process 10 VALID; job 1 (process 11, NDI 1) waits for subframe 604"
                   " and owns its process at the reset at cycle 200000; the testbench posts"
                   " job 1 again after the reset and it runs NEW; job 2 is a retransmission"
                   " to process 10 with NDI 1 and rv 1 on subframe 604, posted after the"
                   " marker of subframe 604, and runs NEW with RETX and NO_STORED_DATA clear"
                   " because the reset left every process EMPTY with NDI 0")
    return b


CASES = {
    "qpsk_k40": case_qpsk_k40,
    "qpsk_small": case_qpsk_small,
    "qpsk_multi_cb": case_qpsk_multi_cb,
    "qpsk_retx": case_qpsk_retx,
    "illegal": case_illegal,
    "qpsk_4car": case_qpsk_4car,
    "reset_mid": case_reset_mid,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(CASES) + ["all"])
    parser.add_argument("out_dir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.case == "all":
        for name, function in CASES.items():
            function(args.seed).write(os.path.join(args.out_dir, name))
    else:
        CASES[args.case](args.seed).write(args.out_dir)


if __name__ == "__main__":
    main()
