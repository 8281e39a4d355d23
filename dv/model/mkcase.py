#!/usr/bin/env python3
import argparse
import contextlib
import hashlib
import os
import shutil
import sys
import tempfile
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
CPL_BASE = 0xF000100000

PROC_FLUSH = 1
PROC_DISABLE = 2
PROC_ENABLE = 3
CAR_CTRL_ENABLE = 1
CAR_CTRL_ABORT = 2
KILLED_FLAG_MASK = rx.FETCH_ERROR | rx.WRITE_ERROR | rx.ALL_ZERO
NO_COMPLETION = 255
PARITY_MEMORIES = {"staging": 0, "decoder_input": 1, "extrinsic": 2}
PARITY_ARM = 1 << 8
IRQ_CPL = 1 << 0
IRQ_CPL_HALT = 1 << 1
IRQ_PARITY = 1 << 4
IRQ_PROC_DONE = 1 << 5
IRQ_DESC_ERROR = 1 << 6
IRQ_CHECKED = IRQ_CPL | IRQ_CPL_HALT | IRQ_PARITY | IRQ_PROC_DONE | IRQ_DESC_ERROR
KILL_STATUSES = (rx.FRONT_END_ERROR, rx.LATE, rx.DECODER_TIMEOUT, rx.PARITY_ERROR,
                 rx.OUTPUT_ERROR, rx.ABORTED, rx.INPUT_ERROR)
DESC_BASE = 0xF000000000
DESC_LOG2 = 5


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
    flags_mask: int = rx.FLAG_MASK
    expect: tuple = None
    out: bytes = b""
    alternative: tuple = None
    decoded: bool = False


class CarrierPlan:
    def __init__(self, first_subframe, num_subframes, channel):
        self.first_subframe = first_subframe
        self.grids = [air.SubframeGrid() for _ in range(num_subframes)]
        self.channel = channel
        self.i = None
        self.q = None
        self.muted = False
        self.lost_markers = set()
        self.toff = 0
        self.cp_long = 160
        self.cp_short = 144
        self.enabled = True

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
        self.actions = []
        self.checks = []
        self.reference = None
        self.check_status = False
        self.check_estimates = False
        self.stat_cb = 0
        self.stat_cb_open = 0
        self.stat_killed_before = 0
        self.stat_open = False
        self.irq = 0
        self.watchdog = None
        self.crc_init = (tables.crc_init_a(), tables.crc_init_b())
        self.qpp = {}

    # stimulus

    def add_carrier(self, carrier, first_subframe, num_subframes, channel, enabled=True):
        """A carrier that streams; one left disabled streams with CAR_CTRL at its reset value."""
        self.carriers[carrier] = CarrierPlan(first_subframe, num_subframes, channel)
        self.carriers[carrier].enabled = enabled
        enabled_carriers = list(self.config.enabled_carriers)
        enabled_carriers[carrier] = enabled
        self.config.enabled_carriers = tuple(enabled_carriers)

    def post(self, desc, after_cpl=0, after_sf=0, stream_index=0):
        desc.tag = len(self.entries)
        if desc.out_addr == 0:
            desc.out_addr = OUT_BASE + OUT_STRIDE * len(self.entries)
        if desc.carrier in self.carriers:
            desc.subframe = self.carriers[desc.carrier].subframe_number(stream_index)
        entry = Entry(desc, after_cpl, after_sf, stream_index=stream_index)
        self.entries.append(entry)
        return entry

    def transmit(self, entry, tb_bits=None, coded=None):
        desc = entry.desc
        if tb_bits is None:
            tb_bits = self.rng.integers(0, 2, desc.tb_size, dtype=np.uint8)
        entry.tx = rx.transmit(desc, tb_bits, coded=coded)
        grid = self.carriers[desc.carrier].grids[entry.stream_index]
        grid.place_job(desc.rb_start, desc.num_rb, entry.tx.symbols, desc.zc_root, desc.n_cs)
        return entry.tx

    def subframe_cycles(self, count=1):
        return count * air.SUBFRAME_SAMPLES * int(self.params["SAMPLE_PERIOD"])

    def mute(self, carrier):
        self.carriers[carrier].muted = True
        self.params["CAR_MUTE"] = carrier

    def lose_marker(self, carrier, stream_index):
        self.carriers[carrier].lost_markers.add(stream_index)

    # host actions

    def action_write(self, name, index, value, after_cpl=0, after_sf=0, after_cycles=0,
                     strobe=None):
        """A register write; strobe names the bytes written, all four when None. The testbench
        follows IRQ_ENABLE, DEC_CTRL, DEC_WATCHDOG and CAR_CTRL writes as if all bytes were
        written."""
        line = "%d %d %d W %s %x %x" % (after_cpl, after_sf, after_cycles, name, index,
                                        value & 0xFFFFFFFF)
        if strobe is not None:
            line += " %x" % strobe
        self.actions.append(line)

    def action_expect(self, name, index, mask, value, after_cpl=0, after_sf=0, after_cycles=0):
        """Read a register and fail unless its bits under mask equal value."""
        self.actions.append("%d %d %d E %s %x %x %x" % (after_cpl, after_sf, after_cycles, name,
                                                        index, mask, value))

    def action_pause(self, cycles, after_cpl=0, after_sf=0, after_cycles=0):
        self.actions.append("%d %d %d P %d" % (after_cpl, after_sf, after_cycles, cycles))

    def action_wait_write(self, low, high, after_cpl=0, after_sf=0, after_cycles=0):
        """Hold the later actions until a master write burst touches bytes low to high - 1."""
        self.actions.append("%d %d %d B %x %x" % (after_cpl, after_sf, after_cycles, low, high))

    def action_wait_read(self, low, high, after_cpl=0, after_sf=0, after_cycles=0):
        """Hold the later actions until a master read burst touches bytes low to high - 1."""
        self.actions.append("%d %d %d A %x %x" % (after_cpl, after_sf, after_cycles, low, high))

    def action_same_cycle(self, name, index, first, second, after_cpl=0, after_sf=0,
                          after_cycles=0):
        """Toggle a register between two values with a read presented around each write; the
        testbench expects the old value from a read taken with or before the write."""
        self.actions.append("%d %d %d S %s %x %x %x" % (after_cpl, after_sf, after_cycles, name,
                                                        index, first & 0xFFFFFFFF,
                                                        second & 0xFFFFFFFF))

    def abort(self, carrier, **trigger):
        """CAR_CTRL.ABORT with ENABLE kept: every job of the carrier that holds a slot when the
        write applies ends ABORTED, and a descriptor admitted later is not affected, so the
        case admits such a descriptor only after this call."""
        self.action_write("CAR_CTRL", carrier, CAR_CTRL_ENABLE | CAR_CTRL_ABORT, **trigger)
        aborted = [entry for entry in self.entries
                   if entry.desc.carrier == carrier and entry.mode is not None
                   and entry.expect is None]
        for entry in aborted:
            self.kill(entry, rx.ABORTED)
        return aborted

    def proc_command(self, command, proc, **trigger):
        self.action_write("PROC_CMD", 0, command << 12 | proc, **trigger)
        self.irq |= IRQ_PROC_DONE
        if command == PROC_FLUSH:
            self.table.flush(proc)
        elif command == PROC_DISABLE:
            self.table.disable(proc)
        elif command == PROC_ENABLE:
            self.table.enable(proc)

    def render(self):
        for plan in self.carriers.values():
            body = np.concatenate([grid.time_signal(plan.cp_long, plan.cp_short)
                                   for grid in plan.grids])
            signal = np.concatenate([body, np.zeros(TRAIL_SAMPLES, dtype=complex)])
            plan.i, plan.q = air.quantize(plan.channel.apply(signal))

    # expectations

    def reject(self, entry, status):
        entry.expect = (status, rx.FLAG_MASK, 0, 0, 0, 0)
        self.irq |= IRQ_CPL
        if status == rx.DESC_ERROR:
            self.irq |= IRQ_DESC_ERROR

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

    def grid(self, entry):
        plan = self.carriers[entry.desc.carrier]
        i, q = plan.i, plan.q
        if plan.muted:
            i, q = np.zeros_like(i), np.zeros_like(q)
        return air.receive_grid(i, q, entry.stream_index, toff=plan.toff,
                                nco_freq=plan.channel.nco_freq(), cp_long=plan.cp_long,
                                cp_short=plan.cp_short)

    def receive(self, entry):
        desc = entry.desc
        plan = self.carriers[desc.carrier]
        symbols, noise = rx.equalize(self.grid(entry), desc, plan.channel.noise_var_bin())
        return rx.soft_bits(symbols, noise, desc)

    def expect_estimates(self, entry):
        """NOISE_VAR and TIMING_OFFSET against the model's estimator.

        Rounding the model's inputs to whole RE-store units moves its estimates by up to 1.1
        units (2.1 %) and 0.71/16 sample over the directed cases; the tolerances are twice
        that plus half an output step."""
        noise_var, timing = rx.estimates(self.grid(entry), entry.desc)
        noise_var = min(noise_var, 0xFFFF)
        tolerance = max(3, int(np.ceil(0.04 * noise_var)))
        self.checks.append("est %d %d %d %d %d" % (self.entries.index(entry), int(round(noise_var)),
                                                   tolerance, int(round(timing)), 2))

    def complete(self, entry, compare_output=True, fetch_error=False, write_error=False,
                 exact_iterations=False):
        """Decode an admitted job; fetch_error drops the stored values as a failed HARQ read,
        write_error fails its write-back, and exact_iterations checks MAX_ITER."""
        desc = entry.desc
        if entry.mode is None:
            raise AssertionError("%s: descriptor with tag %d was not admitted" % (self.name, desc.tag))
        entry.decoded = True
        soft = self.receive(entry)
        mode = entry.mode
        flags = entry.flags
        if fetch_error:
            if mode != "RETX":
                raise AssertionError("%s: only a RETX job fetches" % self.name)

            # the failed read is on code block 0, so nothing was combined and RETX is clear
            mode = "NEW"
            flags = (flags & ~rx.RETX) | rx.FETCH_ERROR
        stored = None
        if mode == "RETX":
            stored = self.table.entries[desc.harq_proc].buffers
        if write_error:
            if mode not in ("NEW", "RETX"):
                raise AssertionError("%s: only a NEW or RETX job writes back" % self.name)
            flags |= rx.WRITE_ERROR
        result = rx.decode_soft(desc, soft, self.config, mode, stored, flags)
        self.table.release(desc, entry.mode, result.buffers, fetch_error=fetch_error,
                           write_error=write_error)
        self.stat_cb += result.num_cb
        self.irq |= IRQ_CPL
        line = self.entries.index(entry)
        if mode in ("NEW", "RETX"):
            self.harq_areas(entry)
        if self.check_estimates:
            self.expect_estimates(entry)
        if exact_iterations:
            if self.config.early_stop:
                raise AssertionError("%s: iterations are known only without early stop" % self.name)
            self.checks.append("iter %d %d" % (line, result.iterations))
        ok = result.status == rx.OK
        if ok and not np.array_equal(result.tb_bits, entry.tx.tb_bits):
            raise AssertionError("%s: model decoded wrong bits with a passing CRC" % self.name)
        out_bytes = desc.tb_size // 8 if ok and compare_output else 0
        entry.out = coding.bits_to_bytes(result.tb_bits) if out_bytes else b""
        entry.expect = (result.status, entry.flags_mask, result.flags & entry.flags_mask,
                        result.num_cb, result.cb_crc_ok, out_bytes)
        return result

    def single_job(self, entry):
        # the only job of a case: sent, rendered into the stream, admitted and completed
        self.transmit(entry)
        self.render()
        self.admit(entry)
        return self.complete(entry)

    def decode_alone(self, entry):
        """Outcome of the job's own transmission without stored values, for checking a case."""
        return rx.decode_soft(entry.desc, self.receive(entry), self.config).status

    def kill(self, entry, status, in_flight=False, combined=None, counted=0):
        """A job ended before its decode, or in flight: no output, process invalidated.

        combined is the number of code blocks that a RETX job combined before the kill, None
        when the case does not know it. counted is the number of its code blocks whose decode
        ended with a CRC result before the kill, which STAT_CB counts, None when the case does
        not know it, or a (low, high) pair when it knows bounds."""
        desc = entry.desc
        if entry.mode is None:
            raise AssertionError("%s: descriptor with tag %d was not admitted" % (self.name, desc.tag))
        self.table.release(desc, entry.mode, killed=True)
        num_cb = coding.segment(desc.tb_size, desc.qm, desc.num_rb).num_cb
        self.irq |= IRQ_CPL
        if entry.mode in ("NEW", "RETX"):
            self.harq_areas(entry)
        entry.flags_mask, flags = killed_flags(entry.mode, entry.flags, in_flight, combined)
        entry.expect = (status, entry.flags_mask, flags, num_cb, 0, 0)
        low, high = (0, num_cb) if counted is None else (
            counted if isinstance(counted, tuple) else (counted, counted))
        if self.stat_cb is not None:
            self.stat_cb += low
        self.stat_cb_open += high - low

    def lose(self, entry):
        """A job caught by a reset: no completion, process table cleared by the reset."""
        num_cb = coding.segment(entry.desc.tb_size, entry.desc.qm, entry.desc.num_rb).num_cb
        entry.flags_mask = 0
        entry.expect = (NO_COMPLETION, 0, 0, num_cb, 0, 0)
        self.stat_open = True

    def reset(self):
        """A reset of the block: the process table and the statistics counters are cleared."""
        self.table.reset()
        self.stat_cb = 0
        self.stat_cb_open = 0
        self.stat_open = False
        self.stat_killed_before = sum(1 for entry in self.entries
                                      if entry.expect is not None and entry.expect[0] in KILL_STATUSES)

    def harq_areas(self, entry):
        """HARQ areas of a job that writes back, compared with the run without the fault."""
        desc = entry.desc
        line = self.entries.index(entry)
        seg = coding.segment(desc.tb_size, desc.qm, desc.num_rb)
        for block, k in enumerate(seg.sizes):
            self.checks.append("harq %d %x %d" % (line, rx.harq_address(self.config, desc.harq_proc,
                                                                         block), -(-(k + 4) // 14)))

    def event(self, entry, kind, value=0):
        """The fault that the job's recovery time is measured from.

        bus: the last error response to its own addresses before its completion (output
        buffer, transport block, descriptor ring entry or completion ring entry); abort: the CAR_CTRL.ABORT write;
        late: its deadline, or its post or the last marker when the subframe was old; arm: the
        parity flag of the memory named by value (0 staging, else decoder); watchdog: the
        decoder's watchdog flag; cap: the end of the decode of its last code block; delay: its
        completion in the run without the fault; dependent: no measure, and not compared with
        that run. The flags and the decoder output are probed inside the block for this figure
        only."""
        self.checks.append("event %d %s %d" % (self.entries.index(entry), kind, value))

    def pace(self, entries):
        """Each job's first output write within the front-end budget of the jobs from the first
        one up to it, counted from the first job's first output write."""
        budget = 0
        for entry in entries[1:]:
            budget += front_end_cycles(entry.desc)
            self.checks.append("pace %d %d %d" % (self.entries.index(entry),
                                                  self.entries.index(entries[0]), budget))
        return budget

    def status_checks(self):
        lines = []
        killed = sum(1 for entry in self.entries if entry.expect[0] in KILL_STATUSES)
        killed -= self.stat_killed_before
        if not self.check_status:
            # the counters alone: STAT_KILLED where no job may end in two ways, STAT_CB where
            # no job was lost and every decode job that ends with a CRC result was decoded here
            if not any(entry.alternative is not None for entry in self.entries):
                lines.append("stat STAT_KILLED %d" % killed)
            counted = all(entry.decoded for entry in self.entries
                          if entry.desc.opcode != rx.OP_ENCODE
                          and entry.expect[0] in (rx.OK, rx.CRC_FAIL))
            if self.stat_cb is not None and not self.stat_open and counted:
                lines.append(self.stat_cb_line())
            return lines
        lines.append("stat STAT_KILLED %d" % killed)
        if self.stat_cb is not None:
            lines.append(self.stat_cb_line())
        lines.append("irq %x %x" % (IRQ_CHECKED, self.irq & IRQ_CHECKED))
        for carrier, plan in sorted(self.carriers.items()):
            if not plan.lost_markers:
                lines.append("car_status %d 1 0" % carrier)
        return lines

    def stat_cb_line(self):
        """STAT_CB, or its range where the case does not know how far a killed job got."""
        if self.stat_cb_open:
            return "stat STAT_CB %d %d" % (self.stat_cb, self.stat_cb + self.stat_cb_open)
        return "stat STAT_CB %d" % self.stat_cb

    # files

    def setup_lines(self):
        lines = []

        def write(name, index, value):
            lines.append("W %s %x %08x" % (name, index, value & 0xFFFFFFFF))

        write("CRC_POLY_A", 0, tables.crc_poly_a())
        write("CRC_POLY_B", 0, tables.crc_poly_b())
        write("CRC_INIT_A", 0, self.crc_init[0])
        write("CRC_INIT_B", 0, self.crc_init[1])
        for index, k in enumerate(tables.block_sizes()):
            f1, f2 = self.qpp.get(k, tables.qpp_params(k))
            write("QPP", index, f2 << 16 | f1)
        for index, value in enumerate(tables.colperm()):
            write("COLPERM", index, value)
        for index, value in enumerate(tables.rv_columns()):
            write("RV_COL", index, value)
        for index, value in enumerate(tables.seeds()):
            write("SEED", index, value)
        write("DEC_CTRL", 0, self.config.dec_ctrl())
        if self.watchdog is not None:
            write("DEC_WATCHDOG", 0, self.watchdog)
        write("HARQ_BASE_LO", 0, self.config.harq_base & 0xFFFFFFFF)
        write("HARQ_BASE_HI", 0, self.config.harq_base >> 32)
        write("HARQ_STRIDE", 0, self.config.harq_stride)
        write("HARQ_SIZE", 0, self.config.harq_size)
        for carrier in sorted(self.carriers):
            plan = self.carriers[carrier]
            write("CAR_CP", carrier, (plan.cp_short << 16) | plan.cp_long)
            write("CAR_TOFF", carrier, plan.toff & 0x7FF)
            write("CAR_NCO", carrier, plan.channel.nco_freq())
            write("CAR_GAP", carrier, 0x100)
            if plan.enabled:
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

            # a lost marker keeps its sample, only tuser is cleared
            for index in plan.lost_markers:
                tuser[index * air.SUBFRAME_SAMPLES] = 0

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
                handle.write("%d %02x %02x %d %08x %d" % (status, mask, flags, num_cb, cb_ok,
                                                         out_bytes))
                if entry.alternative is not None:
                    handle.write(" %d %02x %02x" % entry.alternative)
                handle.write("\n")
                if out_bytes:
                    with open(os.path.join(folder, "out%d.txt" % index), "w") as out:
                        out.write("".join("%02x\n" % byte for byte in entry.out))

        # transport blocks that the encode jobs read
        readers = [entry for entry in self.entries if getattr(entry, "tb_bits", None) is not None]
        if readers:
            import enccase
            with open(os.path.join(folder, "dram.txt"), "w") as handle:
                handle.write("\n".join(enccase.input_lines(readers)) + "\n")

        if self.actions:
            with open(os.path.join(folder, "actions.txt"), "w") as handle:
                handle.write("\n".join(self.actions) + "\n")

        checks = self.checks + self.status_checks()
        if not self.config.enable_256qam or not self.config.enable_enc:
            checks.append("build %d %d" % (self.config.enable_256qam, self.config.enable_enc))
        if checks:
            with open(os.path.join(folder, "checks.txt"), "w") as handle:
                handle.write("\n".join(checks) + "\n")

        period = int(self.params["SAMPLE_PERIOD"])
        self.params.setdefault("MAX_CYCLES", period * longest + 400000)
        with open(os.path.join(folder, "params.txt"), "w") as handle:
            for key, value in self.params.items():
                handle.write("%s %s\n" % (key, value))
            if self.notes:
                handle.write("CASE_NOTE %s\n" % " ".join(self.notes))

        # the same case without the fault, for the jobs that the fault must leave alone
        if self.reference is not None:
            self.reference.write(os.path.join(folder, "ref"))


@contextlib.contextmanager
def crc_start_values(init_a, init_b):
    """The model's CRCs from other start values, for a case that loads them into the block."""
    saved = tables.crc_init_a, tables.crc_init_b
    tables.crc_init_a = lambda: init_a
    tables.crc_init_b = lambda: init_b
    try:
        yield
    finally:
        tables.crc_init_a, tables.crc_init_b = saved


def killed_flags(mode, flags, in_flight, combined=None):
    """Mask and value of a killed job's flags.

    NO_STORED_DATA and DISABLED follow from the acquire. RETX is set when at least one code
    block was combined with the stored buffer, which a job killed before its decode never did.
    For a RETX job killed in flight it follows combined, the number of code blocks combined
    before the kill, and is left open when the case cannot know that number."""
    mask = KILLED_FLAG_MASK | rx.NO_STORED_DATA | rx.DISABLED | rx.RETX
    value = flags & (rx.NO_STORED_DATA | rx.DISABLED)
    if in_flight and mode == "RETX":
        if combined is None:
            mask &= ~rx.RETX
        elif combined > 0:
            value |= rx.RETX
    return mask, value


def default_channel(seed, snr_db=SNR_DB, cfo_hz=1200.0, delay=3):
    taps = ((0, 0.85), (4, 0.4 + 0.25j), (11, -0.15j))
    power = sum(abs(gain) ** 2 for _, gain in taps)
    taps = tuple((d, g / np.sqrt(power)) for d, g in taps)
    return air.Channel(taps, cfo_hz=cfo_hz, delay=delay, snr_db=snr_db, seed=seed)


def block_staged_cycles(desc, block):
    """Budget from front-end start until code block `block` is fully staged."""
    seg = coding.segment(desc.tb_size, desc.qm, desc.num_rb)
    data_pass = 72 * desc.num_rb * max(2, desc.qm)
    staged = sum(seg.e[:block + 1]) / float(sum(seg.e))
    return 24 * desc.num_rb + 300 + int(staged * data_pass)


def front_end_cycles(desc):
    """Front-end budget of one job: estimation, data pass and set-up."""
    return 24 * desc.num_rb + 72 * desc.num_rb * max(2, desc.qm) + 300


def engine_count(k):
    engines = 16
    while engines > 1 and (k % engines or k // engines < 32):
        engines //= 2
    return engines


def write_back_cycles(desc, backpressure=0):
    """Budget of a job's HARQ write-back: four steps a cycle, or the write channel if slower."""
    seg = coding.segment(desc.tb_size, desc.qm, desc.num_rb)
    beats = sum(-(-(k + 4) // 14) for k in seg.sizes)
    return max(sum(seg.sizes) // 4, int(beats / (1.0 - backpressure / 100.0)))


def decode_block_cycles(k, iterations):
    """Decoder budget of one code block: M + W + 32 per half-iteration."""
    return 2 * iterations * (k // engine_count(k) + 64)


def decode_job(builder, carrier=0, stream_index=1, tb_size=8, num_rb=1, rb_start=0,
               modulation=0, rv=0, ndi=0, proc=0, root=1, n_cs=0, seed_idx=0,
               after_cpl=0, after_sf=0):
    desc = rx.Descriptor(carrier=carrier, modulation=modulation, rv=rv, ndi=ndi,
                         harq_proc=proc, seed_idx=seed_idx, rb_start=rb_start,
                         num_rb=num_rb, zc_root=root, n_cs=n_cs, tb_size=tb_size)
    return builder.post(desc, after_cpl, after_sf, stream_index)


# one field change per ILLEGAL rule of the default build, from a legal two-RB job
ILLEGAL_LEGAL = dict(tb_size=64, num_rb=2, rb_start=10, root=3, seed_idx=0)


def illegal_rules(config):
    return [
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
        ("harq region", dict(harq_proc=config.harq_size // config.harq_stride)),
    ]


def illegal_descriptor(fields, proc):
    values = dict(ILLEGAL_LEGAL)
    values.update(fields)
    return rx.Descriptor(opcode=values.pop("opcode", rx.OP_DECODE),
                         carrier=values.pop("carrier", 0),
                         harq_proc=values.pop("harq_proc", proc),
                         zc_root=values.pop("zc_root", values.pop("root")),
                         out_addr=values.pop("out_addr", 0), **values)


# cases

def case_qpsk_k40(seed):
    b = CaseBuilder("qpsk_k40", seed)
    b.add_carrier(0, 40, 2, default_channel(seed))
    job = decode_job(b, tb_size=8, num_rb=1, rb_start=17, proc=3, root=5, n_cs=2, seed_idx=1)
    b.single_job(job)
    b.notes.append("one QPSK job, TB 8 bits, K 40 with 8 fillers, M 1, E 288 wraps the"
                   " circular buffer of 132 bits; stream is subframes 40 and 41 and one"
                   " symbol of 42; the job is on subframe 41")
    return b


def case_qpsk_small(seed):
    b = CaseBuilder("qpsk_small", seed)
    b.add_carrier(0, 200, 2, default_channel(seed))
    job = decode_job(b, tb_size=976, num_rb=6, rb_start=30, proc=7, root=37, n_cs=5, seed_idx=2)
    b.single_job(job)
    b.notes.append("one QPSK job, TB 976 bits, K 1008 with 8 fillers, M 6")
    return b


def case_qpsk_multi_cb(seed):
    b = CaseBuilder("qpsk_multi_cb", seed)
    b.add_carrier(0, 1022, 2, default_channel(seed))
    job = decode_job(b, tb_size=8000, num_rb=50, rb_start=25, proc=12, root=101, n_cs=9,
                     seed_idx=3, rv=1)
    b.single_job(job)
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

    proc = 30
    for reason, fields in illegal_rules(b.config):
        entry = b.post(illegal_descriptor(fields, proc), 0, 0, 1)
        b.expect_illegal(entry, reason)
        proc += 1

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
    b.check_estimates = True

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
    b.reset()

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


def case_qam16(seed):
    b = CaseBuilder("qam16", seed)
    b.add_carrier(0, 140, 2, default_channel(seed))
    job = decode_job(b, tb_size=3000, num_rb=9, rb_start=60, modulation=1, proc=14, root=97,
                     n_cs=1, seed_idx=9)
    b.single_job(job)
    b.notes.append("one 16QAM job, TB 3000 bits, one code block (K 3072, 48 fillers), M 9 so"
                   " the inverse DFT runs radix 3, code rate 0.58")
    return b


def case_qam64(seed):
    b = CaseBuilder("qam64", seed)
    b.add_carrier(0, 880, 2, default_channel(seed))
    job = decode_job(b, tb_size=2400, num_rb=5, rb_start=93, modulation=2, proc=15, root=53,
                     n_cs=10, seed_idx=10, rv=3)
    b.single_job(job)
    b.notes.append("one 64QAM job, TB 2400 bits, one code block (K 2432, 8 fillers), M 5 at"
                   " the top of the band so the inverse DFT runs radix 5, rv 3, code rate 0.56")
    return b


def case_abort_waiting(seed, fault=True):
    b = CaseBuilder("abort_waiting", seed)
    b.add_carrier(0, 410, 5, default_channel(seed))
    first = decode_job(b, stream_index=1, tb_size=1000, num_rb=6, rb_start=8, proc=20, ndi=1,
                       root=61, seed_idx=11)
    waiting = [
        decode_job(b, stream_index=4, tb_size=1000, num_rb=6, rb_start=8, proc=20, ndi=1, rv=2,
                   root=61, seed_idx=11, after_cpl=1),
        decode_job(b, stream_index=4, tb_size=480, num_rb=4, rb_start=30, proc=22, root=43,
                   seed_idx=11, after_cpl=1),
        decode_job(b, stream_index=4, tb_size=2000, num_rb=10, rb_start=50, proc=23, ndi=1,
                   root=101, seed_idx=12, after_cpl=1),
    ]
    retx = decode_job(b, stream_index=4, tb_size=1000, num_rb=6, rb_start=80, proc=20, ndi=1,
                      root=67, n_cs=4, seed_idx=11, after_cpl=4)
    tx = b.transmit(first)
    b.transmit(waiting[0], tx.tb_bits)
    for entry in waiting[1:]:
        b.transmit(entry)
    b.transmit(retx, tx.tb_bits)
    b.render()

    b.admit(first)
    b.complete(first)
    for entry in waiting:
        b.admit(entry)
    if waiting[0].mode != "RETX":
        raise AssertionError("abort_waiting: the first waiting job must hold process 20 as RETX")
    b.check_status = True
    if not fault:
        for entry in waiting:
            b.complete(entry)
        b.admit(retx)
        b.complete(retx)
        return b

    # the abort comes well after the three waiting jobs were admitted and long before subframe 414
    b.action_pause(b.subframe_cycles() // 3, after_cpl=1)
    b.action_write("CAR_CTRL", 0, CAR_CTRL_ENABLE | CAR_CTRL_ABORT)
    for entry in waiting:
        b.kill(entry, rx.ABORTED)

    for entry in waiting:
        b.event(entry, "abort")
    b.admit(retx)
    result = b.complete(retx)
    if result.status != rx.OK or result.flags & rx.RETX or not result.flags & rx.NO_STORED_DATA:
        raise AssertionError("abort_waiting: the retransmission must run NEW and pass")
    b.event(retx, "dependent")
    b.reference = case_abort_waiting(seed, fault=False)
    b.notes.append("job 0 (process 20, NDI 1, subframe 411) passes and leaves process 20"
                   " VALID; jobs 1 to 3 are posted after its completion and wait for subframe"
                   " 414, job 1 as a RETX on process 20; CAR_CTRL.ABORT is written a third of"
                   " a subframe after the first completion with ENABLE kept set, and the three"
                   " complete ABORTED; job 4 retransmits on process 20 with NDI 1 after the"
                   " aborts and runs NEW with NO_STORED_DATA because the abort invalidated the"
                   " process")
    return b


def case_late_waiting(seed, fault=True):
    b = CaseBuilder("late_waiting", seed)
    b.add_carrier(0, 960, 4, default_channel(seed))
    first = decode_job(b, stream_index=1, tb_size=1496, num_rb=8, rb_start=12, proc=60, ndi=1,
                       root=17, seed_idx=13)
    late = decode_job(b, stream_index=3, tb_size=1496, num_rb=8, rb_start=12, proc=60, ndi=1,
                      rv=1, root=17, seed_idx=13, after_cpl=1)
    if fault:
        late.deadline_rel = 20000
    after = decode_job(b, stream_index=3, tb_size=1496, num_rb=10, rb_start=40, proc=60, ndi=1,
                       root=23, n_cs=7, seed_idx=13, after_cpl=2)
    tx = b.transmit(first)
    b.transmit(late, tx.tb_bits)
    b.transmit(after, tx.tb_bits)
    b.render()

    b.admit(first)
    b.complete(first)
    b.admit(late)
    b.check_status = True
    if not fault:
        b.complete(late)
        b.admit(after)
        b.complete(after)
        return b
    b.kill(late, rx.LATE)
    b.event(late, "late")
    b.admit(after)
    result = b.complete(after)
    if result.status != rx.OK or result.flags & rx.RETX:
        raise AssertionError("late_waiting: the job after the late one must run NEW and pass")
    b.event(after, "dependent")
    b.reference = case_late_waiting(seed, fault=False)
    b.notes.append("job 0 (process 60, NDI 1, subframe 961) passes and leaves process 60"
                   " VALID; job 1 retransmits on process 60 for subframe 963 with a deadline"
                   " 20000 cycles after posting, which passes while it waits, so it completes"
                   " LATE and invalidates the process; job 2 on process 60 with NDI 1 and the"
                   " same TB_SIZE runs NEW with NO_STORED_DATA on subframe 963")
    return b


def case_late_old_subframe(seed, fault=True):
    b = CaseBuilder("late_old_subframe", seed)
    b.add_carrier(0, 1022, 4, default_channel(seed))

    # The run without the fault posts a job on subframe 1 and process 59 in place of the old one.
    # Both runs send it, so the samples of the two runs are the same.
    current = rx.Descriptor(carrier=0, harq_proc=59, num_rb=5, rb_start=50, zc_root=7,
                            seed_idx=14, tb_size=800)
    if fault:
        # posted at the trailing marker, so 1022 is old whether the newest subframe counts from
        # its marker or from its last stored symbol
        old = decode_job(b, stream_index=0, tb_size=800, num_rb=5, rb_start=0, proc=61, root=7,
                         seed_idx=14, after_sf=5)
    else:
        old = b.post(current, after_sf=5, stream_index=3)
    after = decode_job(b, stream_index=3, tb_size=800, num_rb=5, rb_start=0, proc=61, root=7,
                       seed_idx=14, after_cpl=1, after_sf=5)
    current.subframe = b.carriers[0].subframe_number(3)
    b.transmit(Entry(current, stream_index=3) if fault else old)
    b.transmit(after)
    b.render()
    b.check_status = True
    if not fault:
        for entry in (old, after):
            b.admit(entry)
            b.complete(entry)
        return b

    # whether the old job acquires its process or not, process 61 ends EMPTY with NDI 0
    b.admit(old)
    b.kill(old, rx.LATE)
    b.event(old, "late")
    b.admit(after)
    b.complete(after)
    b.reference = case_late_old_subframe(seed, fault=False)
    b.notes.append("stream subframes 1022, 1023, 0 and 1 and the marker of 2; job 0 names"
                   " subframe 1022 and is posted after the marker of 2, four behind modulo"
                   " 1024, so it completes LATE at once; job 1 on the same process (61, NDI 0)"
                   " is posted after that completion, finds subframe 1 stored and passes as NEW"
                   " with NO_STORED_DATA, which shows the late job released its process")
    return b


def case_flush_owned(seed):
    b = CaseBuilder("flush_owned", seed)
    b.add_carrier(0, 720, 5, default_channel(seed))
    first = decode_job(b, stream_index=1, tb_size=2000, num_rb=3, rb_start=4, proc=33, ndi=1,
                       root=11, seed_idx=15)
    retx = decode_job(b, stream_index=3, tb_size=2000, num_rb=8, rb_start=20, proc=33, ndi=1,
                      rv=1, root=47, n_cs=6, seed_idx=15, after_cpl=1)
    third = decode_job(b, stream_index=4, tb_size=2000, num_rb=12, rb_start=60, proc=33, ndi=1,
                       root=131, n_cs=2, seed_idx=15, after_cpl=2)
    tx = b.transmit(first)
    b.transmit(retx, tx.tb_bits)
    b.transmit(third, tx.tb_bits)
    b.render()

    b.admit(first)
    if b.complete(first).status != rx.CRC_FAIL:
        raise AssertionError("flush_owned: the first transmission must fail")
    b.admit(retx)
    if retx.mode != "RETX" or b.decode_alone(retx) != rx.CRC_FAIL:
        raise AssertionError("flush_owned: the retransmission must need the stored values")

    # flush while the retransmission owns the process and waits for subframe 723
    b.action_pause(b.subframe_cycles() // 3, after_cpl=1)
    b.proc_command(PROC_FLUSH, 33)
    result = b.complete(retx)
    if result.status != rx.OK or not result.flags & rx.RETX:
        raise AssertionError("flush_owned: the retransmission must combine and pass")

    b.admit(third)
    result = b.complete(third)
    if result.status != rx.OK or result.flags != rx.NO_STORED_DATA:
        raise AssertionError("flush_owned: the third job must run NEW with NO_STORED_DATA")
    b.notes.append("TB 2000 bits on process 33 with NDI 1: rv 0 at M 3 (rate 2.3) fails and"
                   " leaves the process VALID; rv 1 at M 8 (fails alone) is posted after that"
                   " completion, acquires as RETX and waits for subframe 723; PROC_CMD flush"
                   " of process 33 is written a third of a subframe later, while it waits; it"
                   " still combines and passes with RETX; the third job, NDI 1 at M 12 on"
                   " subframe 724 after the second completion, runs NEW with NO_STORED_DATA")
    return b


def case_disable_reenable(seed):
    b = CaseBuilder("disable_reenable", seed)
    b.add_carrier(0, 250, 5, default_channel(seed))
    geometry = dict(tb_size=1000, num_rb=6, rb_start=30, proc=40, ndi=0, root=59, n_cs=3,
                    seed_idx=0)
    first = decode_job(b, stream_index=1, **geometry)
    disabled = decode_job(b, stream_index=3, tb_size=600, num_rb=4, rb_start=70, proc=40, ndi=0,
                          root=37, seed_idx=0, after_cpl=1, after_sf=4)
    third = decode_job(b, stream_index=4, after_cpl=2, after_sf=6, **geometry)
    b.transmit(first)
    b.transmit(disabled)
    b.transmit(third)
    b.render()

    b.admit(first)
    b.complete(first)
    b.proc_command(PROC_DISABLE, 40, after_cpl=1)
    b.admit(disabled)
    if b.complete(disabled).flags != rx.DISABLED:
        raise AssertionError("disable_reenable: the second job must run DISABLED")
    b.proc_command(PROC_ENABLE, 40, after_cpl=2)
    b.admit(third)
    result = b.complete(third)
    if result.status != rx.OK or result.flags != rx.NO_STORED_DATA:
        raise AssertionError("disable_reenable: the third job must run NEW")
    b.notes.append("TB1 (process 40, NDI 0, M 6, subframe 251) passes and leaves the process"
                   " VALID; PROC_CMD disable after its completion; TB2 (NDI 0, TB 600 bits) on"
                   " subframe 253, posted after the marker of 253, passes with DISABLED;"
                   " PROC_CMD enable after its completion; TB3 carries new data with NDI 0 and"
                   " TB1's geometry on subframe 254, posted after the next marker, and passes"
                   " as NEW with NO_STORED_DATA, not as a RETX against TB1")
    return b


def case_muted(seed):
    b = CaseBuilder("muted", seed)
    b.add_carrier(0, 330, 2, default_channel(seed))
    job = decode_job(b, tb_size=976, num_rb=6, rb_start=44, proc=2, root=41, seed_idx=1)
    b.transmit(job)
    b.render()
    b.mute(0)
    b.admit(job)
    b.complete(job)
    b.notes.append("carrier 0 is driven with zero I and Q and its markers; the QPSK job on"
                   " subframe 331 sees only zero soft values and completes CRC_FAIL with"
                   " ALL_ZERO and NO_STORED_DATA")
    return b


def case_lost_marker(seed, fault=True):
    b = CaseBuilder("lost_marker", seed)
    b.add_carrier(0, 150, 4, default_channel(seed))
    lost = decode_job(b, stream_index=1, tb_size=1000, num_rb=6, rb_start=10, proc=62, root=29,
                      seed_idx=2)
    later = decode_job(b, stream_index=3, tb_size=1000, num_rb=6, rb_start=10, proc=63, root=29,
                       seed_idx=2)

    # due after marker 153 makes subframe 151 two behind, and long after 151 would have been stored
    lost.deadline_rel = b.subframe_cycles(3) + 30000
    b.transmit(lost)
    b.transmit(later)
    b.render()
    b.admit(lost)
    b.admit(later)
    b.check_status = True
    if not fault:
        b.complete(lost)
        b.complete(later)
        return b
    b.lose_marker(0, 1)
    b.kill(lost, rx.LATE)
    b.event(lost, "late")
    b.complete(later)
    b.reference = case_lost_marker(seed, fault=False)
    b.notes.append("stream subframes 150 to 153 with the marker of 151 cleared (its sample"
                   " kept); ingress sees more than 30720 samples after marker 150 and"
                   " reports an overrun; no window starts without a marker, so subframe 151 is"
                   " never stored and its job completes LATE by its deadline or once it is two"
                   " behind; the job on 153 takes its number from tuser and passes; subframes"
                   " 150 and 152 carry no job because the specification leaves open whether"
                   " the overrun marks them bad")
    return b


def case_fetch_error(seed, fault=True):
    b = CaseBuilder("fetch_error", seed)
    b.add_carrier(0, 590, 3, default_channel(seed))
    first = decode_job(b, stream_index=1, tb_size=1000, num_rb=2, rb_start=0, proc=50, ndi=1,
                       root=7, seed_idx=3)
    retx = decode_job(b, stream_index=2, tb_size=1000, num_rb=6, rb_start=24, proc=50, ndi=1,
                      root=31, n_cs=8, seed_idx=3, after_cpl=1)
    tx = b.transmit(first)
    b.transmit(retx, tx.tb_bits)
    b.render()

    b.admit(first)
    if b.complete(first).status != rx.CRC_FAIL:
        raise AssertionError("fetch_error: the first transmission must fail")
    b.admit(retx)
    result = b.complete(retx, fetch_error=fault)
    if result.status != rx.OK:
        raise AssertionError("fetch_error: the retransmission must pass alone")
    b.check_status = True
    address = rx.harq_address(b.config, 50, 0)
    if not fault:
        return b
    b.params["ERR_READ_ADDR"] = "%x" % address
    b.event(retx, "delay")
    b.reference = case_fetch_error(seed, fault=False)
    b.notes.append("process 50, NDI 1, TB 1000 bits: rv 0 at M 2 (rate 1.8) fails and leaves"
                   " the process VALID; the retransmission at M 6 acquires as RETX and its"
                   " HARQ read of code block 0 at %x answers SLVERR once, so it completes OK"
                   " with FETCH_ERROR, decoded from its own transmission, and with RETX"
                   " clear because its one code block was not combined" % address)
    return b


def case_fetch_error_stalled(seed):
    b = CaseBuilder("fetch_error_stalled", seed)
    b.add_carrier(0, 120, 3, default_channel(seed, snr_db=32.0))
    first = decode_job(b, stream_index=1, tb_size=3080, num_rb=2, rb_start=10, modulation=2,
                       proc=51, root=19, n_cs=4, seed_idx=5)
    retx = decode_job(b, stream_index=2, tb_size=3080, num_rb=15, rb_start=40, modulation=1,
                      rv=1, proc=51, root=173, n_cs=2, seed_idx=5, after_cpl=1)
    tx = b.transmit(first)
    b.transmit(retx, tx.tb_bits)
    b.render()

    b.admit(first)
    if b.complete(first).status != rx.CRC_FAIL:
        raise AssertionError("fetch_error_stalled: the first transmission must fail")
    b.admit(retx)
    if retx.mode != "RETX":
        raise AssertionError("fetch_error_stalled: the retransmission must fetch")
    if b.complete(retx, fetch_error=True).status != rx.OK:
        raise AssertionError("fetch_error_stalled: the retransmission must pass alone")
    b.check_status = True
    address = rx.harq_address(b.config, 51, 0)
    b.params["ERR_READ_ADDR"] = "%x" % address
    b.params["BACKPRESSURE"] = 90
    b.params["DRAM_LATENCY"] = 40
    b.params["DRAM_LATENCY_MAX"] = 100
    b.notes.append("process 51, NDI 0, TB 3080 bits, K 3136 in 225 beats: rv 0 at 64QAM M 2"
                   " fails and leaves the process VALID; the retransmission at 16QAM M 15 rv 1"
                   " reads its code block with one SLVERR on the first burst at %x while the"
                   " memory holds AR ready low in 90 %% of cycles, so later reads of the block"
                   " wait for AR when the error returns; it completes OK with FETCH_ERROR and"
                   " RETX clear" % address)
    return b


def case_cpl_write_error(seed, fault=True):
    b = CaseBuilder("cpl_write_error", seed)
    b.add_carrier(0, 45, 3, default_channel(seed))
    first = decode_job(b, stream_index=1, tb_size=480, num_rb=3, rb_start=2, proc=4, root=13,
                       seed_idx=4)
    second = decode_job(b, stream_index=2, tb_size=480, num_rb=3, rb_start=2, proc=6, root=13,
                        seed_idx=4, after_cpl=1)
    b.transmit(first)
    b.transmit(second)
    b.render()
    for entry in (first, second):
        entry.flags_mask |= rx.RETRIED
        b.admit(entry)
    if fault:
        first.flags |= rx.RETRIED
    b.complete(first)
    b.complete(second)
    b.check_status = True
    b.params["CPL_BASE"] = "%x" % CPL_BASE
    if not fault:
        return b
    b.event(first, "bus")
    b.params["ERR_WRITE_ADDR"] = "%x" % CPL_BASE
    b.reference = case_cpl_write_error(seed, fault=False)
    b.notes.append("the completion ring sits at %x and the first write to its entry 0 answers"
                   " SLVERR once; job 0 completes once, OK with RETRIED; job 1 is posted after"
                   " that completion, goes to entry 1 and completes OK without RETRIED"
                   % CPL_BASE)
    return b


def case_multi_job_subframe(seed):
    b = CaseBuilder("multi_job_subframe", seed)
    b.add_carrier(0, 1000, 2, default_channel(seed))
    jobs = [
        decode_job(b, tb_size=256, num_rb=2, rb_start=0, proc=8, root=19, n_cs=0, seed_idx=5),
        decode_job(b, tb_size=1800, num_rb=15, rb_start=2, proc=9, root=151, n_cs=6,
                   seed_idx=6),
        decode_job(b, tb_size=2800, num_rb=8, rb_start=90, modulation=1, proc=13, root=71,
                   n_cs=11, seed_idx=7, rv=2),
    ]
    for entry in jobs:
        b.transmit(entry)
    b.render()
    for entry in jobs:
        b.admit(entry)
    for entry in jobs:
        b.complete(entry)
    b.notes.append("three jobs on subframe 1001 of carrier 0: QPSK at RB 0 with M 2, QPSK at"
                   " RB 2 with M 15 (radix 3 and 5), 16QAM rv 2 at RB 90 with M 8; all pass,"
                   " completions in any order")
    return b


def case_qam256_m75(seed):
    b = CaseBuilder("qam256_m75", seed)
    b.add_carrier(0, 75, 2, default_channel(seed, snr_db=40.0))
    job = decode_job(b, tb_size=24000, num_rb=75, rb_start=10, modulation=3, proc=18, root=223,
                     n_cs=5, seed_idx=8)
    result = b.single_job(job)
    if result.status != rx.OK:
        raise AssertionError("qam256_m75: the job must pass")
    saturated = np.mean(np.abs(b.receive(job)) == coding.LLR_MAX)
    if saturated < 0.9:
        raise AssertionError("qam256_m75: soft values must mostly saturate, %.3f do" % saturated)
    b.notes.append("one 256QAM job, TB 24000 bits in four code blocks, M 75 at RB 10 so the"
                   " inverse DFT of 900 points runs radix 4, 3 and 5, 40 dB SNR; %.1f %% of the model's soft"
                   " values sit at +-31, and each code block's E exceeds its circular buffer"
                   % (100 * saturated))
    return b


def case_abort_writeback(seed, fault=True):
    b = CaseBuilder("abort_writeback", seed)

    # two carriers at one sample every two cycles would fill the FFT completely
    b.params["SAMPLE_PERIOD"] = 3

    # The slow write channel and a code rate far above 1 make the write-back of the aborted job
    # one continuous stretch, which the cap of 2 keeps the decoder from breaking up.
    b.params["BACKPRESSURE"] = 90
    b.config.iterations = 2
    b.add_carrier(0, 870, 4, default_channel(seed))
    b.add_carrier(1, 120, 4, default_channel(seed + 1, cfo_hz=-500.0, delay=1))
    anchor = decode_job(b, tb_size=480, num_rb=4, rb_start=0, proc=24, root=7, seed_idx=9)
    aborted = decode_job(b, tb_size=24000, num_rb=24, rb_start=40, proc=25, ndi=1, root=277,
                         n_cs=3, seed_idx=9)
    other = decode_job(b, carrier=1, stream_index=2, tb_size=2000, num_rb=20, rb_start=30,
                       proc=26, root=233, n_cs=9, seed_idx=10)
    retx = decode_job(b, stream_index=2, tb_size=24000, num_rb=96, rb_start=4, modulation=2,
                      proc=25, ndi=1, rv=2, root=1129, n_cs=8, seed_idx=9, after_cpl=2)
    b.transmit(anchor)
    tx = b.transmit(aborted)
    b.transmit(other)
    b.transmit(retx, tx.tb_bits)
    b.render()

    for entry in (anchor, aborted, other):
        b.admit(entry)
    b.complete(anchor)

    # The anchor leaves the front end as the big job enters it, so its completion marks the big
    # job's start. Aim at the middle of code block 1's write-back by the budget, because later
    # blocks can wait for the decoder and leave gaps between their write-backs.
    first_written = block_staged_cycles(aborted.desc, 0)
    write_back = write_back_cycles(aborted.desc, b.params["BACKPRESSURE"])
    last_written = first_written + write_back
    pause = first_written + 3 * write_back // 8
    if not fault:
        b.complete(aborted)
        b.complete(other)
        b.admit(retx)
        b.complete(retx)
        return b
    b.action_pause(pause, after_cpl=1)
    b.action_write("CAR_CTRL", 0, CAR_CTRL_ENABLE | CAR_CTRL_ABORT)
    b.kill(aborted, rx.ABORTED, in_flight=True, counted=None)
    b.event(aborted, "abort")

    b.complete(other)
    b.admit(retx)
    result = b.complete(retx)
    if result.status != rx.OK or result.flags != rx.NO_STORED_DATA:
        raise AssertionError("abort_writeback: the retransmission must run NEW and pass")
    b.event(retx, "dependent")

    b.check_status = True
    b.reference = case_abort_writeback(seed, fault=False)
    b.notes.append("DEC_CTRL cap 2 and 90 %% DRAM backpressure; carrier 0 subframe 871 holds a"
                   " QPSK job at M 4 (process 24) and, behind it in ring order, a QPSK job at"
                   " M 24 with four code blocks (TB 24000 bits, code rate 3.5, process 25,"
                   " NDI 1) whose write-back is paced by the write channel; carrier 1 holds a"
                   " QPSK job on subframe 122 (process 26), admitted from the start;"
                   " CAR_CTRL.ABORT of carrier 0 is written %d cycles after the first"
                   " completion, the middle of code block 1's write-back by the budget (the"
                   " job's write-back runs from %d to %d cycles after its front end starts"
                   " at four blocks of equal length); the big job completes"
                   " ABORTED and the carrier 1 job OK with its bytes; a retransmission to"
                   " process 25 with NDI 1 (64QAM, M 96, rv 2) on subframe 872, posted after"
                   " the abort's completion, runs NEW with NO_STORED_DATA"
                   % (pause, first_written, last_written))
    return b


def abort_retx_case(name, whole, seed, fault=True):
    """A RETX job aborted after code block 0 was combined whole, or during its combine pass."""
    b = CaseBuilder(name, seed)

    # two carriers at one sample every two cycles would fill the FFT completely
    b.params["SAMPLE_PERIOD"] = 3
    b.add_carrier(0, 640, 4, default_channel(seed))
    b.add_carrier(1, 80, 3, default_channel(seed + 1, cfo_hz=-700.0, delay=2))
    first = decode_job(b, stream_index=1, tb_size=16000, num_rb=100, rb_start=0, proc=29, ndi=1,
                       root=1187, n_cs=3, seed_idx=6)
    retx = decode_job(b, stream_index=2, tb_size=16000, num_rb=100, rb_start=0, proc=29, ndi=1,
                      rv=2, root=1171, n_cs=7, seed_idx=6, after_cpl=1)
    other = decode_job(b, carrier=1, stream_index=2, tb_size=2000, num_rb=20, rb_start=40,
                       proc=30, root=233, n_cs=9, seed_idx=7)
    again = decode_job(b, stream_index=3, tb_size=16000, num_rb=100, rb_start=0, proc=29, ndi=1,
                       root=1163, n_cs=1, seed_idx=6, after_cpl=3)
    tx = b.transmit(first)
    b.transmit(retx, tx.tb_bits)
    b.transmit(other)
    b.transmit(again, tx.tb_bits)
    b.render()

    for entry in (first, other):
        b.admit(entry)
    if b.complete(first).status != rx.OK:
        raise AssertionError("%s: the first transmission must pass" % name)
    b.admit(retx)
    if retx.mode != "RETX":
        raise AssertionError("%s: the retransmission must acquire as RETX" % name)
    seg = coding.segment(retx.desc.tb_size, retx.desc.qm, retx.desc.num_rb)
    if seg.num_cb < 3:
        raise AssertionError("%s: the retransmission needs several code blocks" % name)
    b.check_status = True
    if not fault:
        b.complete(retx)
        b.complete(other)
        b.admit(again)
        b.complete(again)
        return b

    # A write-back carries the combined values, and the fetch, combine and write-back of a
    # block overlap. The burst that writes the last beat of code block 0 shows the whole block
    # combined. The first burst into its area, taken before the fetch of its last beat, shows
    # the combine pass still running, which the testbench checks against the reads.
    area = rx.harq_address(b.config, 29, 0)
    last_beat = area + 32 * (-(-(seg.sizes[0] + 4) // 14) - 1)
    if whole:
        b.action_wait_write(last_beat, last_beat + 32, after_cpl=1)
    else:
        b.action_wait_write(area, area + rx.CB_BYTES, after_cpl=1)
        b.checks.append("unread %d %x" % (b.entries.index(retx), last_beat))
    b.action_write("CAR_CTRL", 0, CAR_CTRL_ENABLE | CAR_CTRL_ABORT)
    # Code block 0 may be decoded before the kill once it was combined whole. In the combine
    # pass, the abort precedes the read of its last beat, whose data returns 120 cycles later,
    # after the kill, so no block of the job reaches the decoder.
    b.kill(retx, rx.ABORTED, in_flight=True, combined=1 if whole else 0,
           counted=None if whole else 0)
    b.event(retx, "abort")
    if b.complete(other).status != rx.OK:
        raise AssertionError("%s: the carrier 1 job must pass" % name)
    b.admit(again)
    result = b.complete(again)
    if result.status != rx.OK or result.flags != rx.NO_STORED_DATA:
        raise AssertionError("%s: the third job must run NEW and pass" % name)
    b.event(again, "dependent")
    b.reference = abort_retx_case(name, whole, seed, fault=False)
    if whole:
        trigger = ("the write-back burst holding the last beat of code block 0 (%x) is seen, so"
                   " block 0 was combined whole and the job completes ABORTED with RETX set,"
                   " and blocks 1 and 2 are not yet written back" % last_beat)
    else:
        trigger = ("the first write-back burst into code block 0's area (%x) is seen, before the"
                   " fetch of the block's last beat (%x), so the abort falls in the block's"
                   " combine pass and the job completes ABORTED with RETX clear"
                   % (area, last_beat))
    b.notes.append("process 29, NDI 1: a QPSK job over the whole band (M 100, TB 16000 bits,"
                   " three code blocks, rv 0) on carrier 0 subframe 641 passes; the"
                   " retransmission (rv 2, subframe 642) is posted after that completion and"
                   " acquires as RETX; CAR_CTRL.ABORT of carrier 0 is written as soon as %s;"
                   " the carrier 1 job on subframe 82 (M 20, process 30) completes OK as"
                   " without the abort; a third job on process 29 with NDI 1 (subframe 643)"
                   " runs NEW with NO_STORED_DATA" % trigger)
    return b


def case_abort_retx_combined(seed, fault=True):
    return abort_retx_case("abort_retx_combined", True, seed, fault)


def case_abort_retx_partial(seed, fault=True):
    return abort_retx_case("abort_retx_partial", False, seed, fault)


def case_abort_after_block(seed, fault=True):
    b = CaseBuilder("abort_after_block", seed)

    # two carriers at one sample every two cycles would fill the FFT completely
    b.params["SAMPLE_PERIOD"] = 3
    b.add_carrier(0, 150, 3, default_channel(seed))
    b.add_carrier(1, 90, 3, default_channel(seed + 1, cfo_hz=-700.0, delay=2))
    big = decode_job(b, stream_index=1, tb_size=16000, num_rb=100, rb_start=0, proc=52,
                     root=1187, n_cs=5, seed_idx=2)
    other = decode_job(b, carrier=1, stream_index=1, tb_size=2000, num_rb=20, rb_start=40,
                       proc=53, root=233, n_cs=9, seed_idx=3)
    for entry in (big, other):
        b.transmit(entry)
    b.render()
    for entry in (big, other):
        b.admit(entry)
    b.check_status = True
    if not fault:
        b.complete(big)
        b.complete(other)
        return b

    # The output byte that holds the last TB bit of code block 0 exists only once the block's
    # decode has ended, so STAT_CB counts at least that block of the aborted job.
    seg = coding.segment(big.desc.tb_size, big.desc.qm, big.desc.num_rb)
    if seg.num_cb < 3:
        raise AssertionError("abort_after_block: the job needs several code blocks")
    last_byte = (seg.sizes[0] - seg.filler - 24 - 1) // 8
    target = big.desc.out_addr + last_byte
    b.action_wait_write(target, target + 1)
    b.action_write("CAR_CTRL", 0, CAR_CTRL_ENABLE | CAR_CTRL_ABORT)
    b.kill(big, rx.ABORTED, in_flight=True, counted=(1, seg.num_cb))
    b.event(big, "abort")
    if b.complete(other).status != rx.OK:
        raise AssertionError("abort_after_block: the carrier 1 job must pass")
    b.reference = case_abort_after_block(seed, fault=False)
    b.notes.append("a QPSK job over the whole band (M 100, TB 16000 bits, %d code blocks of"
                   " K %d with %d filler bits, process 52) on carrier 0 subframe 151 is"
                   " aborted as soon as the output write burst holding byte %d, the last TB"
                   " byte of code block 0, is seen; it completes ABORTED, and STAT_CB counts"
                   " from 1 to %d of its blocks; the carrier 1 job on subframe 91 (M 20,"
                   " process 53) completes OK as without the abort"
                   % (seg.num_cb, seg.sizes[0], seg.filler, last_byte, seg.num_cb))
    return b


def case_late_decoding(seed, fault=True):
    b = CaseBuilder("late_decoding", seed)

    # a longer subframe keeps subframe 461 in the RE store until the queued job has read it
    b.params["SAMPLE_PERIOD"] = 4
    b.config.iterations = 15
    b.config.early_stop = False
    b.add_carrier(0, 460, 3, default_channel(seed))
    anchor = decode_job(b, tb_size=480, num_rb=4, rb_start=0, proc=16, root=7, seed_idx=11)
    late = decode_job(b, tb_size=20000, num_rb=90, rb_start=10, proc=17, ndi=1, root=1049,
                      n_cs=2, seed_idx=11, after_cpl=1)
    queued = decode_job(b, tb_size=600, num_rb=6, rb_start=4, proc=19, root=61, n_cs=6,
                        seed_idx=11, after_cpl=1)
    for entry in (anchor, late, queued):
        b.transmit(entry)
    b.render()

    # posted once the anchor completed, the job finds its subframe stored and the front end free,
    # so posting is its dispatch; the deadline falls one code block into its decode
    seg = coding.segment(late.desc.tb_size, late.desc.qm, late.desc.num_rb)
    decode_start = block_staged_cycles(late.desc, 0) + max(seg.sizes) // 4
    decode_end = decode_start + sum(decode_block_cycles(k, b.config.iterations) for k in seg.sizes)
    if fault:
        late.deadline_rel = decode_start + decode_block_cycles(seg.sizes[0], b.config.iterations)
    for entry in (anchor, late, queued):
        b.admit(entry)
    b.complete(anchor)
    b.check_status = True
    if not fault:
        b.complete(late)
        b.complete(queued)
        return b
    b.kill(late, rx.LATE, in_flight=True, counted=None)
    b.event(late, "late")
    b.complete(queued)
    b.reference = case_late_decoding(seed, fault=False)
    b.notes.append("DEC_CTRL cap 15 without early stop; a QPSK job at M 4 on subframe 461"
                   " completes first; then a QPSK job at M 90 with four code blocks (TB 20000"
                   " bits, process 17) is posted with a deadline %d cycles after posting, and a"
                   " QPSK job at M 6 queued behind it; by the budget the big job's decode runs"
                   " from %d to %d cycles after posting, so the deadline falls %d cycles into"
                   " it and %d before its end; the big job completes LATE and the queued job OK"
                   % (late.deadline_rel, decode_start, decode_end,
                      late.deadline_rel - decode_start, decode_end - late.deadline_rel))
    return b


def case_retx_after_fetch_flush(seed, fault=True):
    b = CaseBuilder("retx_after_fetch_flush", seed)
    b.add_carrier(0, 640, 6, default_channel(seed))
    first = decode_job(b, stream_index=1, tb_size=1000, num_rb=2, rb_start=0, proc=52, ndi=1,
                       root=7, seed_idx=12)
    retx = decode_job(b, stream_index=2, tb_size=1000, num_rb=2, rb_start=40, proc=52, ndi=1,
                      rv=1, root=13, n_cs=4, seed_idx=12, after_cpl=1)
    third = decode_job(b, stream_index=5, tb_size=1000, num_rb=6, rb_start=24, proc=52, ndi=1,
                       root=31, n_cs=8, seed_idx=12, after_cpl=2, after_sf=6)
    tx = b.transmit(first)
    b.transmit(retx, tx.tb_bits)
    b.transmit(third, tx.tb_bits)
    b.render()

    b.admit(first)
    if b.complete(first).status != rx.CRC_FAIL:
        raise AssertionError("retx_after_fetch_flush: the first transmission must fail")
    b.admit(retx)
    if retx.mode != "RETX" or b.decode_alone(retx) != rx.CRC_FAIL:
        raise AssertionError("retx_after_fetch_flush: the retransmission must fail alone")
    stored = b.table.entries[52].buffers
    combined = rx.decode_soft(retx.desc, b.receive(retx), b.config, "RETX", stored)
    if combined.status != rx.OK:
        raise AssertionError("retx_after_fetch_flush: the retransmission must pass combined")
    b.complete(retx, fetch_error=fault)
    b.proc_command(PROC_FLUSH, 52, after_cpl=2)
    b.admit(third)
    result = b.complete(third)
    if result.status != rx.OK or result.flags != rx.NO_STORED_DATA:
        raise AssertionError("retx_after_fetch_flush: the third job must run NEW")
    b.check_status = True
    address = rx.harq_address(b.config, 52, 0)
    if not fault:
        return b
    b.params["ERR_READ_ADDR"] = "%x" % address
    b.event(retx, "delay")
    b.reference = case_retx_after_fetch_flush(seed, fault=False)
    b.notes.append("process 52, NDI 1, TB 1000 bits: rv 0 at M 2 fails and leaves the process"
                   " VALID; rv 1 at M 2 fails alone and passes combined, and its HARQ read at"
                   " %x answers SLVERR once, so it completes CRC_FAIL with FETCH_ERROR and"
                   " leaves the process VALID; PROC_CMD flush of process 52 after that"
                   " completion; the third job (NDI 1, M 6, subframe 645) is posted at the"
                   " marker of 645, a subframe after the flush, and passes as NEW with"
                   " NO_STORED_DATA" % address)
    return b


def case_reset_busy(seed):
    b = CaseBuilder("reset_busy", seed)
    b.add_carrier(0, 700, 6, default_channel(seed))
    first = decode_job(b, stream_index=1, tb_size=1496, num_rb=10, rb_start=0, proc=10, ndi=1,
                       root=29, seed_idx=13)
    caught = decode_job(b, stream_index=3, tb_size=20000, num_rb=100, rb_start=0, proc=11,
                        ndi=1, root=1181, n_cs=1, seed_idx=13)
    retx = decode_job(b, stream_index=5, tb_size=1496, num_rb=10, rb_start=40, proc=10, ndi=1,
                      rv=1, root=29, seed_idx=14, after_cpl=1, after_sf=6)
    reuse = decode_job(b, stream_index=5, tb_size=2000, num_rb=12, rb_start=60, proc=11, ndi=1,
                       root=131, n_cs=5, seed_idx=14, after_cpl=1, after_sf=6)
    tx = b.transmit(first)
    b.transmit(caught)
    b.transmit(retx, tx.tb_bits)
    b.transmit(reuse)
    b.render()

    b.admit(first)
    b.complete(first)
    b.admit(caught)
    b.lose(caught)
    b.reset()

    b.admit(retx)
    b.admit(reuse)
    for entry in (retx, reuse):
        result = b.complete(entry)
        if result.status != rx.OK or result.flags & (rx.RETX | rx.NO_STORED_DATA):
            raise AssertionError("reset_busy: the jobs after the reset must run NEW and pass")

    # while subframe 703 is received, so the reset waits for the big job's first master request
    reset_at = b.subframe_cycles(3) + b.subframe_cycles() // 4
    b.params["RESET_AT_CYCLE"] = reset_at
    b.params["RESET_WHEN_BUSY"] = 1
    b.notes.append("job 0 (process 10, NDI 1, subframe 701) completes and leaves process 10"
                   " VALID; job 1, QPSK at M 100 with four code blocks on process 11, waits"
                   " for subframe 703; the reset is due at cycle %d while 703 is received and"
                   " is held until a master transaction is open, which is job 1's first HARQ"
                   " write-back or output write, so job 1 ends without a completion and is not"
                   " posted again; after the marker of 705 a retransmission to process 10 with"
                   " NDI 1 and a new job on process 11 with NDI 1 both run NEW with RETX and"
                   " NO_STORED_DATA clear and pass" % reset_at)
    return b


def case_qpsk_full_band(seed):
    b = CaseBuilder("qpsk_full_band", seed)
    b.add_carrier(0, 990, 2, default_channel(seed))
    job = decode_job(b, tb_size=16000, num_rb=100, rb_start=0, proc=27, root=1187, n_cs=10,
                     seed_idx=15)
    result = b.single_job(job)
    if result.status != rx.OK or result.num_cb < 2:
        raise AssertionError("qpsk_full_band: the job must pass with several code blocks")
    b.notes.append("one QPSK job over the whole band (M 100 at RB 0), TB 16000 bits in three"
                   " code blocks, code rate 0.56, 2000 output bytes")
    return b


def case_illegal_owned(seed):
    b = CaseBuilder("illegal_owned", seed)
    b.add_carrier(0, 700, 5, default_channel(seed))

    # process 6 becomes VALID with NDI 1 and TB 480
    first = decode_job(b, stream_index=1, tb_size=480, num_rb=4, rb_start=0, proc=6, ndi=1,
                       root=7, seed_idx=5)
    tx = b.transmit(first)

    # posted after that completion: a RETX owner of process 6 and a NEW owner of process 5
    retx = decode_job(b, stream_index=3, tb_size=480, num_rb=4, rb_start=20, proc=6, ndi=1,
                      rv=2, root=11, seed_idx=5, after_cpl=1)
    owner = decode_job(b, stream_index=3, tb_size=976, num_rb=6, rb_start=40, proc=5, root=13,
                       seed_idx=6, after_cpl=1)
    b.transmit(retx, tx.tb_bits)
    owner_tx = b.transmit(owner)

    # every rule checked before the process is looked up, broken on the owned process 5
    kinds = [
        ("opcode", dict(opcode=0)),
        ("carrier disabled", dict(carrier=3)),
        ("allocation", dict(num_rb=7)),
        ("allocation", dict(rb_start=96, num_rb=5)),
        ("reference signal", dict(zc_root=0)),
        ("reference signal", dict(n_cs=12)),
        ("tb size", dict(tb_size=68)),
        ("too many code blocks", dict(tb_size=200000, num_rb=100, rb_start=0)),
        ("repetition", dict(tb_size=16, num_rb=15, rb_start=0)),
        ("alignment", dict(out_addr=OUT_BASE + 0x10)),
        ("harq region", dict(tb_size=30000, num_rb=100, rb_start=0)),

        # on the RETX owner of process 6, with the other TB_SIZE as well
        ("reference signal", dict(harq_proc=6, ndi=1, tb_size=488, n_cs=12)),
    ]
    rejected = []
    for reason, fields in kinds:
        rejected.append((b.post(illegal_descriptor(fields, 5), 1, 0, 3), reason))

    # legal descriptors on owned processes: the stored TB_SIZE rule is not reached on process 6
    busy_new = decode_job(b, stream_index=3, tb_size=64, num_rb=2, rb_start=10, proc=5, root=3,
                          after_cpl=1)
    busy_size = decode_job(b, stream_index=3, tb_size=488, num_rb=4, rb_start=20, proc=6, ndi=1,
                           root=11, seed_idx=5, after_cpl=1)
    busy_ndi = decode_job(b, stream_index=3, tb_size=480, num_rb=4, rb_start=20, proc=6, ndi=0,
                          root=11, seed_idx=5, after_cpl=1)

    # after every earlier completion: the stored TB_SIZE rule on the free process 6, and a
    # retransmission on process 5 that finds the entry as its owner left it
    size_free = decode_job(b, stream_index=4, tb_size=488, num_rb=4, rb_start=20, proc=6, ndi=1,
                           root=11, seed_idx=5)
    again = decode_job(b, stream_index=4, tb_size=976, num_rb=6, rb_start=60, proc=5, rv=1,
                       root=17, seed_idx=6)
    b.transmit(again, owner_tx.tb_bits)
    b.render()

    b.admit(first)
    if b.complete(first).status != rx.OK:
        raise AssertionError("illegal_owned: the first job on process 6 must pass")
    b.admit(retx)
    b.admit(owner)
    if retx.mode != "RETX" or owner.mode != "NEW":
        raise AssertionError("illegal_owned: processes 6 and 5 must be owned as RETX and NEW")
    for entry, reason in rejected:
        if b.table.entries[entry.desc.harq_proc].owner is None:
            raise AssertionError("illegal_owned: the rejected descriptor's process must be owned")
        if rx.illegal_reason(entry.desc, b.config) != reason:
            raise AssertionError("illegal_owned: descriptor %d breaks %r, wanted %r" % (
                b.entries.index(entry), rx.illegal_reason(entry.desc, b.config), reason))
        if b.admit(entry):
            raise AssertionError("illegal_owned: descriptor %d was admitted" % b.entries.index(entry))
        if entry.expect[0] != rx.ILLEGAL:
            raise AssertionError("illegal_owned: descriptor %d must be ILLEGAL" % b.entries.index(entry))
    stored = b.table.entries[6]
    if not (stored.valid and stored.ndi == 1 and stored.tb_size != busy_size.desc.tb_size):
        raise AssertionError("illegal_owned: process 6 must be VALID with another TB_SIZE")
    for entry in (busy_new, busy_size, busy_ndi):
        b.admit(entry)
        if entry.expect is None or entry.expect[0] != rx.PROCESS_BUSY:
            raise AssertionError("illegal_owned: descriptor %d must be PROCESS_BUSY"
                                 % b.entries.index(entry))
    if b.complete(retx).status != rx.OK or b.complete(owner).status != rx.OK:
        raise AssertionError("illegal_owned: both owners must pass")

    earlier = len(b.entries) - 2
    size_free.after_cpl = earlier
    again.after_cpl = earlier
    b.expect_illegal(size_free, "tb size differs from the stored one")
    b.admit(again)
    result = b.complete(again)
    if result.status != rx.OK or not result.flags & rx.RETX:
        raise AssertionError("illegal_owned: the retransmission on process 5 must combine and pass")
    b.notes.append("job 0 leaves process 6 VALID (NDI 1, TB 480); after its completion a RETX"
                   " on process 6 and a NEW job on process 5 wait for subframe 703, followed"
                   " by one descriptor per rule checked before the process lookup, each on"
                   " an owned process, and three legal descriptors on the owned processes,"
                   " one of them with another TB_SIZE and the stored NDI on process 6; after"
                   " every earlier completion the other TB_SIZE on the free process 6 is"
                   " ILLEGAL and a retransmission on process 5 runs RETX")
    return b


def case_abort_admission(seed):
    b = CaseBuilder("abort_admission", seed)
    b.add_carrier(0, 320, 4, default_channel(seed))
    held = decode_job(b, stream_index=3, tb_size=976, num_rb=6, rb_start=10, proc=24, ndi=1,
                      root=13, seed_idx=3)
    fetched = decode_job(b, stream_index=3, tb_size=1496, num_rb=10, rb_start=40, proc=26,
                         root=29, seed_idx=4, after_sf=2)
    after = decode_job(b, stream_index=3, tb_size=976, num_rb=6, rb_start=70, proc=24, ndi=1,
                       root=13, seed_idx=3, after_cpl=1)
    tx = b.transmit(held)
    b.transmit(fetched)
    b.transmit(after, tx.tb_bits)
    b.render()

    # the first job holds its slot long before the abort, the second one's descriptor read is
    # outstanding when the abort write is taken
    b.admit(held)
    b.action_expect("QUEUE_LEVEL", 0, 0x7F, 1, after_cycles=b.subframe_cycles() // 2)
    line = b.entries.index(fetched)
    entry_low = DESC_BASE + 32 * line
    b.action_wait_read(entry_low, entry_low + 32, after_sf=2)
    aborted = b.abort(0)
    if aborted != [held]:
        raise AssertionError("abort_admission: only the first job holds a slot at the abort")
    b.event(held, "abort")
    b.checks.append("fetch_across_abort %d 0" % line)
    b.admit(fetched)
    b.admit(after)
    if after.mode != "NEW" or not after.flags & rx.NO_STORED_DATA:
        raise AssertionError("abort_admission: the abort must leave process 24 EMPTY")
    for entry in (fetched, after):
        if b.complete(entry).status != rx.OK:
            raise AssertionError("abort_admission: the jobs after the abort must pass")
    b.notes.append("job 0 (process 24, NDI 1) waits for subframe 323 and holds a slot; job 1"
                   " is posted at the marker of subframe 321, and CAR_CTRL.ABORT is written as"
                   " soon as its descriptor read is seen, so its data returns after the abort"
                   " applies; job 0 ends ABORTED, job 1 runs OK, and job 2, posted after the"
                   " abort completion on process 24 with NDI 1, runs NEW with NO_STORED_DATA")
    return b


def case_reg_same_cycle(seed):
    b = CaseBuilder("reg_same_cycle", seed)
    b.add_carrier(0, 230, 3, default_channel(seed))
    job = decode_job(b, stream_index=2, tb_size=976, num_rb=6, rb_start=30, proc=9, root=37,
                     n_cs=5, seed_idx=5, after_sf=2)
    b.transmit(job)
    b.render()

    # control, carrier, CRC, HARQ and table registers, each left at its set-up value
    sizes = tables.block_sizes()
    sweeps = [
        ("DEC_WATCHDOG", 0, 0xFFFFF, 0x2345),
        ("CAR_NCO", 1, 0, 0x89ABCDEF),
        ("CAR_CP", 3, (144 << 16) | 160, (128 << 16) | 192),
        ("CRC_INIT_A", 0, b.crc_init[0], 0x5A5A5A),
        ("HARQ_STRIDE", 0, b.config.harq_stride, 0x20000),
        ("RV_COL", 1, tables.rv_columns()[1], 77),
        ("COLPERM", 7, tables.colperm()[7], tables.colperm()[7] ^ 0x10),
        ("SEED", 5, tables.seeds()[5], ~tables.seeds()[5] & 0x7FFFFFFF),
        ("QPP", 0, tables.qpp_register(sizes[0]), tables.qpp_register(sizes[1])),
        ("QPP", 187, tables.qpp_register(sizes[187]), tables.qpp_register(sizes[186])),
    ]
    for name, index, first, second in sweeps:
        b.action_same_cycle(name, index, first, second)
    b.checks.append("same_cycle %d" % len(sweeps))
    b.admit(job)
    b.complete(job)
    b.notes.append("before the only job is posted, ten registers are each toggled seven times"
                   " between their set-up value and another, with a read presented from three"
                   " cycles before to three cycles after each write; the job then runs on the"
                   " set-up values")
    return b


def case_illegal_ring2(seed):
    # the completions of case_illegal through a two-entry completion ring, where
    # four held completions reach past the ring index wrap
    builder = case_illegal(seed)
    builder.params["CPL_LOG2"] = 1
    builder.notes.append("completion ring of two entries")
    return builder


def case_harq_write_error(seed, fault=True):
    b = CaseBuilder("harq_write_error", seed)
    b.check_estimates = True
    b.add_carrier(0, 150, 3, default_channel(seed))
    first = decode_job(b, tb_size=1000, num_rb=6, rb_start=10, proc=34, ndi=1, root=29,
                       seed_idx=2)
    other = decode_job(b, tb_size=600, num_rb=4, rb_start=40, proc=35, root=37, n_cs=4,
                       seed_idx=2)
    retx = decode_job(b, stream_index=2, tb_size=1000, num_rb=6, rb_start=60, proc=34, ndi=1,
                      rv=2, root=31, n_cs=7, seed_idx=2, after_cpl=2)
    tx = b.transmit(first)
    b.transmit(other)
    b.transmit(retx, tx.tb_bits)
    b.render()

    b.admit(first)
    b.admit(other)
    if b.complete(first, write_error=fault).status != rx.OK:
        raise AssertionError("harq_write_error: the first job must pass")
    b.complete(other)
    b.admit(retx)
    result = b.complete(retx)
    b.check_status = True
    if not fault:
        return b
    if result.status != rx.OK or result.flags != rx.NO_STORED_DATA:
        raise AssertionError("harq_write_error: the retransmission must run NEW and pass")
    address = rx.harq_address(b.config, 34, 0)
    b.params["ERR_WRITE_ADDR"] = "%x" % address
    b.event(first, "delay")
    b.event(retx, "dependent")
    b.reference = case_harq_write_error(seed, fault=False)
    b.notes.append("process 34, NDI 1, TB 1000 bits at M 6 on subframe 151: the HARQ write-back"
                   " burst at %x answers SLVERR once, so the job still decodes and completes OK"
                   " with WRITE_ERROR, and its completion is compared in time with the run"
                   " without the error; a job on process 35 in the same subframe must match"
                   " that run; the retransmission to process 34 with NDI 1 (rv 2, subframe"
                   " 152), posted after both completions, finds the process invalidated and"
                   " passes as NEW with NO_STORED_DATA" % address)
    return b


def parity_case(name, memory, seed, fault):
    b = CaseBuilder(name, seed)
    b.check_estimates = True
    b.config.iterations = 2
    b.config.early_stop = False
    b.add_carrier(0, 300, 3, default_channel(seed))

    # carrier 1's window starts 1000 samples after its marker, so its subframe ends 2000 cycles
    # after carrier 0's and the poisoned job is the first to write the memory
    b.add_carrier(1, 500, 3, default_channel(seed + 1, cfo_hz=-600.0, delay=1003))
    b.carriers[1].toff = 1000
    first = decode_job(b, tb_size=1000, num_rb=6, rb_start=20, proc=36, ndi=1, root=43, n_cs=1,
                       seed_idx=3)
    other = decode_job(b, carrier=1, stream_index=2, tb_size=2000, num_rb=12, rb_start=50,
                       proc=37, root=113, n_cs=6, seed_idx=4)
    poisoned = decode_job(b, stream_index=2, tb_size=1000, num_rb=6, rb_start=70, proc=36, ndi=1,
                          rv=2, root=41, n_cs=9, seed_idx=3, after_cpl=1)
    later = decode_job(b, stream_index=2, tb_size=600, num_rb=4, rb_start=0, proc=38, root=37,
                       seed_idx=3, after_cpl=3)
    tx = b.transmit(first)
    b.transmit(other)
    b.transmit(poisoned, tx.tb_bits)
    b.transmit(later)
    b.render()
    for entry in (first, other):
        b.admit(entry)
    if b.complete(first).status != rx.OK:
        raise AssertionError("%s: the first job must pass" % name)
    b.admit(poisoned)
    if poisoned.mode != "RETX":
        raise AssertionError("%s: the poisoned job must fetch" % name)
    b.check_status = True
    if fault:
        b.action_write("PARITY_INJECT", 0, PARITY_ARM | PARITY_MEMORIES[memory], after_cpl=1)

        # the memory is idle at the arm, so the flag holds until the poisoned job writes it and
        # is clear once that job and the carrier 1 job have completed
        b.action_expect("PARITY_INJECT", 0, PARITY_ARM, PARITY_ARM, after_cpl=1)
        b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=3)
        b.kill(poisoned, rx.PARITY_ERROR, in_flight=True)
        b.event(poisoned, "arm", PARITY_MEMORIES[memory])
        b.irq |= IRQ_PARITY
    else:
        b.complete(poisoned)
    if b.complete(other).status != rx.OK:
        raise AssertionError("%s: the job on carrier 1 must pass" % name)
    b.admit(later)
    if b.complete(later).status != rx.OK:
        raise AssertionError("%s: the later job must pass" % name)
    if not fault:
        return b
    b.reference = parity_case(name, memory, seed, False)
    b.notes.append("DEC_CTRL cap 2 without early stop; a QPSK job at M 6 on carrier 0 subframe"
                   " 301 (process 36, NDI 1) passes; after its completion PARITY_INJECT arms"
                   " the %s memory and a retransmission to process 36 (rv 2, subframe 302) is"
                   " posted; it is the first job to write that memory, because the carrier 1"
                   " job on subframe 502 (M 12, process 37) waits behind TOFF 1000 and its"
                   " subframe ends 2000 cycles later; the retransmission completes PARITY_ERROR,"
                   " and the carrier 1 job, which follows it through the front end and decoder,"
                   " must match the run without the fault; a job on subframe 302 posted after"
                   " three completions passes" % memory.replace("_", " "))
    return b


def case_parity_staging(seed):
    return parity_case("parity_staging", "staging", seed, True)


def case_parity_decoder_input(seed):
    return parity_case("parity_decoder_input", "decoder_input", seed, True)


def case_parity_extrinsic(seed):
    return parity_case("parity_extrinsic", "extrinsic", seed, True)


def parity_jobs(b, count, first_proc):
    """Small QPSK jobs on carrier 0, each posted after the completion before it and waiting
    for its own subframe, so every register write between them lands while no job is in
    flight and the next job is the first to reach every memory."""
    jobs = [decode_job(b, stream_index=1 + index, tb_size=1000, num_rb=6, rb_start=10 * index,
                       proc=first_proc + index, root=43, n_cs=index, seed_idx=3,
                       after_cpl=index)
            for index in range(count)]
    for entry in jobs:
        b.transmit(entry)
    b.render()
    b.check_status = True
    return jobs


def parity_poisoned(b, entry, memory):
    b.admit(entry)
    b.kill(entry, rx.PARITY_ERROR, in_flight=True)
    b.event(entry, "arm", memory)
    b.irq |= IRQ_PARITY


def parity_passes(b, entry):
    b.admit(entry)
    if b.complete(entry).status != rx.OK:
        raise AssertionError("%s: job %d must pass" % (b.name, b.entries.index(entry)))


def case_parity_cancel(seed):
    b = CaseBuilder("parity_cancel", seed)
    b.config.iterations = 2
    b.config.early_stop = False
    b.add_carrier(0, 330, 6, default_channel(seed))
    jobs = parity_jobs(b, 5, 55)

    # the first three jobs follow an arm written back to 0 in each memory, the fourth an arm
    # moved to memory 3, and the last an arm that stays, which shows that the arm reaches the
    # memory in this case
    steps = [(PARITY_MEMORIES["staging"], 0), (PARITY_MEMORIES["decoder_input"], 0),
             (PARITY_MEMORIES["extrinsic"], 0), (PARITY_MEMORIES["decoder_input"], 3 | PARITY_ARM)]

    # memory 3 with bit 8 set arms nothing
    b.action_write("PARITY_INJECT", 0, 3 | PARITY_ARM)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0)
    for index, (memory, second) in enumerate(steps):
        b.action_write("PARITY_INJECT", 0, PARITY_ARM | memory, after_cpl=index)
        b.action_expect("PARITY_INJECT", 0, PARITY_ARM, PARITY_ARM, after_cpl=index)
        b.action_write("PARITY_INJECT", 0, second | (memory if second == 0 else 0),
                       after_cpl=index)
        b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=index)
        parity_passes(b, jobs[index])

    # nothing may be left armed by the cancels, and the stored injection clears bit 8
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=4)
    b.action_write("PARITY_INJECT", 0, PARITY_ARM | PARITY_MEMORIES["staging"], after_cpl=4)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, PARITY_ARM, after_cpl=4)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=5)
    parity_poisoned(b, jobs[4], PARITY_MEMORIES["staging"])
    b.notes.append("DEC_CTRL cap 2 without early stop; five QPSK jobs at M 6 on carrier 0"
                   " subframes 331 to 335, each posted after the completion before it;"
                   " PARITY_INJECT is first written with memory 3 and bit 8 set, which must read"
                   " back with bit 8 clear; before"
                   " each of the first three, PARITY_INJECT is armed for the staging, decoder"
                   " input and extrinsic memory in turn and written back with bit 8 clear,"
                   " before the fourth it is armed for the decoder input memory and then"
                   " written with memory 3 and bit 8 set, and each read back shows bit 8 set"
                   " after the arm and clear after the second write; those four jobs must pass;"
                   " after the fourth completion bit 8 must read clear, and the fifth job,"
                   " after an arm of the staging memory that is left in place (bit 8 reads"
                   " set), completes PARITY_ERROR and bit 8 reads clear after it")
    return b


def case_parity_move(seed):
    b = CaseBuilder("parity_move", seed)
    b.config.iterations = 2
    b.config.early_stop = False
    b.add_carrier(0, 340, 9, default_channel(seed))
    jobs = parity_jobs(b, 8, 10)
    staging = PARITY_MEMORIES["staging"]
    decoder_input = PARITY_MEMORIES["decoder_input"]
    extrinsic = PARITY_MEMORIES["extrinsic"]

    # moved from the extrinsic memory to the staging memory; the staging parity error ends the
    # first job before its code block reaches the decoder, so an extrinsic injection left behind
    # would poison the second job.
    b.action_write("PARITY_INJECT", 0, PARITY_ARM | extrinsic)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, PARITY_ARM)
    b.action_write("PARITY_INJECT", 0, PARITY_ARM | staging)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, PARITY_ARM)
    parity_poisoned(b, jobs[0], staging)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=1)
    parity_passes(b, jobs[1])

    # armed twice for the decoder input memory
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=2)
    b.action_write("PARITY_INJECT", 0, PARITY_ARM | decoder_input, after_cpl=2)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, PARITY_ARM, after_cpl=2)
    b.action_write("PARITY_INJECT", 0, PARITY_ARM | decoder_input, after_cpl=2)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, PARITY_ARM, after_cpl=2)
    parity_poisoned(b, jobs[2], decoder_input)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=3)
    parity_passes(b, jobs[3])

    # moved from the staging memory to the extrinsic memory; a staging injection left behind
    # would end the job before its decoder parity error, which the recovery event checks.
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=4)
    b.action_write("PARITY_INJECT", 0, PARITY_ARM | staging, after_cpl=4)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, PARITY_ARM, after_cpl=4)
    b.action_write("PARITY_INJECT", 0, PARITY_ARM | extrinsic, after_cpl=4)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, PARITY_ARM, after_cpl=4)
    parity_poisoned(b, jobs[4], extrinsic)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=5)
    parity_passes(b, jobs[5])

    # byte 1 alone written to 0 cancels, and byte 0 alone moves an arm
    fields = PARITY_ARM | 3
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=6)
    b.action_write("PARITY_INJECT", 0, PARITY_ARM | extrinsic, after_cpl=6)
    b.action_write("PARITY_INJECT", 0, 0, after_cpl=6, strobe=0x2)
    b.action_expect("PARITY_INJECT", 0, fields, extrinsic, after_cpl=6)
    b.action_write("PARITY_INJECT", 0, PARITY_ARM | decoder_input, after_cpl=6)
    b.action_write("PARITY_INJECT", 0, staging, after_cpl=6, strobe=0x1)
    b.action_expect("PARITY_INJECT", 0, fields, PARITY_ARM | staging, after_cpl=6)
    parity_poisoned(b, jobs[6], staging)
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=7)
    parity_passes(b, jobs[7])
    b.action_expect("PARITY_INJECT", 0, PARITY_ARM, 0, after_cpl=8)
    b.notes.append("DEC_CTRL cap 2 without early stop; six QPSK jobs at M 6 on carrier 0"
                   " subframes 341 to 346, each posted after the completion before it;"
                   " PARITY_INJECT is armed for the extrinsic memory and then written with the"
                   " staging memory and bit 8 set before the first job, so the first job"
                   " completes PARITY_ERROR from a staging parity error and the second passes;"
                   " after the second completion it is armed twice for the decoder input"
                   " memory, so the third job completes PARITY_ERROR and the fourth passes;"
                   " after the fourth completion it is armed for the staging memory and moved"
                   " to the extrinsic memory, so the fifth job completes PARITY_ERROR from a"
                   " decoder parity error and the sixth passes; after the sixth completion it"
                   " is armed for the extrinsic memory and written with byte 1 alone to 0,"
                   " which must read back as memory 2 with bit 8 clear, then armed for the"
                   " decoder input memory and written with byte 0 alone to the staging"
                   " memory, which must read back as memory 0 with bit 8 set, so the seventh"
                   " job completes PARITY_ERROR from a staging parity error and the eighth"
                   " passes; bit 8 must read set after every arm and clear after every"
                   " poisoned job and before every arm")
    return b


def case_dec_watchdog(seed, fault=True):
    b = CaseBuilder("dec_watchdog", seed)
    b.check_estimates = True
    b.config.early_stop = False
    b.add_carrier(0, 20, 3, default_channel(seed))
    stopped = decode_job(b, tb_size=1000, num_rb=6, rb_start=0, proc=39, root=29, seed_idx=5)
    other = decode_job(b, stream_index=2, tb_size=1000, num_rb=6, rb_start=30, proc=41, root=31,
                       n_cs=2, seed_idx=5)
    for entry in (stopped, other):
        b.transmit(entry)
    b.render()
    for entry in (stopped, other):
        b.admit(entry)
    b.check_status = True
    if fault:
        b.watchdog = 100
        b.action_write("DEC_WATCHDOG", 0, 0xFFFFF, after_cpl=1)
        b.kill(stopped, rx.DECODER_TIMEOUT, in_flight=True)
        b.event(stopped, "watchdog")
    else:
        b.complete(stopped)
    if b.complete(other).status != rx.OK:
        raise AssertionError("dec_watchdog: the later job must pass")
    if not fault:
        return b
    b.reference = case_dec_watchdog(seed, fault=False)
    b.notes.append("early stop off and DEC_WATCHDOG 100: the QPSK job at M 6 (K 1024) on"
                   " subframe 21 completes DECODER_TIMEOUT; DEC_WATCHDOG goes back to 0xFFFFF"
                   " after that completion; a job posted at the start for subframe 22 then"
                   " passes and must match the run without the small watchdog")
    return b


def case_iter_cap(seed):
    b = CaseBuilder("iter_cap", seed)
    b.check_estimates = True
    b.config.iterations = 1
    b.config.early_stop = False
    b.add_carrier(0, 610, 3, default_channel(seed, snr_db=35.0))
    single = decode_job(b, tb_size=1000, num_rb=8, rb_start=4, proc=42, root=83, seed_idx=6)
    eight = decode_job(b, stream_index=2, tb_size=2000, num_rb=12, rb_start=30, proc=43, root=131,
                       n_cs=3, seed_idx=6, after_cpl=1)
    for entry in (single, eight):
        b.transmit(entry)
    b.render()
    b.admit(single)
    if b.complete(single, exact_iterations=True).status != rx.OK:
        raise AssertionError("iter_cap: the job must pass at one iteration")
    b.event(single, "cap")
    b.config.iterations = 8
    b.action_write("DEC_CTRL", 0, b.config.dec_ctrl(), after_cpl=1)
    b.admit(eight)
    if b.complete(eight, exact_iterations=True).status != rx.OK:
        raise AssertionError("iter_cap: the job must pass at eight iterations")
    b.event(eight, "cap")

    # setup writes the cap of the first job
    b.config.iterations = 1
    b.check_status = True
    b.notes.append("early stop off; DEC_CTRL cap 1 for a QPSK job at M 8 (K 1024) on subframe"
                   " 611, which completes OK with MAX_ITER 1; cap 8 is written after its"
                   " completion, and a QPSK job at M 12 (K 2048) on subframe 612, posted then,"
                   " completes OK with MAX_ITER 8")
    return b


def case_output_error(seed, fault=True):
    b = CaseBuilder("output_error", seed)
    b.check_estimates = True
    b.add_carrier(0, 800, 3, default_channel(seed))
    failing = decode_job(b, tb_size=2000, num_rb=12, rb_start=0, proc=44, ndi=1, root=131,
                         seed_idx=7)
    other = decode_job(b, tb_size=600, num_rb=4, rb_start=60, proc=45, root=37, n_cs=5,
                       seed_idx=7)
    retx = decode_job(b, stream_index=2, tb_size=2000, num_rb=12, rb_start=30, proc=44, ndi=1,
                      rv=1, root=113, n_cs=3, seed_idx=7, after_cpl=2)
    tx = b.transmit(failing)
    b.transmit(other)
    b.transmit(retx, tx.tb_bits)
    b.render()
    b.admit(failing)
    b.admit(other)
    b.check_status = True
    if fault:
        b.kill(failing, rx.OUTPUT_ERROR, in_flight=True, counted=1)
        b.event(failing, "bus")
        b.params["ERR_WRITE_ADDR"] = "%x" % failing.desc.out_addr
    else:
        b.complete(failing)
    b.complete(other)
    b.admit(retx)
    result = b.complete(retx)
    if not fault:
        return b
    if result.status != rx.OK or result.flags != rx.NO_STORED_DATA:
        raise AssertionError("output_error: the retransmission must run NEW and pass")
    b.event(retx, "dependent")
    b.reference = case_output_error(seed, fault=False)
    b.notes.append("the first output write of the QPSK job at M 12 on subframe 801 (process"
                   " 44, NDI 1, one code block) answers SLVERR, so it completes OUTPUT_ERROR"
                   " and invalidates the process; the job behind it must match the run without"
                   " the error; a retransmission to process 44 with NDI 1 on subframe 802,"
                   " posted after both completions, passes as NEW with NO_STORED_DATA")
    return b


def output_error_case(name, seed, tb_size, num_rb, burst, other=False, fault=True):
    """A 16QAM decode job of several code blocks whose output burst covering the first, a
    middle (byte 768, in code block 1) or the last output byte answers SLVERR once; other puts
    a job on carrier 1 in the same subframe."""
    b = CaseBuilder(name, seed)
    b.check_estimates = True
    b.config.early_stop = False
    b.add_carrier(0, 610, 3, default_channel(seed))
    if other:
        # two carriers at one sample every two cycles would fill the FFT
        b.params["SAMPLE_PERIOD"] = 4
        b.add_carrier(1, 610, 2, default_channel(seed + 1, cfo_hz=-600.0, delay=5))
    failing = decode_job(b, tb_size=tb_size, num_rb=num_rb, rb_start=0, modulation=1, proc=60,
                         ndi=1, root=131, seed_idx=5)
    beside = None
    if other:
        beside = decode_job(b, carrier=1, tb_size=12216, num_rb=45, rb_start=50, modulation=1,
                            proc=61, root=97, n_cs=4, seed_idx=9)
    retx = decode_job(b, stream_index=2, tb_size=tb_size, num_rb=num_rb, rb_start=20,
                      modulation=1, proc=60, ndi=1, rv=2, root=113, n_cs=3, seed_idx=5,
                      after_cpl=2 if other else 1)
    tx = b.transmit(failing)
    if other:
        b.transmit(beside)
    b.transmit(retx, tx.tb_bits)
    b.render()

    seg = coding.segment(tb_size, failing.desc.qm, num_rb)
    out_bytes = tb_size // 8
    last_beat = (out_bytes - 1) // 32 * 32
    address = {"first": 0, "middle": 768, "last": last_beat}[burst]

    # a burst holds at most 16 beats, so the first and the last burst miss that beat
    block_bytes = (seg.sizes[0] - 24 - seg.filler) // 8
    if burst == "middle" and not (seg.num_cb >= 3 and max(16 * 32, block_bytes) <= address
                                  < last_beat - 15 * 32):
        raise AssertionError("%s: the middle beat must lie in code block 1 and in neither the"
                             " first nor the last burst" % name)
    jobs = [entry for entry in (failing, beside, retx) if entry is not None]
    for entry in jobs:
        line = b.entries.index(entry)
        b.checks.append("window %d %x %x" % (line, entry.desc.out_addr,
                                              entry.desc.out_addr + entry.desc.tb_size // 8))
        b.checks.append("reserved_zero %d" % line)
    b.admit(failing)
    if other:
        b.admit(beside)
    b.check_status = True
    if fault:
        if b.decode_alone(failing) != rx.OK:
            raise AssertionError("%s: the job must decode without the error" % name)

        # every block has left the decoder before the last burst, and block 0 before a burst
        # of block 1, but no block surely before the first burst
        counted = {"first": (0, seg.num_cb), "middle": (1, seg.num_cb),
                   "last": seg.num_cb}[burst]
        b.kill(failing, rx.OUTPUT_ERROR, in_flight=True, counted=counted)
        b.event(failing, "bus")
        b.params["ERR_WRITE_ADDR"] = "%x" % (failing.desc.out_addr + address)
        line = b.entries.index(failing)

        # an output error is a kill, whichever burst it answers
        b.checks.append("field %d CPL_NUM_CB ffffffff %x" % (line, seg.num_cb))
        b.checks.append("field %d CPL_SLOT ffffffff 0" % line)
        b.checks.append("field %d CPL_CB_CRC_OK ffffffff 0" % line)
        b.checks.append("field %d CPL_MAX_ITER ffffffff 0" % line)

        # the error comes after the front end, so the estimates were made
        b.expect_estimates(failing)
        b.checks.append("est_killed %d" % line)
    elif b.complete(failing, exact_iterations=True).status != rx.OK:
        raise AssertionError("%s: the job must pass without the error" % name)
    if other and b.complete(beside, exact_iterations=True).status != rx.OK:
        raise AssertionError("%s: the job on carrier 1 must pass" % name)
    b.admit(retx)
    result = b.complete(retx, exact_iterations=True)
    if not fault:
        return b
    if result.status != rx.OK or result.flags != rx.NO_STORED_DATA:
        raise AssertionError("%s: the retransmission must run NEW and pass" % name)
    b.event(retx, "dependent")
    b.reference = output_error_case(name, seed, tb_size, num_rb, burst, other, fault=False)
    sizes = sorted(set(seg.sizes))
    b.notes.append("early stop off; a 16QAM job at M %d on subframe 611 (process 60, NDI 1,"
                   " TB %d bits, C %d, K %s) whose output burst covering byte %d answers"
                   " SLVERR once completes OUTPUT_ERROR within 4,000 cycles of that response,"
                   " with NUM_CB, SLOT, flags and estimates, CB_CRC_OK and MAX_ITER 0, and its"
                   " output bursts stay inside its own output;"
                   % (num_rb, tb_size, seg.num_cb, " and ".join(str(k) for k in sizes),
                      address))
    if other:
        b.notes.append("a 16QAM job at M 45 (TB 12216 bits, C 2, K 6144) on carrier 1 in the"
                       " same subframe must equal the model and the run without the error;")
    b.notes.append("a retransmission to process 60 with NDI 1 on subframe 612, posted after"
                   " the completions, passes as NEW with NO_STORED_DATA")
    return b


def case_output_error_first(seed):
    return output_error_case("output_error_first", seed, 12216, 45, "first")


def case_output_error_small_k(seed):
    return output_error_case("output_error_small_k", seed, 6128, 20, "first")


def case_output_error_k4096(seed):
    return output_error_case("output_error_k4096", seed, 12224, 45, "first")


def case_output_error_carriers(seed):
    return output_error_case("output_error_carriers", seed, 12216, 45, "first", other=True)


def case_output_error_middle(seed):
    return output_error_case("output_error_middle", seed, 18336, 60, "middle")


def case_output_error_last(seed):
    return output_error_case("output_error_last", seed, 18336, 60, "last")


def case_desc_error(seed, fault=True):
    b = CaseBuilder("desc_error", seed)
    b.check_estimates = True
    b.add_carrier(0, 420, 2, default_channel(seed))
    first = decode_job(b, tb_size=600, num_rb=4, rb_start=0, proc=46, root=37, seed_idx=8)
    lost = decode_job(b, tb_size=1000, num_rb=6, rb_start=20, proc=48, root=29, n_cs=4,
                      seed_idx=8)
    behind = decode_job(b, tb_size=600, num_rb=4, rb_start=50, proc=47, root=37, n_cs=8,
                        seed_idx=8)
    again = decode_job(b, tb_size=1000, num_rb=6, rb_start=70, proc=48, root=31, n_cs=2,
                       seed_idx=8, after_cpl=3)
    tx = b.transmit(lost)
    b.transmit(first)
    b.transmit(behind)
    b.transmit(again, tx.tb_bits)
    b.render()
    b.admit(first)
    b.check_status = True
    if fault:
        b.reject(lost, rx.DESC_ERROR)
        b.event(lost, "bus")
        b.params["ERR_READ_ADDR"] = "%x" % (DESC_BASE + 32 * 1)
    else:
        b.admit(lost)
    b.admit(behind)
    b.complete(first)
    if not fault:
        b.complete(lost)
    b.complete(behind)
    b.admit(again)
    result = b.complete(again)
    if not fault:
        return b
    if result.status != rx.OK or result.flags != rx.NO_STORED_DATA:
        raise AssertionError("desc_error: the job after the error must run NEW")
    b.event(again, "dependent")
    b.reference = case_desc_error(seed, fault=False)
    b.notes.append("the read of descriptor ring entry 1 answers SLVERR, so that descriptor"
                   " (process 48) completes DESC_ERROR and its entry is consumed; the jobs in"
                   " entries 0 and 2 must match the run without the error; a job on process"
                   " 48 with NDI 0, posted after three completions, runs NEW with"
                   " NO_STORED_DATA, which shows the failed read acquired nothing")
    return b


def case_k528(seed):
    b = CaseBuilder("k528", seed)
    b.check_estimates = True
    b.config.early_stop = False
    b.add_carrier(0, 50, 2, default_channel(seed))
    jobs = [
        decode_job(b, tb_size=504, num_rb=3, rb_start=0, proc=53, root=29, seed_idx=9),
        decode_job(b, tb_size=984, num_rb=5, rb_start=40, proc=54, root=53, n_cs=6,
                   seed_idx=9, rv=3),
    ]
    for entry in jobs:
        b.transmit(entry)
    b.render()
    for entry in jobs:
        b.admit(entry)
    for entry in jobs:
        if b.complete(entry, exact_iterations=True).status != rx.OK:
            raise AssertionError("k528: every job must pass")
    sizes = [coding.segment(e.desc.tb_size, e.desc.qm, e.desc.num_rb).sizes[0] for e in jobs]
    if sizes != [528, 1008] or [engine_count(k) for k in sizes] != [16, 16]:
        raise AssertionError("k528: the blocks must be K 528 and 1008 on sixteen engines")
    b.check_status = True
    b.notes.append("early stop off, cap 6; QPSK jobs with K 528 (M 33 per engine at sixteen"
                   " engines, M 3) and K 1008 (M 63, rv 3, M 5) on subframe 51; both pass with"
                   " MAX_ITER 6")
    return b


def case_reduced_build(seed):
    b = CaseBuilder("reduced_build", seed)
    b.check_estimates = True
    b.config.enable_256qam = False
    b.config.enable_enc = False
    b.add_carrier(0, 900, 2, default_channel(seed, snr_db=40.0))
    first = decode_job(b, tb_size=1000, num_rb=6, rb_start=0, proc=55, root=29, seed_idx=10)
    qam256 = decode_job(b, tb_size=4000, num_rb=4, rb_start=10, modulation=3, proc=56, root=31,
                        seed_idx=10)
    encode = rx.Descriptor(opcode=rx.OP_ENCODE, tb_size=1000, num_rb=6, rb_start=20,
                           harq_proc=57, zc_root=29, in_addr=OUT_BASE + 0x80000)
    encode = b.post(encode, 0, 0, 1)
    qam16 = decode_job(b, tb_size=3000, num_rb=9, rb_start=60, modulation=1, proc=58, root=97,
                       seed_idx=10)
    b.transmit(first)
    b.transmit(qam16)
    b.render()
    b.admit(first)
    b.expect_illegal(qam256, "256qam not built")
    b.expect_illegal(encode, "encoder not built")
    b.admit(qam16)
    for entry in (first, qam16):
        if b.complete(entry).status != rx.OK:
            raise AssertionError("reduced_build: the decode jobs must pass")
    b.check_status = True
    b.notes.append("build without 256QAM and encoder: a 256QAM decode descriptor and an encode"
                   " descriptor complete ILLEGAL; a QPSK job at M 6 and a 16QAM job at M 9 on"
                   " subframe 901, one before and one behind them in the ring, pass")
    return b


CRC_ZERO_WORD_INIT = (0x5A6B7C, 0x13579B)


def case_crc_zero_word(seed):
    with crc_start_values(*CRC_ZERO_WORD_INIT):
        return zero_word_case(seed)


def zero_word_case(seed):
    b = CaseBuilder("crc_zero_word", seed)
    b.check_estimates = True
    b.add_carrier(0, 530, 2, default_channel(seed))
    normal = decode_job(b, tb_size=1000, num_rb=6, rb_start=0, proc=28, root=29, seed_idx=6)
    single = decode_job(b, tb_size=976, num_rb=6, rb_start=10, proc=29, root=31, n_cs=3,
                        seed_idx=6)
    double = decode_job(b, tb_size=8000, num_rb=50, rb_start=30, proc=30, root=311, n_cs=5,
                        seed_idx=6)
    b.transmit(normal)

    # the all-zero codeword in place of the TB's own bits, so every soft value says 0 strongly
    zero_word = (single, double)
    for entry in zero_word:
        b.transmit(entry, coded=np.zeros(144 * entry.desc.num_rb * entry.desc.qm, dtype=np.uint8))
    b.render()
    for entry in (normal, single, double):
        b.admit(entry)
    if b.complete(normal).status != rx.OK:
        raise AssertionError("crc_zero_word: the job with its own bits must pass")
    for entry in zero_word:
        result = b.complete(entry)
        if (result.status != rx.CRC_FAIL or result.cb_crc_ok or result.tb_bits.any()
                or result.flags & rx.ALL_ZERO or result.iterations != b.config.iterations):
            raise AssertionError("crc_zero_word: the all-zero word must fail every CRC at the cap")

        # with early stop on, a block whose CRC never passes runs the whole cap
        b.checks.append("iter %d %d" % (b.entries.index(entry), result.iterations))
        b.event(entry, "cap")
    b.check_status = True
    b.notes.append("three QPSK jobs on subframe 531: TB 1000 bits at M 6 with its own bits"
                   " passes; TB 976 bits at M 6 (C 1) and TB 8000 bits at M 50 (C 2) send the"
                   " all-zero codeword instead of their TB, so every decision is 0 while the"
                   " CRC start values (CRC_INIT_A %06x, CRC_INIT_B %06x) make the zero word"
                   " fail; both complete CRC_FAIL without ALL_ZERO and, with early stop on,"
                   " MAX_ITER at the cap of 6" % b.crc_init)
    return b


@contextlib.contextmanager
def qpp_entries(raised):
    """The model's QPP table with some entries as the case writes them into the block."""
    saved = tables.qpp_params
    table = {k: (f1, f2) for k, f1, f2 in tables.qpp_table()}
    table.update(raised)
    tables.qpp_params = lambda k: table[k]
    try:
        yield
    finally:
        tables.qpp_params = saved


# f1 and f2 raised by a number of times K, None for the most that the 13-bit field holds
QPP_RAISED = ((40, None, 0), (832, None, 1), (3008, 0, 1), (3072, 1, 1), (4672, 1, 0),
              (4736, 0, 1))
QPP_FIELD_MAX = (1 << 13) - 1
QPP_JOBS = [
    dict(tb_size=3000, num_rb=16, modulation=1, rv=0),
    dict(tb_size=2984, num_rb=16, modulation=1, rv=0),
    dict(tb_size=14000, num_rb=45, modulation=1, rv=1),
    dict(tb_size=8, num_rb=1, modulation=0, rv=0),
    dict(tb_size=800, num_rb=6, modulation=0, rv=2),
]


def raised_qpp():
    raised = {}
    for k, f1_times, f2_times in QPP_RAISED:
        values = []
        for value, times in zip(tables.qpp_params(k), (f1_times, f2_times)):
            value += k * ((QPP_FIELD_MAX - value) // k if times is None else times)
            if value > QPP_FIELD_MAX:
                raise AssertionError("QPP entry of K %d does not fit its field" % k)
            values.append(value)
        raised[k] = tuple(values)

    # every raised entry is used by a code block of the cases
    used = set()
    for layout in QPP_JOBS:
        used.update(coding.segment(layout["tb_size"], coding.QM[layout["modulation"]],
                                   layout["num_rb"]).sizes)
    if set(raised) - used:
        raise AssertionError("QPP entries %s are not used" % sorted(set(raised) - used))
    return raised


def qpp_note(raised):
    return ", ".join("K %d (%d, %d)" % (k, f1, f2) for k, (f1, f2) in sorted(raised.items()))


def case_qpp_unreduced_enc(seed):
    import enccase
    raised = raised_qpp()
    with qpp_entries(raised):
        b = CaseBuilder("qpp_unreduced_enc", seed)
        b.qpp = raised
        enccase.quiet_carrier(b)
        rng = np.random.default_rng(seed)
        for layout in QPP_JOBS:
            fields = dict(layout)
            size = fields.pop("tb_size")
            entry = enccase.post_encode(b, rng.integers(0, 2, size, dtype=np.uint8), **fields)
            enccase.expect_encode(b, entry)
    b.check_status = True
    b.notes.append("QPP entries written with f1 or f2 raised by multiples of K, which leave pi"
                   " unchanged: %s; five encode jobs use them: TB 3000 and 2984 bits at 16QAM"
                   " M 16 (K 3072 and 3008), TB 14000 bits at 16QAM M 45 rv 1 (K 4672 and"
                   " 4736), TB 8 bits at M 1 (K 40) and TB 800 bits at M 6 rv 2 (K 832)"
                   % qpp_note(raised))
    return b


def qpp_unreduced_dec_case(name, seed, reduced):
    raised = raised_qpp()
    with qpp_entries(raised):
        b = CaseBuilder(name, seed)
        b.qpp = raised
        b.check_estimates = True
        if reduced:
            b.config.enable_256qam = False
            b.config.enable_enc = False
        b.add_carrier(0, 700, 2, default_channel(seed))
        jobs = []
        start = 0
        for index, layout in enumerate(QPP_JOBS):
            jobs.append(decode_job(b, rb_start=start, proc=41 + index, root=7, n_cs=index,
                                   seed_idx=index, **layout))
            start += layout["num_rb"]
        for entry in jobs:
            b.transmit(entry)
        b.render()
        for entry in jobs:
            b.admit(entry)
        for entry in jobs:
            if b.complete(entry).status != rx.OK:
                raise AssertionError("%s: every job must pass" % name)
    b.check_status = True
    b.notes.append("QPP entries written with f1 or f2 raised by multiples of K, which leave pi"
                   " unchanged: %s; five decode jobs on subframe 701 use them, the geometry of"
                   " qpp_unreduced_enc, and all pass%s"
                   % (qpp_note(raised), " on the build without 256QAM and encoder" if reduced
                      else ""))
    return b


def case_qpp_unreduced_dec(seed):
    return qpp_unreduced_dec_case("qpp_unreduced_dec", seed, False)


def case_qpp_unreduced_reduced(seed):
    return qpp_unreduced_dec_case("qpp_unreduced_reduced", seed, True)


def case_encode_after_retx(seed):
    import enccase
    b = CaseBuilder("encode_after_retx", seed)
    b.add_carrier(0, 330, 2, default_channel(seed))
    first = decode_job(b, tb_size=800, num_rb=6, rb_start=0, proc=33, ndi=1, root=29, seed_idx=1)
    retx = decode_job(b, tb_size=800, num_rb=6, rb_start=6, proc=33, ndi=1, rv=2, root=29,
                      n_cs=4, seed_idx=1, after_cpl=1)
    rng = np.random.default_rng(seed)
    encode = enccase.post_encode(b, rng.integers(0, 2, 400, dtype=np.uint8), after_cpl=2,
                                 modulation=0, num_rb=4)
    tx = b.transmit(first)
    b.transmit(retx, tx.tb_bits)
    b.render()

    b.admit(first)
    if b.complete(first).status != rx.OK:
        raise AssertionError("encode_after_retx: the first transmission must pass")
    b.admit(retx)
    result = b.complete(retx)
    if result.status != rx.OK or not result.flags & rx.RETX:
        raise AssertionError("encode_after_retx: the retransmission must combine and pass")
    enccase.expect_encode(b, encode)
    b.check_status = True
    b.notes.append("each job posted after the completion before it, so all take slot 0:"
                   " process 33, NDI 1, TB 800 bits at QPSK M 6 on subframe 331 passes as NEW;"
                   " its rv 2 retransmission at RB 6 of the same subframe passes with RETX; an"
                   " encode job of TB 400 bits at QPSK M 4 then completes OK with no flag and"
                   " the model's bits")
    return b


def case_encode_after_errors(seed):
    import enccase
    b = CaseBuilder("encode_after_errors", seed)
    b.add_carrier(0, 410, 2, default_channel(seed))
    rng = np.random.default_rng(seed)

    def encode(after_cpl, num_rb):
        return enccase.post_encode(b, rng.integers(0, 2, 96 * num_rb, dtype=np.uint8),
                                   after_cpl=after_cpl, modulation=0, num_rb=num_rb)

    def job(after_cpl, rb_start, proc, ndi=1, rv=0, stream_index=1):
        return decode_job(b, stream_index=stream_index, tb_size=800, num_rb=6, rb_start=rb_start,
                          proc=proc, ndi=ndi, rv=rv, root=29, n_cs=rb_start % 12, seed_idx=2,
                          after_cpl=after_cpl)

    written = job(0, 0, 36)
    encodes = [encode(1, 4)]
    first = job(2, 6, 37)
    fetched = job(3, 12, 37, rv=2)
    encodes.append(encode(4, 5))

    # two jobs for a subframe that never arrives, one ended by its deadline, one by an abort
    late = job(5, 18, 38, ndi=0, stream_index=5)
    late.deadline_rel = 20000
    encodes.append(encode(6, 6))
    aborted = job(7, 24, 39, ndi=0, stream_index=5)
    encodes.append(encode(8, 8))

    # a retransmission of two code blocks aborted once block 0 was combined whole
    stored = decode_job(b, tb_size=6200, num_rb=20, rb_start=30, modulation=1, proc=40, ndi=1,
                        root=37, n_cs=1, seed_idx=2, after_cpl=9)
    combined = decode_job(b, tb_size=6200, num_rb=20, rb_start=50, modulation=1, proc=40, ndi=1,
                          rv=2, root=37, n_cs=5, seed_idx=2, after_cpl=10)
    encodes.append(encode(11, 10))

    b.transmit(written)
    tx = b.transmit(first)
    b.transmit(fetched, tx.tb_bits)
    tx = b.transmit(stored)
    b.transmit(combined, tx.tb_bits)
    b.render()

    b.admit(written)
    if b.complete(written, write_error=True).status != rx.OK:
        raise AssertionError("encode_after_errors: the job with the write-back error must pass")
    enccase.expect_encode(b, encodes[0])
    b.admit(first)
    if b.complete(first).status != rx.OK:
        raise AssertionError("encode_after_errors: the first transmission must pass")
    b.admit(fetched)
    if b.complete(fetched, fetch_error=True).status != rx.OK:
        raise AssertionError("encode_after_errors: the retransmission must pass alone")
    enccase.expect_encode(b, encodes[1])
    b.admit(late)
    b.kill(late, rx.LATE, counted=0)
    enccase.expect_encode(b, encodes[2])
    b.admit(aborted)

    # the abort catches the waiting job alone, before anything of it was decoded
    b.action_pause(3000, after_cpl=7)
    b.action_write("CAR_CTRL", 0, CAR_CTRL_ENABLE | CAR_CTRL_ABORT)
    b.kill(aborted, rx.ABORTED, counted=0)
    enccase.expect_encode(b, encodes[3])

    # the write-back burst that holds the last beat of code block 0 shows the block combined
    b.admit(stored)
    if b.complete(stored).status != rx.OK:
        raise AssertionError("encode_after_errors: the two-block job must pass")
    b.admit(combined)
    seg = coding.segment(combined.desc.tb_size, combined.desc.qm, combined.desc.num_rb)
    if combined.mode != "RETX" or seg.num_cb != 2:
        raise AssertionError("encode_after_errors: the retransmission must be RETX of two blocks")
    area = rx.harq_address(b.config, 40, 0)
    last_beat = area + 32 * (-(-(seg.sizes[0] + 4) // 14) - 1)
    b.action_wait_write(last_beat, last_beat + 32, after_cpl=10)
    b.action_write("CAR_CTRL", 0, CAR_CTRL_ENABLE | CAR_CTRL_ABORT)
    b.kill(combined, rx.ABORTED, in_flight=True, combined=1, counted=(0, 1))
    enccase.expect_encode(b, encodes[4])
    b.params["ERR_WRITE_ADDR"] = "%x" % rx.harq_address(b.config, 36, 0)
    b.params["ERR_READ_ADDR"] = "%x" % rx.harq_address(b.config, 37, 0)
    b.check_status = True
    b.notes.append("each job posted after the completion before it, so all take slot 0, and an"
                   " encode job at QPSK follows each kind of decode ending: process 36 with its"
                   " HARQ write-back answered SLVERR (OK with WRITE_ERROR); process 37 passes,"
                   " then its rv 2 retransmission reads code block 0 with one SLVERR (OK with"
                   " FETCH_ERROR); process 38 waits for subframe 415 and passes its deadline"
                   " (LATE with NO_STORED_DATA); process 39 waits for the same subframe and is"
                   " aborted (ABORTED with NO_STORED_DATA); process 40 passes a 16QAM TB of"
                   " 6200 bits in two code blocks at M 20, and its rv 2 retransmission is aborted"
                   " once the write-back burst holding the last beat of code block 0 (%x) is"
                   " seen (ABORTED with RETX); every encode job completes OK with no flag and"
                   " the model's bits" % last_beat)
    return b


SMALL_JOBS_RB = (4, 1, 12, 3, 2, 10, 16, 5, 15, 8) + (1,) * 24


def case_small_jobs_rate(seed):
    b = CaseBuilder("small_jobs_rate", seed)
    b.add_carrier(0, 760, 2, default_channel(seed))
    jobs = [decode_job(b, tb_size=40, num_rb=1, rb_start=rb, proc=rb, root=1 + rb % 10,
                       n_cs=rb % 12, seed_idx=rb % 16) for rb in range(24)]
    for entry in jobs:
        b.transmit(entry)
    b.render()
    for entry in jobs:
        b.admit(entry)
    for entry in jobs:
        if b.complete(entry).status != rx.OK:
            raise AssertionError("small_jobs_rate: every job must pass")
    budget = b.pace(jobs)
    b.check_status = True
    b.notes.append("24 QPSK jobs of TB 40 bits at M 1, RB 0 to 23, one process each, posted"
                   " before subframe 761 arrives; each job's first"
                   " output write must follow that of job 0 within the front-end budget of the"
                   " jobs up to it, %d cycles for the last" % budget)
    return b


def case_small_jobs_late(seed):
    b = CaseBuilder("small_jobs_late", seed)
    b.add_carrier(0, 860, 4, default_channel(seed))
    jobs = []
    start = 0
    for index, num_rb in enumerate(SMALL_JOBS_RB):
        tb_size = 8 * ((144 * num_rb - 24) // 8)
        jobs.append(decode_job(b, tb_size=tb_size, num_rb=num_rb, rb_start=start, proc=index,
                               root=1 + index % 10, n_cs=index % 12, seed_idx=index % 16))
        start += num_rb

    # the subframe stays in the RE store for one subframe after it is stored
    budget = sum(front_end_cycles(entry.desc) for entry in jobs)
    if budget > 0.7 * b.subframe_cycles():
        raise AssertionError("small_jobs_late: the front-end budget must fit in the store time")
    for entry in jobs:
        b.transmit(entry)
    b.render()
    for entry in jobs:
        b.admit(entry)
    for entry in jobs:
        if b.complete(entry).status != rx.OK:
            raise AssertionError("small_jobs_late: every job must pass")
    b.check_status = True
    b.notes.append("%d QPSK jobs of M %s (%d resource blocks, code rate 0.5) on"
                   " subframe 861, followed by two more subframes; their front-end budget of %d"
                   " cycles ends long before subframe 863 overwrites theirs, so none is LATE"
                   % (len(jobs), ", ".join(str(m) for m in SMALL_JOBS_RB), start, budget))
    return b


REJECT_RING_LOG2 = 6
REJECT_BUSY = dict(num_rb=2, rb_start=10, root=3)
REJECT_BUSY_SIZES = (64, 480, 488, 1000)


class Rejections:
    """Rejected descriptors in turn: one ILLEGAL rule after another, PROCESS_BUSY on the process
    of a waiting job, ILLEGAL at the acquire of that process once its job has left it VALID, and
    DESC_ERROR on the ring entries that answer a read error."""

    def __init__(self, builder, rules, proc=None, error_lines=()):
        self.b = builder
        self.rules = rules
        self.proc = proc
        self.error_lines = set(error_lines)
        self.next_rule = 0
        self.on_proc_count = 0
        self.counts = {rx.ILLEGAL: 0, rx.PROCESS_BUSY: 0, rx.DESC_ERROR: 0}

    def post(self, after_cpl, after_sf, stream_index, busy=False):
        b = self.b
        line = len(b.entries)
        if line in self.error_lines:
            # the read answers SLVERR, so the block never sees this legal descriptor
            entry = decode_job(b, stream_index=stream_index, tb_size=40, num_rb=1,
                               rb_start=99, proc=63, root=1, after_cpl=after_cpl,
                               after_sf=after_sf)
            b.reject(entry, rx.DESC_ERROR)
            status = rx.DESC_ERROR
        elif busy:
            entry = self.on_proc(after_cpl, after_sf, stream_index, self.on_proc_count % 2,
                                 REJECT_BUSY_SIZES)
            if b.admit(entry) or entry.expect[0] != rx.PROCESS_BUSY:
                raise AssertionError("%s: descriptor %d must be PROCESS_BUSY" % (b.name, line))
            status = rx.PROCESS_BUSY
        else:
            reason, fields = self.rules[self.next_rule % len(self.rules)]
            self.next_rule += 1
            entry = b.post(illegal_descriptor(fields, 20 + line % 20), after_cpl, after_sf,
                           stream_index)
            b.expect_illegal(entry, reason)
            status = rx.ILLEGAL
        self.counts[status] += 1
        return entry

    def post_same_ndi(self, owner, after_cpl, after_sf, stream_index):
        """A descriptor with the NDI of owner and another TB_SIZE; expect_same_ndi gives its
        outcome once the model has completed owner."""
        sizes = [size for size in REJECT_BUSY_SIZES if size != owner.desc.tb_size]
        return self.on_proc(after_cpl, after_sf, stream_index, owner.desc.ndi, sizes)

    def expect_same_ndi(self, entry):
        stored = self.b.table.entries[self.proc]
        if stored.owner is not None or not stored.valid:
            raise AssertionError("%s: process %d must be VALID and free" % (self.b.name, self.proc))
        self.b.expect_illegal(entry, "tb size differs from the stored one")
        self.counts[rx.ILLEGAL] += 1

    def on_proc(self, after_cpl, after_sf, stream_index, ndi, sizes):
        entry = decode_job(self.b, stream_index=stream_index, proc=self.proc, ndi=ndi,
                           tb_size=sizes[self.on_proc_count % len(sizes)], after_cpl=after_cpl,
                           after_sf=after_sf, **REJECT_BUSY)
        self.on_proc_count += 1
        return entry

    def error_params(self, ring_log2):
        """One ring entry answers SLVERR on its first reads, once for each listed line."""
        slots = set(line % (1 << ring_log2) for line in self.error_lines)
        if len(slots) != 1:
            raise AssertionError("%s: the read errors must hit one ring entry" % self.b.name)
        if sorted(self.error_lines) != [min(self.error_lines) + lap * (1 << ring_log2)
                                        for lap in range(len(self.error_lines))]:
            raise AssertionError("%s: the read errors must be on consecutive laps" % self.b.name)
        self.b.params["ERR_READ_ADDR"] = "%x %d" % (DESC_BASE + 32 * slots.pop(),
                                                    len(self.error_lines))


def reject_reads(builder, checks, subframe, **trigger):
    """Register reads after a part of the rejections, closed by CAR_SUBFRAME.

    The pause lets CAR_SUBFRAME load a marker that the testbench has just sent. The reads fail
    when they come after the next marker, instead of passing by chance."""
    builder.action_pause(1000, **trigger)
    for name, mask, value in checks:
        builder.action_expect(name, 0, mask, value)
    builder.action_expect("CAR_SUBFRAME", 0, 0x3FF, subframe)


def case_reject_many(seed):
    b = CaseBuilder("reject_many", seed)
    b.params["DESC_LOG2"] = REJECT_RING_LOG2
    ring = 1 << REJECT_RING_LOG2
    index_mask = (2 << REJECT_RING_LOG2) - 1
    b.add_carrier(0, 600, 5, default_channel(seed))
    b.check_status = True
    carrier = b.carriers[0]

    # two jobs of subframe 603 hold slots through every rejection, one of them owning process 5
    owner = decode_job(b, stream_index=3, tb_size=480, num_rb=4, rb_start=0, proc=5, root=7,
                       seed_idx=5)
    holder = decode_job(b, stream_index=3, tb_size=256, num_rb=2, rb_start=40, proc=6, root=13,
                        n_cs=4, seed_idx=6)
    owner_tx = b.transmit(owner)
    b.transmit(holder)
    waiting = [owner, holder]
    for entry in waiting:
        b.admit(entry)
    error_line = 22
    rejections = Rejections(b, illegal_rules(b.config), proc=5,
                            error_lines=(error_line, error_line + ring))

    # one at a time from the start, read between the markers of subframes 601 and 602
    serial = 60
    for position in range(serial):
        rejections.post(position, 0, 3, busy=position % 10 == 9)
    reject_reads(b, [("QUEUE_LEVEL", 0x7F, 2), ("DESC_CONS", 0x1FFF, len(b.entries) & index_mask)],
                 carrier.subframe_number(1), after_cpl=serial, after_sf=2)

    # A burst from the marker of subframe 602 with four jobs of subframe 603 among the
    # rejections. It ends with two rejections, so its last completion follows the admission of
    # its last job.
    burst = 60
    legal_positions = {16: (40, 1, 10, 41, 0), 32: (256, 2, 12, 42, 0), 48: (600, 5, 20, 43, 1),
                       57: (1000, 6, 30, 44, 0)}
    for position in range(burst):
        if position in legal_positions:
            tb_size, num_rb, rb_start, proc, modulation = legal_positions[position]
            entry = decode_job(b, stream_index=3, tb_size=tb_size, num_rb=num_rb,
                               rb_start=rb_start, modulation=modulation, proc=proc,
                               root=1 + position % 5, n_cs=position % 12, seed_idx=position % 16,
                               after_cpl=serial, after_sf=3)
            b.transmit(entry)
            if not b.admit(entry):
                raise AssertionError("reject_many: descriptor %d must be admitted"
                                     % b.entries.index(entry))
            waiting.append(entry)
        else:
            rejections.post(serial, 3, 3, busy=position % 10 == 3)
    rejections.error_params(REJECT_RING_LOG2)
    rejected = len(b.entries) - len(waiting)
    if rejections.counts[rx.ILLEGAL] < 100:
        raise AssertionError("reject_many: at least 100 ILLEGAL descriptors are wanted")
    reject_reads(b, [("QUEUE_LEVEL", 0x7F, len(waiting)),
                     ("DESC_CONS", 0x1FFF, len(b.entries) & index_mask)],
                 carrier.subframe_number(2), after_cpl=rejected)

    # jobs of subframe 604 after every rejection, and a retransmission on process 5 once its
    # owner has completed
    final = []
    for index, (tb_size, num_rb, rb_start, modulation) in enumerate(
            ((40, 1, 0, 0), (120, 1, 1, 0), (976, 6, 2, 0), (1496, 10, 8, 0), (2800, 8, 18, 1),
             (256, 2, 26, 0))):
        entry = decode_job(b, stream_index=4, tb_size=tb_size, num_rb=num_rb, rb_start=rb_start,
                           modulation=modulation, proc=45 + index, root=3 + index,
                           n_cs=index, seed_idx=index, after_cpl=rejected, after_sf=4)
        b.transmit(entry)
        final.append(entry)
    retx = decode_job(b, stream_index=4, tb_size=480, num_rb=4, rb_start=60, proc=5, rv=2,
                      root=11, seed_idx=5, after_cpl=rejected + len(waiting))
    b.transmit(retx, owner_tx.tb_bits)
    b.render()

    # the descriptors posted while the owner is in flight keep clear of its ring index
    if b.entries.index(final[-1]) - b.entries.index(owner) >= 2 * ring:
        raise AssertionError("reject_many: too many descriptors posted while the owner waits")

    for entry in final:
        if not b.admit(entry):
            raise AssertionError("reject_many: descriptor %d must be admitted"
                                 % b.entries.index(entry))
    for entry in waiting:
        if b.complete(entry).status != rx.OK:
            raise AssertionError("reject_many: descriptor %d must pass" % b.entries.index(entry))
    b.admit(retx)
    if retx.mode != "RETX":
        raise AssertionError("reject_many: the rejections must leave process 5 as its owner"
                             " left it")
    for entry in final + [retx]:
        if b.complete(entry).status != rx.OK:
            raise AssertionError("reject_many: descriptor %d must pass" % b.entries.index(entry))
    b.notes.append("jobs 0 and 1 wait for subframe 603, job 0 on process 5; %d rejections"
                   " follow one at a time from the start, each posted after the completion of"
                   " the one before, then a burst of %d descriptors from the marker of subframe"
                   " 602 with four jobs of subframe 603 among them, the last two descriptors"
                   " rejected; in all %d ILLEGAL, %d PROCESS_BUSY on process 5 and %d DESC_ERROR"
                   " (ring entry %d answers SLVERR on its first two reads); QUEUE_LEVEL,"
                   " DESC_CONS and CAR_SUBFRAME are read after each part, before the markers of"
                   " subframes 602 and 603; six jobs of subframe 604 follow, and a"
                   " retransmission on process 5 after its owner's completion runs RETX"
                   % (serial, burst, rejections.counts[rx.ILLEGAL],
                      rejections.counts[rx.PROCESS_BUSY], rejections.counts[rx.DESC_ERROR],
                      error_line % ring))
    return b


def case_reject_fill_slots(seed):
    b = CaseBuilder("reject_fill_slots", seed)
    b.params["DESC_LOG2"] = REJECT_RING_LOG2
    ring = 1 << REJECT_RING_LOG2
    index_mask = (2 << REJECT_RING_LOG2) - 1
    slots = 64

    # one code block per process, so that every slot and one more job have a process each
    b.config.harq_stride = rx.CB_BYTES
    b.config.harq_size = 128 * rx.CB_BYTES
    b.add_carrier(0, 900, 6, default_channel(seed))
    b.check_status = True
    carrier = b.carriers[0]
    rules = illegal_rules(b.config) + [
        ("harq region", dict(tb_size=8000, num_rb=50, rb_start=0))]
    error_line = 13
    holder_proc = 100
    rejections = Rejections(b, rules, proc=holder_proc,
                            error_lines=(error_line, error_line + ring))

    # one job of subframe 902 holds a slot and owns its process through the rejections
    holder = decode_job(b, stream_index=2, tb_size=976, num_rb=6, rb_start=90, proc=holder_proc,
                        root=37, n_cs=5, seed_idx=2)
    b.transmit(holder)
    b.admit(holder)

    # one at a time, then a burst, read between the markers of subframes 901 and 902
    serial = 56
    burst = 60
    for position in range(serial):
        rejections.post(position, 0, 2, busy=position % 10 == 9)
    for position in range(burst):
        rejections.post(serial, 0, 2, busy=position % 10 == 3)
    rejections.error_params(REJECT_RING_LOG2)
    rejected = len(b.entries) - 1
    reject_reads(b, [("QUEUE_LEVEL", 0x7F, 1), ("DESC_CONS", 0x1FFF, len(b.entries) & index_mask)],
                 carrier.subframe_number(1), after_cpl=rejected, after_sf=2)

    # after the holder's completion, descriptors for its VALID process with its NDI and another
    # TB_SIZE, then the slot table empty before the marker of subframe 904
    same_ndi = [rejections.post_same_ndi(holder, rejected + 1, 0, 2) for _ in range(8)]
    done = rejected + 1 + len(same_ndi)
    reject_reads(b, [("QUEUE_LEVEL", 0x7F, 0), ("STATUS", 0x4, 0x4)], carrier.subframe_number(3),
                 after_cpl=done)

    # a job per slot and one more, posted at the marker of subframe 904 for subframe 905
    first = len(b.entries)
    jobs = [decode_job(b, stream_index=5, tb_size=40, num_rb=1, rb_start=rb, proc=rb,
                       root=1 + rb % 10, n_cs=rb % 12, seed_idx=rb % 16,
                       after_cpl=done, after_sf=5) for rb in range(slots + 1)]
    for entry in jobs:
        b.transmit(entry)
    b.render()
    if b.complete(holder).status != rx.OK:
        raise AssertionError("reject_fill_slots: the holder must pass")
    for entry in same_ndi:
        rejections.expect_same_ndi(entry)
    if rejections.counts[rx.ILLEGAL] < 100:
        raise AssertionError("reject_fill_slots: at least 100 ILLEGAL descriptors are wanted")
    for entry in jobs:
        if not b.admit(entry):
            raise AssertionError("reject_fill_slots: descriptor %d must be admitted"
                                 % b.entries.index(entry))

    # every slot taken and the last job not fetched, checked twice before subframe 905 starts
    fetched = (first + slots) & index_mask
    b.action_pause(20000, after_cpl=done, after_sf=5)
    for pause in (0, 5000):
        if pause:
            b.action_pause(pause)
        b.action_expect("DESC_CONS", 0, 0x1FFF, fetched)
        b.action_expect("QUEUE_LEVEL", 0, 0x7F, slots)
        b.action_expect("STATUS", 0, 0x4, 0)
    b.action_expect("CAR_SUBFRAME", 0, 0x3FF, carrier.subframe_number(4))

    for entry in jobs:
        if b.complete(entry).status != rx.OK:
            raise AssertionError("reject_fill_slots: descriptor %d must pass"
                                 % b.entries.index(entry))
    b.notes.append("job 0 waits for subframe 902 on process %d; %d rejections follow, %d of"
                   " them one at a time after the completion of the one before and the rest in"
                   " a burst, with %d PROCESS_BUSY on process %d and %d DESC_ERROR (ring entry %d"
                   " answers SLVERR on its first two reads), read before the marker of subframe"
                   " 902; after job 0 completes, %d descriptors for process %d with its NDI and"
                   " another TB_SIZE; in all %d ILLEGAL; HARQ_STRIDE holds one code block and"
                   " HARQ_SIZE 128 processes; %d QPSK jobs of TB 40 bits at M 1 are posted at the"
                   " marker of subframe 904 for subframe 905, one per process and RB; 20,000 and"
                   " 25,000 cycles later DESC_CONS must show %d of them fetched, QUEUE_LEVEL %d"
                   " slots and CAR_SUBFRAME subframe 904; all %d then pass"
                   % (holder_proc, rejected, serial, rejections.counts[rx.PROCESS_BUSY],
                      holder_proc, rejections.counts[rx.DESC_ERROR], error_line % ring,
                      len(same_ndi), holder_proc, rejections.counts[rx.ILLEGAL], slots + 1,
                      slots, slots, slots + 1))
    return b


CASES = {
    "qpsk_k40": case_qpsk_k40,
    "qpsk_small": case_qpsk_small,
    "qpsk_multi_cb": case_qpsk_multi_cb,
    "qpsk_retx": case_qpsk_retx,
    "illegal": case_illegal,
    "qpsk_4car": case_qpsk_4car,
    "reset_mid": case_reset_mid,
    "qam16": case_qam16,
    "qam64": case_qam64,
    "abort_waiting": case_abort_waiting,
    "late_waiting": case_late_waiting,
    "late_old_subframe": case_late_old_subframe,
    "flush_owned": case_flush_owned,
    "disable_reenable": case_disable_reenable,
    "muted": case_muted,
    "lost_marker": case_lost_marker,
    "fetch_error": case_fetch_error,
    "fetch_error_stalled": case_fetch_error_stalled,
    "cpl_write_error": case_cpl_write_error,
    "multi_job_subframe": case_multi_job_subframe,
    "qam256_m75": case_qam256_m75,
    "abort_writeback": case_abort_writeback,
    "late_decoding": case_late_decoding,
    "abort_after_block": case_abort_after_block,
    "abort_retx_combined": case_abort_retx_combined,
    "abort_retx_partial": case_abort_retx_partial,
    "retx_after_fetch_flush": case_retx_after_fetch_flush,
    "reset_busy": case_reset_busy,
    "qpsk_full_band": case_qpsk_full_band,
    "illegal_ring2": case_illegal_ring2,
    "illegal_owned": case_illegal_owned,
    "abort_admission": case_abort_admission,
    "reg_same_cycle": case_reg_same_cycle,
    "harq_write_error": case_harq_write_error,
    "parity_staging": case_parity_staging,
    "parity_decoder_input": case_parity_decoder_input,
    "parity_extrinsic": case_parity_extrinsic,
    "parity_cancel": case_parity_cancel,
    "parity_move": case_parity_move,
    "dec_watchdog": case_dec_watchdog,
    "iter_cap": case_iter_cap,
    "output_error": case_output_error,
    "output_error_first": case_output_error_first,
    "output_error_small_k": case_output_error_small_k,
    "output_error_k4096": case_output_error_k4096,
    "output_error_carriers": case_output_error_carriers,
    "output_error_middle": case_output_error_middle,
    "output_error_last": case_output_error_last,
    "desc_error": case_desc_error,
    "k528": case_k528,
    "reduced_build": case_reduced_build,
    "crc_zero_word": case_crc_zero_word,
    "encode_after_retx": case_encode_after_retx,
    "encode_after_errors": case_encode_after_errors,
    "qpp_unreduced_enc": case_qpp_unreduced_enc,
    "qpp_unreduced_dec": case_qpp_unreduced_dec,
    "qpp_unreduced_reduced": case_qpp_unreduced_reduced,
    "small_jobs_rate": case_small_jobs_rate,
    "small_jobs_late": case_small_jobs_late,
    "reject_many": case_reject_many,
    "reject_fill_slots": case_reject_fill_slots,
}


def model_digest():
    """Hash of every file of the model, so that a stored case never outlives its generator."""
    folder = os.path.dirname(os.path.abspath(__file__))
    digest = hashlib.sha256(np.__version__.encode())
    for name in sorted(os.listdir(folder)):
        path = os.path.join(folder, name)
        if os.path.isfile(path) and name.endswith((".py", ".txt")):
            digest.update(name.encode())
            with open(path, "rb") as handle:
                digest.update(handle.read())
    return digest.hexdigest()[:16]


def stored_case(name, seed, builder=None):
    """The folder of a directed case in the store named by MH_CASE_CACHE, written on first use.

    The test runner sets the store, so that the model's self-test and the top-level test of a
    case build it once between them. None when no store is set."""
    store = os.environ.get("MH_CASE_CACHE")
    if not store:
        return None
    os.makedirs(store, exist_ok=True)
    folder = os.path.join(store, "%s_%d_%s" % (name, seed, model_digest()))
    if not os.path.isdir(folder):
        # write beside the store and rename, so that a reader never sees half a case
        partial = tempfile.mkdtemp(dir=store, prefix=".%s_" % name)
        (builder or CASES[name](seed)).write(partial)
        try:
            os.rename(partial, folder)
        except OSError:
            shutil.rmtree(partial, ignore_errors=True)
    return folder


def write_directed(name, seed, out_dir):
    stored = stored_case(name, seed)
    if stored is None:
        CASES[name](seed).write(out_dir)
    else:
        shutil.copytree(stored, out_dir, dirs_exist_ok=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="one of %s, all, or a random case" % ", ".join(sorted(CASES)))
    parser.add_argument("out_dir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.case == "all":
        for name, function in CASES.items():
            function(args.seed).write(os.path.join(args.out_dir, name))
    elif args.case in CASES:
        write_directed(args.case, args.seed, args.out_dir)
    else:
        # random traffic, encode and full-load cases live in their own modules
        import randcase
        randcase.write_named(args.case, args.out_dir)


if __name__ == "__main__":
    main()
