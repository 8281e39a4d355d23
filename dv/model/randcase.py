#!/usr/bin/env python3
import argparse
import os
import sys
import zlib
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import air  # noqa: E402
import coding  # noqa: E402
import enccase  # noqa: E402
import mkcase  # noqa: E402
import rx  # noqa: E402
import tables  # noqa: E402
import tdec_fixed  # noqa: E402

SAMPLE_PERIOD = 5
STREAM_SUBFRAMES = 5
SUBFRAME_CYCLES = air.SUBFRAME_SAMPLES * SAMPLE_PERIOD
LOAD = 0.6
LEGAL_M = [m for m in range(1, 101) if air.is_legal_num_rb(m)]
STORY_PROCS = 40
PROCESSES = 64
HARQ_BLOCKS = 8
DESC_BASE = 0xF000000000
CPL_BASE = 0xF000100000
DESC_RING = 32
CPL_RING = 8
OP_ILLEGAL_VALUES = (0, 3, 7, 15)

# wide draws: the whole process space and register ranges that the plain seeds keep fixed
ALL_PROCESSES = 2048
WIDE_HARQ_BASE_MAX = 0xE000000000
WIDE_BACKPRESSURE = [0, 30, 50, 70, 90]
WIDE_ITERATIONS = [3, 4, 5, 6, 8, 10, 12, 15]
WIDE_CP_STEPS = (-20, 58)
WIDE_CARRIER_COUNTS = ([1, 2, 3, 4], [0.15, 0.2, 0.25, 0.4])
WIDE_LARGE_TB = (6200, 48000)
WIDE_DESC_LOG2 = (5, 12)
WIDE_CPL_LOG2 = (1, 12)

# full draws: the remaining legal settings on top of the wide ones
FULL_ITERATIONS = ([1, 2] + list(range(3, 16)), [0.2, 0.2] + [0.6 / 13] * 13)
FULL_TOFF = (-1024, 1023)
FULL_SNR_LOW = (14.0, 30.0)
FULL_RING_LOG2 = ([1, 2, 3, 4] + list(range(5, 13)), [0.15] * 4 + [0.4 / 8] * 8)
FULL_MAX_BLOCKS = 32
FULL_HUGE_BLOCKS = (9, 32)
FULL_STORIES = (20, 28)

# lowest carrier SNR for each modulation below 30 dB, about 8 dB above the decoding threshold
# of a passing job at the frequency-selective channel's weakest allocations
FULL_SNR_FLOOR = {0: 14.0, 1: 20.0, 2: 26.0, 3: 30.0}

# soft-value scales that a job on a carrier below 30 dB must decode alike at, because the
# block's own noise estimate scales its soft values against the model's
FULL_MARGIN_SCALES = (0.7, 1.4)

# logical time is counted in carrier-0 markers; subframe s is received between s + 1 and s + 2
EARLIEST_DONE = 2.0
LATEST_DONE = 2.0 + LOAD + 0.05
ACTION_OFFSET = 1.0 / 3.0
PASS_RATE = 0.7
FAIL_RATE = 1.25


class Replan(Exception):
    pass


class AdvancedChannel(air.Channel):
    """A channel whose delay can be negative, for a window that starts before its marker.

    Samples moved ahead of the stream start are lost, and the stream ends in zeros."""

    def apply(self, signal):
        n = len(signal)
        out = np.zeros(n, dtype=complex)
        for tap_delay, gain in self.taps:
            shift = tap_delay + self.delay
            if shift >= 0:
                out[shift:] += gain * signal[:n - shift]
            else:
                out[:n + shift] += gain * signal[-shift:]

        # rotation and noise as the base channel applies them, from the first stream sample
        cfo = self.exact_cfo()
        if cfo:
            out *= np.exp(2j * np.pi * cfo * np.arange(n) / air.SAMPLE_RATE)
        variance = self.noise_var_time()
        if variance:
            rng = np.random.default_rng(self.seed)
            out += np.sqrt(variance / 2) * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
        return out


@dataclass
class Job:
    kind: str
    carrier: int
    stream: int
    post: int
    desc: rx.Descriptor
    dep: object = None
    end: str = None
    deadline_rel: int = mkcase.DEADLINE_REL
    fetch_error_cb: int = None
    write_error_cb: int = None
    illegal: str = None
    tb: np.ndarray = None
    expect_pass: object = None
    line: int = -1
    entry: object = None
    seq: int = 0
    abort_time: float = 0.0

    def acquire_time(self):
        start = float(self.post)
        if self.dep is not None:
            start = max(start, self.dep.stream + LATEST_DONE)
        return start + 0.01 + 1e-4 * self.seq

    def release_time(self):
        if self.end == "abort_in_flight":
            return min(self.abort_time, self.stream + LATEST_DONE)
        if self.end == "late_waiting":
            return self.acquire_time() + 0.15
        if self.end == "late_old":
            return self.acquire_time() + 0.01
        if self.end == "aborted":
            return self.abort_time
        return self.stream + LATEST_DONE


def decode_cost(seg, iterations):
    """Budget of the specified decoder: K/P + 2W + 32 cycles per half-iteration."""
    return sum(2 * iterations * (k // mkcase.engine_count(k) + 96) + 300 for k in seg.sizes)


def front_end_cost(num_rb, qm):
    return 24 * num_rb + 300 + 72 * num_rb * max(2, qm)


def coverage(k, e, rv):
    return set(coding.selection_map(k, e, rv).tolist())


def systematic_share(k, covered):
    """Share of the d0 stream that a transmission carries.

    A failing block carries most of it, so that a decoder fed mostly parity is not left to
    settle on some other codeword."""
    return sum(1 for index in covered if index < k + 4) / float(k + 4)


class Planner:
    def __init__(self, name, seed, encode=False, wide=False, any_beat=False, full=False):
        self.name = name
        self.seed = seed
        self.encode = encode
        self.wide = wide or full
        self.full = full
        self.any_beat = any_beat

        # random_wide_mid_<seed> plans as random_wide_<seed> does and moves only its errors
        plan_name = name.replace("_mid_", "_")
        self.rng = np.random.default_rng(zlib.crc32(("%s/%d" % (plan_name, seed)).encode()))
        self.error_rng = np.random.default_rng(
            zlib.crc32(("errors/%s/%d" % (plan_name, seed)).encode()))
        self.b = mkcase.CaseBuilder(name, seed)
        config = self.b.config
        config.harq_stride = HARQ_BLOCKS * rx.CB_BYTES
        config.harq_size = PROCESSES * config.harq_stride
        config.iterations = int(self.rng.choice([4, 5, 6, 8]))
        self.jobs = []
        self.actions = []
        self.cost = {s: 0 for s in range(STREAM_SUBFRAMES + 2)}
        self.free_rb = {}
        self.spare = list(range(STORY_PROCS, PROCESSES))
        self.abort = None
        self.read_errors = []
        self.write_errors = []
        self.process_count = PROCESSES
        self.carriers_on = [0, 1, 2, 3]
        self.desc_ring = DESC_RING
        self.cpl_ring = CPL_RING
        self.max_blocks = HARQ_BLOCKS
        self.snr = {}
        if self.wide:
            self.wide_config()

        # carriers: own subframe numbers, offset, delay and SNR; every carrier streams, and
        # carrier 0 also paces the case by its markers when it is left disabled
        for carrier in range(4):
            first = int(self.rng.choice([int(self.rng.integers(0, 1024)), 1022]))
            toff = 0
            if full and self.rng.random() < 0.5:
                toff = int(self.rng.integers(FULL_TOFF[0], FULL_TOFF[1] + 1))
            elif wide and self.rng.random() < 0.5:
                toff = int(self.rng.integers(1, 1024))
            snr_range = (30.0, 34.0)
            if full and self.rng.random() < 0.5:
                snr_range = FULL_SNR_LOW
            self.snr[carrier] = float(self.rng.uniform(*snr_range))
            channel = mkcase.default_channel(seed * 7 + carrier,
                                             snr_db=self.snr[carrier],
                                             cfo_hz=float(self.rng.uniform(-2000.0, 2000.0)),
                                             delay=toff + int(self.rng.integers(0, 6)))
            if full:
                channel = AdvancedChannel(channel.taps, cfo_hz=channel.cfo_hz,
                                          delay=channel.delay, snr_db=channel.snr_db,
                                          seed=channel.seed)
            self.b.add_carrier(carrier, first, STREAM_SUBFRAMES, channel,
                               enabled=carrier in self.carriers_on)
            plan = self.b.carriers[carrier]
            plan.toff = toff
            if self.wide and self.rng.random() < 0.5:
                # 2*CP_LONG + 12*CP_SHORT stays 2,048, and CP_LONG covers the delay spread
                step = int(self.rng.integers(WIDE_CP_STEPS[0], WIDE_CP_STEPS[1] + 1))
                plan.cp_long = 160 + 6 * step
                plan.cp_short = 144 - step
            for s in range(STREAM_SUBFRAMES):
                self.free_rb[(carrier, s)] = [(0, 100)]
        self.b.params["SAMPLE_PERIOD"] = SAMPLE_PERIOD
        if self.wide:
            backpressure = self.rng.choice(WIDE_BACKPRESSURE)
        else:
            backpressure = self.rng.choice([30, 50] if encode else [0, 10, 30, 50])
        self.b.params["BACKPRESSURE"] = int(backpressure)
        # every burst draws its latency from this range
        low = int(self.rng.choice([40, 80, 120]))
        self.b.params["DRAM_LATENCY"] = low
        self.b.params["DRAM_LATENCY_MAX"] = low + int(self.rng.choice([60, 180, 260]))

    def wide_config(self):
        """Process numbers over the whole table, and the HARQ window, stride and decoder
        settings drawn from their register ranges."""
        config = self.b.config
        if self.full:
            config.iterations = int(self.rng.choice(FULL_ITERATIONS[0], p=FULL_ITERATIONS[1]))
        else:
            config.iterations = int(self.rng.choice(WIDE_ITERATIONS))
        config.ext_scale_eighths = int(self.rng.integers(4, 9))
        config.early_stop = bool(self.rng.random() < 0.7)
        if self.full:
            # every seed has room for 9 or more code blocks, half of them for 32
            self.max_blocks = FULL_MAX_BLOCKS
            if self.rng.random() < 0.5:
                self.max_blocks = int(self.rng.integers(FULL_HUGE_BLOCKS[0], FULL_MAX_BLOCKS))
        config.harq_stride = self.max_blocks * rx.CB_BYTES + 512 * int(self.rng.integers(0, 8))
        if self.rng.random() < 0.5:
            self.process_count = ALL_PROCESSES
        else:
            self.process_count = int(self.rng.integers(PROCESSES, ALL_PROCESSES))
        config.harq_size = self.process_count * config.harq_stride
        span = config.harq_size // 512
        config.harq_base = 512 * int(self.rng.integers(1 << 23, WIDE_HARQ_BASE_MAX // 512 - span))

        # the 64 process numbers of the plan go to distinct numbers of the window, with the last
        # one of the window among them in at least half of the seeds
        numbers = self.rng.choice(self.process_count, PROCESSES, replace=False)
        if self.process_count - 1 not in numbers and self.rng.random() < 0.5:
            numbers[int(self.rng.integers(0, PROCESSES))] = self.process_count - 1
        self.process_map = [int(number) for number in numbers]

        count = int(self.rng.choice(WIDE_CARRIER_COUNTS[0], p=WIDE_CARRIER_COUNTS[1]))
        self.carriers_on = sorted(int(c) for c in self.rng.choice(4, count, replace=False))

        # a descriptor ring below 32 entries would hold posts back behind completions, so the
        # full seeds that draw one are thinned to fit it (fit_ring)
        if self.full:
            desc_log2 = int(self.rng.choice(FULL_RING_LOG2[0], p=FULL_RING_LOG2[1]))
            cpl_log2 = int(self.rng.choice(FULL_RING_LOG2[0], p=FULL_RING_LOG2[1]))
        else:
            desc_log2 = int(self.rng.integers(WIDE_DESC_LOG2[0], WIDE_DESC_LOG2[1] + 1))
            cpl_log2 = int(self.rng.integers(WIDE_CPL_LOG2[0], WIDE_CPL_LOG2[1] + 1))
        self.b.params["DESC_LOG2"] = desc_log2
        self.b.params["CPL_LOG2"] = cpl_log2
        self.desc_ring = 1 << desc_log2
        self.cpl_ring = 1 << cpl_log2

    def pick_carrier(self):
        if self.wide:
            return int(self.rng.choice(self.carriers_on))
        return int(self.rng.integers(0, 4))

    def map_processes(self):
        for job in self.jobs:
            if job.desc.harq_proc < PROCESSES:
                job.desc.harq_proc = self.process_map[job.desc.harq_proc]
        self.actions = [(at, command, self.process_map[proc]) for at, command, proc in self.actions]

    # resources

    def allocate(self, carrier, stream, num_rb):
        gaps = self.free_rb[(carrier, stream)]
        fitting = [g for g in gaps if g[1] - g[0] >= num_rb]
        if not fitting:
            return None
        low, high = fitting[int(self.rng.integers(len(fitting)))]
        start = low + int(self.rng.integers(0, high - low - num_rb + 1))
        gaps.remove((low, high))
        for piece in ((low, start), (start + num_rb, high)):
            if piece[1] > piece[0]:
                gaps.append(piece)
        return start

    def root(self, num_rb):
        n_zc = air.largest_prime_below(12 * num_rb)
        return int(self.rng.integers(1, n_zc))

    def add(self, job):
        job.seq = len(self.jobs)
        self.jobs.append(job)
        return job

    # one decode transmission of a given transport block size

    def shape(self, tb_size, rate_class, stream, carrier=None, coverage_before=None, rv=None):
        """Modulation, M and RV for a transmission in the wanted rate class, or None.

        A full seed's job of more than eight code blocks draws M from the sizes that can give
        its class. When failing it may carry less than half of the systematic stream, because
        the CRCs start from all ones, so that an undecoded block fails them, and the
        fixed-point decoder's result of every code block is compared with the model's."""
        seg = coding.segment(tb_size, 2, 1)
        huge = self.full and seg.num_cb > HARQ_BLOCKS
        for _ in range(60):
            modulation = int(self.rng.integers(0, 4))
            qm = coding.QM[modulation]
            num_rb = int(self.rng.choice(LEGAL_M))
            tx_rv = int(self.rng.integers(0, 4)) if rv is None else rv
            if huge and rate_class == "pass":
                needed = (tb_size + 24 * (seg.num_cb + 1)) / PASS_RATE
                fitting = [m for m in LEGAL_M if 144 * m * qm >= needed]
                if not fitting:
                    continue
                num_rb = int(self.rng.choice(fitting))
            if rate_class == "fail":
                # few symbols, and the systematic part first
                fitting = [m for m in LEGAL_M if 144 * m * qm * FAIL_RATE <= tb_size + 24]
                if not fitting:
                    continue
                num_rb = int(self.rng.choice(fitting))
                tx_rv = 0 if rv is None else rv
            seg = coding.segment(tb_size, qm, num_rb)
            if seg.num_cb > self.max_blocks:
                return None
            if any(e > 96 * (k + 4) for e, k in zip(seg.e, seg.sizes)):
                continue
            rates = []
            systematic = []
            for r, k in enumerate(seg.sizes):
                covered = coverage(k, seg.e[r], tx_rv)
                if coverage_before is not None:
                    covered |= coverage_before[r]
                rates.append(k / float(len(covered)))
                systematic.append(systematic_share(k, covered))
            limit = PASS_RATE - (0.05 if modulation == 3 else 0.0)
            if rate_class == "pass" and max(rates) > limit:
                continue
            if rate_class == "fail" and min(rates) < FAIL_RATE:
                continue
            if rate_class == "fail" and min(systematic) < 0.5 and not huge:
                continue
            full = rate_class == "fail" or not self.b.config.early_stop
            iterations = self.b.config.iterations if full else 2
            cost = front_end_cost(num_rb, qm) + decode_cost(seg, iterations)
            carriers = [carrier] if carrier is not None else list(self.rng.permutation(4))
            carriers = [c for c in carriers if c in self.carriers_on]
            if self.full:
                carriers = [c for c in carriers if self.snr[int(c)] >= FULL_SNR_FLOOR[modulation]]
            for c in carriers:
                if self.cost[stream] + cost > LOAD * SUBFRAME_CYCLES:
                    break
                start = self.allocate(int(c), stream, num_rb)
                if start is None:
                    continue
                self.cost[stream] += cost
                return dict(carrier=int(c), modulation=modulation, num_rb=num_rb, rb_start=start,
                            rv=tx_rv)
        return None

    def decode_job(self, proc, ndi, tb_size, stream, rate_class, dep=None, tb=None,
                   coverage_before=None, carrier=None):
        layout = self.shape(tb_size, rate_class, stream, carrier, coverage_before)
        if layout is None:
            return None
        desc = rx.Descriptor(carrier=layout["carrier"], modulation=layout["modulation"],
                             rv=layout["rv"], ndi=ndi, harq_proc=proc,
                             seed_idx=int(self.rng.integers(0, 16)), rb_start=layout["rb_start"],
                             num_rb=layout["num_rb"], zc_root=self.root(layout["num_rb"]),
                             n_cs=int(self.rng.integers(0, 12)), tb_size=tb_size)
        if tb is None:
            tb = self.rng.integers(0, 2, tb_size, dtype=np.uint8)
        job = Job("decode", layout["carrier"], stream, stream, desc, dep=dep, tb=tb,
                  expect_pass=rate_class == "pass")
        return self.add(job)

    def tb_size(self, low=40, high=4000):
        if self.wide and low == 40:
            # down to K = 40, with filler bits below a 16-bit TB
            low = 8
        bits = int(np.exp(self.rng.uniform(np.log(low), np.log(high))))
        return max(8, bits // 8 * 8)

    def job_coverage(self, job):
        seg = coding.segment(job.desc.tb_size, job.desc.qm, job.desc.num_rb)
        return [coverage(k, seg.e[r], job.desc.rv) for r, k in enumerate(seg.sizes)]

    # process stories

    def story_kind(self):
        return str(self.rng.choice(["single", "large", "retx", "flush", "disable", "newdata",
                                    "busy", "stale_size", "write_error", "output_error", "late"],
                                   p=[0.12, 0.1, 0.25, 0.08, 0.08, 0.09, 0.08, 0.05, 0.05, 0.05,
                                      0.05]))

    def story(self, proc, kind):
        ndi = int(self.rng.integers(0, 2))
        first_stream = int(self.rng.integers(1, STREAM_SUBFRAMES))
        later = first_stream + 2 + int(self.rng.integers(0, 2))
        needs_second = kind in ("retx", "flush", "disable", "newdata", "stale_size")
        if needs_second and later >= STREAM_SUBFRAMES:
            first_stream = int(self.rng.integers(1, STREAM_SUBFRAMES - 2))
            later = first_stream + 2

        if kind == "huge":
            self.huge_story(proc, ndi, first_stream, later)
            return

        if kind == "retx":
            tb_size = self.tb_size(400, 8000)
            first = self.decode_job(proc, ndi, tb_size, first_stream, "fail")
            if first is None:
                return
            before = self.job_coverage(first)
            second_class = "pass"
            if self.rng.random() < 0.3:
                first.write_error_cb = int(self.rng.integers(0, len(before)))
                before = None
            second = self.decode_job(proc, ndi, tb_size, later, second_class, dep=first, tb=first.tb,
                                     coverage_before=before)
            if second is None:
                return
            if before is not None and self.rng.random() < 0.4:
                # blocks from the failed fetch on decode alone, so each must be clear of the threshold
                failed = int(self.rng.integers(0, len(before)))
                if all(rate <= PASS_RATE or (rate >= FAIL_RATE and share >= 0.5)
                       for rate, share in self.alone_rates(second)[failed:]):
                    second.fetch_error_cb = failed
                    second.expect_pass = None
            return

        first_class = "pass" if self.rng.random() < 0.8 or kind == "large" else "fail"
        tb_size = self.tb_size() if first_class == "pass" else self.tb_size(400, 2500)
        if kind == "large":
            tb_size = self.tb_size(*(WIDE_LARGE_TB if self.wide else (6200, 20000)))
        first = self.decode_job(proc, ndi, tb_size, first_stream, first_class)
        if first is None:
            return

        if kind == "write_error":
            first.write_error_cb = int(self.rng.integers(
                0, coding.segment(tb_size, first.desc.qm, first.desc.num_rb).num_cb))
        elif kind == "output_error":
            first.end = "output_error"
        elif kind == "late":
            first.end = "late_waiting"
            first.deadline_rel = 20000
        elif kind == "busy":
            busy_desc = rx.Descriptor(carrier=first.carrier, harq_proc=proc, ndi=ndi,
                                      num_rb=2, rb_start=0, zc_root=5, tb_size=tb_size)
            busy = Job("busy", first.carrier, first.stream, first.post, busy_desc)
            self.add(busy)
        elif kind in ("flush", "disable"):
            command = mkcase.PROC_FLUSH if kind == "flush" else mkcase.PROC_DISABLE
            self.actions.append((first_stream + 1 + ACTION_OFFSET, command, proc))
            self.decode_job(proc, ndi, tb_size, later, "pass", dep=first)
        elif kind == "newdata":
            self.decode_job(proc, 1 - ndi, self.tb_size(), later, "pass", dep=first)
        elif kind == "stale_size":
            other = tb_size + 8 * int(self.rng.integers(1, 20))
            desc = rx.Descriptor(carrier=first.carrier, harq_proc=proc, ndi=ndi, num_rb=4,
                                 rb_start=0, zc_root=7, tb_size=other)
            job = Job("illegal", first.carrier, later, later, desc, dep=first,
                      illegal="tb size differs from the stored one")
            self.add(job)

    def huge_story(self, proc, ndi, first_stream, later):
        """A job of 9 to 32 code blocks, as many as the window stride and the budget allow,
        passing when it can carry them, and sometimes a retransmission that passes combined."""
        cap = self.b.config.iterations
        block_cost = 2 * cap * (coding.Z_MAX // 16 + 96) + 300
        fail_most = min(self.max_blocks, int((LOAD * SUBFRAME_CYCLES - 800) // block_cost))
        pass_most = min(self.max_blocks, 13)
        if not self.b.config.early_stop:
            pass_most = min(pass_most, fail_most)
        choices = [("fail", fail_most)] if fail_most >= FULL_HUGE_BLOCKS[0] else []
        if pass_most >= FULL_HUGE_BLOCKS[0]:
            choices.append(("pass", pass_most))
        if not choices:
            return
        rate_class, most = choices[int(self.rng.integers(len(choices)))]
        blocks = int(self.rng.integers(FULL_HUGE_BLOCKS[0], most + 1))
        low = (blocks - 1) * (coding.Z_MAX - 24) - 24 + 8
        high = blocks * (coding.Z_MAX - 24) - 24
        tb_size = 8 * int(self.rng.integers(-(-low // 8), high // 8 + 1))
        first = self.decode_job(proc, ndi, tb_size, first_stream, rate_class)
        if first is None or rate_class == "pass" or later >= STREAM_SUBFRAMES:
            return
        if blocks <= pass_most and self.rng.random() < 0.5:
            self.decode_job(proc, ndi, tb_size, later, "pass", dep=first, tb=first.tb,
                            coverage_before=self.job_coverage(first))

    def alone_rates(self, job):
        sizes = coding.segment(job.desc.tb_size, job.desc.qm, job.desc.num_rb).sizes
        return [(k / float(len(covered)), systematic_share(k, covered))
                for k, covered in zip(sizes, self.job_coverage(job))]

    def disabled_story(self, proc):
        """Disable while idle, one DISABLED job, enable, one NEW job."""
        stream = int(self.rng.integers(2, STREAM_SUBFRAMES - 1))
        self.actions.append((stream - 1 + ACTION_OFFSET, mkcase.PROC_DISABLE, proc))
        ndi = int(self.rng.integers(0, 2))
        job = self.decode_job(proc, ndi, self.tb_size(), stream, "pass")
        if job is None:
            return
        if stream + 2 < STREAM_SUBFRAMES:
            self.actions.append((stream + 1 + ACTION_OFFSET, mkcase.PROC_ENABLE, proc))
            self.decode_job(proc, ndi, self.tb_size(), stream + 2, "pass", dep=job)

    def late_old(self):
        if not self.spare:
            return
        stream = int(self.rng.integers(1, STREAM_SUBFRAMES - 3 + 1))
        proc = self.spare.pop()
        num_rb = int(self.rng.choice(LEGAL_M[:12]))
        carrier = self.pick_carrier()
        start = self.allocate(carrier, stream, num_rb)
        if start is None:
            return
        desc = rx.Descriptor(carrier=carrier, harq_proc=proc, num_rb=num_rb, rb_start=start,
                             zc_root=self.root(num_rb), tb_size=self.tb_size(40, 400))
        job = Job("decode", carrier, stream, stream + 4, desc, end="late_old")
        job.tb = self.rng.integers(0, 2, desc.tb_size, dtype=np.uint8)
        self.add(job)

    def illegal(self):
        if not self.spare:
            return
        proc = self.spare.pop()
        stream = int(self.rng.integers(1, STREAM_SUBFRAMES))
        carrier = self.pick_carrier()
        fields = dict(carrier=carrier, harq_proc=proc, num_rb=4, rb_start=10, zc_root=7,
                      tb_size=256)
        reasons = ["opcode", "allocation", "allocation", "reference signal", "reference signal",
                   "tb size", "too many code blocks", "repetition", "alignment", "harq region",
                   "harq region"]
        off = [c for c in range(4) if c not in self.carriers_on]
        if off:
            reasons.append("carrier disabled")
        reason = str(self.rng.choice(reasons))
        if reason == "carrier disabled":
            fields["carrier"] = int(self.rng.choice(off))
        if reason == "opcode":
            fields["opcode"] = int(self.rng.choice(OP_ILLEGAL_VALUES))
        elif reason == "allocation":
            if self.rng.random() < 0.5:
                fields["num_rb"] = int(self.rng.choice([7, 11, 13, 14, 21, 99, 101, 0]))
            else:
                fields["num_rb"] = 10
                fields["rb_start"] = int(self.rng.integers(91, 100))
        elif reason == "reference signal":
            choice = int(self.rng.integers(0, 3))
            if choice == 0:
                fields["zc_root"] = 0
            elif choice == 1:
                fields["zc_root"] = air.largest_prime_below(48) + int(self.rng.integers(0, 100))
            else:
                fields["n_cs"] = int(self.rng.integers(12, 16))
        elif reason == "tb size":
            fields["tb_size"] = int(self.rng.choice([0, 4, 68, 1001]))
        elif reason == "too many code blocks":
            fields.update(tb_size=200000, num_rb=100, rb_start=0, modulation=3)
        elif reason == "repetition":
            fields.update(tb_size=16, num_rb=15, rb_start=0)
        elif reason == "alignment":
            fields["out_addr"] = mkcase.OUT_BASE + 0x10 * int(self.rng.integers(1, 2))
        elif reason == "harq region" and self.full:
            # one code block more than the stride holds, or a process past the window
            wide_stride = self.max_blocks == FULL_MAX_BLOCKS
            if wide_stride or (self.process_count < ALL_PROCESSES and self.rng.random() < 0.5):
                if self.process_count < ALL_PROCESSES:
                    fields["harq_proc"] = self.process_count + int(self.rng.integers(
                        0, min(1900, ALL_PROCESSES - self.process_count)))
                else:
                    fields["tb_size"] = 4
                    desc = rx.Descriptor(**fields)
                    self.add(Job("illegal", carrier, stream, stream, desc, illegal="tb size"))
                    return
            else:
                fields.update(tb_size=self.max_blocks * (coding.Z_MAX - 24) - 16, num_rb=100,
                              rb_start=0, modulation=3)
        elif reason == "harq region":
            if self.rng.random() < 0.5 and self.process_count < ALL_PROCESSES:
                fields["harq_proc"] = self.process_count + int(self.rng.integers(
                    0, min(1900, ALL_PROCESSES - self.process_count)))
            else:
                fields.update(tb_size=60000, num_rb=100, rb_start=0, modulation=2)
        desc = rx.Descriptor(**fields)
        self.add(Job("illegal", carrier, stream, stream, desc, illegal=reason))

    def desc_error(self):
        if not self.spare:
            return
        desc = rx.Descriptor(carrier=int(self.rng.integers(0, 4)), harq_proc=self.spare.pop(),
                             num_rb=4, rb_start=0, zc_root=7, tb_size=512)
        self.add(Job("desc_error", desc.carrier, 1, 1, desc))

    def encode_job(self):
        stream = int(self.rng.integers(1, STREAM_SUBFRAMES))
        carrier = int(self.rng.integers(0, 4))
        for _ in range(40):
            modulation = int(self.rng.integers(0, 4))
            num_rb = int(self.rng.choice(LEGAL_M))
            tb_size = self.tb_size(40, 20000)
            seg = coding.segment(tb_size, coding.QM[modulation], num_rb)
            if seg.num_cb > HARQ_BLOCKS or any(e > 96 * (k + 4) for e, k in zip(seg.e, seg.sizes)):
                continue
            if not self.spare:
                return None
            proc = self.spare.pop()
            desc = rx.Descriptor(opcode=rx.OP_ENCODE, carrier=carrier, modulation=modulation,
                                 rv=int(self.rng.integers(0, 4)), harq_proc=proc, num_rb=num_rb,
                                 rb_start=int(self.rng.integers(0, 101 - num_rb)),
                                 zc_root=self.root(num_rb), tb_size=tb_size)
            job = Job("encode", carrier, stream, stream, desc)
            job.tb = self.rng.integers(0, 2, tb_size, dtype=np.uint8)
            roll = self.rng.random()
            if roll < 0.1:
                job.end = "input_error"
            elif roll < 0.2:
                job.end = "output_error"
            return self.add(job)
        return None

    def plan_abort(self):
        """Carrier abort early in a subframe, while the jobs of the subframe before last run."""
        marker = int(self.rng.integers(3, STREAM_SUBFRAMES))
        carrier = self.pick_carrier()

        # prefer a carrier with jobs of its own in flight
        running = [job.carrier for job in self.jobs if job.kind == "decode" and job.dep is None
                   and job.end in (None, "output_error") and job.stream == marker - 2]
        if running:
            carrier = int(self.rng.choice(running))
        self.abort = (carrier, marker + float(self.rng.uniform(0.02, LOAD)), marker)

    def apply_abort(self):
        if self.abort is None:
            return
        carrier, at, marker = self.abort
        keep = []
        for job in self.jobs:
            if job.carrier != carrier or job.kind == "illegal" or job.kind == "desc_error":
                keep.append(job)
                continue
            if job.kind == "encode" or job.kind == "busy":
                if marker - 2 <= job.post <= marker:
                    continue
                keep.append(job)
                continue

            # A job waiting for its deadline may still hold its slot at the abort, because its
            # post waits behind earlier descriptors, and the abort then ends it first (ABORTED).
            # The post cycle is not known here, so such a job is not planned.
            if job.end == "late_waiting" and marker - 2 <= job.post <= marker:
                continue
            if job.dep is not None and job.post <= marker:
                continue
            keep.append(job)
        dropped = set(id(job) for job in self.jobs) - set(id(job) for job in keep)
        keep = [job for job in keep if job.dep is None or id(job.dep) not in dropped]
        self.jobs = keep
        for job in self.jobs:
            if (job.carrier != carrier or job.kind != "decode"
                    or job.end not in (None, "output_error")):
                continue

            # the jobs of the subframe before last are in flight or done at the abort
            if job.stream == marker - 2:
                job.end = "abort_in_flight"
            elif job.post <= marker and job.stream + EARLIEST_DONE > at:
                job.end = "aborted"
            else:
                continue
            job.abort_time = at
            job.write_error_cb = None
            job.fetch_error_cb = None
        aborted = set(id(job) for job in self.jobs if job.end in ("aborted", "abort_in_flight"))
        self.jobs = [job for job in self.jobs if job.dep is None or id(job.dep) not in aborted]

    # whole plan

    def plan(self):
        procs = list(self.rng.permutation(STORY_PROCS))
        stories = int(self.rng.integers(*(FULL_STORIES if self.full else (30, 38))))
        kinds = sorted((self.story_kind() for _ in range(stories)), key=lambda kind: kind != "retx")
        if self.full:
            # the large jobs take their budget before the others
            kinds = ["huge"] * int(self.rng.integers(1, 3)) + kinds
            stories = len(kinds)
        for proc, kind in zip(procs, kinds):
            self.story(int(proc), kind)
        for proc in procs[stories:stories + 2]:
            if self.rng.random() < 0.6:
                self.disabled_story(int(proc))
        for _ in range(int(self.rng.integers(2, 5))):
            self.illegal()
        for _ in range(int(self.rng.integers(0, 3))):
            self.desc_error()
        if self.rng.random() < 0.5:
            self.late_old()
        if self.encode:
            for _ in range(int(self.rng.integers(6, 11))):
                self.encode_job()
        if self.rng.random() < 0.5:
            self.plan_abort()
            self.apply_abort()

        if self.wide:
            self.map_processes()

        # jobs whose predecessor was dropped go too
        names = set(id(job) for job in self.jobs)
        self.jobs = [job for job in self.jobs if job.dep is None or id(job.dep) in names]
        if self.full:
            self.fit_ring()
        self.jobs.sort(key=lambda job: (job.post, job.dep is not None, job.seq))
        for line, job in enumerate(self.jobs):
            job.line = line
        for job in self.jobs:
            if job.kind == "desc_error" and job.line >= self.desc_ring:
                job.kind = "dropped"
        self.jobs = [job for job in self.jobs if job.kind != "dropped"]
        for line, job in enumerate(self.jobs):
            job.line = line

        # a host command must land between the acquires around it on its process
        for at, command, proc in self.actions:
            for job in self.jobs:
                if job.desc.harq_proc != proc or job.kind not in ("decode",):
                    continue
                acquire = job.acquire_time()
                if abs(acquire - at) < 0.2:
                    raise Replan("command at %.2f meets an acquire at %.2f" % (at, acquire))

    def fit_ring(self):
        """Drop jobs, with those that follow them, until the descriptors in flight by the
        plan's times stay below the 2n - 1 that the testbench allows with a ring of n, one
        spare, so that no post waits for a completion."""
        limit = 2 * self.desc_ring - 2
        if limit >= 2 * DESC_RING - 2:
            return
        order = sorted(self.jobs, key=lambda job: (job.post, job.dep is not None, job.seq))
        owners = {}
        kept = []
        start = {}
        end = {}
        last = 0.0
        for job in order:
            # a PROCESS_BUSY descriptor needs its process's owner
            owner = owners.get((job.desc.harq_proc, job.post)) if job.kind == "busy" else None
            if job.dep is not None and id(job.dep) not in end:
                continue
            if job.kind == "busy" and owner is None:
                continue
            begin = max(float(job.post), last)
            if job.dep is not None:
                begin = max(begin, end[id(job.dep)])
            if job.kind == "decode":
                finish = job.release_time() + 0.05
            else:
                finish = begin + 0.05
            if sum(1 for other in kept if start[id(other)] <= begin < end[id(other)]) >= limit:
                continue
            kept.append(job)
            start[id(job)] = begin
            end[id(job)] = finish
            last = begin
            if job.kind == "decode":
                owners[(job.desc.harq_proc, job.post)] = job
        self.jobs = kept

    # files

    def build(self):
        b = self.b
        for job in self.jobs:
            after_cpl = -(job.dep.line + 1) if job.dep is not None else 0
            stream_index = job.stream
            entry = b.post(job.desc, after_cpl=after_cpl, after_sf=job.post,
                           stream_index=stream_index)
            entry.deadline_rel = job.deadline_rel
            job.entry = entry
            if job.kind == "encode":
                job.desc.in_addr = enccase.IN_BASE + mkcase.OUT_STRIDE * job.line
            if job.kind == "decode":
                b.transmit(entry, job.tb)
        b.render()

        # errors at fixed addresses, each answering the first burst that covers it
        for job in self.jobs:
            desc = job.desc
            sizes = coding.segment(desc.tb_size, desc.qm, desc.num_rb).sizes
            if job.kind == "desc_error":
                self.read_errors.append((DESC_BASE + 32 * (job.line % self.desc_ring), 1))
            if job.end == "output_error":
                beats = -(-desc.tb_size // 256)
                self.write_errors.append((desc.out_addr + self.error_offset(beats), 1))
            if job.end == "input_error":
                self.read_errors.append((desc.in_addr, 1))
            if job.fetch_error_cb is not None:
                beats = -(-(sizes[job.fetch_error_cb] + 4) // 14)
                self.read_errors.append((rx.harq_address(b.config, desc.harq_proc,
                                                         job.fetch_error_cb)
                                         + self.error_offset(beats), 1))
            if job.write_error_cb is not None:
                beats = -(-(sizes[job.write_error_cb] + 4) // 14)
                self.write_errors.append((rx.harq_address(b.config, desc.harq_proc,
                                                          job.write_error_cb)
                                          + self.error_offset(beats), 1))
        slot = int(self.rng.integers(0, self.cpl_ring))
        if self.rng.random() < 0.7:
            self.write_errors.append((CPL_BASE + 32 * slot, int(self.rng.choice([1, 2, 5]))))

        self.evaluate()
        if self.full:
            self.full_note()
        b.error_lines = (["ERR_READ_ADDR %x %d" % pair for pair in self.read_errors]
                         + ["ERR_WRITE_ADDR %x %d" % pair for pair in self.write_errors])
        return b

    def full_note(self):
        config = self.b.config
        blocks = [coding.segment(job.desc.tb_size, job.desc.qm, job.desc.num_rb).num_cb
                  for job in self.jobs if job.kind == "decode"]
        self.b.notes.append(
            "cap %d, early stop %s, descriptor ring %d, completion ring %d, stride %d areas,"
            " at most %d code blocks in a job, TOFF %s, SNR %s dB"
            % (config.iterations, "on" if config.early_stop else "off", self.desc_ring,
               self.cpl_ring, self.max_blocks, max(blocks, default=0),
               " ".join(str(self.b.carriers[c].toff) for c in range(4)),
               " ".join("%.1f" % self.snr[c] for c in range(4))))

    def error_offset(self, beats):
        """Byte offset of an injected error in an area of that many beats: the first beat, or
        with any_beat any beat, so that the error can meet a later burst. The offsets have
        their own generator and leave the other draws of a seed as they were."""
        if not self.any_beat:
            return 0
        return 32 * int(self.error_rng.integers(0, beats))

    # model, in the order of events on each process

    def evaluate(self):
        b = self.b
        events = []
        for job in self.jobs:
            if job.kind in ("decode", "busy", "illegal", "desc_error"):
                events.append((job.acquire_time(), 0, job.line, "acquire", job))
            if job.kind == "decode":
                events.append((job.release_time(), 2, job.line, "release", job))
            if job.kind == "encode":
                events.append((job.acquire_time(), 0, job.line, "encode", job))
        for at, command, proc in self.actions:
            events.append((at, 1, proc, "command", (command, proc)))
        events.sort(key=lambda event: event[:3])
        for _, _, _, what, item in events:
            if what == "command":
                command, proc = item
                if command == mkcase.PROC_FLUSH:
                    b.table.flush(proc)
                elif command == mkcase.PROC_DISABLE:
                    b.table.disable(proc)
                else:
                    b.table.enable(proc)
            elif what == "acquire":
                self.acquire(item)
            elif what == "release":
                self.release(item)
            else:
                self.expect_encode(item)
        self.write_actions(events)

    def write_actions(self, events):
        timed = [(at, "PROC_CMD", 0, item[0] << 12 | item[1])
                 for at, _, _, what, item in events if what == "command"]
        if self.abort is not None:
            carrier, at, _ = self.abort
            timed.append((at, "CAR_CTRL", carrier, mkcase.CAR_CTRL_ENABLE | mkcase.CAR_CTRL_ABORT))
        timed.sort()

        # actions run one after the other, so a second one at the same marker needs no pause
        done = -1.0
        for at, name, index, value in timed:
            marker = int(np.floor(at))
            waited = max(done, float(marker))
            pause = max(0, int((at - waited) * SUBFRAME_CYCLES))
            self.b.action_pause(pause, after_sf=marker)
            self.b.action_write(name, index, value)
            if name == "PROC_CMD":
                # a command written while the previous one is busy would be dropped
                self.b.actions.append("0 0 0 U PROC_STATUS 0 1")
            done = max(at, waited)

    def acquire(self, job):
        b = self.b
        entry = job.entry
        if job.kind == "desc_error":
            entry.expect = (rx.DESC_ERROR, rx.FLAG_MASK, 0, 0, 0, 0)
            return
        if job.kind == "illegal":
            b.expect_illegal(entry, job.illegal)
            return
        admitted = b.admit(entry)
        if job.kind == "busy":
            if admitted or entry.expect[0] != rx.PROCESS_BUSY:
                raise AssertionError("%s: descriptor %d must meet a busy process"
                                     % (self.name, job.line))
            return
        if not admitted:
            raise AssertionError("%s: descriptor %d was not admitted: %r"
                                 % (self.name, job.line, entry.expect))

    def release(self, job):
        b = self.b
        entry = job.entry
        if job.end in ("late_waiting", "late_old"):
            b.kill(entry, rx.LATE)
            b.event(entry, "late")
            return
        if job.end == "aborted":
            b.kill(entry, rx.ABORTED)
            b.event(entry, "abort")
            return
        if job.end == "output_error":
            b.kill(entry, rx.OUTPUT_ERROR, in_flight=True, counted=None)
            b.event(entry, "bus")
            return

        desc = entry.desc
        soft = b.receive(entry)
        mode = entry.mode
        flags = entry.flags
        stored = None
        if mode == "RETX":
            stored = list(b.table.entries[desc.harq_proc].buffers)
        if job.fetch_error_cb is not None and mode == "RETX":
            # blocks from the failed one on decode from this transmission alone
            for r in range(job.fetch_error_cb, len(stored)):
                stored[r] = np.zeros_like(stored[r])
            flags |= rx.FETCH_ERROR

            # the blocks before the failed one were combined
            if job.fetch_error_cb == 0:
                flags &= ~rx.RETX
        write_error = job.write_error_cb is not None and mode != "DISABLED"
        if write_error:
            flags |= rx.WRITE_ERROR
        if job.write_error_cb is not None and not write_error:
            raise AssertionError("%s: a DISABLED job writes nothing back" % self.name)
        result = rx.decode_soft(desc, soft, b.config, mode, stored, flags)
        b.table.release(desc, mode, result.buffers, write_error=write_error,
                        fetch_error=job.fetch_error_cb is not None and mode == "RETX")
        ok = result.status == rx.OK
        if ok and not np.array_equal(result.tb_bits, job.tb):
            raise AssertionError("%s: model decoded wrong bits with a passing CRC" % self.name)
        if self.full:
            scales = (1.0,) + (FULL_MARGIN_SCALES if self.snr[desc.carrier] < 30.0 else ())
            for scale, (tb_ok, cb_ok) in zip(scales, fixed_point_outcomes(desc, result.buffers,
                                                                         b.config, scales)):
                if tb_ok != ok or cb_ok != result.cb_crc_ok:
                    raise Replan("descriptor %d is near the threshold: the fixed-point decoder"
                                 " disagrees at soft-value scale %.1f" % (job.line, scale))
        elif fixed_point_passes(desc, result, b.config) != ok:
            raise Replan("descriptor %d is near the threshold: the fixed-point decoder disagrees"
                         % job.line)
        if job.expect_pass is not None and mode != "RETX" and ok != job.expect_pass:
            raise Replan("descriptor %d decodes %s against its rate class"
                         % (job.line, "OK" if ok else "CRC_FAIL"))
        if job.expect_pass is not None and mode == "RETX" and job.expect_pass and not ok:
            raise Replan("descriptor %d fails combined" % job.line)
        out_bytes = desc.tb_size // 8 if ok else 0
        entry.out = coding.bits_to_bytes(result.tb_bits) if out_bytes else b""
        if not b.config.early_stop and result.iterations == b.config.iterations:
            # without early stop MAX_ITER is the cap
            b.checks.append("iter %d %d" % (b.entries.index(entry), result.iterations))
        entry.expect = (result.status, entry.flags_mask, result.flags & entry.flags_mask,
                        result.num_cb, result.cb_crc_ok, out_bytes)
        entry.decoded = True
        if job.end != "abort_in_flight":
            b.stat_cb += result.num_cb
        else:
            # STAT_CB counts all its blocks if it ends by its result, some or none if aborted
            b.stat_cb_open += result.num_cb

            # the process is left as if killed, and no later job of it is planned
            mask, flags = mkcase.killed_flags(mode, entry.flags, True)
            entry.alternative = (rx.ABORTED, mask, flags)
            b.harq_areas(entry)
            b.event(entry, "abort")

    def expect_encode(self, job):
        job.entry.tb_bits = job.tb
        enccase.expect_encode(self.b, job.entry, job.end or "ok")


def fixed_point_passes(desc, result, config):
    """TB outcome of the decoder arithmetic on the same combined values, to keep every job
    clear of the region where it and the floating-point decoder of the model disagree."""
    seg = coding.segment(desc.tb_size, desc.qm, desc.num_rb)
    blocks = []
    for r, (k, values) in enumerate(zip(seg.sizes, result.buffers)):
        if not values.any():
            return False
        f1, f2 = tables.qpp_params(k)
        decoded = tdec_fixed.decode(values[0], values[1], values[2], f1, f2, cap=config.iterations,
                                    scale=config.ext_scale_eighths, early_stop=config.early_stop,
                                    filler=seg.filler if r == 0 else 0,
                                    multi_block=seg.num_cb > 1)
        blocks.append(np.asarray(decoded.hard).reshape(-1)[:k])
    return coding.crc_ok(coding.payload_of_blocks(blocks, seg), tables.crc_poly_a())


def fixed_point_outcomes(desc, buffers, config, scales):
    """TB outcome and CB_CRC_OK of the decoder arithmetic on the combined values of each code
    block scaled by each of scales, rounded half to even and saturated."""
    seg = coding.segment(desc.tb_size, desc.qm, desc.num_rb)
    blocks = [[] for _ in scales]
    masks = [0 for _ in scales]
    all_zero = False
    for r, (k, values) in enumerate(zip(seg.sizes, buffers)):
        if not values.any():
            all_zero = True
            for each in blocks:
                each.append(np.zeros(k, dtype=np.uint8))
            continue
        rows = np.stack([coding.saturate(np.round(values * scale)) for scale in scales])
        f1, f2 = tables.qpp_params(k)
        decoded = tdec_fixed.decode(rows[:, 0], rows[:, 1], rows[:, 2], f1, f2,
                                    cap=config.iterations, scale=config.ext_scale_eighths,
                                    early_stop=config.early_stop,
                                    filler=seg.filler if r == 0 else 0,
                                    multi_block=seg.num_cb > 1)
        hard = np.asarray(decoded.hard)
        for index in range(len(scales)):
            blocks[index].append(hard[index, :k])
            if decoded.crc_ok[index]:
                masks[index] |= 1 << r
    outcomes = []
    for index in range(len(scales)):
        payload = coding.payload_of_blocks(blocks[index], seg)
        tb_ok = coding.crc_ok(payload, tables.crc_poly_a()) and not all_zero
        outcomes.append((bool(tb_ok), masks[index]))
    return outcomes


def make_case(name, seed, encode=False, wide=False, any_beat=False, full=False):
    note = ""
    for attempt in range(8):
        planner = Planner(name, seed * 1000 + attempt if attempt else seed, encode, wide,
                          any_beat, full)
        try:
            planner.plan()
            planner.build()
        except Replan as reason:
            note = str(reason)
            continue
        break
    else:
        raise AssertionError("%s: no plan after 8 attempts, last: %s" % (name, note))
    return planner


def write_case(planner, folder):
    b = planner.b
    b.write(folder)
    with open(os.path.join(folder, "params.txt"), "a") as handle:
        for line in b.error_lines:
            handle.write(line + "\n")


def write_named(name, folder):
    """random_<seed>, random_enc_<seed>, random_wide_<seed>, random_wide_mid_<seed>,
    random_full_<seed> and the directed encode cases."""
    parts = name.split("_")
    try:
        seed = int(parts[-1])
    except ValueError:
        seed = None
    if seed is not None and parts[:-1] == ["random"]:
        write_case(make_case(name, seed), folder)
    elif seed is not None and parts[:-1] == ["random", "enc"]:
        write_case(make_case(name, seed, encode=True), folder)
    elif seed is not None and parts[:-1] == ["random", "wide"]:
        write_case(make_case(name, seed, wide=True), folder)
    elif seed is not None and parts[:-1] == ["random", "wide", "mid"]:
        write_case(make_case(name, seed, wide=True, any_beat=True), folder)
    elif seed is not None and parts[:-1] == ["random", "full"]:
        write_case(make_case(name, seed, full=True), folder)
    else:
        import enccase
        enccase.write_named(name, folder)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--encode", action="store_true")
    args = parser.parse_args()
    name = "random_%s%d" % ("enc_" if args.encode else "", args.seed)
    write_case(make_case(name, args.seed, args.encode), args.out_dir)


if __name__ == "__main__":
    main()
