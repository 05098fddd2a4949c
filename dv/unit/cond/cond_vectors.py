#!/usr/bin/env python3
"""Generates the residual path vectors of the conditioning bench from the integer IRC model.

The residual power, its report share and the expected power come from cond_power.py, and
each must equal the integer model's.
"""
import argparse
import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import cm_int as ci  # noqa: E402  pylint: disable=wrong-import-position
import cm_irc as irc  # noqa: E402  pylint: disable=wrong-import-position
import cond_carry as cc  # noqa: E402  pylint: disable=wrong-import-position
import cond_power as cp  # noqa: E402  pylint: disable=wrong-import-position

GAMMA_CODES = (1, 4096, 65535)


def noise_codes(rng, antennas, kind):
    if kind == "extreme":
        mant = rng.choice([1, 2, 511, 512, 2047], antennas)
        expo = rng.choice([0, 1, 30, 31], antennas)
    else:
        mant = rng.integers(256, 2048, antennas)
        expo = rng.integers(4, 12, antennas)
    return [int(m) | (int(e) << 11) for m, e in zip(mant, expo)]


def residuals(rng, antennas, kind):
    shape = (12, antennas)
    if kind == "zero":
        return np.zeros(shape, np.int64), np.zeros(shape, np.int64)
    if kind == "tiny":
        return rng.integers(-8, 9, shape).astype(np.int64), rng.integers(-8, 9, shape).astype(np.int64)
    if kind == "full":
        return (rng.choice([-32768, 32767], shape).astype(np.int64),
                rng.choice([-32768, 32767], shape).astype(np.int64))
    if kind == "sparse":
        keep = rng.random(shape) < 0.1
        return (np.where(keep, rng.integers(-32768, 32768, shape), 0).astype(np.int64),
                np.where(keep, rng.integers(-32768, 32768, shape), 0).astype(np.int64))
    scale = int(rng.choice([16, 512, 32768]))
    return (rng.integers(-scale, scale, shape).astype(np.int64), rng.integers(-scale, scale, shape).astype(np.int64))


def make_case(rng, antennas, index):
    kinds = ("random", "zero", "full", "sparse", "extreme", "dead", "tiny")
    kind = kinds[index % len(kinds)] if index < 2 * len(kinds) else str(rng.choice(kinds))
    groups = index % 12 + 1 if index < 24 else int(rng.integers(1, 13))
    gamma_code = GAMMA_CODES[index % 3] if index < 6 else int(rng.integers(1, 65536))
    gm, gexp = irc.gamma_scale(gamma_code)
    codes = noise_codes(rng, antennas, "extreme" if kind in ("extreme", "full") else "normal")
    if kind == "tiny":
        codes = [int(m) | (int(e) << 11) for m, e in zip(rng.integers(512, 2048, antennas),
                                                          rng.integers(20, 32, antennas))]
    r, c, _ = zip(*(ci.noise_whitening(code, 1) for code in codes))
    live = rng.random(antennas) < 0.85
    if kind == "dead":
        live = np.zeros(antennas, bool) if index % 2 else rng.random(antennas) < 0.2
    hset = SimpleNamespace(live=live, r=list(r), c=list(c))
    res_exp = rng.integers(0, 16, antennas)
    if kind == "extreme":
        res_exp = rng.choice([0, 15], antennas)
    if kind == "tiny":
        res_exp = rng.integers(0, 4, antennas)
    res_re, res_im = residuals(rng, antennas, "random" if kind in ("extreme", "dead") else kind)
    q, dexp = irc.cond_residual(res_re, res_im, res_exp, hset, groups, gm, gexp)
    p_res = cp.residual_power(res_re, res_im, res_exp, hset.r, hset.c, live)
    pa = cp.report_share(p_res, live, True)
    assert irc.residual_power(res_re, res_im, res_exp, hset) == cp.fl_value(p_res)
    assert irc.residual_power_report(cp.fl_value(p_res), hset, True) == pa
    p_res = cp.fl_pack(p_res, cp.MAN_W)
    return dict(groups=groups, gm=gm, gexp=gexp, r=r, c=c, live=live, res_exp=res_exp, res_re=res_re,
                res_im=res_im, q=q, dexp=dexp, p_res=p_res, pa=pa, vlive=int(np.any(q)))


def write_case(out, case, antennas):
    out.write(f"{case['groups']} {case['gm']} {case['gexp']} {case['p_res']} {case['pa']} {case['vlive']}\n")
    for a in range(antennas):
        out.write(f"{case['r'][a]} {case['c'][a]} {int(case['res_exp'][a])} {int(case['live'][a])}\n")
    for s in range(12):
        out.write(" ".join(f"{int(case['res_re'][s, a])} {int(case['res_im'][s, a])}" for a in range(antennas)))
        out.write("\n")
    out.write(" ".join(str(d) for d in case["dexp"]) + "\n")
    for g in range(case["groups"]):
        out.write(" ".join(f"{int(case['q'][a, g, 0])} {int(case['q'][a, g, 1])}" for a in range(antennas)))
        out.write("\n")


def code_of(variance):
    expo = max(0, int(np.ceil((np.log2(variance) - 11) / 2)))
    return int(np.clip(np.round(variance / 4.0 ** expo), 1, 2047)) | (expo << 11)


def variance_of(code):
    return (code & 0x7FF) * 4.0 ** (code >> 11)


def quantize(rng, power, shape, shared_exponent=False):
    """int16 mantissas and exponents of entries of the given power with random phase. With a
    shared exponent, axis 0 runs over REs that share the exponent of their antenna."""
    phase = rng.uniform(0, 2 * np.pi, shape)
    amp = np.sqrt(np.broadcast_to(power, shape))
    re, im = amp * np.cos(phase), amp * np.sin(phase)
    peak = np.maximum(np.abs(re), np.abs(im))
    if shared_exponent:
        peak = np.broadcast_to(peak.max(axis=0), shape)
    expo = np.clip(np.ceil(np.log2(np.maximum(peak, 1) / 32767)), 0, 15)
    m_re = np.clip(np.round(re / 2.0 ** expo), -32768, 32767).astype(np.int64)
    m_im = np.clip(np.round(im / 2.0 ** expo), -32768, 32767).astype(np.int64)
    return m_re, m_im, expo.astype(np.int64)


def power_record(rng, layers, antennas, index):
    """Estimates and residuals of high power, where Q.8 entries would saturate.

    Kinds, by index: one layer at 20 dB with antenna 3 at 5e4 to 1e6 noise units after
    whitening; every layer at 46 dB; full-scale entries at the top of the whitened range
    with residuals; layers spread over 60 dB; layers at 30 dB with DMRS interference 50 dB
    over the noise.
    """
    kind = index % 5
    codes = [code_of(v) for v in rng.uniform(512, 2048, antennas) * 4.0 ** rng.integers(6, 11, antennas)]
    variance = np.array([variance_of(code) for code in codes])
    layer_mask, kp, db = (1 << layers) - 1, 0, np.full(layers, 46.0)
    res_power = np.zeros(antennas)
    if kind == 0:
        layer_mask = 1 << (index // 5 % layers)
        db[:] = 20.0
        codes[3] = code_of(100 * variance[3] / rng.uniform(5e4, 1e6))
    elif kind == 2:
        layer_mask = int(rng.integers(1, (1 << (layers - 1)) - 1)) << 1
        codes = [int(m) for m in rng.integers(1, 5, antennas)]
        kp = min(layers - bin(layer_mask).count("1"), 12)
    elif kind == 3:
        db = np.linspace(0.0, 60.0, layers)
    elif kind == 4:
        layer_mask = (1 << (layers // 2)) - 1
        db[:] = 30.0
        kp = min(layers - layers // 2, 12)
        res_power = 1e5 * variance
    power = 10.0 ** (db[:, None] / 10) * variance[None, :]
    est_re, est_im, est_exp = quantize(rng, power, (layers, antennas))
    if kind == 2:
        est_re = rng.choice([-32768, 32767], (layers, antennas)).astype(np.int64)
        est_im = rng.integers(-32768, 32768, (layers, antennas)).astype(np.int64)
        est_exp = np.full((layers, antennas), 15, np.int64)
        res_re, res_im = residuals(rng, antennas, "full")
        res_exp = np.full(antennas, 15, np.int64)
    elif kp:
        res_re, res_im, res_exp = quantize(rng, res_power, (12, antennas), shared_exponent=True)
        res_exp = res_exp[0]
    else:
        res_re, res_im = residuals(rng, antennas, "zero")
        res_exp = np.zeros(antennas, np.int64)
    return dict(layer_mask=layer_mask, kp=kp, est_re=est_re, est_im=est_im, est_exp=est_exp, codes=codes,
                res_re=res_re, res_im=res_im, res_exp=res_exp)


def make_set(rng, layers, antennas, index, stream=None, power=False, cover=None):
    """One estimate record with its residual record, and the H~ set in position order.

    A stream of sets shares one bank, so its sets share gamma, the dead threshold and the health mask.
    With power, every layer of the set has data on the symbol, and the records are those of
    power_record. With a cond_carry.Cover, the same holds for the records of
    cond_carry.carry_record, and the set's sums go into the cover.
    """
    while True:
        layer_mask = int(rng.integers(1, 1 << layers))
        # With the top layer alone, the dead mask is known only after the last H beats
        if index % 4 == 0:
            layer_mask = (1 << layers) - 1 if index % 8 == 0 else 1 << (layers - 1)
        room = layers - bin(layer_mask).count("1")
        if room > 0 or index % 8 == 0:
            break
    kp = min(int(rng.integers(0, 13)), room, 12) if index % 5 else min(room, 12)
    record = None
    if power:
        record = power_record(rng, layers, antennas, index)
    elif cover is not None:
        record = cc.carry_record(rng, layers, antennas, index)
    if record is not None:
        layer_mask, kp = record["layer_mask"], record["kp"]
    if stream:
        layer_mask = (1 << (layers // 4)) - 1
        kp = min(12, layers - layers // 4) if stream == "irc" or (stream == "mixed" and index % 3 == 0) else 0
    # Two erased records behind each set with residuals take the other two record slots
    # while the residual path of the first one drains
    erased = (not stream and record is None and index % 11 == 6) or (stream == "mixed" and index % 3 != 0)
    fallback = bool(kp) and index % 7 == 3 and not erased and record is None
    kv = 0 if fallback or erased else kp
    gamma_code = 4096 if stream else int(rng.integers(1, 65536))
    gm, gexp = irc.gamma_scale(gamma_code)
    est_re = rng.integers(-32768, 32768, (layers, antennas)).astype(np.int64)
    est_im = rng.integers(-32768, 32768, (layers, antennas)).astype(np.int64)
    if index % 3 == 1:
        est_re >>= int(rng.integers(4, 15))
        est_im >>= int(rng.integers(4, 15))
    est_exp = rng.integers(0, 16, (layers, antennas)).astype(np.int64)
    # Residuals of a few LSBs against a large noise variance, so that the virtual columns
    # vanish under the scale in some sets and keep a few entries of one LSB in others
    tiny = not stream and index % 9 in (4, 7)
    codes = noise_codes(rng, antennas, "extreme" if index % 6 == 5 else "normal")
    if tiny:
        codes = [int(m) | (int(e) << 11) for m, e in zip(rng.integers(512, 2048, antennas),
                                                          rng.integers(20, 32, antennas))]
    hc = rng.random(antennas) < (0 if stream else 0.1)
    dead_thresh = 0x100 if stream or index % 8 == 4 else int(rng.choice([0, 0x100, 1 << 20]))
    if tiny:
        dead_thresh = 0  # the whitened estimates are tiny too, and the antennas must stay live
    kind = "tiny" if tiny else ("random", "zero", "full", "sparse")[index % 4]
    res_re, res_im = residuals(rng, antennas, kind)
    res_exp = rng.integers(0, 4 if tiny else 16, antennas)
    if record is not None:
        est_re, est_im, est_exp, codes = (record[k] for k in ("est_re", "est_im", "est_exp", "codes"))
        res_re, res_im, res_exp = (record[k] for k in ("res_re", "res_im", "res_exp"))
        # A zero dead threshold keeps every antenna of the carry sets live, however small its entries
        hc, dead_thresh = np.zeros(antennas, bool), 0x100 if power else 0
    hset = ci.cond_estimate(est_re, est_im, est_exp, codes, layer_mask, hc, dead_thresh, 1, erased)
    q, dexp, cmap, p_res, pa = hset.q, list(hset.dexp), list(range(layers)), (0, 0), 0
    if kv:
        vq, vdexp = irc.cond_residual(res_re, res_im, res_exp, hset, kv, gm, gexp)
        p_res = cp.residual_power(res_re, res_im, res_exp, hset.r, hset.c, hset.live)
        pa = cp.report_share(p_res, hset.live, True)
        assert irc.residual_power(res_re, res_im, res_exp, hset) == cp.fl_value(p_res)
        assert irc.residual_power_report(cp.fl_value(p_res), hset, True) == pa
        # A set whose virtual columns are all zero after scale and alignment is the set of
        # MMSE-IRC off, with K_p, P_res and pa as computed
        if np.any(vq):
            pset, cmap = irc.position_set(hset, vq, vdexp)
            q, dexp = pset.q, list(pset.dexp)
        else:
            kv = 0
    epow, nq = (0, 0), [(0, 0)] * layers
    if not erased:
        live, nq = cp.set_power(est_re, est_im, est_exp, hset.r, hset.c, layer_mask, hc, dead_thresh)
        assert live == [bool(v) for v in hset.live]
        assert [cp.fl_value(v) for v in nq] == [int(v) for v in hset.nq]
        with_data = [k for k in range(layers) if (layer_mask >> k) & 1] if record is not None else []
        epow = cp.expected_power(nq, with_data, live, p_res)
        assert ci.expected_power(hset, with_data, cp.fl_value(p_res)) == cp.fl_pack(epow, cp.POW_MAN_W)
        if cover is not None:
            cover.add_set(est_re, est_im, est_exp, hset.r, hset.c, layer_mask, hc, live, nq, with_data, p_res,
                          (res_re, res_im, res_exp) if kp and not fallback else None)
    p_res, epow = cp.fl_pack(p_res, cp.MAN_W), cp.fl_pack(epow, cp.POW_MAN_W)
    return dict(layer_mask=layer_mask, kp=kp, kv=kv, fallback=int(fallback), erased=int(erased), gm=gm, gexp=gexp,
                dead_thresh=dead_thresh, p_res=p_res, pa=pa, epow=epow, hc=hc, est_re=est_re, est_im=est_im,
                est_exp=est_exp, codes=codes, res_exp=res_exp, res_re=res_re, res_im=res_im, q=q, dexp=dexp,
                cmap=cmap, nq=[cp.fl_pack(v, cp.MAN_W) for v in nq])


def write_set(out, case, layers, antennas):
    out.write(" ".join(str(case[k]) for k in ("layer_mask", "kp", "kv", "fallback", "erased", "gm", "gexp",
                                              "dead_thresh", "p_res", "pa", "epow")) + "\n")
    out.write(" ".join(str(int(v)) for v in case["hc"]) + "\n")
    for k in range(layers):
        out.write(" ".join(f"{int(case['est_re'][k, a])} {int(case['est_im'][k, a])}" for a in range(antennas)))
        out.write("\n")
    for k in range(layers):
        out.write(" ".join(str(int(v)) for v in case["est_exp"][k]) + "\n")
    out.write(" ".join(str(v) for v in case["codes"]) + "\n")
    out.write(" ".join(str(int(v)) for v in case["res_exp"]) + "\n")
    for s in range(12):
        out.write(" ".join(f"{int(case['res_re'][s, a])} {int(case['res_im'][s, a])}" for a in range(antennas)))
        out.write("\n")
    out.write(" ".join(str(int(d)) for d in case["dexp"]) + "\n")
    out.write(" ".join(str(int(c)) for c in case["cmap"]) + "\n")
    out.write(" ".join(str(v) for v in case["nq"]) + "\n")
    for a in range(antennas):
        out.write(" ".join(f"{int(case['q'][a, k, 0])} {int(case['q'][a, k, 1])}" for k in range(layers)))
        out.write("\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--antennas", type=int, default=8)
    parser.add_argument("--cases", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sets", type=int, default=0, metavar="LAYERS",
                        help="write whole H~ sets of this many layers instead of residual records alone")
    parser.add_argument("--stream", choices=("irc", "base", "mixed"),
                        help="sets that can follow each other, with K_p > 0, with K_p = 0, or one"
                        " with K_p > 0 and two erased")
    parser.add_argument("--power", action="store_true",
                        help="sets of high whitened power, with every layer carrying data")
    parser.add_argument("--carry", action="store_true",
                        help="sets whose norm, residual and power sums carry at every bit position, with"
                        " every layer carrying data, and a report of the carries they show")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cover = cc.Cover() if args.carry else None
    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"{args.cases}\n")
        for index in range(args.cases):
            if args.sets:
                write_set(out, make_set(rng, args.sets, args.antennas, index, args.stream, args.power, cover),
                          args.sets, args.antennas)
            else:
                write_case(out, make_case(rng, args.antennas, index), args.antennas)
    if cover is not None:
        lines, gaps = cover.report()
        print("\n".join(lines))
        if gaps:
            sys.exit("carry sets that miss bits: " + ", ".join(gaps))


if __name__ == "__main__":
    main()
