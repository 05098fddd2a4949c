import functools
import math
from dataclasses import dataclass, field

import numpy as np

import cm_layout as lay
import cm_tpd_model as tpd

# ROUNDING AND SATURATION
def rnd(z, n):
    """floor((z + 2^(n-1)) / 2^n) for n >= 1, exact z 2^-n for n <= 0."""
    if n >= 1:
        return (z + (1 << (n - 1))) >> n
    return z << (-n)


rhu = rnd


def sat(value, low, high):
    return min(max(value, low), high)


def sat_signed(value, width):
    return sat(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def usat(value, width):
    return sat(value, 0, (1 << width) - 1)


def sat16s(value):
    return sat(value, -32767, 32767)


def msb(value):
    return value.bit_length() - 1


def fl(z, n):
    """(mantissa, exponent) of z >= 0 kept to n mantissa bits, truncated."""
    t = max(0, int(z).bit_length() - n)
    return int(z) >> t, t


def fl_value(z, n):
    mant, t = fl(z, n)
    return mant << t


def np_rnd(z, n):
    """Vectorized rnd for int64 arrays with per-element shifts."""
    z = np.asarray(z, np.int64)
    n = np.broadcast_to(np.asarray(n, np.int64), z.shape)
    right = np.minimum(np.maximum(n, 1), 62)
    down = (z + (np.int64(1) << (right - 1))) >> right
    up = z << np.minimum(np.maximum(-n, 0), 62)
    return np.where(n >= 1, down, up)


# RECIPROCAL CELLS
TR = [(2 ** 27 + 513 + 2 * i) // (2 * (513 + 2 * i)) for i in range(256)]
TS = [(math.isqrt(2 ** 44 // ((257 + 2 * (i % 128)) * 2 ** (i // 128))) + 1) >> 1 for i in range(256)]


def _normalize(x):
    e = msb(x)
    fn = x << (23 - e) if e <= 23 else x >> (e - 23)
    return fn, e


def recip(x):
    """1/x ~ y 2^-(17 + e)."""
    fn, e = _normalize(x)
    y0 = TR[(fn >> 15) & 0xFF]
    u = rhu((1 << 36) - (fn >> 5) * y0, 17)
    return min(rhu(y0 * u, 18), 1 << 17), e


def recip_wide(x):
    """1/x ~ y 2^-(23 + e): the pivot stages' second Newton step on the release cell."""
    y1, e = recip(x)
    fn, _ = _normalize(x)
    u2 = (1 << 41) - fn * y1
    return min(rhu(y1 * u2, 34), 1 << 23), e


def rsqrt(x):
    """1/sqrt(x) ~ y 2^-(17 + floor(e/2))."""
    fn, e = _normalize(x)
    p = e % 2
    g = (fn << p) >> 5
    y0 = TS[p * 128 + ((fn >> 16) & 0x7F)]
    h = rhu(y0 * y0, 16)
    w = rhu(g * h, 18)
    z = 3 * (1 << 18) - w
    return min(rhu(y0 * z, 19), 1 << 17), e


# CONDITIONING
COND_SEED = {i: math.floor(2 ** 20 / math.sqrt(32 * i + 16) + 0.5) for i in range(16, 64)}


def noise_whitening(code, floor_code):
    """(r, c, floored) with 1/sqrt(M 4^E) ~ r 2^c for the code after the floor clamp."""
    floored = False
    if lay.noise_value(code) < lay.noise_value(floor_code):
        code = floor_code
        floored = True
    mant, expo = code & 0x7FF, (code >> 11) & 0x1F
    if mant == 0:
        mant, expo = 1, 0
        floored = True
    t = 0
    while mant * 4 ** t < 512:
        t += 1
    mn = mant * 4 ** t
    y0 = COND_SEED[mn >> 5]
    p = y0 * y0
    r = 3 * 2 ** 40 - mn * p
    y1 = (y0 * (r >> 16) + 2 ** 24) >> 25
    return y1, t - expo - 20, floored


def entry_energy(pI, pQ, x, vI, vQ):
    """Entry energies w2 in Q.16 as Python ints, from the products p, their shifts x and the Q.8 values v.

    Entries with L <= 7 keep vI^2 + vQ^2. Above that both part magnitudes are scaled to a
    15-bit mantissa for the larger one, truncated, and the shift f = L - 7 restores the scale.
    """
    peak = np.maximum(np.abs(pI), np.abs(pQ))
    bits = np.vectorize(lambda v: int(v).bit_length(), otypes=[np.int64])(peak) if peak.size else peak
    length = bits + x
    small = (peak == 0) | (length <= 7)
    up = np.clip(15 - bits, 0, 15)
    down = np.clip(bits - 15, 0, 16)
    aI = (np.abs(pI) << up) >> down
    aQ = (np.abs(pQ) << up) >> down
    base = np.where(small, vI * vI + vQ * vQ, aI * aI + aQ * aQ)
    shift = np.where(small, 0, 2 * (length - 7))
    if not shift.any():
        return base.astype(object)
    return np.frompyfunc(lambda w, n: int(w) << int(n), 2, 1)(base, shift)


@dataclass
class HSet:
    q: np.ndarray  # [antennas, layers] complex int as two int64 arrays stacked [.., 2]
    dexp: list
    layer_mask: int
    erased: bool
    live: np.ndarray
    dead: np.ndarray
    floored: np.ndarray
    r: list
    c: list
    nq: list


def cond_estimate(est_re, est_im, est_exp, codes, layer_mask, hc, dead_thresh, floor_code, erased=False):
    """One H~ set from an estimate record (arrays [layers, antennas]) and the hc mask."""
    nl, na = est_re.shape
    r, c, floored = zip(*(noise_whitening(code, floor_code) for code in codes))
    r = np.array(r, np.int64)
    c = np.array(c, np.int64)
    act = np.array([(layer_mask >> k) & 1 for k in range(nl)], bool)
    hc = np.asarray(hc, bool)
    if erased:
        zero = np.zeros((na, nl, 2), np.int64)
        return HSet(zero, [0] * nl, layer_mask, True, np.zeros(na, bool), np.zeros(na, bool),
                    np.array(floored), list(r), list(c), [0] * nl)
    pI = est_re.T.astype(np.int64) * r[:, None]  # [antennas, layers]
    pQ = est_im.T.astype(np.int64) * r[:, None]
    x = est_exp.T.astype(np.int64) + c[:, None]
    vI = np.clip(np_rnd(pI, -(x + 8)), -32767, 32767)
    vQ = np.clip(np_rnd(pQ, -(x + 8)), -32767, 32767)
    w2 = entry_energy(pI, pQ, x, vI, vQ)
    peak = np.maximum(np.abs(pI), np.abs(pQ))
    bits = np.array([[int(v).bit_length() for v in row] for row in peak], np.int64)
    length = bits + x
    energy = [sum(int(w2[a, k]) for k in range(nl) if act[k]) for a in range(na)]
    dead = (~hc) & np.array([e < dead_thresh for e in energy], bool)
    live = (~hc) & (~dead)
    norms = [sum(int(w2[a, k]) for a in range(na) if not hc[a]) for k in range(nl)]
    dexp = []
    for k in range(nl):
        if not act[k]:
            dexp.append(0)
            continue
        contributors = (~hc) & (peak[:, k] != 0)
        dexp.append(max(int(length[contributors, k].max()), -4) if contributors.any() else -4)
    dexp_arr = np.array(dexp, np.int64)
    shift = dexp_arr[None, :] - x - 15
    qI = np.clip(np_rnd(pI, shift), -32767, 32767)
    qQ = np.clip(np_rnd(pQ, shift), -32767, 32767)
    keep = act[None, :] & live[:, None]
    q = np.stack([np.where(keep, qI, 0), np.where(keep, qQ, 0)], axis=-1)
    nq = [fl_value((norms[k] + 128) >> 8, 30) if act[k] else 0 for k in range(nl)]
    return HSet(q, dexp, layer_mask, False, live, dead, np.array(floored), list(r), list(c), nq)


def cond_samples(mant_re, mant_im, exps, hset):
    """Whitened samples of one PRB-symbol: mantissas [12, antennas], exponents [antennas]."""
    live = hset.live
    y = np.asarray(exps, np.int64) + np.array(hset.c, np.int64)
    if not live.any():
        return np.zeros(mant_re.shape + (2,), np.int64), 0
    sexp = int(y[live].max()) + 16
    r = np.array(hset.r, np.int64)
    shift = sexp - y
    sI = np.clip(np_rnd(mant_re.astype(np.int64) * r[None, :], shift[None, :]), -32767, 32767)
    sQ = np.clip(np_rnd(mant_im.astype(np.int64) * r[None, :], shift[None, :]), -32767, 32767)
    s = np.stack([np.where(live[None, :], sI, 0), np.where(live[None, :], sQ, 0)], axis=-1)
    return s, sexp


def expected_power(hset, layers_with_data, p_res=0):
    """Expected power as cond_smp_epow carries it: em in bits [31:0] and ee in [37:32]."""
    total = sum(hset.nq[k] for k in layers_with_data) + max(256 * int(hset.live.sum()), p_res)
    em, ee = fl(total, 32)
    return em | (ee << 32)


def epow_value(epow):
    """Expected power in UQ.8 from the packed mantissa and exponent."""
    return (epow & 0xFFFFFFFF) << (epow >> 32)


# GRAM
def gram(hset):
    """Loaded Gram matrix as (AI, AQ) int lists [k][j] for j <= k, and the loading."""
    nl = len(hset.dexp)
    q = hset.q
    qc = q[..., 0] + 1j * 0  # placeholder to keep shapes obvious
    del qc
    qI, qQ = q[..., 0], q[..., 1]
    gI = qI.T @ qI + qQ.T @ qQ  # [k][j] = sum_a qI_ak qI_aj + qQ_ak qQ_aj
    gQ = qI.T @ qQ - qQ.T @ qI  # [k][j] = sum_a qI_ak qQ_aj - qQ_ak qI_aj
    load = []
    for k in range(nl):
        if (hset.layer_mask >> k) & 1 and not hset.erased:
            load.append(1 << (22 - 2 * sat(hset.dexp[k], -4, 7)))
        else:
            load.append(1 << 22)
    AI = [[0] * nl for _ in range(nl)]
    AQ = [[0] * nl for _ in range(nl)]
    for k in range(nl):
        for j in range(k + 1):
            AI[k][j] = (int(gI[k, j]) + 128) >> 8
            AQ[k][j] = (int(gQ[k, j]) + 128) >> 8 if j < k else 0
        AI[k][k] += load[k]
    return AI, AQ, load


# CHOLESKY
@dataclass
class Factor:
    lI: list
    lQ: list
    ldiag: list
    rdiag: list
    load: list
    drop: int
    passes: int


def chol_pass(AI, AQ, load0, load, wide=False):
    """One factor pass. wide selects the 24-bit pivot reciprocal of sets with virtual columns.

    The base reciprocal y1 with shift 17 + e equals y1 2^6 with shift 23 + e, so a set
    without virtual columns gets the base factor bit for bit.
    """
    n = len(AI)
    step = 23 if wide else 17
    aI = [[0] * n for _ in range(n)]
    aQ = [[0] * n for _ in range(n)]
    for i in range(n):
        for j in range(i):
            aI[i][j], aQ[i][j] = AI[i][j], AQ[i][j]
        aI[i][i] = sat_signed(AI[i][i] + load[i] - load0[i], 32)
    fails = 0
    lI = [[0] * n for _ in range(n)]
    lQ = [[0] * n for _ in range(n)]
    ldiag, rdiag = [0] * n, [0] * n
    for k in range(n):
        d = aI[k][k]
        if d < max(load[k] >> 1, 4):
            fails |= 1 << k
        x = max(d, 4)
        y, e = recip_wide(x) if wide else recip(x)
        s, f = rsqrt(x)
        h = f // 2
        ldiag[k] = rhu(x * s, 6 + h)
        rdiag[k] = s << (14 - h) if h <= 14 else rhu(s, h - 14)
        for i in range(k + 1, n):
            lI[i][k] = sat_signed(rhu(aI[i][k] * s, 6 + h), 32)
            lQ[i][k] = sat_signed(rhu(aQ[i][k] * s, 6 + h), 32)
        for j in range(k + 1, n):
            bI, bQ = aI[j][k], aQ[j][k]
            for i in range(j, n):
                xI, xQ = aI[i][k], aQ[i][k]
                pI = xI * bI + xQ * bQ
                pQ = xQ * bI - xI * bQ
                aI[i][j] = sat_signed(aI[i][j] - sat_signed(rhu(pI * y, step + e), 32), 32)
                aQ[i][j] = sat_signed(aQ[i][j] - sat_signed(rhu(pQ * y, step + e), 32), 32)
    return Factor(lI, lQ, ldiag, rdiag, list(load), 0, 1), fails


def guard_loads(AI):
    tr = sum(AI[k][k] for k in range(len(AI)))
    b = tr.bit_length()
    lam3 = (1 << max(b - 13, 0)) + (1 << 12)
    return lam3 >> 4, lam3


def cholesky(AI, AQ, load0, erased=False, wide=False):
    n = len(AI)
    if erased:
        zero = [[0] * n for _ in range(n)]
        return Factor(zero, [row[:] for row in zero], [0] * n, [0] * n, list(load0), 0, 0)
    factor, fails = chol_pass(AI, AQ, load0, load0, wide)
    if not fails:
        return factor
    lam2, lam3 = guard_loads(AI)
    load2 = [usat(load0[k] + lam2, 32) if (fails >> k) & 1 else load0[k] for k in range(n)]
    factor, fails2 = chol_pass(AI, AQ, load0, load2, wide)
    factor.passes = 2
    if not fails2:
        return factor
    load3 = [max(load2[k], lam3) for k in range(n)]
    factor, fails3 = chol_pass(AI, AQ, load0, load3, wide)
    factor.passes = 3
    factor.drop = fails2 | fails3
    return factor


# SUBSTITUTION AND SCALARS
SINR_FRAC = 12  # UQ20.12 linear, saturated at 60.2 dB
VAR_FRAC = 24  # error variance, UQ0.24
VAR_MAX = (1 << VAR_FRAC) - 1


def sinr_value(code):
    return code / (1 << SINR_FRAC)


@dataclass
class WSet:
    w: np.ndarray  # [layers, antennas, 2] int16 mantissas
    wexp: list
    mu: list
    var: list
    sinr: list
    unb: list
    uexp: list
    llr_mult: list
    llr_shift: list
    drop: int
    erased: bool
    M: np.ndarray = None
    c: list = None
    passes: int = 1
    load: list = field(default_factory=list)
    guard_drop: int = 0  # the pivot guard's part of drop


def _unit_scale(load):
    if load == 0:
        return 10
    return min(max((22 - msb(load)) // 2, 0), 10)


def substitute(factor, columns_I, columns_Q):
    """Forward and back substitution of columns [n, cols] in F20, vectorized over columns."""
    n = len(factor.ldiag)
    vI = columns_I.astype(np.int64).copy()
    vQ = columns_Q.astype(np.int64).copy()
    lo, hi = -(1 << 31), (1 << 31) - 1
    for k in range(n):
        r = factor.rdiag[k]
        vI[k] = np.clip(np_rnd(vI[k] * r, 20), lo, hi)
        vQ[k] = np.clip(np_rnd(vQ[k] * r, 20), lo, hi)
        for i in range(k + 1, n):
            lI, lQ = factor.lI[i][k], factor.lQ[i][k]
            vI[i] = np.clip(vI[i] - np_rnd(lI * vI[k] - lQ * vQ[k], 22), lo, hi)
            vQ[i] = np.clip(vQ[i] - np_rnd(lI * vQ[k] + lQ * vI[k], 22), lo, hi)
    wI = np_rnd(vI, 4)
    wQ = np_rnd(vQ, 4)
    for k in range(n - 1, -1, -1):
        r = factor.rdiag[k]
        wI[k] = np.clip(np_rnd(wI[k] * r, 20), lo, hi)
        wQ[k] = np.clip(np_rnd(wQ[k] * r, 20), lo, hi)
        for i in range(k):
            lI, lQ = factor.lI[k][i], factor.lQ[k][i]
            wI[i] = np.clip(wI[i] - np_rnd(lI * wI[k] + lQ * wQ[k], 22), lo, hi)
            wQ[i] = np.clip(wQ[i] - np_rnd(lI * wQ[k] - lQ * wI[k], 22), lo, hi)
    return wI, wQ


LLR_CONST = {lay.MOD_PI2BPSK: (32768, 0), lay.MOD_QPSK: (32768, 0), lay.MOD_QAM16: (52429, 3),
             lay.MOD_QAM64: (49932, 5), lay.MOD_QAM256: (49345, 7)}


def llr_scale(sinr, mod):
    cn, sn = LLR_CONST.get(mod, (32768, 0))
    if sinr == 0:
        return 0, 31
    e = msb(sinr)
    sh = sinr << (15 - e) if e <= 15 else sinr >> (e - 15)
    p = sh * cn
    if p >= 1 << 31:
        m, z = rhu(p, 16), 36 + sn - e
    else:
        m, z = rhu(p, 15), 37 + sn - e
    if m == 1 << 16:
        m, z = 1 << 15, z - 1
    if z > 31:
        m, z = rhu(m, z - 31), 31
    return m, z


def solve(hset, factor, mods):
    """W mantissas, row exponents and per-layer scalars of one set; mods[k] for each layer."""
    n = len(factor.ldiag)
    na = hset.q.shape[0]
    if hset.erased:
        zeros = [0] * n
        return WSet(np.zeros((n, na, 2), np.int64), zeros[:], zeros[:], zeros[:], zeros[:], zeros[:],
                    zeros[:], zeros[:], zeros[:], 0, True, passes=0, load=list(factor.load))
    load = factor.load
    c = [_unit_scale(load[j]) for j in range(n)]
    colsI = np.zeros((n, n + na), np.int64)
    colsQ = np.zeros((n, n + na), np.int64)
    for j in range(n):
        colsI[j, j] = 1 << (20 - c[j])
    colsI[:, n:] = hset.q[:, :, 0].T * 32
    colsQ[:, n:] = -hset.q[:, :, 1].T * 32
    xI, xQ = substitute(factor, colsI, colsQ)
    MI, MQ = xI[:, :n], xQ[:, :n]
    w = np.zeros((n, na, 2), np.int64)
    wexp = []
    for k in range(n):
        p = max(int(MI[k, k]), 1)
        s = -((-(msb(p) + 1 + c[k])) // 2) - 7
        wexp.append(sat_signed(s - 1 - hset.dexp[k], 8))
        for part, src in ((0, xI), (1, xQ)):
            values = src[k, n:]
            if s >= 0:
                w[k, :, part] = np.clip(np_rnd(values, s), -32768, 32767)
            else:
                w[k, :, part] = np.clip(values << (-s), -32768, 32767)
    # scalars
    NI = [[sat_signed(rhu(int(MI[k, j]), c[k] - 8), 27) for j in range(n)] for k in range(n)]
    NQ = [[sat_signed(rhu(int(MQ[k, j]), c[k] - 8), 27) for j in range(n)] for k in range(n)]
    kap = [rhu(load[j], 6 - 2 * c[j]) for j in range(n)]
    mu, var, sinr, unb, uexp, mult, shift = [], [], [], [], [], [], []
    alpha = [min(max(rhu(kap[k] * NI[k][k], 16), 0), 1 << 24) for k in range(n)]
    lam = [usat(rhu(load[k], 6 - 2 * hset.dexp[k]), 32) for k in range(n)]
    omg = [max(l - (1 << 16), 0) for l in lam]
    for k in range(n):
        m24 = (1 << 24) - alpha[k]
        mu_k = min(rhu(m24, 8), 65535)
        total = 0
        for j in range(n):
            if j == k:
                continue
            tp = usat(rhu((NI[k][j] ** 2 + NQ[k][j] ** 2) * kap[j], 40), 32)
            total += rhu(omg[j] * tp, 16)
        interference = usat(rhu(usat(total, 52) * kap[k], 16), 48)
        den = usat(rhu(m24 * alpha[k], 24) + interference, 48)
        num = rhu(rhu(m24 * m24, 24) * lam[k], 16)
        if num == 0:
            s_k = 0
        elif den == 0:
            s_k = (1 << 32) - 1
        else:
            y, e = recip(den)
            s_k = usat(rhu(num * y, 5 + e), 32)
        if lam[k] == 0:
            v_k = VAR_MAX
        else:
            y, e = recip(lam[k])
            v_k = min(rhu(den * y, 1 + e), VAR_MAX)
        if mu_k == 0:
            u_k, ue_k = 0, 0
        else:
            y, e = recip(mu_k)
            u = rhu(y, 2)
            if u < 1 << 15:
                u_k, ue_k = u, 16 - e
            else:
                u_k, ue_k = 1 << 14, 17 - e
        m, z = llr_scale(s_k, mods[k])
        mu.append(mu_k)
        var.append(v_k)
        sinr.append(s_k)
        unb.append(u_k)
        uexp.append(ue_k)
        mult.append(m)
        shift.append(z)
    drop = factor.drop | scale_drops(mult, shift, mods)
    return WSet(w, wexp, mu, var, sinr, unb, uexp, mult, shift, drop, False,
                M=np.stack([MI, MQ], axis=-1), c=c, passes=factor.passes, load=list(load),
                guard_drop=factor.drop)


# COMBINER
def combine(wset, s, sexp, tp_layers=0):
    """Equalized symbols [12, layers, 2] of one PRB-symbol from samples [12, antennas, 2]."""
    n = len(wset.wexp)
    out = np.zeros((s.shape[0], n, 2), np.int64)
    if wset.erased:
        return out
    wI, wQ = wset.w[..., 0], wset.w[..., 1]  # [layers, antennas]
    sI, sQ = s[..., 0], s[..., 1]  # [res, antennas]
    accI = sI @ wI.T - sQ @ wQ.T
    accQ = sQ @ wI.T + sI @ wQ.T
    for k in range(n):
        if (tp_layers >> k) & 1:
            g, f = 32768, 0
        else:
            g, f = wset.unb[k], wset.uexp[k]
        e = wset.wexp[k] + sexp + f - 19
        for part, acc in ((0, accI), (1, accQ)):
            p = acc[:, k].astype(object) * g
            if e >= 0:
                y = [int(v) << e for v in p]
            else:
                y = [(int(v) + (1 << (-e - 1))) >> (-e) for v in p]
            out[:, k, part] = [sat16s(v) for v in y]
    return out


def power_burst(s, sexp, epow, burst_thresh):
    r = int((s[..., 0].astype(np.int64) ** 2 + s[..., 1].astype(np.int64) ** 2).sum())
    t = 12 * (epow & 0xFFFFFFFF) * burst_thresh
    k = 2 * sexp + 20 - (epow >> 32)
    return (r << k) > t if k >= 0 else r > (t << (-k))


# DEMAPPER
GRID_K = {lay.MOD_PI2BPSK: 23170, lay.MOD_QPSK: 23170, lay.MOD_QAM16: 51811, lay.MOD_QAM64: 106180,
          lay.MOD_QAM256: 213621}
GRID_M = {lay.MOD_PI2BPSK: 1, lay.MOD_QPSK: 1, lay.MOD_QAM16: 2, lay.MOD_QAM64: 3, lay.MOD_QAM256: 4}
U = 1 << 11
LEVEL_LABELS = {
    1: ["1", "0"],
    2: ["11", "10", "00", "01"],
    3: ["111", "110", "100", "101", "001", "000", "010", "011"],
    4: ["1111", "1110", "1100", "1101", "1001", "1000", "1010", "1011", "0011", "0010", "0000", "0001",
        "0101", "0100", "0110", "0111"],
}


def _levels(m):
    return np.arange(-(2 ** m - 1), 2 ** m, 2, dtype=np.int64)


def dimension_distances(u, m):
    """D of every bit c_j of one dimension, [len(u), m], exact integers."""
    u = np.asarray(u, np.int64)
    levels = _levels(m)
    labels = LEVEL_LABELS[m]
    dist = (u[:, None] - U * levels[None, :]) ** 2
    out = np.zeros((len(u), m), np.int64)
    for j in range(m):
        ones = np.array([label[j] == "1" for label in labels])
        out[:, j] = (dist[:, ones].min(axis=1) - dist[:, ~ones].min(axis=1)) // U
    return out


def grid(x, mod, index):
    """Grid coordinates (uI, uQ) of symbols x [res, 2] and the nearest levels."""
    xI, xQ = x[:, 0].astype(np.int64), x[:, 1].astype(np.int64)
    if mod == lay.MOD_PI2BPSK:
        odd = (np.asarray(index) % 2) == 1
        xI, xQ = np.where(odd, xQ, xI), np.where(odd, -xI, xQ)
    k = GRID_K[mod]
    uI = (xI * k + (1 << 13)) >> 14
    uQ = (xQ * k + (1 << 13)) >> 14
    m = GRID_M[mod]
    if mod == lay.MOD_PI2BPSK:
        n = np.where(uI + uQ >= 0, 0, -1)
        return uI, uQ, n, n
    lo, hi = -(1 << (m - 1)), (1 << (m - 1)) - 1
    return uI, uQ, np.clip(uI >> 12, lo, hi), np.clip(uQ >> 12, lo, hi)


def distances(x, mod, index):
    """D per RE and bit [res, Qm]."""
    uI, uQ, _, _ = grid(x, mod, index)
    if mod == lay.MOD_PI2BPSK:
        return (4 * (uI + uQ))[:, None]
    m = GRID_M[mod]
    dI = dimension_distances(uI, m)
    dQ = dimension_distances(uQ, m)
    out = np.zeros((len(uI), 2 * m), np.int64)
    out[:, 0::2] = dI
    out[:, 1::2] = dQ
    return out


@functools.lru_cache(maxsize=None)
def distance_limit(mod):
    """Largest |D| of a modulation over symbol components from -32768 to 32768."""
    if mod not in GRID_K:
        mod = lay.MOD_QPSK
    component = np.arange(-32768, 32769, dtype=np.int64)
    x = np.stack([component, component], axis=-1)
    return int(np.abs(distances(x, mod, np.zeros(len(component), np.int64))).max())


def scale_drops(mult, shift, mods):
    """Layers whose LLR multiplier and shift round every demapper input to zero."""
    drop = 0
    for k, (m, z) in enumerate(zip(mult, shift)):
        if m * distance_limit(mods[k]) < 1 << (z - 1):
            drop |= 1 << k
    return drop


def requantize(d, mult, shift, deweight=False):
    s = shift + (3 if deweight else 0)
    p = np.asarray(d, np.int64) * mult
    y = (p + (1 << (s - 1))) >> s if s > 0 else p
    return np.clip(y, -127, 127), (y < -127) | (y > 127)


def distance_burst(x, mod, index, mult, shift, evm):
    uI, uQ, nI, nQ = grid(x, mod, index)
    eI = np.clip(uI - U * (2 * nI + 1), -4096, 4096)
    eQ = np.clip(uQ - U * (2 * nQ + 1), -4096, 4096)
    total = int((eI * eI + eQ * eQ).sum())
    return total * mult > len(uI) * evm * (1 << (shift + 1))


# SLOT MODEL
@dataclass
class AllocStats:
    nu: int
    sinr_sum: list = None
    mu_sum: list = None
    sets: int = 0
    sat: list = None
    zero: list = None
    power: int = 0
    distance: int = 0
    drop: int = 0
    kp_min: int = None
    virtual_dropped: int = 0
    pa_sum: int = 0
    pa_sets: int = 0
    fallback: int = 0  # PRBs
    virtual_sets: int = 0  # sets that kept virtual columns

    def __post_init__(self):
        self.sinr_sum = [0] * 4
        self.mu_sum = [0] * 4
        self.sat = [0] * 4
        self.zero = [0] * 4

    def report_fields(self):
        count = max(self.sets, 1)
        sinr = [s // count if self.sets else 0 for s in self.sinr_sum]
        mu = [m // count if self.sets else 0 for m in self.mu_sum]
        return sinr, mu

    def irc_fields(self):
        """MMSE-IRC flag bits of report word 0x04 and the upper halves of the words at 0x30 to 0x3C."""
        pa = self.pa_sum // self.pa_sets if self.pa_sets else 0
        fallback = min(self.fallback, 65535)
        dropped = min(self.virtual_dropped, 65535)
        flags = (lay.RF_FALLBACK if fallback else 0) | (lay.RF_VIRTUAL_DROP if dropped else 0) | (
            (self.kp_min or 0) << lay.RF_KP_LO)
        return flags, [pa & 0xFFFF, pa >> 16, fallback, dropped]


@dataclass
class PathSet:
    """One W set as the slot model uses it, with the MMSE-IRC results of the set."""
    hset: HSet
    wset: WSet
    kp: int = 0
    kv: int = 0
    fb: bool = False
    p_res: int = 0
    pa: int = 0
    dropped_virtual: int = 0
    read: bool = False  # a residual record was read without error


def base_builder(inputs, cmd, update, hc, mods, erased):
    est = inputs.estimates[update][cmd.prb]
    hset = cond_estimate(est.re, est.im, est.exp, est.codes, cmd.layer_mask, hc, inputs.cfg["dead_thresh"],
                         inputs.cfg["noise_floor"], erased)
    AI, AQ, load = gram(hset)
    return PathSet(hset, solve(hset, cholesky(AI, AQ, load, erased), mods))


def clip_mask(front, prb, sym_map, clip_thresh, antennas):
    counts = np.zeros(antennas, np.int64)
    for symbol in lay.data_symbols(sym_map):
        for comp in (front.re[symbol, prb], front.im[symbol, prb]):
            counts += ((comp == 32767) | (comp == -32768)).sum(axis=0)
    return counts >= clip_thresh


def run_slot(inputs, result, burst_thresh=0x2000, evm_thresh=0x4000, keep=None, tp_keep=None, builder=None):
    """Bit-exact LLR bytes of every admitted allocation and the report statistics.

    tp_store holds the deprecoder's input per transform-precoded allocation and (j, prb),
    and tp_results its chunks. builder forms the W set of one PRB command and update, the
    base path by default.
    """
    builder = builder or base_builder
    params, slot = inputs.params, inputs.slot
    cfg = inputs.cfg
    na, nl = params.antennas, params.layers
    health = np.array([(inputs.health >> a) & 1 for a in range(na)], bool)
    llrs, stats, tp_store, prb_flags, tp_fired = {}, {}, {}, {}, {}
    for index, alloc in lay.active_allocs(slot, result):
        llrs[index] = np.zeros(lay.llr_count(alloc), np.int64)
        stats[index] = AllocStats(alloc.nu)
    sets = []
    for cmd in lay.prb_schedule(slot, result):
        erased = cmd.prb in inputs.erased
        clip = clip_mask(inputs.front, cmd.prb, cmd.sym_map, cfg["clip_thresh"], na)
        hc = health | clip
        mods = [slot.allocs[cmd.owner[k]].mod if k in cmd.owner else None for k in range(nl)]
        tp_layers = 0
        for k, owner in cmd.owner.items():
            if slot.allocs[owner].tp:
                tp_layers |= 1 << k
        hsets, wsets, paths = {}, {}, {}
        dead_bits = floor_bits = 0
        for update in range(2):
            if not (cmd.upd_mask >> update) & 1:
                continue
            path = builder(inputs, cmd, update, hc, mods, erased)
            hset = path.hset
            wsets[update] = path.wset
            hsets[update] = hset
            paths[update] = path
            dead_bits |= sum(1 << a for a in range(na) if hset.dead[a])
            floor_bits |= sum(1 << a for a in range(na) if hset.floored[a])
            sets.append((cmd.prb, update, hset, wsets[update]))
        clip_bits = sum(1 << a for a in range(na) if clip[a])
        prb_flags[cmd.prb] = (0, 0, 0) if erased else (clip_bits, dead_bits, floor_bits)
        fell_back = not erased and any(path.fb for path in paths.values())
        for index in sorted(set(cmd.owner.values())):
            alloc = slot.allocs[index]
            used = {lay.update_of_symbol(slot, s) for s in lay.data_symbols(alloc.bitmap)}
            stats[index].fallback += int(fell_back)
            for update in sorted(used):
                wset = wsets[update]
                if wset.erased:
                    continue
                st = stats[index]
                st.sets += 1
                path = paths[update]
                st.kp_min = path.kp if st.kp_min is None else min(st.kp_min, path.kp)
                st.virtual_dropped += path.dropped_virtual
                st.virtual_sets += int(path.kv > 0)
                if path.read:
                    st.pa_sum += path.pa
                    st.pa_sets += 1
                for position, layer in enumerate(alloc.layers[:alloc.nu]):
                    st.sinr_sum[position] += wset.sinr[layer]
                    st.mu_sum[position] += wset.mu[layer]
                    if (wset.drop >> layer) & 1:
                        st.drop |= 1 << position
        for symbol in lay.data_symbols(cmd.sym_map):
            update = lay.update_of_symbol(slot, symbol)
            hset, wset = hsets[update], wsets[update]
            s, sexp = cond_samples(inputs.front.re[symbol, cmd.prb], inputs.front.im[symbol, cmd.prb],
                                   inputs.front.exp[symbol, cmd.prb], hset)
            with_data = [k for k, owner in cmd.owner.items() if (slot.allocs[owner].bitmap >> symbol) & 1]
            epow = expected_power(hset, with_data, paths[update].p_res)
            x = combine(wset, s, sexp, tp_layers)
            sym_erased = erased or wset.erased
            burst = False if sym_erased else power_burst(s, sexp, epow, burst_thresh)

            # distance check of every live CP-OFDM layer, flagged once per PRB-symbol
            fired = {}
            for layer, owner in cmd.owner.items():
                alloc = slot.allocs[owner]
                if alloc.tp or not (alloc.bitmap >> symbol) & 1 or sym_erased or (wset.drop >> layer) & 1:
                    continue
                fired[layer] = distance_burst(x[:, layer], alloc.mod, np.arange(12), wset.llr_mult[layer],
                                              wset.llr_shift[layer], evm_thresh)
            symbol_distance = any(fired.values())

            for index in sorted(set(cmd.owner.values())):
                alloc = slot.allocs[index]
                if not (alloc.bitmap >> symbol) & 1:
                    continue
                j = lay.data_symbols(alloc.bitmap).index(symbol)
                st = stats[index]
                qm = lay.QM[alloc.mod]
                if burst:
                    st.power += 1
                if alloc.tp:
                    layer = alloc.layers[0]
                    tp_store.setdefault(index, {})[(j, cmd.prb)] = tpd.PrbInput(
                        x[:, layer], 0 if sym_erased else wset.mu[layer], 0 if sym_erased else wset.var[layer],
                        burst, sym_erased)
                    if symbol_distance:
                        tp_fired.setdefault(index, set()).add((j, cmd.prb))
                    continue
                start = lay.chunk_address(alloc, j, cmd.prb) - alloc.llr_base
                chunk = np.zeros((12, alloc.nu, qm), np.int64)
                if symbol_distance:
                    st.distance += 1
                for position, layer in enumerate(alloc.layers[:alloc.nu]):
                    if sym_erased or (wset.drop >> layer) & 1:
                        st.zero[position] += 12 * qm
                        continue
                    mult, shift = wset.llr_mult[layer], wset.llr_shift[layer]
                    d = distances(x[:, layer], alloc.mod, np.arange(12))
                    values, saturated = requantize(d, mult, shift, burst or fired[layer])
                    chunk[:, position, :] = values
                    st.sat[position] += int(saturated.sum())
                flat = chunk.reshape(-1)
                llrs[index][start:start + flat.size] = flat
    # deprecoder and chunk demapper
    tp_results = {}
    for index, prb_inputs in tp_store.items():
        alloc = slot.allocs[index]
        out = tpd.deprecode(alloc, slot, prb_inputs, evm_thresh)
        tp_results[index] = out
        llrs[index][:] = out.llr
        st = stats[index]
        st.sat[0] += out.saturated
        st.zero[0] += out.forced_zero
        fired = tp_fired.get(index, set())
        for chunk in out.chunks:
            if chunk.distance:
                fired |= {(chunk.j, p) for p in range(alloc.p0, alloc.p0 + alloc.nprb)}
        st.distance += len(fired)
    if keep is not None:
        keep.extend(sets)
    if tp_keep is not None:
        tp_keep.update(tp_results)
    return llrs, stats, tp_store, prb_flags


def w_path(est, layer_mask, hc, mods, dead_thresh=0x100, floor_code=1, erased=False):
    """cm_cond estimate path, cm_gram, cm_chol and cm_solve for one estimate record."""
    hset = cond_estimate(est.re, est.im, est.exp, est.codes, layer_mask, hc, dead_thresh, floor_code, erased)
    AI, AQ, load = gram(hset)
    factor = cholesky(AI, AQ, load, erased)
    return hset, (AI, AQ, load), factor, solve(hset, factor, mods)


def whitened_value(hset):
    """H~ as complex values in noise units [antennas, layers]."""
    scale = 2.0 ** (np.array(hset.dexp, float) - 15)
    return (hset.q[..., 0] + 1j * hset.q[..., 1]) * scale[None, :]


def applied_loading(hset, factor):
    """Per-layer loading in noise units, Lam = load 2^-22 2^(2 dexp)."""
    return np.array([factor.load[k] * 2.0 ** (2 * hset.dexp[k] - 22) for k in range(len(hset.dexp))])
