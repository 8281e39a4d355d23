import math
from dataclasses import dataclass, field

import numpy as np

import tables
import turbo

Z_MAX = 6144
CRC_LEN = 24
QM = {0: 2, 1: 4, 2: 6, 3: 8}
LLR_MAX = 31


# crc

def default_crc_init(poly):
    return tables.crc_init_b() if poly == tables.crc_poly_b() else tables.crc_init_a()


def crc_register(bits, poly, init=None):
    """Register after the bits, starting from the start value (CRC_INIT_A or _B)."""
    register = default_crc_init(poly) if init is None else init
    for bit in np.asarray(bits, dtype=np.uint8):
        feedback = ((register >> 23) & 1) ^ int(bit)
        register = (register << 1) & 0xFFFFFF
        if feedback:
            register ^= poly
    return register


def crc_bits(bits, poly, init=None):
    register = crc_register(bits, poly, init)
    return np.array([(register >> (23 - i)) & 1 for i in range(CRC_LEN)], dtype=np.uint8)


def crc_ok(bits_with_crc, poly, init=None):
    return crc_register(bits_with_crc, poly, init) == 0


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8)).tobytes()


# segmentation

@dataclass
class Segmentation:
    tb_size: int
    num_cb: int
    k_plus: int
    k_minus: int
    c_plus: int
    c_minus: int
    filler: int
    sizes: list = field(default_factory=list)
    e: list = field(default_factory=list)


def segment(tb_size, qm, num_rb):
    b = tb_size + CRC_LEN
    if b <= Z_MAX:
        crc_cb = 0
        c = 1
        b_total = b
    else:
        crc_cb = CRC_LEN
        c = -(-b // (Z_MAX - crc_cb))
        b_total = b + c * crc_cb
    sizes = tables.block_sizes()
    k_plus = next((k for k in sizes if c * k >= b_total), None)
    if k_plus is None:
        raise ValueError("transport block too large")
    if c == 1:
        k_minus, c_plus, c_minus = 0, 1, 0
    else:
        k_minus = max(k for k in sizes if k < k_plus)
        delta = k_plus - k_minus
        c_minus = (c * k_plus - b_total) // delta
        c_plus = c - c_minus
    filler = c_plus * k_plus + c_minus * k_minus - b_total
    cb_sizes = [k_minus if r < c_minus else k_plus for r in range(c)]

    symbols = 144 * num_rb
    gamma = symbols % c
    e = [qm * (symbols // c) if r < c - gamma else qm * -(-symbols // c) for r in range(c)]
    return Segmentation(tb_size, c, k_plus, k_minus, c_plus, c_minus, filler, cb_sizes, e)


def code_blocks(tb_bits, poly_a=None, poly_b=None, init_a=None, init_b=None):
    """TB bits -> list of code blocks (fillers as 0) and the segmentation of its size."""
    poly_a = tables.crc_poly_a() if poly_a is None else poly_a
    poly_b = tables.crc_poly_b() if poly_b is None else poly_b
    init_a = tables.crc_init_a() if init_a is None else init_a
    init_b = tables.crc_init_b() if init_b is None else init_b
    tb_bits = np.asarray(tb_bits, dtype=np.uint8)
    with_crc = np.concatenate([tb_bits, crc_bits(tb_bits, poly_a, init_a)])
    seg = segment(len(tb_bits), 2, 1)
    blocks = []
    position = 0
    for r, k in enumerate(seg.sizes):
        cb_crc = CRC_LEN if seg.num_cb > 1 else 0
        filler = seg.filler if r == 0 else 0
        take = k - cb_crc - filler
        block = np.concatenate([np.zeros(filler, dtype=np.uint8), with_crc[position:position + take]])
        position += take
        if cb_crc:
            block = np.concatenate([block, crc_bits(block, poly_b, init_b)])
        blocks.append(block)
    assert position == len(with_crc)
    return blocks


def code_block_crc_ok(block, seg, r, poly_a=None, poly_b=None, init_a=None, init_b=None):
    """The code block's own check: its CB CRC over fillers and data when C > 1, otherwise the
    TB CRC over the bits after the fillers."""
    if seg.num_cb > 1:
        return crc_ok(block, tables.crc_poly_b() if poly_b is None else poly_b,
                      tables.crc_init_b() if init_b is None else init_b)
    filler = seg.filler if r == 0 else 0
    return crc_ok(block[filler:], tables.crc_poly_a() if poly_a is None else poly_a,
                  tables.crc_init_a() if init_a is None else init_a)


def payload_of_blocks(blocks, seg):
    """Decoded code blocks -> TB bits with CRC (fillers and CB CRCs dropped)."""
    parts = []
    for r, block in enumerate(blocks):
        cb_crc = CRC_LEN if seg.num_cb > 1 else 0
        filler = seg.filler if r == 0 else 0
        parts.append(block[filler:len(block) - cb_crc])
    return np.concatenate(parts)


# sub-block interleaving and bit selection

def circular_buffer_map(k, perm=None):
    """Circular buffer position -> flat index stream*(K+4)+step, -1 for a null."""
    perm = tables.colperm() if perm is None else perm
    d = k + 4
    rows = -(-d // 32)
    kpi = 32 * rows
    nulls = kpi - d
    out = np.full(3 * kpi, -1, dtype=np.int64)
    column = np.repeat(np.array(perm, dtype=np.int64), rows)
    row = np.tile(np.arange(rows, dtype=np.int64), 32)
    y_index = column + 32 * row
    y_index2 = (y_index + 1) % kpi

    def to_stream(index, stream):
        step = index - nulls
        return np.where(step >= 0, stream * d + step, -1)

    out[:kpi] = to_stream(y_index, 0)
    out[kpi::2] = to_stream(y_index, 1)
    out[kpi + 1::2] = to_stream(y_index2, 2)
    return out


def selection_map(k, e, rv, perm=None, rv_col=None):
    """Flat stream index of each of the E transmitted bits."""
    rv_col = tables.rv_columns() if rv_col is None else rv_col
    buffer = circular_buffer_map(k, perm)
    rows = len(buffer) // 96
    k0 = rows * rv_col[rv]
    ordered = np.roll(buffer, -k0)
    ordered = ordered[ordered >= 0]
    repeats = -(-e // len(ordered))
    return np.tile(ordered, repeats)[:e]


def rate_match(streams, e, rv, perm=None, rv_col=None):
    flat = np.concatenate(streams)
    k = len(streams[0]) - 4
    return flat[selection_map(k, e, rv, perm, rv_col)]


def rate_recover(soft, k, rv, perm=None, rv_col=None):
    """Exact sum of the soft values of one transmission per stream position, shape (3, K+4)."""
    index = selection_map(k, len(soft), rv, perm, rv_col)
    total = np.zeros(3 * (k + 4), dtype=np.int64)
    np.add.at(total, index, np.asarray(soft, dtype=np.int64))
    return total.reshape(3, k + 4)


# scrambling

def gold(c_init, length, nc=1600):
    total = nc + length
    x1 = np.zeros(total + 31, dtype=np.uint8)
    x2 = np.zeros(total + 31, dtype=np.uint8)
    x1[0] = 1
    x2[:31] = [(c_init >> i) & 1 for i in range(31)]
    n = 0
    while n < total:
        step = min(28, total - n)
        x1[n + 31:n + 31 + step] = x1[n + 3:n + 3 + step] ^ x1[n:n + step]
        x2[n + 31:n + 31 + step] = (x2[n + 3:n + 3 + step] ^ x2[n + 2:n + 2 + step]
                                    ^ x2[n + 1:n + 1 + step] ^ x2[n:n + step])
        n += step
    return x1[nc:nc + length] ^ x2[nc:nc + length]


def c_init(seed, subframe):
    return (seed ^ (subframe << 9)) & 0x7FFFFFFF


# modulation

def _levels(bits):
    # gray amplitude of one dimension from its bits, msb (sign) first
    value = np.ones(bits.shape[0])
    amplitude = 1.0
    for index in range(bits.shape[1] - 1, 0, -1):
        amplitude *= 2.0
        value = amplitude - (1 - 2.0 * bits[:, index]) * value
    return (1 - 2.0 * bits[:, 0]) * value


NORM = {2: math.sqrt(2), 4: math.sqrt(10), 6: math.sqrt(42), 8: math.sqrt(170)}


def modulate(bits, qm):
    groups = np.asarray(bits, dtype=np.uint8).reshape(-1, qm)
    if qm == 2:
        return ((1 - 2.0 * groups[:, 0]) + 1j * (1 - 2.0 * groups[:, 1])) / NORM[2]
    return (_levels(groups[:, 0::2]) + 1j * _levels(groups[:, 1::2])) / NORM[qm]


def constellation(qm):
    labels = np.arange(1 << qm)
    bits = ((labels[:, None] >> (qm - 1 - np.arange(qm))) & 1).astype(np.uint8)
    return modulate(bits.reshape(-1), qm), bits


def maxlog_llr(symbols, noise_var, qm):
    """Max-log LLRs in nats, positive = bit 0; noise_var per symbol (complex)."""
    points, bits = constellation(qm)
    distance = np.abs(np.asarray(symbols)[:, None] - points[None, :]) ** 2
    llr = np.empty((len(symbols), qm))
    for b in range(qm):
        zero = distance[:, bits[:, b] == 0].min(axis=1)
        one = distance[:, bits[:, b] == 1].min(axis=1)
        llr[:, b] = (one - zero)
    return (llr / np.asarray(noise_var, dtype=float).reshape(-1, 1)).reshape(-1)


def soft_values(llr):
    return np.clip(np.round(4.0 * np.asarray(llr)), -LLR_MAX, LLR_MAX).astype(np.int64)


def saturate(values):
    return np.clip(values, -LLR_MAX, LLR_MAX)


# transport block encode

def encode_tb(tb_bits, qm, num_rb, rv, perm=None, rv_col=None):
    """TB bits -> the G rate-matched bits before scrambling."""
    seg = segment(len(tb_bits), qm, num_rb)
    out = []
    for r, block in enumerate(code_blocks(tb_bits)):
        f1, f2 = tables.qpp_params(len(block))
        streams = turbo.turbo_encode(block, f1, f2)
        out.append(rate_match(streams, seg.e[r], rv, perm, rv_col))
    return np.concatenate(out), seg
