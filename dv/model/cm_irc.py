import numpy as np

import cm_channel as chan
import cm_float as flt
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


def irc_augmented(hw, residual, gamma, groups):
    """MMSE of H_a = [H, V] with unit loading, layers first and the virtual columns last.

    Returns the layers' rows of A^-1 H_a^H, mu_k = 1 - [A^-1]_kk, SINR mu / (1 - mu) and the
    whole A^-1 for every column.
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
    a = a + np.eye(n)
    factor = cholesky_columns(a)
    inverse = solve_columns(factor, np.eye(n, dtype=complex))
    w = solve_columns(factor, augmented.conj().T)
    mu = 1 - np.real(np.diag(inverse))
    return dict(w=w[:layers], mu=mu[:layers], sinr=mu[:layers] / (1 - mu[:layers]), a_inv=inverse,
                w_virtual=w[layers:], mu_virtual=mu[layers:])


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


def double_reference(estimate, residual, layer_list, gamma, groups, floor_code=1):
    """IRC filter of the double model on the records as written, whitened by the coded noise."""
    sigma = np.sqrt(estimate.noise_values(floor_code))
    hw = estimate.h_value()[:, layer_list] / sigma[:, None]
    return irc_augmented(hw, residual.value() / sigma[None, :], gamma, groups)
