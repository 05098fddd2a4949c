#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import cm_tpd_model as tpd  # noqa: E402  pylint: disable=wrong-import-position


def lengths():
    return [m // 12 for m in tpd.lengths()]


def bounds(m, x_max, mu_avg):
    pl = tpd.plan(m)
    radices, cs = pl.radices, pl.cumulative
    c = pl.exponent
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
    # error variance in UQ0.24, from mu (1 - mu) with a raised loading on some PRBs
    var = np.array([[int(x * (65536 - x) / 256 * rng.uniform(1.0, 1.5)) for x in row] for row in mu])
    var = np.minimum(var, (1 << 24) - 1)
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
        sq = int((case["var"][u].astype(np.int64) * 256 + case["mu"][u].astype(np.int64) ** 2).sum())
        sc = tpd.scalars(sm, sq, n, case["mod"])
        mu_avg, llrm, llrs = sc.mu_avg, sc.llr_mult, sc.llr_shift
        xi, xq = case["data"][j]
        zi, zq, _ = tpd.transform(xi, xq)
        yi, yq = tpd.scale_output(zi, zq, sc)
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
        exact = [(yi, yq)]
        if case["mode"] in (4, 6):
            # the bench drives this chunk a second time with negated data, which rounds differently
            ni, nq, _ = tpd.transform(-xi, -xq)
            exact.append(tpd.scale_output(ni, nq, sc))
        out.append({"llrm": llrm, "llrs": llrs, "burst": burst, "erased": erased_all, "abs": absolute,
                    "rel": relative, "sigma": sigma, "rms_model": rms, "ri": ri, "rq": rq, "exact": exact})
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
    # 6 the same allocation again in the other bank with negated data, driven at once,
    # 7 a second allocation of the same bank stored while this one transforms
    for n, nsym, mode in ((270, 3, 1), (8, 2, 0), (48, 3, 2), (12, 1, 0), (100, 2, 3), (5, 2, 0),
                          (10, 4, 4), (1, 13, 4), (135, 1, 4), (3, 2, 0), (20, 3, 5), (2, 2, 0), (60, 3, 6), (270, 2, 6), (9, 1, 0)):
        cases.append(make_case(rng, n, nsym, "random", int(rng.integers(0, 5)), mode))
    # mode 7: the bench stores an erased 3-PRB allocation behind this one while it transforms
    cases.append(make_case(rng, 270, 13, "random", int(rng.integers(0, 5)), 7))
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
                for yi, yq in e["exact"]:
                    f.write(" ".join(f"{a} {b}" for a, b in zip(yi, yq)) + "\n")
                worst = max(worst, e["rms_model"] / (2 * e["sigma"] + 1.0))
    print(f"{len(cases)} cases, model RMS error at most {worst:.3f} of its limit")


if __name__ == "__main__":
    main()
