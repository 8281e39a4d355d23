import numpy as np

FFT_SIZE = 2048
N_USED = 1200
N_SYMBOLS = 14
SUBFRAME_SAMPLES = 30720
SAMPLE_RATE = 30.72e6
RS_SYMBOLS = (3, 10)
DATA_SYMBOLS = (0, 1, 2, 4, 5, 6, 7, 8, 9, 11, 12, 13)
TX_SCALE = 64.0
FFT_SHIFT = 9
SAMPLE_MAX = 32767


def is_legal_num_rb(m):
    if not 1 <= m <= 100:
        return False
    for p in (2, 3, 5):
        while m % p == 0:
            m //= p
    return m == 1


def largest_prime_below(n):
    for candidate in range(n - 1, 1, -1):
        if all(candidate % p for p in range(2, int(candidate ** 0.5) + 1)):
            return candidate
    raise ValueError(n)


def reference_signal(num_rb, root, cyclic_shift):
    n_sc = 12 * num_rb
    n_zc = largest_prime_below(n_sc)
    m = np.arange(n_zc, dtype=np.int64)
    p = (root * (m * (m + 1) // 2)) % n_zc
    zc = np.exp(-2j * np.pi * p / n_zc)
    n = np.arange(n_sc)
    return np.exp(2j * np.pi * cyclic_shift * n / 12) * zc[n % n_zc]


def precode(symbols, num_rb):
    n = 12 * num_rb
    return np.fft.fft(np.asarray(symbols).reshape(-1, n), axis=1) / np.sqrt(n)


def deprecode(values, num_rb):
    n = 12 * num_rb
    return np.fft.ifft(np.asarray(values).reshape(-1, n), axis=1) * np.sqrt(n)


def cp_lengths(cp_long=160, cp_short=144):
    assert 2 * cp_long + 12 * cp_short == FFT_SIZE
    return [cp_long if symbol in (0, 7) else cp_short for symbol in range(N_SYMBOLS)]


def symbol_starts(cp_long=160, cp_short=144):
    """Sample index of the first FFT sample of each symbol within the subframe."""
    starts = []
    position = 0
    for cp in cp_lengths(cp_long, cp_short):
        starts.append(position + cp)
        position += cp + FFT_SIZE
    assert position == SUBFRAME_SAMPLES
    return starts


def bins_of_subcarriers(subcarriers):
    return (np.asarray(subcarriers) - 600) % FFT_SIZE


class SubframeGrid:
    """Frequency-domain grid of one carrier subframe, 14 x 1200, unit-power points."""

    def __init__(self):
        self.grid = np.zeros((N_SYMBOLS, N_USED), dtype=complex)
        self.used = np.zeros(N_USED, dtype=bool)

    def place_job(self, rb_start, num_rb, data_symbols, root, cyclic_shift):
        """data_symbols: 12 x 12M modulation symbols in data-symbol order."""
        first = 12 * rb_start
        last = first + 12 * num_rb
        if self.used[first:last].any():
            raise ValueError("allocations overlap")
        self.used[first:last] = True
        precoded = precode(data_symbols, num_rb)
        for ordinal, symbol in enumerate(DATA_SYMBOLS):
            self.grid[symbol, first:last] = precoded[ordinal]
        rs = reference_signal(num_rb, root, cyclic_shift)
        for symbol in RS_SYMBOLS:
            self.grid[symbol, first:last] = rs

    def time_signal(self, cp_long=160, cp_short=144):
        bins = bins_of_subcarriers(np.arange(N_USED))
        spectrum = np.zeros((N_SYMBOLS, FFT_SIZE), dtype=complex)
        spectrum[:, bins] = self.grid
        body = TX_SCALE * FFT_SIZE * np.fft.ifft(spectrum, axis=1)
        parts = []
        for symbol, cp in enumerate(cp_lengths(cp_long, cp_short)):
            parts.append(body[symbol, FFT_SIZE - cp:])
            parts.append(body[symbol])
        return np.concatenate(parts)


class Channel:
    """Static multipath with integer delays, carrier frequency offset and AWGN.

    snr_db is the ratio of a unit-power point to the noise per resource element
    at the FFT output, for a channel of unit gain."""

    def __init__(self, taps=((0, 1.0),), cfo_hz=0.0, delay=0, snr_db=None, seed=0):
        self.taps = [(int(d), complex(g)) for d, g in taps]
        self.cfo_hz = cfo_hz
        self.delay = int(delay)
        self.snr_db = snr_db
        self.seed = seed

    def nco_freq(self):
        return int(round(self.cfo_hz / SAMPLE_RATE * 2 ** 32)) % (1 << 32)

    def exact_cfo(self):
        # offsets are snapped to the NCO grid so that the receiver removes them exactly
        word = self.nco_freq()
        if word >= 1 << 31:
            word -= 1 << 32
        return word * SAMPLE_RATE / 2 ** 32

    def frequency_response(self):
        """Gain per subcarrier (1200), including the integer timing delay."""
        bins = bins_of_subcarriers(np.arange(N_USED))
        response = np.zeros(N_USED, dtype=complex)
        for tap_delay, gain in self.taps:
            response += gain * np.exp(-2j * np.pi * bins * (tap_delay + self.delay) / FFT_SIZE)
        return response

    def noise_var_time(self):
        if self.snr_db is None:
            return 0.0
        # a unit point is 256 at the FFT output, noise per bin is var * 2048 / 2^18
        return 256.0 ** 2 * 2.0 ** (2 * FFT_SHIFT) / FFT_SIZE / 10 ** (self.snr_db / 10)

    def noise_var_bin(self):
        """Noise variance per RE in unit-power terms."""
        if self.snr_db is None:
            return 0.0
        return 10 ** (-self.snr_db / 10)

    def apply(self, signal):
        n = len(signal)
        out = np.zeros(n, dtype=complex)
        for tap_delay, gain in self.taps:
            shift = tap_delay + self.delay
            out[shift:] += gain * signal[:n - shift]
        cfo = self.exact_cfo()
        if cfo:
            out *= np.exp(2j * np.pi * cfo * np.arange(n) / SAMPLE_RATE)
        variance = self.noise_var_time()
        if variance:
            rng = np.random.default_rng(self.seed)
            out += np.sqrt(variance / 2) * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
        return out


def quantize(signal):
    i = np.clip(np.round(signal.real), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)
    q = np.clip(np.round(signal.imag), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)
    return i, q


def stream_words(i, q, subframe_numbers):
    """tdata and tuser words for consecutive subframes; marker on each first sample."""
    tdata = ((q & 0xFFFF) << 16) | (i & 0xFFFF)
    tuser = np.zeros(len(i), dtype=np.int64)
    for index, number in enumerate(subframe_numbers):
        position = index * SUBFRAME_SAMPLES
        if position < len(i):
            tuser[position] = 1 | ((number & 0x3FF) << 1)
    return tdata, tuser


def receive_grid(i, q, subframe_index, toff=0, nco_freq=0, cp_long=160, cp_short=144):
    """Ingress and FFT in floating point: 14 x 1200 values in unit-power terms."""
    samples = np.asarray(i, dtype=float) + 1j * np.asarray(q, dtype=float)
    window = subframe_index * SUBFRAME_SAMPLES + toff
    out = np.zeros((N_SYMBOLS, N_USED), dtype=complex)
    bins = bins_of_subcarriers(np.arange(N_USED))
    for symbol, start in enumerate(symbol_starts(cp_long, cp_short)):
        index = window + start + np.arange(FFT_SIZE)
        phase = (nco_freq * index) % (1 << 32)
        chunk = samples[index] * np.exp(-2j * np.pi * phase / 2 ** 32)
        out[symbol] = np.fft.fft(chunk)[bins] / 2 ** FFT_SHIFT / 256.0
    return out
