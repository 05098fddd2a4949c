#!/usr/bin/env python3
"""Vectors and expected results for the deprecoder unit testbench.

Every case is one transform-precoded allocation. The expected REs come from NumPy's
double-precision IFFT, with the error bound of the deprecoding numerics for each chunk.
A bit-exact integer model written from the same numerics gives the LLR scalars and
checks itself against the IFFT and the bound. Usage: tpd_vectors.py OUT [--seed N].
"""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import cm_int  # noqa: E402  pylint: disable=wrong-import-position

MAX_M = 3240
K3, KC1, KC2, KS1, KS2 = 56756, 20252, -53020, 62328, 38521


def rnd(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def lengths():
    out = []
    for n in range(1, MAX_M // 12 + 1):
        v = n
        for f in (2, 3, 5):
            while v % f == 0:
                v //= f
        if v == 1:
            out.append(n)
    return out


def table(size):
    t = np.arange(size)
    re = np.array([rnd(65536 * math.cos(2 * math.pi * k / size)) for k in t], np.int64)
    im = np.array([rnd(65536 * math.sin(2 * math.pi * k / size)) for k in t], np.int64)
    return re, im


T1024, T729, T125 = table(1024), table(729), table(125)


def rhu(v, s):
    if s == 0:
        return v
    return (v + (np.int64(1) << (s - 1))) >> s


def plan(m):
    al = be = ga = 0
    v = m
    while v % 2 == 0:
        v //= 2
        al += 1
    while v % 3 == 0:
        v //= 3
        be += 1
    while v % 5 == 0:
        v //= 5
        ga += 1
    radices = [4] * (al // 2) + [2] * (al % 2) + [3] * be + [5] * ga
    cs = [0]
    r = 1
    for rad in radices:
        r *= rad
        c = 0
        while 4 ** (c + 1) <= 2 * r:
            c += 1
        cs.append(c)
    return radices, cs, (2 ** al, 3 ** be, 5 ** ga)


def twiddle(e, m, mods):
    parts = []
    for mod, (size, tab) in zip(mods, ((1024, T1024), (729, T729), (125, T125))):
        if mod == 1:
            idx = np.zeros_like(e)
        else:
            iota = pow(m // mod, -1, mod)
            idx = (e * iota % mod) * (size // mod)
        parts.append((tab[0][idx], tab[1][idx]))
    (ai, aq), (bi, bq), (ci, cq) = parts
    pi = rhu(ai * bi - aq * bq, 16)
    pq = rhu(ai * bq + aq * bi, 16)
    return rhu(pi * ci - pq * cq, 16), rhu(pi * cq + pq * ci, 16)


def butterfly(r, ai, aq):
    """u_q of the numerics, lists of arrays per output."""
    if r == 2:
        return [4 * (ai[0] + ai[1]), 4 * (ai[0] - ai[1])], [4 * (aq[0] + aq[1]), 4 * (aq[0] - aq[1])]
    if r == 4:
        e0i, e0q = ai[0] + ai[2], aq[0] + aq[2]
        e1i, e1q = ai[0] - ai[2], aq[0] - aq[2]
        e2i, e2q = ai[1] + ai[3], aq[1] + aq[3]
        e3i, e3q = ai[1] - ai[3], aq[1] - aq[3]
        ui = [4 * (e0i + e2i), 4 * (e1i - e3q), 4 * (e0i - e2i), 4 * (e1i + e3q)]
        uq = [4 * (e0q + e2q), 4 * (e1q + e3i), 4 * (e0q - e2q), 4 * (e1q - e3i)]
        return ui, uq
    if r == 3:
        si, sq = ai[1] + ai[2], aq[1] + aq[2]
        di, dq = ai[1] - ai[2], aq[1] - aq[2]
        ti, tq = 4 * ai[0] - 2 * si, 4 * aq[0] - 2 * sq
        vi, vq = rhu(K3 * di, 14), rhu(K3 * dq, 14)
        return [4 * (ai[0] + si), ti - vq, ti + vq], [4 * (aq[0] + sq), tq + vi, tq - vi]
    s1i, s1q = ai[1] + ai[4], aq[1] + aq[4]
    d1i, d1q = ai[1] - ai[4], aq[1] - aq[4]
    s2i, s2q = ai[2] + ai[3], aq[2] + aq[3]
    d2i, d2q = ai[2] - ai[3], aq[2] - aq[3]
    a1i, a1q = rhu(KC1 * s1i + KC2 * s2i, 14), rhu(KC1 * s1q + KC2 * s2q, 14)
    a2i, a2q = rhu(KC2 * s1i + KC1 * s2i, 14), rhu(KC2 * s1q + KC1 * s2q, 14)
    b1i, b1q = rhu(KS1 * d1i + KS2 * d2i, 14), rhu(KS1 * d1q + KS2 * d2q, 14)
    b2i, b2q = rhu(KS2 * d1i - KS1 * d2i, 14), rhu(KS2 * d1q - KS1 * d2q, 14)
    f4i, f4q = 4 * ai[0], 4 * aq[0]
    ui = [4 * (ai[0] + s1i + s2i), f4i + a1i - b1q, f4i + a2i - b2q, f4i + a2i + b2q, f4i + a1i + b1q]
    uq = [4 * (aq[0] + s1q + s2q), f4q + a1q + b1i, f4q + a2q + b2i, f4q + a2q - b2i, f4q + a1q - b1i]
    return ui, uq


def idft_int(xi, xq):
    """Integer transform of the numerics: z in time order and the carried exponent C."""
    m = len(xi)
    radices, cs, mods = plan(m)
    zi = np.array(xi, np.int64)
    zq = np.array(xq, np.int64)
    r_prev = 1
    for p, r in enumerate(radices):
        length = m // r_prev
        sub = length // r
        b = np.repeat(np.arange(r_prev), sub)
        i0 = np.tile(np.arange(sub), r_prev)
        base = b * length + i0
        ai = [zi[base + k * sub] for k in range(r)]
        aq = [zq[base + k * sub] for k in range(r)]
        ui, uq = butterfly(r, ai, aq)
        s = cs[p + 1] - cs[p]
        for q in range(r):
            wi, wq = twiddle(i0 * q * r_prev, m, mods)
            oi = np.clip(rhu(ui[q] * wi - uq[q] * wq, 18 + s), -2 ** 23, 2 ** 23 - 1)
            oq = np.clip(rhu(ui[q] * wq + uq[q] * wi, 18 + s), -2 ** 23, 2 ** 23 - 1)
            zi[base + q * sub] = oi
            zq[base + q * sub] = oq
        r_prev *= r
    # readout order
    addr = np.zeros(m, np.int64)
    t = np.arange(m)
    weight = m
    for r in radices:
        weight //= r
        addr += (t % r) * weight
        t //= r
    return zi[addr], zq[addr], cs[-1], radices, cs


def scalars(sm, sq, n, mod):
    """mu_avg, output factor F and shift f, SINR, LLR multiplier and shift."""
    rn = rnd(2 ** 24 / n)
    mu_avg = min(cm_int.rhu(sm * rn, 24), 65535)
    m = 12 * n
    _, cs, _ = plan(m)
    kn = rnd(2 ** (cs[-1] + 15) / math.sqrt(m))
    if mu_avg == 0:
        f_mult, f_shift = 0, 0
    else:
        y, e = cm_int.recip(mu_avg)
        f_mult, f_shift = cm_int.rhu(kn * y, 16), e
    num = sm * sm
    den = n * sq - num
    if num == 0:
        sinr = 0
    elif den == 0:
        sinr = 2 ** 32 - 1
    else:
        y, e = cm_int.recip(den)
        sinr = min(cm_int.rhu(num * y, 1 + e), 2 ** 32 - 1)
    llrm, llrs = cm_int.llr_scale(sinr, mod)
    return mu_avg, f_mult, f_shift, sinr, llrm, llrs


def bounds(m, x_max, mu_avg):
    radices, cs, _ = plan(m)
    c = cs[-1]
    ez = 0.0
    var = 0.0
    r_cur = 1
    for p, r in enumerate(radices):
        r_cur *= r
        gain = (m / r_cur) * 2.0 ** -(c - cs[p + 1])
        ez += (0.9 + 4.6 * 2.0 ** -16 * x_max * r_cur * 2.0 ** -cs[p + 1]) * gain * 1.0005
        var += (1 / 12 + 1 / 192) * (m / r_cur) * 4.0 ** -(c - cs[p + 1])
    mu = mu_avg / 65536.0
    scale = 2.0 ** c / math.sqrt(m) / mu
    absolute = ez * scale + 0.5
    relative = 2.0 ** -14 + 0.5 / mu_avg
    sigma = math.sqrt(var * scale * scale + 1 / 12)
    return absolute, relative, sigma


QPSK = np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j]) / math.sqrt(2)


def make_case(rng, n, nsym, kind, mod, mode=0):
    m = 12 * n
    syms = sorted(rng.choice(14, nsym, replace=False).tolist()) if nsym < 14 else list(range(14))
    bitmap = sum(1 << s for s in syms)
    nupd = int(rng.integers(1, 3))
    usym = sorted(rng.choice(14, 2, replace=False).tolist())
    upd_of = [1 if (nupd == 2 and 2 * s > usym[0] + usym[1]) else 0 for s in syms]
    mu = rng.integers(20000, 65000, (2, n))
    var = np.array([[int(x * (65536 - x) / 65536 * rng.uniform(1.0, 1.5)) for x in row] for row in mu])
    var = np.minimum(var, 65535)
    erased = np.zeros((2, n), bool)
    burst = np.zeros((nsym, n), bool)
    if kind == "random":
        if rng.random() < 0.3:
            erased[int(rng.integers(0, 2)), int(rng.integers(0, n))] = True
        if rng.random() < 0.3:
            burst[int(rng.integers(0, nsym)), int(rng.integers(0, n))] = True
    if kind == "erased":
        erased[:, :] = False
        erased[upd_of[-1], :] = True
    mu[erased] = 0
    var[erased] = 0
    data = []
    for j in range(nsym):
        u = upd_of[j]
        gain = np.repeat(mu[u] / 65536.0, 12)
        if kind == "impulse":
            x = np.zeros(m, complex)
            x[int(rng.integers(0, m))] = 1.5 + 0.5j
        elif kind == "constant":
            x = np.full(m, 0.7 - 0.4j)
        elif kind == "fullscale":
            x = np.where(rng.random(m) < 0.5, 1, -1) * 16.0 + 1j * np.where(rng.random(m) < 0.5, 1, -1) * 16.0
        else:
            x = QPSK[rng.integers(0, 4, m)] * gain + (rng.normal(size=m) + 1j * rng.normal(size=m)) * 0.1
        xi = np.clip(np.round(x.real * 2048), -32767, 32767).astype(np.int64)
        xq = np.clip(np.round(x.imag * 2048), -32767, 32767).astype(np.int64)
        er = np.repeat(erased[u], 12)
        xi[er] = 0
        xq[er] = 0
        data.append((xi, xq))
    return {"mode": mode, "n": n, "m": m, "syms": syms, "bitmap": bitmap, "nupd": nupd, "usym": usym, "upd_of": upd_of,
            "mu": mu, "var": var, "erased": erased, "burst": burst, "data": data, "mod": mod, "kind": kind}


def expect(case):
    n, m = case["n"], case["m"]
    out = []
    for j, _ in enumerate(case["syms"]):
        u = case["upd_of"][j]
        sm = int(case["mu"][u].sum())
        sq = int((case["var"][u].astype(np.int64) * 65536 + case["mu"][u].astype(np.int64) ** 2).sum())
        mu_avg, f_mult, f_shift, _, llrm, llrs = scalars(sm, sq, n, case["mod"])
        xi, xq = case["data"][j]
        zi, zq, _, _, _ = idft_int(xi, xq)
        yi = np.clip(rhu(zi * f_mult, f_shift), -32767, 32767)
        yq = np.clip(rhu(zq * f_mult, f_shift), -32767, 32767)
        x = (xi + 1j * xq)
        if sm > 0:
            ref = np.fft.ifft(x) * math.sqrt(m) / (sm / 65536.0 / n)
        else:
            ref = np.zeros(m, complex)
        x_max = float(np.max(np.abs(x))) if m else 0.0
        if mu_avg > 0:
            absolute, relative, sigma = bounds(m, x_max, mu_avg)
        else:
            absolute, relative, sigma = 0.5, 0.0, 0.5
        ri = np.clip(ref.real, -32767, 32767)
        rq = np.clip(ref.imag, -32767, 32767)
        lim_i = absolute + relative * np.abs(ref.real)
        lim_q = absolute + relative * np.abs(ref.imag)
        err = np.concatenate([yi - ri, yq - rq])
        assert np.all(np.abs(yi - ri) <= lim_i) and np.all(np.abs(yq - rq) <= lim_q), \
            f"model outside the bound, N={n} j={j}"
        rms = float(np.sqrt(np.mean(err ** 2)))
        burst = bool(case["burst"][j].any())
        erased_all = bool(case["erased"][u].all())
        out.append({"llrm": llrm, "llrs": llrs, "burst": burst, "erased": erased_all, "abs": absolute,
                    "rel": relative, "sigma": sigma, "rms_model": rms, "ri": ri, "rq": rq, "yi": yi, "yq": yq})
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cases = []
    for n in lengths():
        nsym = 13 if n == 270 else int(rng.integers(1, 4))
        cases.append(make_case(rng, n, nsym, "random", int(rng.integers(0, 5))))
    cases.append(make_case(rng, 1, 2, "impulse", 1))
    cases.append(make_case(rng, 25, 1, "impulse", 2))
    cases.append(make_case(rng, 6, 2, "constant", 1))
    cases.append(make_case(rng, 45, 1, "fullscale", 4))
    cases.append(make_case(rng, 270, 1, "fullscale", 1))
    cases.append(make_case(rng, 4, 3, "erased", 1))
    # modes: 1 abort in the transform, 2 abort in the readout, 3 clear, 4 two allocations
    # sharing the PRBs on two layers, the second with negated data, 5 reset in the transform,
    # 6 the same allocation again in the other bank with negated data, driven at once
    for n, nsym, mode in ((270, 3, 1), (8, 2, 0), (48, 3, 2), (12, 1, 0), (100, 2, 3), (5, 2, 0),
                          (10, 4, 4), (1, 13, 4), (135, 1, 4), (3, 2, 0), (20, 3, 5), (2, 2, 0), (60, 3, 6), (270, 2, 6), (9, 1, 0)):
        cases.append(make_case(rng, n, nsym, "random", int(rng.integers(0, 5)), mode))
    worst = 0.0
    with open(args.out, "w", encoding="ascii") as f:
        f.write(f"{len(cases)}\n")
        for c in cases:
            exp = expect(c)
            f.write(f"{c['n']} {len(c['syms'])} {c['bitmap']} {c['mod']} {c['nupd']} {c['usym'][0]} "
                    f"{c['usym'][1]} {c['mode']}\n")
            for p in range(c["n"]):
                f.write(f"{c['mu'][0][p]} {c['var'][0][p]} {c['mu'][1][p]} {c['var'][1][p]} "
                        f"{int(c['erased'][0][p])} {int(c['erased'][1][p])}\n")
            for j in range(len(c["syms"])):
                f.write(" ".join(str(int(b)) for b in c["burst"][j]) + "\n")
            for j in range(len(c["syms"])):
                xi, xq = c["data"][j]
                f.write(" ".join(f"{a} {b}" for a, b in zip(xi, xq)) + "\n")
            for e in exp:
                f.write(f"{e['llrm']} {e['llrs']} {int(e['burst'])} {int(e['erased'])} "
                        f"{e['abs']:.6f} {e['rel']:.9f} {2 * e['sigma'] + 1.0:.6f}\n")
                f.write(" ".join(f"{a:.4f} {b:.4f}" for a, b in zip(e["ri"], e["rq"])) + "\n")
                worst = max(worst, e["rms_model"] / (2 * e["sigma"] + 1.0))
    print(f"{len(cases)} cases, model RMS error at most {worst:.3f} of its limit")


if __name__ == "__main__":
    main()
