from dataclasses import dataclass, field

import numpy as np

import air
import coding
import tables
import turbo

# status codes
OK = 0
CRC_FAIL = 1
ILLEGAL = 2
PROCESS_BUSY = 3
DESC_ERROR = 4
FRONT_END_ERROR = 5
LATE = 6
DECODER_TIMEOUT = 7
PARITY_ERROR = 8
OUTPUT_ERROR = 9
ABORTED = 10
INPUT_ERROR = 11

# flags
FETCH_ERROR = 1 << 0
WRITE_ERROR = 1 << 1
NO_STORED_DATA = 1 << 2
RETX = 1 << 3
DISABLED = 1 << 4
RETRIED = 1 << 5
ALL_ZERO = 1 << 6
FLAG_MASK = 0x7F & ~RETRIED

CB_BYTES = 14336
OP_DECODE = 1
OP_ENCODE = 2


@dataclass
class Descriptor:
    opcode: int = OP_DECODE
    carrier: int = 0
    modulation: int = 0
    rv: int = 0
    ndi: int = 0
    tag: int = 0
    harq_proc: int = 0
    subframe: int = 0
    seed_idx: int = 0
    rb_start: int = 0
    num_rb: int = 1
    zc_root: int = 1
    n_cs: int = 0
    tb_size: int = 8
    deadline: int = 0
    out_addr: int = 0
    in_addr: int = 0

    @property
    def qm(self):
        return coding.QM[self.modulation]

    def words(self):
        w = [0] * 8
        w[0] = ((self.opcode & 0xF) | (self.carrier & 3) << 4 | (self.modulation & 3) << 6
                | (self.rv & 3) << 8 | (self.ndi & 1) << 10 | (self.tag & 0xFFFF) << 16)
        w[1] = (self.harq_proc & 0x7FF) | (self.subframe & 0x3FF) << 16 | (self.seed_idx & 0xF) << 26
        w[2] = ((self.rb_start & 0x7F) | (self.num_rb & 0x7F) << 8 | (self.zc_root & 0x7FF) << 16
                | (self.n_cs & 0xF) << 28)
        w[3] = self.tb_size & 0x3FFFF
        w[4] = self.deadline & 0xFFFFFFFF
        w[5] = self.out_addr & 0xFFFFFFFF
        w[6] = (self.out_addr >> 32) & 0xFF | ((self.in_addr >> 32) & 0xFF) << 8
        w[7] = self.in_addr & 0xFFFFFFFF
        return w


@dataclass
class Config:
    enabled_carriers: tuple = (True, False, False, False)
    harq_base: int = 0x40000000
    harq_stride: int = 4 * CB_BYTES
    harq_size: int = 64 * 4 * CB_BYTES
    enable_256qam: bool = True
    enable_enc: bool = True
    iterations: int = 6
    ext_scale_eighths: int = 6
    early_stop: bool = True

    def dec_ctrl(self):
        return (self.iterations & 0xF) | (self.ext_scale_eighths & 0xF) << 8 | int(self.early_stop) << 16


# descriptor validation

def illegal_reason(desc, config, table=None):
    """First validation rule that the descriptor breaks, or None."""
    if desc.opcode not in (OP_DECODE, OP_ENCODE):
        return "opcode"
    if desc.opcode == OP_ENCODE and not config.enable_enc:
        return "encoder not built"
    if desc.modulation == 3 and not config.enable_256qam:
        return "256qam not built"
    if not config.enabled_carriers[desc.carrier]:
        return "carrier disabled"
    # an encode job uses no allocation position, reference signal or HARQ process
    decode = desc.opcode == OP_DECODE
    if not air.is_legal_num_rb(desc.num_rb) or (decode and desc.rb_start + desc.num_rb > 100):
        return "allocation"
    n_zc = air.largest_prime_below(12 * desc.num_rb)
    if decode and (desc.zc_root == 0 or desc.zc_root >= n_zc or desc.n_cs > 11):
        return "reference signal"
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
    if desc.out_addr % 32 or (desc.opcode == OP_ENCODE and desc.in_addr % 32):
        return "alignment"
    if decode and (seg.num_cb * CB_BYTES > config.harq_stride
                   or (desc.harq_proc + 1) * config.harq_stride > config.harq_size):
        return "harq region"
    if table is not None and desc.opcode == OP_DECODE:
        entry = table.entries[desc.harq_proc]
        if (entry.owner is None and not entry.disabled and entry.valid
                and entry.ndi == desc.ndi and entry.tb_size != desc.tb_size):
            return "tb size differs from the stored one"
    return None


# harq process table

@dataclass
class ProcessEntry:
    valid: bool = False
    owner: object = None
    ndi: int = 0
    tb_size: int = 0
    disabled: bool = False
    error_mark: bool = False
    invalidate: bool = False
    buffers: list = field(default_factory=list)


class ProcessTable:
    def __init__(self, size=2048):
        self.entries = [ProcessEntry() for _ in range(size)]

    def reset(self):
        self.entries = [ProcessEntry() for _ in self.entries]

    def acquire(self, desc, owner):
        """Admission: returns (status or None, mode, flags)."""
        entry = self.entries[desc.harq_proc]
        if entry.owner is not None:
            return PROCESS_BUSY, None, 0
        if entry.disabled:
            entry.owner = owner
            return None, "DISABLED", DISABLED
        if entry.valid and entry.ndi == desc.ndi:
            if entry.tb_size != desc.tb_size:
                return ILLEGAL, None, 0
            entry.owner = owner
            return None, "RETX", RETX
        flags = NO_STORED_DATA if (not entry.valid and entry.ndi == desc.ndi) else 0
        entry.owner = owner
        entry.error_mark = False
        return None, "NEW", flags

    def release(self, desc, mode, buffers=None, killed=False, write_error=False,
                fetch_error=False):
        entry = self.entries[desc.harq_proc]
        entry.owner = None
        if fetch_error:
            entry.error_mark = True
        if mode == "DISABLED":
            entry.valid = False
            entry.buffers = []
        elif killed or write_error or entry.invalidate:
            entry.valid = False
            entry.ndi = desc.ndi
            entry.buffers = []
        else:
            entry.valid = True
            entry.ndi = desc.ndi
            entry.tb_size = desc.tb_size
            entry.buffers = buffers
        entry.invalidate = False

    def flush(self, proc):
        entry = self.entries[proc]
        if entry.owner is None:
            entry.valid = False
            entry.buffers = []
        else:
            entry.invalidate = True

    def disable(self, proc):
        entry = self.entries[proc]
        entry.disabled = True
        if entry.owner is None:
            entry.valid = False
            entry.buffers = []
        else:
            entry.invalidate = True

    def enable(self, proc):
        self.entries[proc].disabled = False


# transmit side of one job

@dataclass
class TxJob:
    desc: Descriptor
    tb_bits: np.ndarray
    seg: coding.Segmentation
    coded: np.ndarray
    scrambled: np.ndarray
    symbols: np.ndarray


def transmit(desc, tb_bits, seeds=None):
    seeds = tables.seeds() if seeds is None else seeds
    coded, seg = coding.encode_tb(tb_bits, desc.qm, desc.num_rb, desc.rv)
    scramble = coding.gold(coding.c_init(seeds[desc.seed_idx], desc.subframe), len(coded))
    scrambled = coded ^ scramble
    symbols = coding.modulate(scrambled, desc.qm).reshape(12, 12 * desc.num_rb)
    return TxJob(desc, np.asarray(tb_bits, dtype=np.uint8), seg, coded, scrambled, symbols)


# receive side of one job, floating point up to the soft values

def equalize(grid, desc, noise_var, channel=None):
    """LS estimate from the reference symbols (or the known channel), MMSE, de-precoding.

    Returns the 12 x 12M unbiased data symbols and their per-symbol noise variance."""
    first = 12 * desc.rb_start
    last = first + 12 * desc.num_rb
    if channel is None:
        rs = air.reference_signal(desc.num_rb, desc.zc_root, desc.n_cs)
        estimates = [grid[symbol, first:last] / rs for symbol in air.RS_SYMBOLS]
        h = 0.5 * (estimates[0] + estimates[1])
    else:
        h = channel[first:last]
    noise_var = max(noise_var, 1e-6)
    power = np.abs(h) ** 2
    weight = np.conj(h) / (power + noise_var)
    mu = np.mean(power / (power + noise_var))

    # a silent allocation gives no estimate at all, and every soft value is then zero
    if mu <= 0.0:
        return np.zeros((len(air.DATA_SYMBOLS), last - first), dtype=complex), np.full(12, np.inf)

    data = grid[list(air.DATA_SYMBOLS), first:last] * weight
    symbols = air.deprecode(data, desc.num_rb) / mu
    effective = max((1.0 - mu) / mu, 1e-6)
    return symbols, np.full(12, effective)


def soft_bits(symbols, noise, desc, seeds=None):
    """Descrambled 6-bit soft values of the job's G bits."""
    seeds = tables.seeds() if seeds is None else seeds
    qm = desc.qm
    noise_per_symbol = np.repeat(noise, symbols.shape[1])
    llr = coding.maxlog_llr(symbols.reshape(-1), noise_per_symbol, qm)
    soft = coding.soft_values(llr)
    scramble = coding.gold(coding.c_init(seeds[desc.seed_idx], desc.subframe), len(soft))
    return np.where(scramble == 1, -soft, soft)


@dataclass
class DecodeResult:
    status: int
    flags: int
    num_cb: int
    cb_crc_ok: int
    tb_bits: np.ndarray
    buffers: list
    iterations: int


def decode_soft(desc, soft, config, mode="NEW", stored=None, flags=0):
    """Rate recovery, combining, decoding and CRC checks of one job's soft values."""
    seg = coding.segment(desc.tb_size, desc.qm, desc.num_rb)
    poly_a = tables.crc_poly_a()
    scale = config.ext_scale_eighths / 8.0
    blocks = []
    buffers = []
    cb_ok = 0
    all_zero = False
    max_iter = 0
    position = 0
    for r, k in enumerate(seg.sizes):
        e = seg.e[r]
        total = coding.rate_recover(soft[position:position + e], k, desc.rv)
        position += e
        if mode == "RETX" and stored is not None:
            total = total + stored[r]
        combined = coding.saturate(total)
        buffers.append(combined)
        if not combined.any():
            all_zero = True
            blocks.append(np.zeros(k, dtype=np.uint8))
            continue

        decoder_in = combined.astype(float).copy()
        if r == 0 and seg.filler:
            decoder_in[0, :seg.filler] = coding.LLR_MAX
        f1, f2 = tables.qpp_params(k)
        check = (lambda bits, r=r: coding.code_block_crc_ok(bits, seg, r)) if config.early_stop else None
        hard, runs = turbo.maxlog_decode(decoder_in[0], decoder_in[1], decoder_in[2], f1, f2,
                                         config.iterations, scale, check)
        max_iter = max(max_iter, runs)
        if coding.code_block_crc_ok(hard, seg, r):
            cb_ok |= 1 << r
        blocks.append(hard)
    assert position == len(soft)

    payload = coding.payload_of_blocks(blocks, seg)
    tb_pass = coding.crc_ok(payload, poly_a) and not all_zero
    if all_zero:
        flags |= ALL_ZERO
    status = OK if tb_pass else CRC_FAIL
    return DecodeResult(status, flags, seg.num_cb, cb_ok, payload[:desc.tb_size], buffers, max_iter)


# harq buffer layout

def harq_beats(buffer):
    """Stored soft values (3, K+4) -> 256-bit beats, 14 trellis steps per beat."""
    steps = buffer.shape[1]
    beats = []
    for first in range(0, steps, 14):
        word = 0
        for j in range(min(14, steps - first)):
            step = first + j
            packed = ((int(buffer[0, step]) & 0x3F) | (int(buffer[1, step]) & 0x3F) << 6
                      | (int(buffer[2, step]) & 0x3F) << 12)
            word |= packed << (18 * j)
        beats.append(word)
    return beats


def harq_address(config, proc, block):
    return config.harq_base + proc * config.harq_stride + block * CB_BYTES


# channel estimator outputs of the completion

STORE_SCALE = 256.0


def smoothing_windows(n):
    """Start and length of the five-element moving average, shrunk at the allocation edges."""
    starts = np.maximum(np.arange(n) - 2, 0)
    ends = np.minimum(np.arange(n) + 3, n)
    return starts, ends - starts


def estimates(grid, desc, integer_store=False):
    """NOISE_VAR (store units squared) and TIMING_OFFSET (1/16 sample) before rounding.

    integer_store rounds the received elements to whole store units first, as the RE store
    holds them."""
    first = 12 * desc.rb_start
    last = first + 12 * desc.num_rb
    rs = air.reference_signal(desc.num_rb, desc.zc_root, desc.n_cs)
    n = last - first
    starts, lengths = smoothing_windows(n)
    residual = 0.0
    correlation = 0.0
    for symbol in air.RS_SYMBOLS:
        y = grid[symbol, first:last] * STORE_SCALE
        if integer_store:
            y = np.round(y.real) + 1j * np.round(y.imag)
        h_ls = y * np.conj(rs)
        sums = np.concatenate([[0], np.cumsum(h_ls)])
        h_s = (sums[starts + lengths] - sums[starts]) / lengths
        residual += np.sum(np.abs(h_ls - h_s) ** 2)
        correlation += np.sum(h_ls[1:] * np.conj(h_ls[:-1]))
    noise_var = residual / (2 * np.sum(1.0 - 1.0 / lengths))
    timing = -np.angle(correlation) * air.FFT_SIZE / (2 * np.pi) * 16
    return noise_var, timing
