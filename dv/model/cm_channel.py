import functools

import numpy as np

import cm_layout as lay

MANT_LIMIT = 32000  # front-end headroom below full scale, so clean inputs never clip
FULL_SCALE = 32767


# CONSTELLATIONS
def _qam_levels(bits):
    """Amplitude of one dimension for the bit pairs of 38.211 5.1 (even or odd bits)."""
    count = len(bits)
    if count == 1:
        return 1 - 2 * bits[0]
    if count == 2:
        return (1 - 2 * bits[0]) * (2 - (1 - 2 * bits[1]))
    if count == 3:
        return (1 - 2 * bits[0]) * (4 - (1 - 2 * bits[1]) * (2 - (1 - 2 * bits[2])))
    return (1 - 2 * bits[0]) * (8 - (1 - 2 * bits[1]) * (4 - (1 - 2 * bits[2]) * (2 - (1 - 2 * bits[3]))))


@functools.lru_cache(maxsize=None)
def constellation(mod):
    """Points on the odd-integer grid and their bit labels, index = bits MSB first."""
    qm = lay.QM[mod]
    if mod == lay.MOD_PI2BPSK:
        return np.array([1 + 1j, -1 - 1j]), np.array([[0], [1]])
    labels = np.array([[(value >> (qm - 1 - bit)) & 1 for bit in range(qm)] for value in range(1 << qm)])
    points = np.array([_qam_levels(label[0::2]) + 1j * _qam_levels(label[1::2]) for label in labels])
    return points, labels


def modulate(bits, mod):
    """38.211 symbols of unit average energy; pi/2-BPSK rotates odd symbols by j."""
    qm = lay.QM[mod]
    bits = np.asarray(bits).reshape(-1, qm)
    points, _ = constellation(mod)
    index = bits @ (1 << np.arange(qm - 1, -1, -1))
    symbols = points[index] / np.sqrt(lay.NORM[mod])
    if mod == lay.MOD_PI2BPSK:
        symbols = symbols * (1j ** (np.arange(len(symbols)) % 2))
    return symbols


def layer_map(symbols, nu):
    """38.211 7.3.1.3 with one codeword: symbol i goes to layer i mod nu."""
    return np.asarray(symbols).reshape(-1, nu).T


# CHANNELS
def rayleigh(rng, antennas, layers):
    return (rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers))) / np.sqrt(2)


def exp_correlation(count, rho):
    index = np.arange(count)
    return rho ** np.abs(index[:, None] - index[None, :])


def correlated(rng, antennas, layers, rho_rx=0.7, rho_tx=0.5):
    """Kronecker model with exponential correlation at both ends."""
    rx = np.linalg.cholesky(exp_correlation(antennas, rho_rx))
    tx = np.linalg.cholesky(exp_correlation(layers, rho_tx))
    return rx @ rayleigh(rng, antennas, layers) @ tx.conj().T


def colocated(rng, antennas, layers, pairs, closeness=1e-3):
    """Columns in pairs nearly identical, as for two UEs at one location."""
    h = rayleigh(rng, antennas, layers)
    for first, second in pairs:
        h[:, second] = h[:, first] + closeness * rayleigh(rng, antennas, 1)[:, 0]
    return h


def equal_gain(rng, antennas, layers, pairs):
    """Unit-modulus entries of random phase, with the columns of each pair identical."""
    h = np.exp(2j * np.pi * rng.random((antennas, layers)))
    for first, second in pairs:
        h[:, second] = h[:, first]
    return h


def condition_db(h):
    s = np.linalg.svd(h, compute_uv=False)
    return 20 * np.log10(s[0] / s[-1]) if s[-1] > 0 else np.inf


# FRONT END
def block_exponent(values, limit=MANT_LIMIT, axis=None):
    """Smallest unsigned 4-bit exponent at which every component fits under limit."""
    values = np.asarray(values)
    peak = np.maximum(np.abs(np.real(values)), np.abs(np.imag(values)))
    if axis is not None:
        peak = np.max(peak, axis=axis)
    elif peak.size:
        peak = np.max(peak)
    else:
        peak = np.float64(0)
    exponent = np.zeros(np.shape(peak), np.int64)
    for _ in range(15):
        exponent = np.where(peak / 2.0 ** exponent > limit, exponent + 1, exponent)
    return exponent if np.ndim(exponent) else int(exponent)


def quantize(values, exponent):
    scaled = np.asarray(values) / 2 ** exponent
    re = np.clip(np.floor(np.real(scaled) + 0.5), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    im = np.clip(np.floor(np.imag(scaled) + 0.5), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    return re, im


class FrontEnd:
    """Writes received REs as mantissas with one exponent per antenna and PRB-symbol."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        shape = (lay.SYMBOLS, params.prbs, 12, params.antennas)
        self.re = np.zeros(shape, np.int64)
        self.im = np.zeros(shape, np.int64)
        self.exp = np.zeros((lay.SYMBOLS, params.prbs, params.antennas), np.int64)
        self.written = np.zeros((lay.SYMBOLS, params.prbs), bool)

    def write(self, symbol, prb, y, clip_antennas=(), clip_fraction=0.0):
        """y is [12, antennas] complex in sample units at exponent zero."""
        exponent = block_exponent(y, axis=0)
        re, im = quantize(y, exponent[None, :])
        for a in clip_antennas:
            for comp in (re, im):
                hit = self.rng.random(12) < clip_fraction
                comp[:, a] = np.where(hit, np.where(comp[:, a] >= 0, FULL_SCALE, -FULL_SCALE - 1), comp[:, a])
        self.re[symbol, prb] = re
        self.im[symbol, prb] = im
        self.exp[symbol, prb] = exponent
        self.written[symbol, prb] = True

    def value(self, symbol, prb):
        scale = 2.0 ** self.exp[symbol, prb][None, :]
        return (self.re[symbol, prb] + 1j * self.im[symbol, prb]) * scale

    def sample_bytes(self, symbol, prb):
        words = np.empty((12, self.params.antennas, 2), "<i2")
        words[:, :, 0] = self.re[symbol, prb]
        words[:, :, 1] = self.im[symbol, prb]
        return words.tobytes()

    def exponent_bytes(self, symbol, prb):
        beat = bytearray(self.params.antennas)
        for a in range(self.params.antennas):
            beat[a // 2] |= (int(self.exp[symbol, prb, a]) & 0xF) << (4 * (a & 1))
        return bytes(beat)


# ESTIMATOR
class Estimate:
    """One estimate record: H mantissas and exponents per layer and antenna, noise codes."""

    def __init__(self, params, h, noise_var, error_var=0.0, rng=None, degenerate=None):
        nl, na = params.layers, params.antennas
        self.params = params
        h_est = np.zeros((na, nl), complex)
        h_est[:, :h.shape[1]] = h
        if error_var > 0:
            h_est[:, :h.shape[1]] += np.sqrt(error_var * noise_var)[:, None] * rayleigh(rng, na, h.shape[1])
        if degenerate == "zero":
            h_est[:] = 0
        values = h_est.T  # [layers, antennas]
        self.exp = block_exponent(values[..., None], axis=-1)
        self.re, self.im = quantize(values, self.exp)
        self.codes = [lay.noise_code(v) for v in noise_var]

    def h_value(self):
        return ((self.re + 1j * self.im) * 2.0 ** self.exp).T

    def noise_values(self, floor_code=1):
        floor = lay.noise_value(floor_code)
        return np.array([max(lay.noise_value(c), floor) for c in self.codes], float)

    def floored(self, floor_code=1):
        floor = lay.noise_value(floor_code)
        return np.array([lay.noise_value(c) < floor for c in self.codes])

    def record(self):
        h = [[(int(self.re[k, a]), int(self.im[k, a])) for a in range(self.params.antennas)]
             for k in range(self.params.layers)]
        return lay.pack_estimate_record(self.params, h, self.exp.tolist(), self.codes)


# SLOT SYNTHESIS
class SlotConfig:
    def __init__(self, **kwargs):
        self.snr_db = 15.0  # per layer and antenna, before whitening
        self.channel = "rayleigh"  # rayleigh, correlated, colocated, identical, equal_gain, constant, fixed
        self.constant = 1.0  # every entry of the constant channel
        self.fixed = None  # [antennas, layers] channel of every PRB and update
        self.pairs = ((0, 1),)
        self.est_error = 0.0  # estimate error variance relative to the noise
        self.noise_var = 65536.0  # per complex sample at exponent zero
        self.noise_spread = 2.0  # per-antenna noise varies over [1/spread, spread]
        self.prb_gain_db = None  # callable prb -> gain in dB, spreads exponents
        self.layer_gain_db = None  # callable layer -> receive power offset in dB, near and far UEs
        self.doppler = 0.1  # share of the channel that changes between updates
        self.clip_antennas = ()
        self.clip_fraction = 0.0
        self.dead_antennas = ()  # zero estimate and no signal
        self.junk_antennas = ()  # estimate looks normal, samples carry noise 30 dB up
        self.burst = None  # (symbol, prb predicate, power over noise in dB)
        self.sample_noise = True  # False leaves the data samples without noise
        self.degenerate = {}  # (update, prb) -> "zero"
        self.noise_code_override = {}  # (update, prb, antenna) -> code
        self.__dict__.update(kwargs)


class SlotSignal:
    def __init__(self):
        self.bits = {}
        self.h_true = {}
        self.noise = {}
        self.burst_keys = set()


def _channel(rng, cfg, antennas, layers):
    if cfg.channel == "correlated":
        return correlated(rng, antennas, layers)
    if cfg.channel == "colocated":
        return colocated(rng, antennas, layers, cfg.pairs)
    if cfg.channel == "identical":
        return colocated(rng, antennas, layers, cfg.pairs, closeness=0.0)
    if cfg.channel == "equal_gain":
        return equal_gain(rng, antennas, layers, cfg.pairs)
    if cfg.channel == "constant":
        return np.full((antennas, layers), complex(cfg.constant))
    if cfg.channel == "fixed":
        return np.array(cfg.fixed, complex)
    return rayleigh(rng, antennas, layers)


def synthesize(params, slot, result, cfg, rng, interference=None):
    """Transmit every active allocation through the channel and write memory images.

    interference, when given, estimates the channel from the DMRS with its interferers,
    keeps the residual records and adds the interferers to the data symbols.
    """
    na, nl, npr = params.antennas, params.layers, params.prbs
    signal = SlotSignal()
    grid = np.zeros((lay.SYMBOLS, npr, 12, nl), complex)
    used = np.zeros((lay.SYMBOLS, npr), bool)
    for index, alloc in lay.active_allocs(slot, result):
        qm = lay.QM[alloc.mod]
        bits = rng.integers(0, 2, lay.llr_count(alloc))
        signal.bits[index] = bits
        symbols = modulate(bits, alloc.mod)
        for j, symbol in enumerate(lay.data_symbols(alloc.bitmap)):
            if alloc.tp:
                size = 12 * alloc.nprb
                time = symbols[j * size:(j + 1) * size]
                freq = np.fft.fft(time) / np.sqrt(size)
                for offset in range(alloc.nprb):
                    grid[symbol, alloc.p0 + offset, :, alloc.layers[0]] = freq[offset * 12:(offset + 1) * 12]
                    used[symbol, alloc.p0 + offset] = True
                continue
            for offset in range(alloc.nprb):
                start = (j * alloc.nprb + offset) * 12 * alloc.nu
                block = layer_map(symbols[start:start + 12 * alloc.nu], alloc.nu)  # [nu, 12]
                for position, layer in enumerate(alloc.layers[:alloc.nu]):
                    grid[symbol, alloc.p0 + offset, :, layer] = block[position]
                used[symbol, alloc.p0 + offset] = True
    front = FrontEnd(params, rng)
    estimates = [[None] * npr for _ in range(2)]
    commands = lay.prb_schedule(slot, result)
    for cmd in commands:
        p = cmd.prb
        gain = 10 ** ((cfg.prb_gain_db(p) if cfg.prb_gain_db else 0.0) / 20)
        spread = np.exp(rng.uniform(-np.log(cfg.noise_spread), np.log(cfg.noise_spread), na))
        noise = cfg.noise_var * spread * gain ** 2
        signal.noise[p] = noise
        amplitude = np.sqrt(noise * 10 ** (cfg.snr_db / 10))
        h0 = _channel(rng, cfg, na, nl)
        h1 = np.sqrt(1 - cfg.doppler) * h0 + np.sqrt(cfg.doppler) * _channel(rng, cfg, na, nl)
        if cfg.layer_gain_db:
            offset = 10 ** (np.array([cfg.layer_gain_db(k) for k in range(nl)]) / 20)
            h0, h1 = h0 * offset[None, :], h1 * offset[None, :]
        for update, h in enumerate((h0, h1)):
            h = amplitude[:, None] * h
            h[list(cfg.dead_antennas), :] = 0
            signal.h_true[(update, p)] = h
            h_est = h
            if interference is not None and (cmd.upd_mask >> update) & 1:
                h_est = interference.estimate(rng, cmd, update, h, noise, cfg.dead_antennas)
            est = Estimate(params, h_est, noise, cfg.est_error, rng, cfg.degenerate.get((update, p)))
            for (u, prb, a), code in cfg.noise_code_override.items():
                if u == update and prb == p:
                    est.codes[a] = code
            estimates[update][p] = est
        for symbol in lay.data_symbols(cmd.sym_map):
            h = signal.h_true[(lay.update_of_symbol(slot, symbol), p)]
            y = grid[symbol, p] @ h.T
            if cfg.sample_noise:
                y += np.sqrt(noise / 2)[None, :] * (rng.standard_normal((12, na)) + 1j * rng.standard_normal((12, na)))
            if interference is not None:
                y += interference.data(rng, lay.update_of_symbol(slot, symbol), p)
            if cfg.burst is not None:
                burst_symbol, predicate, level_db = cfg.burst
                if symbol == burst_symbol and predicate(p):
                    power = noise * 10 ** (level_db / 10)
                    y += np.sqrt(power / 2)[None, :] * (rng.standard_normal((12, na)) + 1j * rng.standard_normal((12, na)))
                    signal.burst_keys.add((symbol, p))
            y[:, list(cfg.dead_antennas)] = np.sqrt(noise[list(cfg.dead_antennas)] / 2)[None, :] * (
                rng.standard_normal((12, len(cfg.dead_antennas))) + 1j * rng.standard_normal((12, len(cfg.dead_antennas))))
            for a in cfg.junk_antennas:
                y[:, a] += np.sqrt(noise[a] * 500) * (rng.standard_normal(12) + 1j * rng.standard_normal(12))
            front.write(symbol, p, y, cfg.clip_antennas, cfg.clip_fraction)
    return front, estimates, signal
