from dataclasses import dataclass

import numpy as np

import cm_channel as chan
import cm_float as flt
import cm_int as ci
import cm_interference as itf

GROUPS_MAX = 12


# VIRTUAL COLUMN COUNT
def virtual_columns(k_max, gamma, layer_count, prb_layers):
    """K_p of one PRB from the descriptor's K_max and gamma, NL and the PRB's layer count."""
    if gamma == 0 or k_max == 0:
        return 0
    return max(min(k_max, layer_count - prb_layers, GROUPS_MAX), 0)


# RESIDUAL GROUPS
def group_sums(residual, groups):
    """u_g = sum of the residual REs s with s mod K = g, as columns [antennas, K]."""
    residual = np.asarray(residual)
    u = np.zeros((residual.shape[1], groups), complex)
    for s in range(residual.shape[0]):
        u[:, s % groups] += residual[s]
    return u


def virtual_channel(residual, gamma, groups):
    """V = sqrt(gamma / 12) [u_0 ... u_K-1] in whitened units."""
    if groups == 0:
        return np.zeros((np.shape(residual)[1], 0), complex)
    return np.sqrt(gamma / 12) * group_sums(residual, groups)


def covariance(residual, gamma, groups):
    """R = I + gamma S_K with S_K = (1/12) sum_g u_g u_g^H."""
    antennas = np.shape(residual)[1]
    if groups == 0:
        return np.eye(antennas, dtype=complex)
    u = group_sums(residual, groups)
    return np.eye(antennas) + gamma * (u @ u.conj().T) / 12


# COVARIANCE FORM
def irc_covariance(hw, residual, gamma, groups):
    """W = H^H (H H^H + R)^-1, mu_k = w_k^H h_k and SINR_k = h_k^H (H_-k H_-k^H + R)^-1 h_k."""
    r = covariance(residual, gamma, groups)
    layers = hw.shape[1]
    total = hw @ hw.conj().T + r
    w = np.linalg.solve(total, hw).conj().T
    mu = np.real(np.sum(w * hw.T, axis=1))
    sinr = np.empty(layers)
    for k in range(layers):
        others = np.delete(hw, k, axis=1)
        column = hw[:, k]
        sinr[k] = np.real(column.conj() @ np.linalg.solve(others @ others.conj().T + r, column))
    return dict(w=w, mu=mu, sinr=sinr, r=r)


# AUGMENTED FORM
def cholesky_columns(a):
    """Lower Cholesky factor, one column at a time in index order, so that a leading block never sees later columns."""
    n = a.shape[0]
    work = np.array(a, complex)
    factor = np.zeros((n, n), complex)
    for k in range(n):
        pivot = np.sqrt(np.real(work[k, k]))
        factor[k, k] = pivot
        factor[k + 1:, k] = work[k + 1:, k] / pivot
        for j in range(k + 1, n):
            work[j:, j] = work[j:, j] - factor[j:, k] * np.conj(factor[j, k])
    return factor


def solve_columns(factor, columns):
    """A^-1 B from the Cholesky factor, by forward and back substitution in index order."""
    n = factor.shape[0]
    v = np.array(columns, complex)
    for k in range(n):
        v[k] = v[k] / factor[k, k]
        for i in range(k + 1, n):
            v[i] = v[i] - factor[i, k] * v[k]
    for k in range(n - 1, -1, -1):
        v[k] = v[k] / factor[k, k]
        for i in range(k):
            v[i] = v[i] - np.conj(factor[k, i]) * v[k]
    return v


def irc_augmented(hw, residual, gamma, groups, load=None):
    """MMSE of H_a = [H, V] with unit loading, layers first and the virtual columns last.

    Returns the layers' rows of A^-1 H_a^H, mu_k = 1 - [A^-1]_kk, SINR and the whole A^-1.
    load replaces the unit loading per column, as the pivot guard raises it, and the SINR
    then follows the solve numerics.
    """
    layers = hw.shape[1]
    v = virtual_channel(residual, gamma, groups)
    augmented = np.concatenate([hw, v], axis=1)
    n = augmented.shape[1]

    # Build A block by block so that the layers' block is the same product as without IRC.
    a = np.zeros((n, n), complex)
    a[:layers, :layers] = hw.conj().T @ hw
    a[layers:, :layers] = v.conj().T @ hw
    a[:layers, layers:] = a[layers:, :layers].conj().T
    a[layers:, layers:] = v.conj().T @ v
    if load is None:
        a = a + np.eye(n)
    else:
        a = a + np.diag(np.asarray(load, float))
    factor = cholesky_columns(a)
    inverse = solve_columns(factor, np.eye(n, dtype=complex))
    w = solve_columns(factor, augmented.conj().T)
    if load is None:
        mu = 1 - np.real(np.diag(inverse))
        sinr = mu / (1 - mu)
    else:
        _, mu, sinr, _ = flt.mmse(augmented, load)
    return dict(w=w[:layers], mu=mu[:layers], sinr=sinr[:layers], a_inv=inverse)


# DETECTION
def post_sinr(w, hw, covariance_true):
    """SINR of every layer of a linear filter under the true interference-plus-noise covariance."""
    gain = w @ hw
    signal = np.abs(np.diag(gain)) ** 2
    leak = np.sum(np.abs(gain) ** 2, axis=1) - signal
    noise = np.real(np.einsum("ka,ab,kb->k", w, covariance_true, w.conj()))
    return signal / (leak + noise)


def detect(y, filt, mod):
    """Max-log LLRs [REs, layers, Qm] of whitened data REs [REs, antennas] through one filter."""
    z = y @ filt["w"].T / filt["mu"][None, :]
    return np.stack([flt.maxlog(z[:, k], filt["sinr"][k], mod) for k in range(z.shape[1])], axis=1)


# POWER CHECK
def expected_power(hw, with_data, residual, live):
    """Expected whitened power of one RE: sum of G_kk over the layers with data plus max(N_live, P_res).

    residual is None where no residual record was read, which makes P_res zero.
    """
    live = np.asarray(live, bool)
    signal = float(np.sum(np.abs(hw[live][:, list(with_data)]) ** 2))
    floor = float(np.sum(live))
    if residual is None:
        return signal + floor
    return signal + max(floor, float(np.sum(np.abs(residual[:, live]) ** 2)) / 12)


# UNCODED BER OF IRC AGAINST MMSE
def ber_comparison(rng, prbs, snr_db, mod, icfg, k_max, gamma=1.0, layers=8, antennas=64, layer_count=16,
                   data_symbols=12, channel="rayleigh"):
    """Bit errors per PRB [prbs, 2] of MMSE and IRC on the same LS estimates, and the bit count per PRB."""
    groups = virtual_columns(k_max, gamma, layer_count, layers)
    noise = np.ones(antennas)
    errors = np.zeros((prbs, 2))
    bits_per_prb = 0
    for p in range(prbs):
        if channel == "correlated":
            h = chan.correlated(rng, antennas, layers)
        else:
            h = chan.rayleigh(rng, antennas, layers)
        h = np.sqrt(10 ** (snr_db / 10)) * h
        h_hat, residual, y, bits, _ = itf.prb_trial(rng, h, noise, icfg, data_symbols, mod)
        for column, filt in enumerate((irc_augmented(h_hat, residual, gamma, 0),
                                       irc_augmented(h_hat, residual, gamma, groups))):
            llr = detect(y, filt, mod)
            errors[p, column] = flt.ber(llr.reshape(-1), bits.reshape(-1)) * bits.size
        bits_per_prb = bits.size
    return errors, bits_per_prb


def ber_interval(errors, bits_per_prb):
    """BER and the half-width of its 95% interval from the spread of the per-PRB error counts."""
    rate = errors / bits_per_prb
    return float(np.mean(rate)), float(1.96 * np.std(rate, ddof=1) / np.sqrt(len(rate)))


# ACCURACY CASES
def record_case(rng, params, layers, icfg, snr_db, channel="rayleigh", noise_var=65536.0, spread=2.0):
    """Estimate and residual records of one PRB in sample units, with the PRB's layers in the first columns."""
    antennas = params.antennas
    noise = noise_var * np.exp(rng.uniform(-np.log(spread), np.log(spread), antennas))
    if channel == "correlated":
        h = chan.correlated(rng, antennas, layers)
    else:
        h = chan.rayleigh(rng, antennas, layers)
    h = np.sqrt(noise * 10 ** (snr_db / 10))[:, None] * h
    g = itf.interferer_channel(rng, icfg, noise)
    pilots = itf.dmrs_pilots(rng, layers)
    h_hat, residual = itf.ls_estimate(itf.dmrs_observation(rng, h, pilots, noise, g, icfg), pilots)
    full = np.zeros((antennas, params.layers), complex)
    full[:, :layers] = h_hat
    return chan.Estimate(params, full, noise), itf.Residual(params, residual)


def double_reference(estimate, residual, layer_list, gamma, groups, floor_code=1, load=None, live=None):
    """IRC filter of the double model on the records as written, whitened by the coded noise."""
    sigma = np.sqrt(estimate.noise_values(floor_code))
    hw = estimate.h_value()[:, layer_list] / sigma[:, None]
    ew = residual.value() / sigma[None, :]
    if live is not None:
        hw[~live] = 0
        ew[:, ~live] = 0
    return irc_augmented(hw, ew, gamma, groups, load)


# DESCRIPTOR FIELDS
HEADER_OFFSET = 48  # word 12


def header_bytes(residual_base, k_max, gamma_code):
    """Descriptor words 12 to 14."""
    word14 = (k_max & 0xF) | ((gamma_code & 0xFFFF) << 16)
    return (residual_base & ((1 << 40) - 1)).to_bytes(8, "little") + word14.to_bytes(4, "little")


def decode_header(desc):
    """(residual_base, K_max, gamma code) from a descriptor."""
    base = int.from_bytes(desc[HEADER_OFFSET:HEADER_OFFSET + 8], "little") & ((1 << 40) - 1)
    word14 = int.from_bytes(desc[HEADER_OFFSET + 8:HEADER_OFFSET + 12], "little")
    return base, word14 & 0xF, word14 >> 16


def header_fault(residual_base, k_max, gamma_code):
    """Invalid IRC header field, checked only with IRC on."""
    if k_max == 0 or gamma_code == 0:
        return False
    return k_max > GROUPS_MAX or residual_base & 0x3F != 0


# SLOT CONSTANTS
def gamma_scale(code):
    """(gm, gexp) with sqrt(gamma / 12) ~ gm 2^gexp for the UQ4.12 gamma code, (0, 0) for code 0."""
    if code == 0:
        return 0, 0
    s, f = ci.rsqrt(3 * code)
    t = code * s
    b = ci.msb(t)
    return min(ci.rhu(t, b - 15), 65535), b - 39 - f // 2


def gamma_value(code):
    return code / 4096


# VIRTUAL COLUMNS
def bit_length(values):
    """bitlen of every element of a non-negative int64 array below 2^53."""
    return np.frexp(np.asarray(values, np.float64))[1].astype(np.int64)


def cond_residual(res_re, res_im, res_exp, hset, groups, gm, gexp):
    """Virtual column mantissas [antennas, K, 2] and exponents of one residual record."""
    live = hset.live
    m = np.stack([np.asarray(res_re, np.int64), np.asarray(res_im, np.int64)], axis=-1)  # [12, antennas, 2]
    u = np.stack([m[g::groups].sum(axis=0) for g in range(groups)])  # [K, antennas, 2]
    rv = (np.array(hset.r, np.int64) * gm + (1 << 15)) >> 16
    xv = np.asarray(res_exp, np.int64) + np.array(hset.c, np.int64) + gexp + 16
    pv = u * rv[None, :, None]
    peak = np.max(np.abs(pv), axis=-1)
    length = bit_length(peak) + xv[None, :]
    valid = live[None, :] & (peak != 0)
    dexp = [max(int(length[g, valid[g]].max()), -4) if valid[g].any() else 0 for g in range(groups)]
    shift = np.array(dexp, np.int64)[:, None] - xv[None, :] - 15
    q = np.clip(ci.np_rnd(pv, shift[..., None]), -32767, 32767) * live[None, :, None]
    return np.transpose(q, (1, 0, 2)), dexp


def residual_power(res_re, res_im, res_exp, hset):
    """Value of P_res in UQ.8 noise units over the live antennas, kept to a 30-bit mantissa."""
    x = np.asarray(res_exp, np.int64) + np.array(hset.c, np.int64)
    r = np.array(hset.r, np.int64)
    pI = np.asarray(res_re, np.int64) * r[None, :]
    pQ = np.asarray(res_im, np.int64) * r[None, :]
    xs = np.broadcast_to(x[None, :], pI.shape)
    vI = np.clip(ci.np_rnd(pI, -(xs + 8)), -32767, 32767)
    vQ = np.clip(ci.np_rnd(pQ, -(xs + 8)), -32767, 32767)
    wr = ci.entry_energy(pI, pQ, xs, vI, vQ)
    live = np.asarray(hset.live, bool)
    total = sum(int(w) for w in wr[:, live].ravel())
    return ci.fl_value(ci.rhu(total * 2731, 23), 30)


def expected_power_int(hset, layers_with_data, p_res):
    return ci.expected_power(hset, layers_with_data, p_res)


def residual_power_report(p_res, hset, read):
    live = int(hset.live.sum())
    if not read or live == 0:
        return 0
    return min(256 * p_res // live, (1 << 32) - 1)


# GRAM OF A POSITION SET
VIRTUAL_DEXP_MAX = 10  # loading clamp of virtual positions


def gram(pset, prb_layers, kv):
    """Loaded Gram matrix of a position set, with the virtual positions' own loading clamp."""
    AI, AQ, load = ci.gram(pset)
    for k in range(prb_layers, prb_layers + kv):
        wide = 1 << (22 - 2 * ci.sat(pset.dexp[k], -4, VIRTUAL_DEXP_MAX))
        AI[k][k] += wide - load[k]
        load[k] = wide
    return AI, AQ, load


# POSITIONS
def position_set(hset, virtual_q, virtual_dexp):
    """H~ set in position order: the mask's layers ascending, then the virtual columns, then zero columns."""
    nl = len(hset.dexp)
    layers = [k for k in range(nl) if (hset.layer_mask >> k) & 1]
    count = len(layers) + len(virtual_dexp)
    q = np.zeros_like(hset.q)
    q[:, :len(layers)] = hset.q[:, layers]
    q[:, len(layers):count] = virtual_q
    dexp = [hset.dexp[k] for k in layers] + list(virtual_dexp) + [0] * (nl - count)
    cmap = layers + [0] * (nl - len(layers))
    return ci.HSet(q, dexp, (1 << count) - 1, False, hset.live, hset.dead, hset.floored, hset.r, hset.c,
                   [0] * nl), cmap


def layer_wset(wpos, factor, cmap, prb_layers, kv):
    """W rows and scalars moved from positions to the layers' own rows, zero for layers outside the mask."""
    nl, na = wpos.w.shape[:2]
    w = np.zeros((nl, na, 2), np.int64)
    fields = {name: [0] * nl for name in ("wexp", "mu", "var", "sinr", "unb", "uexp", "llr_mult", "llr_shift")}
    guard_drop = 0
    # Layers outside the mask have a zero LLR multiplier, so the scale rule drops them as in the base set.
    drop = (1 << nl) - 1
    for k in range(prb_layers):
        layer = cmap[k]
        w[layer] = wpos.w[k]
        for name, values in fields.items():
            values[layer] = getattr(wpos, name)[k]
        guard_drop |= ((factor.drop >> k) & 1) << layer
        drop &= ~(1 << layer)
        drop |= ((wpos.drop >> k) & 1) << layer
    dropped_virtual = bin((factor.drop >> prb_layers) & ((1 << kv) - 1)).count("1")
    wset = ci.WSet(w, fields["wexp"], fields["mu"], fields["var"], fields["sinr"], fields["unb"], fields["uexp"],
                   fields["llr_mult"], fields["llr_shift"], drop, False, passes=wpos.passes, load=list(wpos.load),
                   guard_drop=guard_drop)
    return wset, dropped_virtual


@dataclass
class IrcSet:
    hset: ci.HSet  # base set, by layer
    pset: ci.HSet  # position set, None with kv = 0
    factor: ci.Factor
    wpos: ci.WSet  # by position
    wset: ci.WSet  # by layer
    cmap: list
    kv: int
    kp: int
    fb: bool
    p_res: int
    pa: int
    dropped_virtual: int
    read: bool = False  # a residual record was read without error


def w_path(est, residual, layer_mask, hc, mods, kp, gm, gexp, dead_thresh=0x100, floor_code=1, erased=False,
           fallback=False):
    """cm_cond with the residual record, cm_gram, cm_chol and cm_solve of one estimate record and update."""
    hset = ci.cond_estimate(est.re, est.im, est.exp, est.codes, layer_mask, hc, dead_thresh, floor_code, erased)
    read = kp > 0 and not erased and not fallback
    virtual_q = virtual_dexp = None
    p_res = 0
    if read:
        virtual_q, virtual_dexp = cond_residual(residual.re, residual.im, residual.exp, hset, kp, gm, gexp)
        p_res = residual_power(residual.re, residual.im, residual.exp, hset)
    pa = residual_power_report(p_res, hset, read)

    # Virtual columns that are all zero after the scale and alignment leave the set without
    # any, so it takes the base order and the base reciprocal and equals MMSE-IRC off.
    if not read or not virtual_q.any():
        AI, AQ, load = ci.gram(hset)
        factor = ci.cholesky(AI, AQ, load, erased)
        wset = ci.solve(hset, factor, mods)
        return IrcSet(hset, None, factor, wset, wset, list(range(len(hset.dexp))), 0, kp, fallback, p_res, pa, 0,
                      read)

    kv = kp
    pset, cmap = position_set(hset, virtual_q, virtual_dexp)
    prb_layers = bin(layer_mask).count("1")
    mods_pos = [mods[cmap[k]] if k < prb_layers else None for k in range(len(cmap))]
    AI, AQ, load = gram(pset, prb_layers, kv)
    factor = ci.cholesky(AI, AQ, load, wide=True)
    wpos = ci.solve(pset, factor, mods_pos)
    wset, dropped = layer_wset(wpos, factor, cmap, prb_layers, kv)
    return IrcSet(hset, pset, factor, wpos, wset, cmap, kv, kp, fallback, p_res, pa, dropped, read)


# DATA SYMBOLS OF ONE PRB
def sample_blocks(y):
    """Front-end mantissas and exponents of data REs [symbols * 12, antennas], one block per symbol."""
    blocks = []
    for start in range(0, y.shape[0], itf.DMRS_RES):
        block = y[start:start + itf.DMRS_RES]
        exponent = chan.block_exponent(block, axis=0)
        re, im = chan.quantize(block, exponent[None, :])
        blocks.append((re, im, exponent))
    return blocks


def llr_bytes_int(irc_set, blocks, layer_list, mods, burst_thresh=0x2000, evm_thresh=0x4000):
    """LLR bytes [REs, layers, Qm] of the PRB's layers, and the count of power bursts flagged."""
    wset, hset = irc_set.wset, irc_set.hset
    out, bursts = [], 0
    for re, im, exponent in blocks:
        s, sexp = ci.cond_samples(re, im, exponent, hset)
        x = ci.combine(wset, s, sexp)
        burst = ci.power_burst(s, sexp, expected_power_int(hset, layer_list, irc_set.p_res), burst_thresh)
        bursts += int(burst)
        symbol = []
        for layer in layer_list:
            mult, shift = wset.llr_mult[layer], wset.llr_shift[layer]
            fired = ci.distance_burst(x[:, layer], mods[layer], np.arange(12), mult, shift, evm_thresh)
            d = ci.distances(x[:, layer], mods[layer], np.arange(12))
            symbol.append(ci.requantize(d, mult, shift, burst or fired)[0])
        out.append(np.stack(symbol, axis=1))
    return np.concatenate(out), bursts


def llr_double(filt, blocks, sigma, mod):
    """Double-precision LLRs [REs, layers, Qm] of the same samples."""
    y = np.concatenate([(re + 1j * im) * 2.0 ** exponent[None, :] for re, im, exponent in blocks])
    return detect(y / sigma[None, :], filt, mod)


# INTEGER AGAINST DOUBLE
def applied_loading(irc_set):
    """Loading of every used position in noise units, as the Gram loading and the pivot guard left it."""
    pset = irc_set.pset
    used = bin(pset.layer_mask).count("1")
    return [irc_set.factor.load[k] * 2.0 ** (2 * pset.dexp[k] - 22) for k in range(used)]


def sinr_gap(rng, params, layers, icfg, snr_db, k_max, gamma_code, channel="rayleigh", applied=False):
    """Largest per-layer SINR gap in dB of the integer model against the double model, and the set.

    With applied set, the double model takes the integer set's loading instead of the unit loading.
    """
    groups = virtual_columns(k_max, gamma_code, params.layers, layers)
    gm, gexp = gamma_scale(gamma_code)
    est, res = record_case(rng, params, layers, icfg, snr_db, channel)
    out = w_path(est, res, (1 << layers) - 1, np.zeros(params.antennas, bool), [None] * params.layers, groups,
                 gm, gexp)
    load = applied_loading(out) if applied and out.kv else None
    ref = double_reference(est, res, list(range(layers)), gamma_value(gamma_code), groups, load=load,
                           live=out.hset.live)
    gaps = [abs(10 * np.log10(ci.sinr_value(max(out.wset.sinr[k], 1)) / ref["sinr"][k])) for k in range(layers)]
    return max(gaps), out


def ber_pair(rng, params, prbs, layers, mod, icfg, snr_db, k_max, gamma_code, channel="rayleigh", data_symbols=12):
    """Bit errors of the integer LLR bytes and of the double LLRs on the same REs, the bit count and the bursts."""
    groups = virtual_columns(k_max, gamma_code, params.layers, layers)
    gm, gexp = gamma_scale(gamma_code)
    antennas = params.antennas
    mods = [mod] * params.layers
    errors = np.zeros(2)
    total = bursts = 0
    for _ in range(prbs):
        noise = 65536.0 * np.exp(rng.uniform(-np.log(2), np.log(2), antennas))
        h = chan.correlated(rng, antennas, layers) if channel == "correlated" else chan.rayleigh(rng, antennas, layers)
        h = np.sqrt(noise * 10 ** (snr_db / 10))[:, None] * h
        h_hat, residual, y, bits, _ = itf.prb_trial(rng, h, noise, icfg, data_symbols, mod)
        full = np.zeros((antennas, params.layers), complex)
        full[:, :layers] = h_hat
        est, res = chan.Estimate(params, full, noise), itf.Residual(params, residual)
        out = w_path(est, res, (1 << layers) - 1, np.zeros(antennas, bool), mods, groups, gm, gexp)
        blocks = sample_blocks(y)
        integer, count = llr_bytes_int(out, blocks, list(range(layers)), mods)
        ref = double_reference(est, res, list(range(layers)), gamma_value(gamma_code), groups, live=out.hset.live)
        double = llr_double(ref, blocks, np.sqrt(est.noise_values()), mod)
        errors += [flt.ber(values.reshape(-1), bits.reshape(-1)) * bits.size for values in (integer, double)]
        total += bits.size
        bursts += count
    return errors, total, bursts


# SLOT HOOK
def set_builder(residuals, k_max, gamma_code, fallback=()):
    """Builder of the W sets of an IRC slot for the integer slot model.

    residuals[u][p] are the residual records and fallback holds the PRBs whose residual read failed.
    """
    gm, gexp = gamma_scale(gamma_code if k_max else 0)

    def build(inputs, cmd, update, hc, mods, erased):
        kp = virtual_columns(k_max, gamma_code, inputs.params.layers, bin(cmd.layer_mask).count("1"))
        fell_back = kp > 0 and cmd.prb in fallback
        return w_path(inputs.estimates[update][cmd.prb], residuals[update][cmd.prb], cmd.layer_mask, hc, mods, kp,
                      gm, gexp, inputs.cfg["dead_thresh"], inputs.cfg["noise_floor"], erased, fell_back)

    return build
