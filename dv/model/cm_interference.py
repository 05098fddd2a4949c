import numpy as np

import cm_channel as chan
import cm_layout as lay

DMRS_RES = 12  # DMRS REs of one symbol in one PRB


# INTERFERERS
class InterferenceConfig:
    def __init__(self, **kwargs):
        self.rank = 2  # interfering layers, 0 to 4
        self.power_db = 20.0  # per interfering layer and antenna over the noise, before whitening
        self.channel = "rayleigh"  # rayleigh or correlated
        self.rho_rx = 0.7  # array correlation of the correlated channel
        self.mod = lay.MOD_QPSK  # the interferers' symbols on the DMRS and the data
        self.on_dmrs = True
        self.on_data = True
        self.doppler = 0.1  # share of the interferers' channel that changes between updates
        self.__dict__.update(kwargs)


def interferer_channel(rng, icfg, noise):
    """Channel of the interfering layers [antennas, rank] scaled to their power over each antenna's noise."""
    antennas = len(noise)
    if icfg.channel == "correlated":
        rx = np.linalg.cholesky(chan.exp_correlation(antennas, icfg.rho_rx))
        g = rx @ chan.rayleigh(rng, antennas, icfg.rank)
    else:
        g = chan.rayleigh(rng, antennas, icfg.rank)
    return np.sqrt(np.asarray(noise) * 10 ** (icfg.power_db / 10))[:, None] * g


def interferer_symbols(rng, icfg, count):
    """Unit-power symbols [count, rank] drawn afresh for every RE."""
    qm = lay.QM[icfg.mod]
    bits = rng.integers(0, 2, count * icfg.rank * qm)
    return chan.modulate(bits, icfg.mod).reshape(count, icfg.rank)


# DMRS AND LEAST-SQUARES ESTIMATOR
def dmrs_symbols_needed(layers):
    """One DMRS symbol holds up to 11 layers with room for residuals, two hold up to 23."""
    return layers // DMRS_RES + 1


def dmrs_pilots(rng, layers, symbols=None):
    """Known pilots [REs, layers]: one QPSK base sequence under DFT cover codes, code k for layer position k."""
    count = DMRS_RES * (symbols or dmrs_symbols_needed(layers))
    base = np.exp(0.5j * np.pi * (rng.integers(0, 4, count) + 0.5))
    index = np.arange(count)
    return base[:, None] * np.exp(2j * np.pi * np.outer(index, np.arange(layers)) / count)


def residual_scale(res, layers):
    """Power factor that makes the noise power of an LS residual unbiased."""
    return res / (res - layers) if res > layers else 0.0


def ls_estimate(y, pilots):
    """H_hat [antennas, layers] and the residuals [12, antennas] of the first DMRS symbol, from y [REs, antennas]."""
    res, layers = pilots.shape
    gram = pilots.conj().T @ pilots
    h_hat = np.linalg.solve(gram, pilots.conj().T @ y).T
    residual = (y - pilots @ h_hat.T)[:DMRS_RES]

    # The fit removes layers / REs of the noise power from every RE, because the codes give
    # every RE the same leverage. Scale it back so that the residual noise is unbiased.
    return h_hat, residual * np.sqrt(residual_scale(res, layers))


def dmrs_observation(rng, h, pilots, noise, g=None, icfg=None):
    """Received DMRS REs [REs, antennas] of the desired layers, the interferers and the noise."""
    res = pilots.shape[0]
    antennas = h.shape[0]
    y = pilots @ h.T
    if g is not None and icfg.on_dmrs and icfg.rank:
        y = y + interferer_symbols(rng, icfg, res) @ g.T
    return y + np.sqrt(np.asarray(noise) / 2)[None, :] * (
        rng.standard_normal((res, antennas)) + 1j * rng.standard_normal((res, antennas)))


# RESIDUAL RECORD
class Residual:
    """One residual record in the sample format: mantissas [12, antennas] and an exponent per antenna."""

    def __init__(self, params, values):
        self.params = params
        self.exp = chan.block_exponent(values, axis=0)
        self.re, self.im = chan.quantize(values, self.exp[None, :])

    def value(self):
        return (self.re + 1j * self.im) * 2.0 ** self.exp[None, :]

    def sample_bytes(self):
        words = np.empty((DMRS_RES, self.params.antennas, 2), "<i2")
        words[:, :, 0] = self.re
        words[:, :, 1] = self.im
        return words.tobytes()

    def exponent_bytes(self):
        beat = bytearray(self.params.antennas)
        for a in range(self.params.antennas):
            beat[a // 2] |= (int(self.exp[a]) & 0xF) << (4 * (a & 1))
        return bytes(beat)

    def record(self):
        return self.exponent_bytes() + self.sample_bytes()


def residual_address(params, residual_base, update, prb):
    return residual_base + (update * params.prbs + prb) * 49 * params.antennas


# ONE PRB
def prb_trial(rng, h, noise, icfg, data_symbols, mod, g=None):
    """H_hat, residuals, data REs [data_symbols * 12, antennas], their bits [REs, layers, Qm] and G of one PRB."""
    antennas, layers = h.shape
    if g is None:
        g = interferer_channel(rng, icfg, noise) if icfg.rank else np.zeros((antennas, 0))
    pilots = dmrs_pilots(rng, layers)
    h_hat, residual = ls_estimate(dmrs_observation(rng, h, pilots, noise, g, icfg), pilots)
    count = data_symbols * DMRS_RES
    qm = lay.QM[mod]
    bits = rng.integers(0, 2, count * layers * qm)
    x = chan.modulate(bits, mod).reshape(count, layers)
    y = x @ h.T + np.sqrt(np.asarray(noise) / 2)[None, :] * (
        rng.standard_normal((count, antennas)) + 1j * rng.standard_normal((count, antennas)))
    if icfg.on_data and icfg.rank:
        y = y + interferer_symbols(rng, icfg, count) @ g.T
    return h_hat, residual, y, bits.reshape(count, layers, qm), g


# INTERFERENCE OF A GENERATED SLOT
class SlotInterference:
    """Interferers and the DMRS estimator of one slot for the channel model's synthesis.

    residual_hook(update, prb, h_hat, residual) may replace the residual values [12, antennas]
    or return a Residual record. Records are kept in residuals[u][p].
    """

    def __init__(self, params, icfg, residual_hook=None):
        self.params = params
        self.icfg = icfg
        self.residual_hook = residual_hook
        self.residuals = [[None] * params.prbs for _ in range(2)]
        self.g = {}

    def _channel(self, rng, update, prb, noise):
        if (0, prb) not in self.g:
            g0 = interferer_channel(rng, self.icfg, noise) if self.icfg.rank else np.zeros((len(noise), 0))
            g1 = g0
            if self.icfg.rank:
                g1 = np.sqrt(1 - self.icfg.doppler) * g0 + np.sqrt(self.icfg.doppler) * interferer_channel(
                    rng, self.icfg, noise)
            self.g[(0, prb)], self.g[(1, prb)] = g0, g1
        return self.g[(update, prb)]

    def estimate(self, rng, cmd, update, h, noise, dead=()):
        """Least-squares estimate [antennas, layers] of the PRB's layers, zero elsewhere and on dead antennas."""
        layer_list = sorted(cmd.owner)
        g = self._channel(rng, update, cmd.prb, noise)
        pilots = dmrs_pilots(rng, len(layer_list))
        h_hat, residual = ls_estimate(dmrs_observation(rng, h[:, layer_list], pilots, noise, g, self.icfg), pilots)
        full = np.zeros_like(h)
        full[:, layer_list] = h_hat
        full[list(dead), :] = 0
        record = residual
        if self.residual_hook is not None:
            record = self.residual_hook(update, cmd.prb, full, residual)
        self.residuals[update][cmd.prb] = record if isinstance(record, Residual) else Residual(self.params, record)
        return full

    def data(self, rng, update, prb):
        """Interference on the 12 REs of one data symbol [12, antennas]."""
        g = self.g[(update, prb)]
        if not (self.icfg.on_data and self.icfg.rank):
            return np.zeros((DMRS_RES, g.shape[0]), complex)
        return interferer_symbols(rng, self.icfg, DMRS_RES) @ g.T


# SLOT SYNTHESIS
class IrcSignal(chan.SlotSignal):
    def __init__(self):
        super().__init__()
        self.g_true = {}


def _data_grid(params, slot, result, rng, signal):
    grid = np.zeros((lay.SYMBOLS, params.prbs, DMRS_RES, params.layers), complex)
    for index, alloc in lay.active_allocs(slot, result):
        bits = rng.integers(0, 2, lay.llr_count(alloc))
        signal.bits[index] = bits
        symbols = chan.modulate(bits, alloc.mod)
        for j, symbol in enumerate(lay.data_symbols(alloc.bitmap)):
            if alloc.tp:
                size = DMRS_RES * alloc.nprb
                freq = np.fft.fft(symbols[j * size:(j + 1) * size]) / np.sqrt(size)
                for offset in range(alloc.nprb):
                    grid[symbol, alloc.p0 + offset, :, alloc.layers[0]] = freq[offset * 12:(offset + 1) * 12]
                continue
            for offset in range(alloc.nprb):
                start = (j * alloc.nprb + offset) * DMRS_RES * alloc.nu
                block = chan.layer_map(symbols[start:start + DMRS_RES * alloc.nu], alloc.nu)
                for position, layer in enumerate(alloc.layers[:alloc.nu]):
                    grid[symbol, alloc.p0 + offset, :, layer] = block[position]
    return grid


def synthesize(params, slot, result, cfg, icfg, rng):
    """Samples, estimate records and residual records of one slot, with the interferers on every symbol.

    The estimator fits only the PRB's layers and writes zero columns for the others.
    """
    na, nl, npr = params.antennas, params.layers, params.prbs
    signal = IrcSignal()
    grid = _data_grid(params, slot, result, rng, signal)
    front = chan.FrontEnd(params, rng)
    estimates = [[None] * npr for _ in range(2)]
    residuals = [[None] * npr for _ in range(2)]
    for cmd in lay.prb_schedule(slot, result):
        p = cmd.prb
        layer_list = sorted(cmd.owner)
        spread = np.exp(rng.uniform(-np.log(cfg.noise_spread), np.log(cfg.noise_spread), na))
        noise = cfg.noise_var * spread
        signal.noise[p] = noise
        amplitude = np.sqrt(noise * 10 ** (cfg.snr_db / 10))
        h0 = chan._channel(rng, cfg, na, nl)
        h1 = np.sqrt(1 - cfg.doppler) * h0 + np.sqrt(cfg.doppler) * chan._channel(rng, cfg, na, nl)
        g0 = interferer_channel(rng, icfg, noise)
        g1 = np.sqrt(1 - icfg.doppler) * g0 + np.sqrt(icfg.doppler) * interferer_channel(rng, icfg, noise)

        # estimates and residuals per update
        for update, (h, g) in enumerate(((h0, g0), (h1, g1))):
            h = amplitude[:, None] * h
            signal.h_true[(update, p)] = h
            signal.g_true[(update, p)] = g
            if not (cmd.upd_mask >> update) & 1:
                continue
            pilots = dmrs_pilots(rng, len(layer_list))
            y = dmrs_observation(rng, h[:, layer_list], pilots, noise, g, icfg)
            h_hat, residual = ls_estimate(y, pilots)
            full = np.zeros((na, nl), complex)
            full[:, layer_list] = h_hat
            estimates[update][p] = chan.Estimate(params, full, noise)
            residuals[update][p] = Residual(params, residual)

        # data symbols
        for symbol in lay.data_symbols(cmd.sym_map):
            update = lay.update_of_symbol(slot, symbol)
            y = grid[symbol, p] @ signal.h_true[(update, p)].T
            y += np.sqrt(noise / 2)[None, :] * (rng.standard_normal((12, na)) + 1j * rng.standard_normal((12, na)))
            if icfg.on_data and icfg.rank:
                y += interferer_symbols(rng, icfg, DMRS_RES) @ signal.g_true[(update, p)].T
            front.write(symbol, p, y)
    return front, estimates, residuals, signal
