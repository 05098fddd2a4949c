import numpy as np

import cm_channel as chan
import cm_layout as lay


# MMSE
def mmse(hw, load=None):
    """W, mu, SINR and A^-1 for whitened H (antennas x layers) and per-layer loading."""
    layers = hw.shape[1]
    load = np.ones(layers) if load is None else np.asarray(load, float)
    gram = hw.conj().T @ hw
    a_inv = np.linalg.inv(gram + np.diag(load))
    w = a_inv @ hw.conj().T
    diag = np.real(np.diag(a_inv))
    mu = 1 - load * diag
    interference = np.array([np.sum(np.delete(load ** 2 * np.abs(a_inv[k]) ** 2, k)) for k in range(layers)])
    noise = diag - np.abs(a_inv) ** 2 @ load
    sinr = mu ** 2 / np.maximum(interference + noise, 1e-300)
    return w, mu, sinr, a_inv


# MAX-LOG DEMAPPING
def derotate(x, mod, index):
    if mod == lay.MOD_PI2BPSK:
        return x * (1j ** (-(np.asarray(index) % 2)))
    return x


def maxlog(x, sinr, mod, index=None):
    """Natural-log LLRs [symbols, Qm]; positive favours bit 0."""
    x = np.atleast_1d(np.asarray(x, complex))
    if index is None:
        index = np.arange(len(x))
    x = derotate(x, mod, index)
    points, labels = chan.constellation(mod)
    points = points / np.sqrt(lay.NORM[mod])
    dist = np.abs(x[:, None] - points[None, :]) ** 2
    out = np.empty((len(x), labels.shape[1]))
    for bit in range(labels.shape[1]):
        d1 = np.min(dist[:, labels[:, bit] == 1], axis=1)
        d0 = np.min(dist[:, labels[:, bit] == 0], axis=1)
        out[:, bit] = d1 - d0
    return np.asarray(sinr)[..., None] * out if np.ndim(sinr) else sinr * out


def llr_bytes(llr, shift=0):
    """Output bytes: round half up of 4 LLR, divided by 2^shift for de-weighting, saturated."""
    value = np.floor(4 * np.asarray(llr) / 2 ** shift + 0.5)
    return np.clip(value, -127, 127).astype(np.int64)


# SLOT MODEL
class SlotInputs:
    """Everything the block reads for one slot, as values."""

    def __init__(self, params, slot, front, estimates, health=0, cfg=None, erased=()):
        self.params = params
        self.slot = slot
        self.front = front
        self.estimates = estimates  # estimates[u][p]
        self.health = health
        self.cfg = dict(clip_thresh=0x10, dead_thresh=0x100, noise_floor=1)
        self.cfg.update(cfg or {})
        self.erased = set(erased)


def clip_counts(inputs, prb, sym_map):
    front = inputs.front
    counts = np.zeros(inputs.params.antennas, int)
    for symbol in lay.data_symbols(sym_map):
        for comp in (front.re[symbol, prb], front.im[symbol, prb]):
            counts += np.sum((comp == chan.FULL_SCALE) | (comp == -chan.FULL_SCALE - 1), axis=0)
    return counts


def antenna_masks(inputs, prb, sym_map, update, layer_list):
    """Health, clip and dead-energy masks of one PRB as boolean arrays."""
    na = inputs.params.antennas
    health = np.array([(inputs.health >> a) & 1 for a in range(na)], bool)
    clip = clip_counts(inputs, prb, sym_map) >= inputs.cfg["clip_thresh"]
    est = inputs.estimates[update][prb]
    noise = est.noise_values(inputs.cfg["noise_floor"])
    h = est.h_value()[:, layer_list]
    energy = np.sum(np.abs(h) ** 2, axis=1) / noise
    dead = energy < inputs.cfg["dead_thresh"] / 65536.0
    return health, clip, dead


def detect_prb(inputs, cmd, update, layer_list, known_mask=None):
    """MMSE filter of one PRB and update over layer_list (all layers of the PRB)."""
    est = inputs.estimates[update][cmd.prb]
    noise = est.noise_values(inputs.cfg["noise_floor"])
    health, clip, dead = antenna_masks(inputs, cmd.prb, cmd.sym_map, update, layer_list)
    live = ~(health | clip | dead) if known_mask is None else ~known_mask
    sigma = np.sqrt(noise)
    hw = est.h_value()[:, layer_list] / sigma[:, None]
    hw[~live] = 0
    w, mu, sinr, _ = mmse(hw)
    return dict(w=w, mu=mu, sinr=sinr, sigma=sigma, live=live, masks=(health, clip, dead))


def run_slot(inputs, result, noise_override=None, deweight=None, known_mask=None):
    """Double-precision LLRs of every active allocation, in codeword order.

    noise_override maps (symbol, prb) to an extra noise variance factor per antenna that the
    detector is told about (perfect fault knowledge), deweight is a set of (symbol, prb) whose
    LLRs are divided by 8.
    """
    params, slot = inputs.params, inputs.slot
    commands = lay.prb_schedule(slot, result)
    llrs = {}
    soft = {}
    stats = {}
    for index, alloc in lay.active_allocs(slot, result):
        llrs[index] = np.zeros(lay.llr_count(alloc), np.int64)
        soft[index] = np.zeros(lay.llr_count(alloc))
        stats[index] = dict(sinr=[], mu=[])
    tp_store = {}
    for cmd in commands:
        layer_list = sorted(cmd.owner)
        filters = {}
        for update in range(2):
            if (cmd.upd_mask >> update) & 1:
                filters[update] = detect_prb(inputs, cmd, update, layer_list,
                                             None if known_mask is None else known_mask.get(cmd.prb))
        for index in sorted(set(cmd.owner.values())):
            alloc = inputs.slot.allocs[index]
            for update, filt in filters.items():
                if any(lay.update_of_symbol(slot, s) == update for s in lay.data_symbols(alloc.bitmap)):
                    columns = [layer_list.index(layer) for layer in alloc.layers[:alloc.nu]]
                    erased = cmd.prb in inputs.erased
                    stats[index]["sinr"].append(np.zeros(alloc.nu) if erased else filt["sinr"][columns])
                    stats[index]["mu"].append(np.zeros(alloc.nu) if erased else filt["mu"][columns])
        for j_union, symbol in enumerate(lay.data_symbols(cmd.sym_map)):
            update = lay.update_of_symbol(slot, symbol)
            filt = filters[update]
            y = inputs.front.value(symbol, cmd.prb) / filt["sigma"][None, :]
            if noise_override is not None and (symbol, cmd.prb) in noise_override:
                factor = noise_override[(symbol, cmd.prb)]
                est = inputs.estimates[update][cmd.prb]
                sigma = np.sqrt(est.noise_values(inputs.cfg["noise_floor"]) * factor)
                hw = est.h_value()[:, layer_list] / sigma[:, None]
                hw[~filt["live"]] = 0
                w, mu, sinr, _ = mmse(hw)
                y = inputs.front.value(symbol, cmd.prb) / sigma[None, :]
                filt = dict(filt, w=w, mu=mu, sinr=sinr)
            y = y * filt["live"][None, :]
            z = y @ filt["w"].T  # [12, layers], biased
            for index in sorted(set(cmd.owner.values())):
                alloc = slot.allocs[index]
                if not (alloc.bitmap >> symbol) & 1:
                    continue
                j = lay.data_symbols(alloc.bitmap).index(symbol)
                columns = [layer_list.index(layer) for layer in alloc.layers[:alloc.nu]]
                if alloc.tp:
                    mu, sinr = filt["mu"][columns[0]], filt["sinr"][columns[0]]
                    gone = cmd.prb in inputs.erased
                    tp_store.setdefault(index, {})[(j, cmd.prb)] = (
                        np.zeros(12) if gone else z[:, columns[0]], 0.0 if gone else mu,
                        0.0 if gone else mu * mu / max(sinr, 1e-300))
                    continue
                if cmd.prb in inputs.erased:
                    continue
                qm = lay.QM[alloc.mod]
                mu = filt["mu"][columns]
                x = z[:, columns] / np.where(mu > 0, mu, np.inf)[None, :]
                sinr = filt["sinr"][columns]
                # codeword symbol index for the pi/2-BPSK phase
                base = (j * alloc.nprb + cmd.prb - alloc.p0) * 12
                llr = np.stack([maxlog(x[:, c], sinr[c], alloc.mod, base + np.arange(12))
                                for c in range(alloc.nu)], axis=1)  # [12, nu, qm]
                shift = 3 if deweight is not None and (symbol, cmd.prb) in deweight else 0
                start = lay.chunk_address(alloc, j, cmd.prb) - alloc.llr_base
                flat = llr.reshape(-1)
                soft[index][start:start + flat.size] = flat
                llrs[index][start:start + flat.size] = llr_bytes(flat, shift)
    for index, chunks in tp_store.items():
        alloc = slot.allocs[index]
        size = 12 * alloc.nprb
        for j, symbol in enumerate(lay.data_symbols(alloc.bitmap)):
            prbs = range(alloc.p0, alloc.p0 + alloc.nprb)
            z = np.concatenate([chunks[(j, p)][0] for p in prbs])
            x = np.fft.ifft(z) * np.sqrt(size) / max(np.mean([chunks[(j, p)][1] for p in prbs]), 1e-300)
            sinr = chunk_sinr([chunks[(j, p)][1] for p in prbs], [chunks[(j, p)][2] for p in prbs])
            llr = maxlog(x, sinr, alloc.mod, np.arange(size)).reshape(-1)
            start = j * lay.chunk_bytes(alloc)
            soft[index][start:start + llr.size] = llr
            llrs[index][start:start + llr.size] = llr_bytes(llr)
    return llrs, soft, stats


def chunk_sinr(mu, var):
    """SINR after the IDFT from per-PRB gain and error variance, erased PRBs as zeros."""
    mu, var = np.asarray(mu, float), np.asarray(var, float)
    mu_avg = mu.mean()
    den = np.mean(var + mu * mu) - mu_avg * mu_avg
    if mu_avg == 0:
        return 0.0
    return mu_avg * mu_avg / den if den > 0 else np.inf


def ber(soft, bits):
    """Bit error rate from LLR signs, a zero LLR counting as half an error."""
    soft = np.asarray(soft)
    bits = np.asarray(bits)
    wrong = np.where(soft == 0, 0.5, ((soft < 0).astype(int) != bits).astype(float))
    return float(np.mean(wrong))
