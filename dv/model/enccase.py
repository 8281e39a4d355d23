import os
import subprocess

import numpy as np

import air
import coding
import mkcase
import rx
import tables

IN_BASE = 0x30000000
INPUT_ERROR = 11
ENCODE_STATUSES = {"ok": rx.OK, "input_error": INPUT_ERROR, "output_error": rx.OUTPUT_ERROR}


def encode_reason(desc, config):
    """Validation of an encode descriptor: the decode rules without RB_START, ZC_ROOT, N_CS and
    the HARQ process."""
    if not config.enable_enc:
        return "encoder not built"
    if desc.modulation == 3 and not config.enable_256qam:
        return "256qam not built"
    if not config.enabled_carriers[desc.carrier]:
        return "carrier disabled"
    if not air.is_legal_num_rb(desc.num_rb):
        return "allocation"
    if desc.tb_size < 8 or desc.tb_size % 8:
        return "tb size"
    try:
        seg = coding.segment(desc.tb_size, desc.qm, desc.num_rb)
    except ValueError:
        return "tb size"
    if seg.num_cb > 32:
        return "too many code blocks"
    if any(e > 96 * (k + 4) for e, k in zip(seg.e, seg.sizes)):
        return "repetition"
    if desc.out_addr % 32 or desc.in_addr % 32:
        return "alignment"
    return None


def post_encode(b, tb_bits, after_cpl=0, after_sf=0, **fields):
    desc = rx.Descriptor(opcode=rx.OP_ENCODE, tb_size=len(tb_bits), **fields)
    entry = b.post(desc, after_cpl, after_sf, 0)
    if desc.in_addr == 0:
        desc.in_addr = IN_BASE + mkcase.OUT_STRIDE * desc.tag
    entry.tb_bits = np.asarray(tb_bits, dtype=np.uint8)
    return entry


def expect_encode(b, entry, end="ok"):
    desc = entry.desc
    reason = encode_reason(desc, b.config)
    if reason is not None:
        raise AssertionError("%s: encode descriptor %d breaks %r" % (b.name, desc.tag, reason))
    seg = coding.segment(desc.tb_size, desc.qm, desc.num_rb)
    b.irq |= mkcase.IRQ_CPL
    if end != "ok":
        entry.expect = (ENCODE_STATUSES[end], mkcase.KILLED_FLAG_MASK, 0, seg.num_cb, 0, 0)
        return
    coded, _ = coding.encode_tb(entry.tb_bits, desc.qm, desc.num_rb, desc.rv)
    entry.out = coding.bits_to_bytes(coded)
    entry.expect = (rx.OK, rx.FLAG_MASK, 0, seg.num_cb, 0, len(entry.out))


def input_lines(entries):
    """Transport blocks of the encode jobs in the layout of decoded output."""
    lines = []
    for entry in entries:
        if entry.desc.opcode != rx.OP_ENCODE:
            continue
        data = coding.bits_to_bytes(entry.tb_bits)
        for first in range(0, len(data), 32):
            word = int.from_bytes(data[first:first + 32], "little")
            lines.append("%010x %064x" % (entry.desc.in_addr + first, word))
    return lines


def write(b, folder, errors=()):
    b.write(folder)
    if errors:
        with open(os.path.join(folder, "params.txt"), "a") as handle:
            for line in errors:
                handle.write(line + "\n")


def quiet_carrier(b):
    # an enabled carrier is needed for validation, and its stream carries no job
    b.add_carrier(0, 20, 2, mkcase.default_channel(b.rng.integers(1 << 16)))
    b.render()


# cases

def case_encode_errors(seed):
    """Bus errors on the transport-block read and on output writes, between clean jobs."""
    b = mkcase.CaseBuilder("encode_errors", seed)
    b.params["BACKPRESSURE"] = 30
    quiet_carrier(b)
    rng = np.random.default_rng(seed)

    def bits(size):
        return rng.integers(0, 2, size, dtype=np.uint8)

    plan = [
        ("ok", dict(modulation=0, num_rb=6, rv=0), 1000),
        ("input_error", dict(modulation=1, num_rb=10, rv=1), 2000),
        ("ok", dict(modulation=2, num_rb=50, rv=2), 20000),
        ("output_error", dict(modulation=0, num_rb=8, rv=0), 1504),
        ("ok", dict(modulation=3, num_rb=75, rv=3), 30000),
        ("input_error", dict(modulation=2, num_rb=40, rv=0), 16000),
        ("output_error", dict(modulation=1, num_rb=100, rv=2), 24000),
        ("ok", dict(modulation=0, num_rb=2, rv=0, rb_start=99, zc_root=0, n_cs=15,
                    harq_proc=2047), 40),
    ]
    errors = []
    for end, fields, size in plan:
        entry = post_encode(b, bits(size), **fields)
        expect_encode(b, entry, end)
        desc = entry.desc
        seg = coding.segment(desc.tb_size, desc.qm, desc.num_rb)
        if end == "input_error":
            # a late beat of a transport block longer than one burst
            beats = -(-desc.tb_size // 256)
            errors.append("ERR_READ_ADDR %x 1" % (desc.in_addr + 32 * (beats - 1)))
        elif end == "output_error":
            beats = -(-sum(seg.e) // 256)
            errors.append("ERR_WRITE_ADDR %x 1" % (desc.out_addr + 32 * (beats - 1)))
    b.notes.append("eight encode jobs posted at once with 30 % backpressure: the last beat of the"
                   " TB read of jobs 1 and 5 answers SLVERR (INPUT_ERROR), and the last beat of"
                   " the output of jobs 3 and 6 (OUTPUT_ERROR); the others pass with their bits;"
                   " job 7 has RB_START 99 with M 2, ZC_ROOT 0, N_CS 15 and HARQ_PROC 2047,"
                   " which an encode job ignores")
    return b, errors


def transmit_bits(b, entry, coded, tb_bits):
    """Place a decode job whose coded bits are given, instead of encoding its TB."""
    desc = entry.desc
    seg = coding.segment(desc.tb_size, desc.qm, desc.num_rb)
    scramble = coding.gold(coding.c_init(tables.seeds()[desc.seed_idx], desc.subframe), len(coded))
    scrambled = coded ^ scramble
    symbols = coding.modulate(scrambled, desc.qm).reshape(12, 12 * desc.num_rb)
    entry.tx = rx.TxJob(desc, np.asarray(tb_bits, dtype=np.uint8), seg, coded, scrambled, symbols)
    grid = b.carriers[desc.carrier].grids[entry.stream_index]
    grid.place_job(desc.rb_start, desc.num_rb, symbols, desc.zc_root, desc.n_cs)


ROUND_TRIP = [
    dict(modulation=0, num_rb=12, rv=0, tb_size=1496),
    dict(modulation=1, num_rb=25, rv=1, tb_size=6000),
    dict(modulation=2, num_rb=45, rv=2, tb_size=20000),
    dict(modulation=3, num_rb=16, rv=3, tb_size=7000),
]


def roundtrip_encode(seed):
    b = mkcase.CaseBuilder("encode_roundtrip_tx", seed)
    quiet_carrier(b)
    rng = np.random.default_rng(seed)
    for fields in ROUND_TRIP:
        fields = dict(fields)
        size = fields.pop("tb_size")
        entry = post_encode(b, rng.integers(0, 2, size, dtype=np.uint8), **fields)
        expect_encode(b, entry)
    b.notes.append("encode half of the round trip: four encode jobs, QPSK to 256QAM, rv 0 to 3")
    return b


def roundtrip_decode(seed, encoded, written):
    """Decode jobs whose coded bits are the bytes the block wrote for the encode jobs."""
    b = mkcase.CaseBuilder("encode_roundtrip", seed)
    b.add_carrier(0, 300, 2, mkcase.default_channel(seed))
    start = 0
    entries = []
    for index, tx_entry in enumerate(encoded.entries):
        desc = tx_entry.desc
        entry = mkcase.decode_job(b, tb_size=desc.tb_size, num_rb=desc.num_rb, rb_start=start,
                                  modulation=desc.modulation, rv=desc.rv, proc=10 + index,
                                  ndi=1, root=7, n_cs=index, seed_idx=index)
        start += desc.num_rb
        g = 144 * desc.num_rb * desc.qm
        coded = np.unpackbits(np.frombuffer(written[index], dtype=np.uint8))[:g]
        transmit_bits(b, entry, coded, tx_entry.tb_bits)
        entries.append(entry)
    b.render()
    for entry in entries:
        b.admit(entry)
        result = b.complete(entry)
        if result.status != rx.OK:
            raise AssertionError("encode_roundtrip: the model does not decode the block's own"
                                 " encoder output of job %d back to its TB" % entry.desc.tag)
    b.notes.append("decode half of the round trip: the bytes the block wrote for four encode"
                   " jobs are scrambled, modulated and sent on carrier 0 subframe 301; each"
                   " decode job must return the TB that its encode job read")
    return b


def run_encode_half(seed, folder):
    """Run the encode half on the simulator and return the bytes the block wrote."""
    binary = os.environ.get("MH_TOP_BIN")
    if not binary or not os.path.exists(binary):
        raise SystemExit("encode_roundtrip: MH_TOP_BIN does not name the top-level simulator")
    encoded = roundtrip_encode(seed)
    tx_dir = os.path.join(folder, "tx")
    dump_dir = os.path.join(folder, "tx_dump")
    os.makedirs(dump_dir, exist_ok=True)
    write(encoded, tx_dir)
    log = os.path.join(folder, "tx_sim.log")
    with open(log, "w") as handle:
        # run in the case folder, where a coverage build leaves its data file unless told otherwise
        code = subprocess.call([binary, "+verilator+rand+reset+2", "+verilator+seed+1",
                                "+case=" + os.path.abspath(tx_dir), "+dump=" + os.path.abspath(dump_dir)]
                               + os.environ.get("MH_TOP_ARGS", "").split(),
                               stdout=handle, stderr=subprocess.STDOUT, cwd=folder)
    with open(log) as handle:
        text = handle.read()
    if code != 0 or "TEST PASSED" not in text:
        reasons = [line for line in text.splitlines() if line.startswith("reason")]
        raise SystemExit("encode_roundtrip: the encode half failed (%s): %s"
                         % (log, "; ".join(reasons) or "no verdict"))
    written = []
    for index in range(len(encoded.entries)):
        with open(os.path.join(dump_dir, "out%d.txt" % index)) as handle:
            written.append(bytes(int(line, 16) for line in handle if line.strip()))
    return encoded, written


def write_named(name, folder, seed=1):
    if name == "encode_errors":
        builder, errors = case_encode_errors(seed)
        write(builder, folder, errors)
    elif name == "encode_roundtrip":
        # the encode half runs first, beside the case folder
        encoded, written = run_encode_half(seed, os.path.dirname(os.path.abspath(folder)))
        write(roundtrip_decode(seed, encoded, written), folder)
    else:
        raise SystemExit("unknown case %s" % name)
