#!/usr/bin/env python3
import os
import re
import shutil
import sys
import tempfile
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import air  # noqa: E402
import coding  # noqa: E402
import rx  # noqa: E402
import tdec_fixed  # noqa: E402
import tables  # noqa: E402
import turbo  # noqa: E402

CHECKS = []


def check(function):
    CHECKS.append(function)
    return function


def noisy_llrs(streams, snr_db, rng):
    sigma2 = 10 ** (-snr_db / 10)
    return [2.0 * ((1.0 - 2.0 * s) + rng.normal(0, np.sqrt(sigma2), len(s))) / sigma2
            for s in streams]


@check
def qpp_table_permutation_and_contention_free():
    assert len(tables.block_sizes()) == 188
    assert tables.block_sizes()[-1] == 6144
    problems = tables.check_table()
    assert not problems, problems[:5]


@check
def qpp_contention_check_can_fail():
    # a linear interleaver with an even stride is no permutation, and swapping the values
    # of steps 0 and 33 sends engines 0 and 1 to bank 1 at offset 0
    assert not tables.is_permutation(np.arange(64) * 2 % 64)
    pi = np.arange(128)
    assert tables.is_contention_free(pi, 4)
    pi[[0, 33]] = pi[[33, 0]]
    assert not tables.is_contention_free(pi, 4)


@check
def qpp_search_reproduces_cache():
    for k in (40, 1056, 3136):
        f1, f2, _, _ = tables.search_qpp(k)
        assert (f1, f2) == tables.qpp_params(k), (k, f1, f2)


@check
def qpp_raised_entries_keep_the_permutation():
    # f1 or f2 raised by multiples of K, as the cases write them, reduce to the table's pi
    import mkcase
    raised = mkcase.raised_qpp()
    for k, (f1, f2) in raised.items():
        assert max(f1, f2) < 1 << 13 and (f1, f2) != tables.qpp_params(k), k
        assert np.array_equal(turbo.qpp(k, f1, f2), turbo.qpp(k, *tables.qpp_params(k))), k
    rng = np.random.default_rng(3)
    tb_bits = rng.integers(0, 2, 14000, dtype=np.uint8)
    plain, _ = coding.encode_tb(tb_bits, 4, 45, 1)
    with mkcase.qpp_entries(raised):
        assert tables.qpp_params(4672) == raised[4672]
        unreduced, _ = coding.encode_tb(tb_bits, 4, 45, 1)
    assert np.array_equal(plain, unreduced)


@check
def encoder_tail_terminates():
    rng = np.random.default_rng(3)
    for k in (40, 6144):
        f1, f2 = tables.qpp_params(k)
        bits = rng.integers(0, 2, k, dtype=np.uint8)
        d0, d1, d2 = turbo.turbo_encode(bits, f1, f2)
        assert len(d0) == len(d1) == len(d2) == k + 4
        assert np.array_equal(d0[:k], bits)

        # zero input gives the zero codeword
        zero = turbo.turbo_encode(np.zeros(k, dtype=np.uint8), f1, f2)
        assert not any(stream.any() for stream in zero)


@check
def encode_decode_high_snr():
    rng = np.random.default_rng(5)
    for k in (40, 528, 1056, 4032, 6144):
        f1, f2 = tables.qpp_params(k)
        bits = rng.integers(0, 2, k, dtype=np.uint8)
        streams = turbo.turbo_encode(bits, f1, f2)
        hard, runs = turbo.maxlog_decode(*noisy_llrs(streams, 3.0, rng), f1, f2, 8)
        assert np.array_equal(hard, bits), (k, int((hard != bits).sum()))


@check
def decoder_early_stop():
    rng = np.random.default_rng(6)
    k = 1056
    f1, f2 = tables.qpp_params(k)
    payload = rng.integers(0, 2, k - 24, dtype=np.uint8)
    block = np.concatenate([payload, coding.crc_bits(payload, tables.crc_poly_a())])
    streams = turbo.turbo_encode(block, f1, f2)
    hard, runs = turbo.maxlog_decode(*noisy_llrs(streams, 6.0, rng), f1, f2, 8,
                                     crc_check=lambda b: coding.crc_ok(b, tables.crc_poly_a()))
    assert np.array_equal(hard, block) and runs < 8, runs


@check
def decoder_fails_without_parity():
    rng = np.random.default_rng(7)
    k = 1056
    f1, f2 = tables.qpp_params(k)
    bits = rng.integers(0, 2, k, dtype=np.uint8)
    l0, l1, l2 = noisy_llrs(turbo.turbo_encode(bits, f1, f2), -3.0, rng)
    hard, _ = turbo.maxlog_decode(l0, l1 * 0, l2 * 0, f1, f2, 8)
    assert not np.array_equal(hard, bits)


@check
def bit_selection_bijection():
    perm = tables.colperm()
    assert sorted(perm) == list(range(32))
    for k in tables.block_sizes():
        buffer = coding.circular_buffer_map(k, perm)
        used = buffer[buffer >= 0]
        assert len(buffer) == 96 * (-(-(k + 4) // 32))
        assert np.array_equal(np.sort(used), np.arange(3 * (k + 4))), k


@check
def rate_recovery_inverts_selection():
    rng = np.random.default_rng(8)
    for k in (40, 1056, 6080):
        f1, f2 = tables.qpp_params(k)
        streams = turbo.turbo_encode(rng.integers(0, 2, k, dtype=np.uint8), f1, f2)
        for rv in range(4):
            for e in (100, 3 * (k + 4), 7 * (k + 4) + 13):
                sent = coding.rate_match(streams, e, rv)
                soft = np.where(sent == 0, 1, -1)
                total = coding.rate_recover(soft, k, rv)
                counts = coding.rate_recover(np.ones(e, dtype=np.int64), k, rv)
                assert counts.sum() == e
                assert counts.max() - counts.min() <= 1 or e < 3 * (k + 4)
                seen = counts > 0
                expected = (1 - 2 * np.stack(streams).astype(np.int64)) * counts
                assert np.array_equal(total[seen], expected[seen]), (k, rv, e)


def reference_selection(streams, e, rv):
    # sub-block interleaving and bit selection written out step by step, None for a null
    perm = tables.colperm()
    d = len(streams[0])
    rows = -(-d // 32)
    kpi = 32 * rows
    nulls = kpi - d
    y = [[None] * nulls + list(stream) for stream in streams]
    v = [[], [], []]
    for k in range(kpi):
        column, row = perm[k // rows], k % rows
        v[0].append(y[0][column + 32 * row])
        v[1].append(y[1][column + 32 * row])
        v[2].append(y[2][(column + 32 * row + 1) % kpi])
    w = v[0] + [bit for pair in zip(v[1], v[2]) for bit in pair]
    out = []
    j = 0
    k0 = rows * tables.rv_columns()[rv]
    while len(out) < e:
        bit = w[(k0 + j) % len(w)]
        if bit is not None:
            out.append(bit)
        j += 1
    return np.array(out, dtype=np.uint8)


@check
def bit_selection_against_reference():
    rng = np.random.default_rng(12)
    for k in (40, 528, 1056, 6080, 6144):
        f1, f2 = tables.qpp_params(k)
        streams = turbo.turbo_encode(rng.integers(0, 2, k, dtype=np.uint8), f1, f2)
        for rv in range(4):
            e = int(rng.integers(50, 4 * (k + 4)))
            assert np.array_equal(coding.rate_match(streams, e, rv),
                                  reference_selection(streams, e, rv)), (k, rv, e)


@check
def selection_starts_at_rv_column():
    k = 1056
    rows = -(-(k + 4) // 32)
    buffer = coding.circular_buffer_map(k)
    for rv, column in enumerate(tables.rv_columns()):
        index = coding.selection_map(k, 10, rv)
        start = rows * column
        expected = [p for p in np.roll(buffer, -start) if p >= 0][:10]
        assert list(index) == expected


@check
def crc_residue_zero():
    rng = np.random.default_rng(9)
    for poly in (tables.crc_poly_a(), tables.crc_poly_b()):
        for init in (None, 0, int(rng.integers(1, 1 << 24))):
            for length in (8, 1000, 6120):
                bits = rng.integers(0, 2, length, dtype=np.uint8)
                crc = coding.crc_bits(bits, poly, init)
                assert coding.crc_ok(np.concatenate([bits, crc]), poly, init)
                bits[length // 2] ^= 1
                assert not coding.crc_ok(np.concatenate([bits, crc]), poly, init)


@check
def crc_against_polynomial_division():
    # m(D) * D^24 + s(D) * D^L modulo g(D), with plain integer arithmetic over GF(2)
    rng = np.random.default_rng(10)
    bits = rng.integers(0, 2, 77, dtype=np.uint8)
    g = (1 << 24) | tables.crc_poly_a()
    for init in (0, tables.crc_init_a(), 0x5A0F3C):
        value = (int("".join(map(str, bits)), 2) << 24) ^ (init << len(bits))
        for shift in range(value.bit_length() - 25, -1, -1):
            if value >> (shift + 24) & 1:
                value ^= g << shift
        crc = coding.crc_bits(bits, tables.crc_poly_a(), init)
        assert int("".join(map(str, crc)), 2) == value


@check
def crc_start_value_rejects_zero_blocks():
    assert tables.crc_init_a() == 0xFFFFFF and tables.crc_init_b() == 0xFFFFFF
    for poly in (tables.crc_poly_a(), tables.crc_poly_b()):
        zeros = np.zeros(6144, dtype=np.uint8)
        assert not coding.crc_ok(zeros, poly)
        assert coding.crc_ok(zeros, poly, 0)
    # one code block with fillers: its check starts after them, a check over them fails
    seg = coding.segment(1008, 2, 10)
    assert seg.num_cb == 1 and seg.filler == 24
    block = coding.code_blocks(np.ones(1008, dtype=np.uint8))[0]
    assert coding.code_block_crc_ok(block, seg, 0)
    assert not coding.crc_ok(block, tables.crc_poly_a())
    hard = np.stack([block, np.zeros_like(block)])
    assert list(tdec_fixed.crc_pass(hard, False, seg.filler, tables.crc_poly_a(),
                                    tables.crc_poly_b())) == [True, False]
    assert list(tdec_fixed.crc_pass(hard, False, seg.filler, tables.crc_poly_a(),
                                    tables.crc_poly_b(), init_a=0)) == [False, True]


@check
def segmentation_rules():
    for tb in (8, 976, 6120, 6128, 8000, 30000, 97896):
        seg = coding.segment(tb, 2, 100)
        with_crc = tb + 24 + (24 * seg.num_cb if seg.num_cb > 1 else 0)
        assert sum(seg.sizes) == with_crc + seg.filler
        assert seg.c_plus + seg.c_minus == seg.num_cb
        assert all(k in tables.block_sizes() for k in seg.sizes)
        assert sum(seg.e) == 144 * 100 * 2
    seg = coding.segment(8, 2, 1)
    assert (seg.num_cb, seg.k_plus, seg.filler, seg.e) == (1, 40, 8, [288])
    seg = coding.segment(8000, 2, 50)
    assert (seg.num_cb, seg.k_plus, seg.k_minus, seg.c_minus, seg.filler) == (2, 4096, 4032, 1, 56)
    blocks = coding.code_blocks(np.ones(8000, dtype=np.uint8))
    assert [len(b) for b in blocks] == [4032, 4096]
    assert not blocks[0][:56].any()
    assert all(coding.crc_ok(b, tables.crc_poly_b()) for b in blocks)


@check
def gold_against_bitwise():
    c_init = coding.c_init(tables.seeds()[3], 517)
    length = 300
    x1 = [1] + [0] * 30
    x2 = [(c_init >> i) & 1 for i in range(31)]
    for n in range(1600 + length):
        x1.append(x1[n + 3] ^ x1[n])
        x2.append(x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n])
    expected = [x1[n + 1600] ^ x2[n + 1600] for n in range(length)]
    assert list(coding.gold(c_init, length)) == expected
    assert coding.c_init(0x7FFFFFFF, 1023) == 0x7FFFFFFF ^ (1023 << 9)


@check
def modulation_formulas():
    bits = np.array([0, 1, 1, 0])
    assert np.allclose(coding.modulate(bits, 4), (3 - 1j) / np.sqrt(10))
    bits = np.array([1, 0, 1, 1, 0, 0])
    # i from b0 b2 b4 = 1 1 0, q from b1 b3 b5 = 0 1 0
    i = -(4 - (-1) * (2 - 1))
    q = (4 - (-1) * (2 - 1))
    assert np.allclose(coding.modulate(bits, 6), (i + 1j * q) / np.sqrt(42))
    for qm in (2, 4, 6, 8):
        points, labels = coding.constellation(qm)
        assert abs(np.mean(np.abs(points) ** 2) - 1) < 1e-12
        llr = coding.maxlog_llr(points, np.ones(len(points)) * 0.01, qm)
        assert np.array_equal((llr < 0).astype(np.uint8), labels.reshape(-1))


@check
def reference_signal_phase():
    # M = 1, N_ZC = 11, q = 1, m = 3: p = 6, so the element is exp(-j*2*pi*6/11)
    rs = air.reference_signal(1, 1, 0)
    assert np.isclose(rs[3], np.exp(-2j * np.pi * 6 / 11))
    assert np.isclose(rs[11], rs[0])
    for m in (1, 6, 75, 100):
        assert np.allclose(np.abs(air.reference_signal(m, 1, 5)), 1)


@check
def transmit_scale_at_fft_output():
    grid = air.SubframeGrid()
    symbols = coding.modulate(np.zeros(2 * 12 * 12), 2).reshape(12, 12)
    grid.place_job(0, 1, symbols, 1, 0)
    signal = grid.time_signal()
    start = air.symbol_starts()[3]
    spectrum = np.fft.fft(signal[start:start + 2048]) / 2 ** 9
    bins = air.bins_of_subcarriers(np.arange(12))
    assert np.allclose(np.abs(spectrum[bins]), 256.0)


@check
def process_table_rules():
    table = rx.ProcessTable(8)
    desc = rx.Descriptor(harq_proc=2, ndi=0, tb_size=64)
    assert table.acquire(desc, "a") == (None, "NEW", rx.NO_STORED_DATA)
    assert table.acquire(desc, "b")[0] == rx.PROCESS_BUSY
    table.release(desc, "NEW", [])
    assert table.acquire(desc, "c") == (None, "RETX", rx.RETX)
    table.release(desc, "RETX", [])
    other = rx.Descriptor(harq_proc=2, ndi=0, tb_size=72)
    assert table.acquire(other, "d")[0] == rx.ILLEGAL
    toggled = rx.Descriptor(harq_proc=2, ndi=1, tb_size=72)
    assert table.acquire(toggled, "e") == (None, "NEW", 0)

    # flush while owned, then enable: EMPTY at release, next same-NDI job is NEW
    table.flush(2)
    table.enable(2)
    table.release(toggled, "NEW", [])
    assert table.acquire(toggled, "f") == (None, "NEW", rx.NO_STORED_DATA)
    table.release(toggled, "NEW", [])

    # disable: DISABLED mode, EMPTY afterwards
    table.disable(2)
    assert table.acquire(toggled, "g") == (None, "DISABLED", rx.DISABLED)
    table.release(toggled, "DISABLED")
    table.enable(2)
    assert table.acquire(toggled, "h") == (None, "NEW", rx.NO_STORED_DATA)

    # a killed job invalidates, a fetch error marks and keeps the entry VALID
    table.release(toggled, "NEW", killed=True)
    assert not table.entries[2].valid and table.entries[2].ndi == 1
    assert table.acquire(toggled, "i") == (None, "NEW", rx.NO_STORED_DATA)
    table.release(toggled, "NEW", [])
    assert table.acquire(toggled, "j") == (None, "RETX", rx.RETX)
    table.release(toggled, "RETX", [], fetch_error=True)
    assert table.entries[2].valid and table.entries[2].error_mark
    assert table.acquire(rx.Descriptor(harq_proc=2, ndi=0, tb_size=72), "k")[1] == "NEW"
    assert not table.entries[2].error_mark


@check
def harq_layout():
    values = np.zeros((3, 44), dtype=np.int64)
    values[0, 0], values[1, 0], values[2, 0] = -1, 31, -31
    values[2, 43] = 5
    beats = rx.harq_beats(values)
    assert len(beats) == 4
    assert beats[0] & 0x3FFFF == 0x3F | 31 << 6 | 0x21 << 12
    assert beats[3] == 5 << (18 * 1 + 12)
    assert all(beat >> 252 == 0 for beat in beats)
    assert rx.harq_address(rx.Config(), 3, 1) == 0x40000000 + 3 * 4 * 14336 + 14336


@check
def validation_rules():
    config = rx.Config()
    good = dict(tb_size=64, num_rb=2, rb_start=10, zc_root=3)
    assert rx.illegal_reason(rx.Descriptor(**good), config) is None
    cases = [
        (dict(opcode=3), "opcode"),
        (dict(carrier=1), "carrier disabled"),
        (dict(num_rb=7), "allocation"),
        (dict(rb_start=99), "allocation"),
        (dict(zc_root=23), "reference signal"),
        (dict(n_cs=12), "reference signal"),
        (dict(tb_size=12), "tb size"),
        (dict(tb_size=16, num_rb=15, rb_start=0), "repetition"),
        (dict(tb_size=200000, num_rb=100, rb_start=0), "too many code blocks"),
        (dict(out_addr=8), "alignment"),
        (dict(harq_proc=64), "harq region"),
    ]
    for fields, reason in cases:
        values = dict(good)
        values.update(fields)
        assert rx.illegal_reason(rx.Descriptor(**values), config) == reason, fields
    assert rx.illegal_reason(rx.Descriptor(opcode=2, **good),
                             rx.Config(enable_enc=False)) == "encoder not built"
    assert rx.illegal_reason(rx.Descriptor(modulation=3, **good),
                             rx.Config(enable_256qam=False)) == "256qam not built"
    assert rx.illegal_reason(rx.Descriptor(tb_size=16, num_rb=12, rb_start=0), config) is None
    assert rx.illegal_reason(rx.Descriptor(tb_size=16, num_rb=16, rb_start=0), config) == "repetition"


@check
def least_squares_estimate_matches_channel():
    channel = air.Channel(((0, 0.7), (9, -0.5 + 0.4j)), delay=5)
    desc = rx.Descriptor(num_rb=25, rb_start=50, zc_root=17, n_cs=6)
    grid = air.SubframeGrid()
    grid.place_job(desc.rb_start, desc.num_rb, np.zeros((12, 300)), desc.zc_root, desc.n_cs)
    i, q = air.quantize(channel.apply(np.concatenate([grid.time_signal(), np.zeros(64)])))
    received = air.receive_grid(i, q, 0)
    rs = air.reference_signal(desc.num_rb, desc.zc_root, desc.n_cs)
    expected = channel.frequency_response()[600:900]
    for symbol in air.RS_SYMBOLS:
        assert np.max(np.abs(received[symbol, 600:900] / rs - expected)) < 0.01


@check
def transmit_receive_loop():
    rng = np.random.default_rng(11)
    channel = air.Channel(((0, 0.9), (5, 0.3 + 0.3j)), cfo_hz=900.0, delay=4, snr_db=25.0, seed=2)
    results = []
    for modulation, num_rb, tb_size in ((0, 6, 976), (1, 5, 1200), (2, 4, 1600), (3, 3, 1600)):
        desc = rx.Descriptor(modulation=modulation, num_rb=num_rb, rb_start=20, zc_root=5,
                             n_cs=3, tb_size=tb_size, subframe=77, seed_idx=9, rv=0)
        tx = rx.transmit(desc, rng.integers(0, 2, tb_size, dtype=np.uint8))
        grid = air.SubframeGrid()
        grid.place_job(desc.rb_start, desc.num_rb, tx.symbols, desc.zc_root, desc.n_cs)
        signal = np.concatenate([grid.time_signal(), np.zeros(100)])
        i, q = air.quantize(channel.apply(signal))
        received = air.receive_grid(i, q, 0, nco_freq=channel.nco_freq())
        symbols, noise = rx.equalize(received, desc, channel.noise_var_bin())
        soft = rx.soft_bits(symbols, noise, desc)
        sign_errors = np.count_nonzero((soft < 0) != (tx.coded == 1))
        result = rx.decode_soft(desc, soft, rx.Config())
        results.append((result.status, sign_errors))
        assert result.status == rx.OK and np.array_equal(result.tb_bits, tx.tb_bits), results
    assert results[0][1] == 0, results


@check
def silent_allocation_gives_zero_soft_values():
    desc = rx.Descriptor(modulation=2, num_rb=5, rb_start=40, zc_root=7, tb_size=800)
    grid = air.receive_grid(np.zeros(30720), np.zeros(30720), 0)
    symbols, noise = rx.equalize(grid, desc, 1e-3)
    soft = rx.soft_bits(symbols, noise, desc)
    assert len(soft) == 144 * 5 * 6 and not soft.any()
    result = rx.decode_soft(desc, soft, rx.Config())
    assert result.status == rx.CRC_FAIL and result.flags == rx.ALL_ZERO and result.cb_crc_ok == 0


def read_case(path):
    def rows(name):
        full = os.path.join(path, name)
        if not os.path.exists(full):
            return []
        with open(full) as handle:
            return [line.split() for line in handle if line.strip() and not line.startswith("#")]
    return rows


# every directed case is written once and read by each check below
_written = {}
_folder = tempfile.mkdtemp(prefix="mh_selftest_")


def written_cases():
    import mkcase
    if not _written:
        cases = {}
        for name, function in mkcase.CASES.items():
            builder = function(1)
            path = mkcase.stored_case(name, 1, builder)
            if path is None:
                path = os.path.join(_folder, name)
                builder.write(path)
            cases[name] = (builder, path)
        _written.update(cases)
    return _written


@check
def case_files_follow_the_contract():
    import mkcase
    for name, (builder, path) in written_cases().items():
        rows = read_case(path)
        for row in rows("actions.txt"):
            assert all(field.isdigit() for field in row[:3]), (name, row)
            if row[3] == "W":
                assert len(row) in (7, 8) and re.fullmatch("[A-Z][A-Z0-9_]*", row[4]), (name, row)
                int(row[5], 16), int(row[6], 16)
                if len(row) == 8:
                    assert 0 < int(row[7], 16) < 16, (name, row)
            elif row[3] in ("A", "B"):
                assert len(row) == 6 and int(row[4], 16) < int(row[5], 16), (name, row)
            elif row[3] == "S":
                assert len(row) == 8 and re.fullmatch("[A-Z][A-Z0-9_]*", row[4]), (name, row)
                assert int(row[6], 16) != int(row[7], 16), (name, row)
            elif row[3] == "E":
                assert len(row) == 8 and re.fullmatch("[A-Z][A-Z0-9_]*", row[4]), (name, row)
                assert int(row[7], 16) & ~int(row[6], 16) == 0, (name, row)
            else:
                assert row[3] == "P" and len(row) == 5 and row[4].isdigit(), (name, row)
        for row in rows("params.txt"):
            assert row[0] in ("SAMPLE_PERIOD", "MAX_CYCLES", "DRAM_LATENCY", "DRAM_LATENCY_MAX", "BACKPRESSURE",
                              "ERR_READ_ADDR", "ERR_WRITE_ADDR", "CAR_MUTE", "CPL_BASE", "CPL_LOG2",
                              "RESET_AT_CYCLE", "RESET_WHEN_BUSY", "DESC_LOG2", "CASE_NOTE"), (name, row)
        for row in rows("expect.txt"):
            if int(row[0]) not in (rx.OK, rx.CRC_FAIL):
                assert int(row[5]) == 0, (name, row)
            if int(row[0]) == mkcase.NO_COMPLETION:
                assert "RESET_AT_CYCLE" in builder.params, (name, row)
        markers = [int(row[1], 16) & 1 for row in rows("carrier0.txt")]
        plan = builder.carriers[0]
        wanted = len(plan.grids) + 1 - len(plan.lost_markers)
        assert sum(markers) == wanted, (name, sum(markers), wanted)
        for index in plan.lost_markers:
            assert markers[index * air.SUBFRAME_SAMPLES] == 0, name


@check
def killed_job_flags():
    import mkcase
    retx_mask = mkcase.KILLED_FLAG_MASK | rx.NO_STORED_DATA | rx.DISABLED | rx.RETX

    # before the decode nothing was combined
    assert mkcase.killed_flags("RETX", rx.RETX, False) == (retx_mask, 0)

    # in flight RETX follows the combined code blocks, open when they are not known
    assert mkcase.killed_flags("RETX", rx.RETX, True, 1) == (retx_mask, rx.RETX)
    assert mkcase.killed_flags("RETX", rx.RETX, True, 0) == (retx_mask, 0)
    assert mkcase.killed_flags("RETX", rx.RETX, True) == (retx_mask & ~rx.RETX, 0)
    assert mkcase.killed_flags("NEW", rx.NO_STORED_DATA, True, 0) == (retx_mask, rx.NO_STORED_DATA)
    assert mkcase.killed_flags("DISABLED", rx.DISABLED, True) == (retx_mask, rx.DISABLED)


def changed(values, changes):
    values = list(values)
    for index, value in changes.items():
        values[index] = value
    return values


@check
def cases_expect_their_outcomes():
    import mkcase
    wanted = {
        "qpsk_k40": [0],
        "qpsk_small": [0],
        "qpsk_multi_cb": [0],
        "qpsk_retx": [1, 0],
        "illegal": [0] + [2] * 17 + [3, 2],
        "illegal_ring2": [0] + [2] * 17 + [3, 2],
        "qpsk_4car": [0] * 4,
        "reset_mid": [0, 0, 0],
        "qam16": [0],
        "qam64": [0],
        "abort_waiting": [0, 10, 10, 10, 0],
        "late_waiting": [0, 6, 0],
        "late_old_subframe": [6, 0],
        "flush_owned": [1, 0, 0],
        "disable_reenable": [0, 0, 0],
        "muted": [1],
        "lost_marker": [6, 0],
        "fetch_error": [1, 0],
        "fetch_error_stalled": [1, 0],
        "cpl_write_error": [0, 0],
        "multi_job_subframe": [0, 0, 0],
        "qam256_m75": [0],
        "abort_writeback": [0, 10, 0, 0],
        "late_decoding": [0, 6, 0],
        "abort_retx_combined": [0, 10, 0, 0],
        "abort_retx_partial": [0, 10, 0, 0],
        "abort_after_block": [10, 0],
        "retx_after_fetch_flush": [1, 1, 0],
        "reset_busy": [0, 255, 0, 0],
        "qpsk_full_band": [0],
        "harq_write_error": [0, 0, 0],
        "parity_staging": [0, 0, 8, 0],
        "parity_decoder_input": [0, 0, 8, 0],
        "parity_extrinsic": [0, 0, 8, 0],
        "parity_cancel": [0, 0, 0, 0, 8],
        "parity_move": [8, 0, 8, 0, 8, 0, 8, 0],
        "dec_watchdog": [7, 0],
        "iter_cap": [0, 0],
        "output_error": [9, 0, 0],
        "output_error_first": [9, 0],
        "output_error_small_k": [9, 0],
        "output_error_k4096": [9, 0],
        "output_error_carriers": [9, 0, 0],
        "output_error_middle": [9, 0],
        "output_error_last": [9, 0],
        "desc_error": [0, 4, 0, 0],
        "k528": [0, 0],
        "reduced_build": [0, 2, 2, 0],
        "crc_zero_word": [0, 1, 1],
        "illegal_owned": [0, 0, 0] + [2] * 12 + [3, 3, 3, 2, 0],
        "abort_admission": [10, 0, 0],
        "reg_same_cycle": [0],
        "encode_after_retx": [0, 0, 0],
        "encode_after_errors": [0, 0, 0, 0, 0, 6, 0, 10, 0, 0, 10, 0],
        "qpp_unreduced_enc": [0] * 5,
        "qpp_unreduced_dec": [0] * 5,
        "qpp_unreduced_reduced": [0] * 5,
        "small_jobs_rate": [0] * 24,
        "small_jobs_late": [0] * 34,
        "reject_many": changed([0, 0] + ([2] * 9 + [3]) * 6 + ([2] * 3 + [3] + [2] * 6) * 6
                               + [0] * 7, {22: 4, 86: 4, 78: 0, 94: 0, 110: 0, 119: 0}),
        "reject_fill_slots": changed([0] + ([2] * 9 + [3]) * 5 + [2] * 6
                                     + ([2] * 3 + [3] + [2] * 6) * 6 + [2] * 8,
                                     {13: 4, 77: 4}) + [0] * 65,
    }
    wanted_flags = {
        "harq_write_error": [0x02, 0x04, 0x04],
        "output_error": [0x00, 0x04, 0x04],
        "output_error_first": [0x00, 0x04],
        "output_error_small_k": [0x00, 0x04],
        "output_error_k4096": [0x00, 0x04],
        "output_error_carriers": [0x00, 0x04, 0x04],
        "output_error_middle": [0x00, 0x04],
        "output_error_last": [0x00, 0x04],
        "desc_error": [0x04, 0x00, 0x04, 0x04],
        "qam16": [0x04],
        "qam64": [0x04],
        "abort_waiting": [0x00, 0x00, 0x04, 0x00, 0x04],
        "late_waiting": [0x00, 0x00, 0x04],
        "late_old_subframe": [0x04, 0x04],
        "flush_owned": [0x00, 0x08, 0x04],
        "disable_reenable": [0x04, 0x10, 0x04],
        "muted": [0x44],
        "lost_marker": [0x04, 0x04],
        "fetch_error": [0x00, 0x01],
        "fetch_error_stalled": [0x04, 0x01],
        "cpl_write_error": [0x24, 0x04],
        "multi_job_subframe": [0x04] * 3,
        "abort_writeback": [0x04, 0x00, 0x04, 0x04],
        "late_decoding": [0x04, 0x00, 0x04],
        "abort_retx_combined": [0x00, 0x08, 0x04, 0x04],
        "abort_retx_partial": [0x00, 0x00, 0x04, 0x04],
        "retx_after_fetch_flush": [0x00, 0x01, 0x04],
        "reset_busy": [0x00, 0x00, 0x00, 0x00],
        "crc_zero_word": [0x04, 0x04, 0x04],
        "illegal_owned": [0x00, 0x08, 0x04] + [0x00] * 16 + [0x08],
        "abort_admission": [0x00, 0x04, 0x04],
        "encode_after_retx": [0x00, 0x08, 0x00],
        "encode_after_errors": [0x02, 0x00, 0x00, 0x01, 0x00, 0x04, 0x00, 0x04, 0x00, 0x00,
                                0x08, 0x00],
        "reject_many": changed([0x04] * 2 + [0x00] * 120,
                               {78: 0x04, 94: 0x04, 110: 0x04, 119: 0x04}) + [0x04] * 6 + [0x08],
        "reject_fill_slots": [0x04] + [0x00] * 124 + [0x04] * 65,
    }
    assert sorted(wanted) == sorted(mkcase.CASES)
    for name, (_, path) in written_cases().items():
        names = set(os.listdir(path))
        assert {"setup.txt", "descs.txt", "expect.txt", "params.txt", "carrier0.txt"} <= names
        with open(os.path.join(path, "expect.txt")) as handle:
            lines = [line.split() for line in handle]
        with open(os.path.join(path, "descs.txt")) as handle:
            assert len(handle.readlines()) == len(lines)
        assert [int(line[0]) for line in lines] == wanted[name], name
        if name in wanted_flags:
            assert [int(line[2], 16) for line in lines] == wanted_flags[name], name
        for index, line in enumerate(lines):
            if int(line[5]):
                with open(os.path.join(path, "out%d.txt" % index)) as handle:
                    assert len(handle.readlines()) == int(line[5])


def main():
    passed = failed = 0
    for function in CHECKS:
        try:
            function()
        except Exception:
            failed += 1
            print("FAIL %s" % function.__name__)
            traceback.print_exc()
        else:
            passed += 1
            print("pass %s" % function.__name__)
    shutil.rmtree(_folder, ignore_errors=True)
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed or not passed else 0)


if __name__ == "__main__":
    main()
