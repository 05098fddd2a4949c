import numpy as np

import cm_channel as chan
import cm_interference as itf
import cm_int as ci
import cm_irc as irc
import cm_layout as lay

TAG_W = 36
SC_FIELDS = (("wexp", 8), ("mu", 16), ("var", 24), ("sinr", 32), ("unb", 16), ("uexp", 6), ("llr_mult", 16),
             ("llr_shift", 5), ("drop", 1))
SC_W = sum(width for _, width in SC_FIELDS)
THROUGHPUT_SETS = 24
IRC_ISOLATED = 2  # IRC sets that meet an empty pipeline, for the latencies
IRC_THROUGHPUT = 12  # IRC sets sent back to back, for the interval


def table_mod(bank, alloc):
    return (alloc + 2 * bank) % 5


def pack(values, width):
    word = 0
    for position, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * position)
    return word


def complex_word(pairs):
    """Layer k at [32k+31:32k], I in the low half."""
    return pack([(int(re) & 0xFFFF) | ((int(im) & 0xFFFF) << 16) for re, im in pairs], 32)


def tag_word(seq, prb, update, bank, erase, slot):
    return (seq & 0xFFFF) | ((prb & 0x1FF) << 16) | ((update & 1) << 25) | ((bank & 1) << 26) | (
        (erase & 1) << 27) | ((slot & 0xFF) << 28)


INFO_W = 3 + TAG_W + 16 + 80


def info_word(owner, layer_mask, tag, cmap=None, kv=0, kp=0, fb=False):
    """Set record with the IRC fields above the base record."""
    cmap = list(range(len(owner))) if cmap is None else cmap
    word = (tag << 3) | (layer_mask << (3 + TAG_W)) | (pack(owner, 5) << (3 + TAG_W + 16))
    irc_fields = pack(cmap, 4) | (kv << 64) | (kp << 68) | (int(fb) << 72)
    return word | (irc_fields << INFO_W)


# largest |D| of the demapper per modulation, for components up to 32768 in magnitude
DEMAP_DMAX = {lay.MOD_PI2BPSK: 370720, lay.MOD_QPSK: 185360, lay.MOD_QAM16: 812592, lay.MOD_QAM64: 3299456,
              lay.MOD_QAM256: 13212992}


def expected_drop(wset, mods):
    """Guard drops and layers whose LLR scale gives only zero LLRs."""
    drop = wset.drop
    if wset.erased:
        return drop
    for k, mod in enumerate(mods):
        dmax = DEMAP_DMAX.get(mod, DEMAP_DMAX[lay.MOD_QPSK])
        if wset.mu[k] == 0 or wset.llr_mult[k] * dmax < 1 << (wset.llr_shift[k] - 1):
            drop |= 1 << k
    return drop


def scalar_word(wset, layers, drop=None):
    drop = wset.drop if drop is None else drop
    fields = []
    for k in range(layers):
        word = 0
        offset = 0
        for name, width in SC_FIELDS:
            value = (drop >> k) & 1 if name == "drop" else getattr(wset, name)[k]
            word |= (int(value) & ((1 << width) - 1)) << offset
            offset += width
        fields.append(word)
    return pack(fields, SC_W)


class SetSource:
    def __init__(self, params, rng):
        self.params = params
        self.rng = rng

    def estimate(self, layers, snr_db, kind="rayleigh", codes=None, pairs=((0, 1),)):
        params, rng = self.params, self.rng
        noise = 65536.0 * np.exp(rng.uniform(-0.7, 0.7, params.antennas))
        if kind == "correlated":
            h = chan.correlated(rng, params.antennas, layers, 0.9, 0.8)
        elif kind == "colocated":
            h = chan.colocated(rng, params.antennas, layers, pairs, 0.05)
        elif kind == "identical":
            h = chan.colocated(rng, params.antennas, layers, pairs, 0.0)
        else:
            h = chan.rayleigh(rng, params.antennas, layers)
        h = np.sqrt(noise * 10 ** (snr_db / 10))[:, None] * h
        est = chan.Estimate(params, h, noise)
        if codes is not None:
            est.codes = list(codes)
        return est


def full_scale_set(params, rng, mask, mods, want_rerun, attempts=200):
    """Whitened entries near 128 with pairs of identical columns, drawn until the guard reruns."""
    nl, na = params.layers, params.antennas
    for _ in range(attempts):
        q = np.zeros((na, nl, 2), np.int64)
        q[..., 0] = rng.integers(-23000, 23000, (na, nl))
        q[..., 1] = rng.integers(-23000, 23000, (na, nl))
        for k in range(1, nl, 2):
            q[:, k] = q[:, k - 1]
        hset = ci.HSet(q, [7] * nl, mask, False, np.ones(na, bool), np.zeros(na, bool), np.zeros(na, bool),
                       [0] * na, [0] * na, [0] * nl)
        AI, AQ, load = ci.gram(hset)
        factor = ci.cholesky(AI, AQ, load)
        if (factor.passes > 1) == want_rerun:
            break
    return hset, (AI, AQ, load), factor, ci.solve(hset, factor, mods)


def loaded_set(hset, loads, mods):
    """Gram, factor and W set of hset with the loading replaced by loads."""
    AI, AQ, gram_load = ci.gram(hset)
    for k in range(len(loads)):
        AI[k][k] += loads[k] - gram_load[k]
    factor = ci.cholesky(AI, AQ, list(loads))
    return (AI, AQ, list(loads)), factor, ci.solve(hset, factor, mods)


def weak_layer_set(params, rng, target):
    """An H~ set and loading whose last layer has the SINR code target.

    The weak last layer gets the loading of an H~ column at exponent 0, because at the Gram
    loading of its clamped exponent the gain resolves SINR codes only in steps of about 16.
    """
    nl, na = params.layers, params.antennas
    noise = 65536.0 * np.exp(rng.uniform(-0.7, 0.7, na))
    base = chan.rayleigh(rng, na, nl) * np.sqrt(noise * 10.0)[:, None]
    hc = np.zeros(na, bool)
    low, high = -80.0, 0.0
    for _ in range(60):
        middle = (low + high) / 2
        h = base.copy()
        h[:, nl - 1] *= 10 ** (middle / 20)
        est = chan.Estimate(params, h, noise)
        hset = ci.cond_estimate(est.re, est.im, est.exp, est.codes, (1 << nl) - 1, hc, 0x100, 1)
        loads = ci.gram(hset)[2]
        loads[nl - 1] = 1 << 22
        code = loaded_set(hset, loads, [lay.MOD_QPSK] * nl)[2].sinr[nl - 1]
        if code == target:
            return hset, loads
        if code < target:
            low = middle
        else:
            high = middle
    raise ValueError(f"no weak-layer gain gives SINR code {target}")


def _fields(est):
    return est.re, est.im, est.exp, est.codes


def build_sets(params, rng):
    """(hset, factor, wset, info fields) for the throughput run, then the corner cases."""
    nl, na = params.layers, params.antennas
    source = SetSource(params, rng)
    full = (1 << nl) - 1
    cases = []
    for _ in range(THROUGHPUT_SETS):
        cases.append(dict(est=source.estimate(nl, float(rng.uniform(0, 20))), mask=full))
    kinds = ["rayleigh", "correlated", "colocated", "identical"]
    for count in range(1, nl + 1):
        mask = 0
        for layer in rng.permutation(nl)[:count]:
            mask |= 1 << int(layer)
        kind = kinds[count % 4]
        cases.append(dict(est=source.estimate(nl, float(rng.uniform(-5, 30)), kind), mask=mask))
    few = np.zeros(na, bool)
    few[: na - max(nl // 2, 1)] = True  # fewer live antennas than layers
    cases.append(dict(est=source.estimate(nl, 15.0), mask=full, hc=few))
    cases.append(dict(est=source.estimate(nl, 20.0, codes=[0] * na), mask=full, floor=0))
    cases.append(dict(est=source.estimate(nl, 10.0, codes=[0xFFFF] * na), mask=full))
    cases.append(dict(est=source.estimate(nl, 30.0, "identical", pairs=((0, nl - 1),)), mask=full))
    cases.append(dict(est=source.estimate(nl, 10.0), mask=full, erased=True))
    cases.append(dict(est=source.estimate(nl, 25.0, "correlated"), mask=full))
    all_hc = np.ones(na, bool)
    cases.append(dict(est=source.estimate(nl, 10.0), mask=full, hc=all_hc))
    for want_rerun in (True, True, False):
        cases.append(dict(full_scale=True, mask=full, want_rerun=want_rerun))
    for _ in range(8):
        mask = int(rng.integers(1, full + 1))
        cases.append(dict(est=source.estimate(nl, float(rng.uniform(-5, 30)), kinds[int(rng.integers(0, 4))]),
                          mask=mask, erased=bool(rng.random() < 0.2)))

    out = []
    for seq, case in enumerate(cases):
        bank = seq % 2
        owner = [int(rng.integers(0, 24)) for _ in range(nl)]
        mods = [table_mod(bank, owner[k]) for k in range(nl)]
        erased = case.get("erased", False)
        if case.get("full_scale"):
            hset, gram, factor, wset = full_scale_set(params, rng, case["mask"], mods, case["want_rerun"])
        else:
            hc = case.get("hc", np.zeros(na, bool))
            hset, gram, factor, wset = ci.w_path(case["est"], case["mask"], hc, mods, 0x100, case.get("floor", 1),
                                                 erased)
        tag = tag_word(seq, seq % params.prbs, seq % 2, bank, erased, seq // 7)
        out.append(dict(hset=hset, gram=gram, factor=factor, wset=wset, info=info_word(owner, case["mask"], tag),
                        tag=tag, drop=expected_drop(wset, mods), direct=False))

    # A layer without a channel estimate, whose gain is zero
    blank = source.estimate(nl, 15.0)
    blank.re[nl - 1] = 0
    blank.im[nl - 1] = 0
    seq = len(out)
    bank = seq % 2
    owner = [int(rng.integers(0, 24)) for _ in range(nl)]
    mods = [table_mod(bank, owner[k]) for k in range(nl)]
    hset, gram, factor, wset = ci.w_path(blank, full, np.zeros(na, bool), mods)
    tag = tag_word(seq, seq % params.prbs, seq % 2, bank, 0, seq // 7)
    out.append(dict(hset=hset, gram=gram, factor=factor, wset=wset, info=info_word(owner, full, tag), tag=tag,
                    drop=expected_drop(wset, mods), direct=False))

    # The sets below go straight to the substitution with loadings that the Gram unit never
    # applies (it applies at least 2^8). First, loadings from 0 to 2^22, so that the unit
    # column shifts c_j reach 9 and 10, which needs a loading below 2^5.
    direct = []
    ladder = [0, 1, 3, 7, 8, 15, 16, 31, 32, 63, 255, 256, 1024, 1 << 16, 1 << 20, 1 << 22]
    for turn in range(3):
        hset = ci.cond_estimate(*_fields(source.estimate(nl, 25.0)), full, np.zeros(na, bool), 0x100, 1)
        direct.append((hset, [ladder[(5 * k + 3 * turn) % len(ladder)] for k in range(nl)], None))

    # Then a weak layer on either side of the SINR code below which its LLR scale gives only
    # zero LLRs, for every modulation.
    edges = {5: [lay.MOD_PI2BPSK], 6: [lay.MOD_PI2BPSK], 11: [lay.MOD_QPSK], 12: [lay.MOD_QPSK, lay.MOD_QAM16],
             13: [lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256], 14: [lay.MOD_QAM64, lay.MOD_QAM256]}
    for target, weak_mods in edges.items():
        hset, loads = weak_layer_set(params, rng, target)
        direct += [(hset, loads, mod) for mod in weak_mods]

    out += irc_sets(params, rng, len(out))
    out += irc_timing_sets(params, rng, len(out))
    if params.antennas >= 64 and not any(item["factor"].passes > 1 for item in out):
        raise ValueError("no chained set reruns the pivot guard")

    for hset, loads, weak_mod in direct:
        seq = len(out)
        bank = seq % 2
        owner = [int(rng.integers(0, 24)) for _ in range(nl)]
        if weak_mod is not None:
            owner[nl - 1] = (weak_mod - 2 * bank) % 5
        mods = [table_mod(bank, owner[k]) for k in range(nl)]
        gram, factor, wset = loaded_set(hset, loads, mods)
        tag = tag_word(seq, seq % params.prbs, seq % 2, bank, 0, seq // 7)
        out.append(dict(hset=hset, gram=gram, factor=factor, wset=wset, info=info_word(owner, full, tag), tag=tag,
                        drop=expected_drop(wset, mods), direct=True))
    out += irc_direct_sets(params, rng, len(out))
    return out


# MMSE-IRC SETS
GAMMA_CODES = (4096, 1024, 16384, 65535)


def _layer_list(rng, nl, count):
    return sorted(int(k) for k in rng.choice(nl, count, replace=False))


def irc_record(params, rng, layer_list, snr_db, icfg, residual="estimated"):
    """Estimate and residual records with the PRB's layers in their own columns."""
    na, nl = params.antennas, params.layers
    noise = 65536.0 * np.exp(rng.uniform(-0.7, 0.7, na))
    h = np.sqrt(noise * 10 ** (snr_db / 10))[:, None] * chan.rayleigh(rng, na, len(layer_list))
    h_hat, values, _, _, _ = itf.prb_trial(rng, h, noise, icfg, 0, lay.MOD_QPSK)
    if residual == "zero":
        values = np.zeros_like(values)
    elif residual == "layer":
        # every RE carries the first layer's channel, so each virtual column lies on it
        values = np.tile(h_hat[:, 0][None, :], (itf.DMRS_RES, 1)) * float(rng.uniform(0.5, 2.0))
    full = np.zeros((na, nl), complex)
    full[:, layer_list] = h_hat
    return chan.Estimate(params, full, noise), itf.Residual(params, values)


def twin_virtual_set(params, rng, prb_layers, kv):
    """Position set with full-scale columns and every virtual column a copy of the first one.

    The copies sit at the virtual loading clamp, where the error of the first update of the
    copies reaches their floor, so the guard reruns about half of these sets at 16 layers.
    """
    nl, na = params.layers, params.antennas
    used = prb_layers + kv
    q = np.zeros((na, nl, 2), np.int64)
    q[:, :used] = rng.choice([-32767, 32767], (na, used, 2))
    q[:, prb_layers + 1:used] = q[:, prb_layers:prb_layers + 1]
    dexp = [7] * prb_layers + [irc.VIRTUAL_DEXP_MAX] * kv + [0] * (nl - used)
    return ci.HSet(q, dexp, (1 << used) - 1, False, np.ones(na, bool), np.zeros(na, bool), np.zeros(na, bool),
                   [0] * na, [0] * na, [0] * nl)


def position_item(pset, layer_list, kv, kp, mods, extra_drop=0):
    """Gram, factor and W sets of a position set through the model's IRC steps.

    extra_drop adds guard drop flags by position, for the factors that the bench sends
    straight to the substitution.
    """
    nl = len(mods)
    prb_layers = len(layer_list)
    cmap = layer_list + [0] * (nl - prb_layers)
    mods_pos = [mods[cmap[k]] if k < prb_layers else None for k in range(nl)]
    AI, AQ, load = irc.gram(pset, prb_layers, kv)
    factor = ci.cholesky(AI, AQ, load, wide=kv > 0)
    factor.drop |= extra_drop
    wpos = ci.solve(pset, factor, mods_pos)
    wset, dropped = irc.layer_wset(wpos, factor, cmap, prb_layers, kv)
    return (AI, AQ, load), factor, wset, cmap, dropped


def irc_sets(params, rng, start):
    """IRC sets for the chained run: estimated, zero and collapsed residuals, fallback and erasure."""
    nl, na = params.layers, params.antennas
    hc = np.zeros(na, bool)
    out = []
    plans = []
    for count in (1, 2, nl // 2, nl - 1):
        plans.append(dict(layers=_layer_list(rng, nl, count), residual="estimated"))
    plans.append(dict(layers=_layer_list(rng, nl, max(nl // 4, 1)), residual="zero"))
    plans.append(dict(layers=_layer_list(rng, nl, max(nl // 4, 1)), residual="layer"))
    plans.append(dict(layers=_layer_list(rng, nl, 2), residual="estimated", fallback=True))
    plans.append(dict(layers=_layer_list(rng, nl, 2), residual="estimated", erased=True))
    for _ in range(2):
        plans.append(dict(layers=_layer_list(rng, nl, int(rng.integers(1, nl - 1))), residual="twin"))
    for plan in plans:
        out.append(irc_item(params, rng, plan, start + len(out), GAMMA_CODES[len(out) % len(GAMMA_CODES)]))
    return out


def irc_item(params, rng, plan, seq, code):
    """One chained IRC set of a plan from irc_sets."""
    nl, na = params.layers, params.antennas
    hc = np.zeros(na, bool)
    bank = seq % 2
    owner = [int(rng.integers(0, 24)) for _ in range(nl)]
    mods = [table_mod(bank, owner[k]) for k in range(nl)]
    layer_list = plan["layers"]
    mask = sum(1 << k for k in layer_list)
    erased = plan.get("erased", False)
    fallback = plan.get("fallback", False)
    k_max = 12 if plan["residual"] == "twin" else int(rng.integers(1, 13))
    kp = irc.virtual_columns(k_max, 1, nl, len(layer_list))
    if plan["residual"] == "twin":
        kv = kp
        pset = twin_virtual_set(params, rng, len(layer_list), kv)
        gram, factor, wset, cmap, dropped = position_item(pset, layer_list, kv, kp, mods)
    else:
        icfg = itf.InterferenceConfig(rank=int(rng.integers(1, 5)), power_db=float(rng.uniform(0, 30)))
        est, res = irc_record(params, rng, layer_list, float(rng.uniform(0, 30)), icfg, plan["residual"])
        gm, gexp = irc.gamma_scale(code)
        ircset = irc.w_path(est, res, mask, hc, mods, kp, gm, gexp, erased=erased, fallback=fallback)
        kv, cmap, dropped, factor, wset = (ircset.kv, ircset.cmap, ircset.dropped_virtual, ircset.factor,
                                           ircset.wset)
        pset = ircset.pset if kv else ircset.hset
        prb_layers = len(layer_list) if kv else 0
        gram = irc.gram(pset, prb_layers, kv) if kv else ci.gram(pset)
    tag = tag_word(seq, seq % params.prbs, seq % 2, bank, erased, seq // 7)
    return dict(hset=pset, gram=gram, factor=factor, wset=wset, info=info_word(owner, mask, tag, cmap, kv, kp, fallback),
                tag=tag, drop=expected_drop(wset, mods), direct=False, vdrop=dropped, kv=kv)


def irc_timing_sets(params, rng, start):
    """Sets with virtual columns and estimated residuals for the IRC latency and interval.

    The first IRC_ISOLATED meet an empty pipeline and pass the guard at once, and the
    IRC_THROUGHPUT after them are sent back to back.
    """
    nl = params.layers
    out = []
    while len(out) < IRC_ISOLATED + IRC_THROUGHPUT:
        plan = dict(layers=_layer_list(rng, nl, int(rng.integers(1, nl))), residual="estimated")
        item = irc_item(params, rng, plan, start + len(out), GAMMA_CODES[len(out) % len(GAMMA_CODES)])
        if item["kv"] == 0 or (len(out) < IRC_ISOLATED and item["factor"].passes > 1):
            continue
        item["timing"] = True
        out.append(item)
    return out


def irc_direct_sets(params, rng, start):
    """IRC factors with guard drops on layer and virtual positions, sent straight to the substitution."""
    nl, na = params.layers, params.antennas
    out = []
    for _ in range(2):
        seq = start + len(out)
        bank = seq % 2
        owner = [int(rng.integers(0, 24)) for _ in range(nl)]
        mods = [table_mod(bank, owner[k]) for k in range(nl)]
        layer_list = _layer_list(rng, nl, int(rng.integers(1, nl)))
        kv = nl - len(layer_list)
        icfg = itf.InterferenceConfig(rank=2, power_db=20.0)
        est, res = irc_record(params, rng, layer_list, 15.0, icfg)
        gm, gexp = irc.gamma_scale(4096)
        hset = ci.cond_estimate(est.re, est.im, est.exp, est.codes, sum(1 << k for k in layer_list),
                                np.zeros(na, bool), 0x100, 1)
        virtual_q, virtual_dexp = irc.cond_residual(res.re, res.im, res.exp, hset, kv, gm, gexp)
        pset, _ = irc.position_set(hset, virtual_q, virtual_dexp)
        extra = (1 << len(layer_list)) | (1 << (nl - 1)) | 1
        gram, factor, wset, cmap, dropped = position_item(pset, layer_list, kv, kv, mods, extra)
        tag = tag_word(seq, seq % params.prbs, seq % 2, bank, 0, seq // 7)
        out.append(dict(hset=pset, gram=gram, factor=factor, wset=wset,
                        info=info_word(owner, sum(1 << k for k in layer_list), tag, cmap, kv, kv), tag=tag,
                        drop=expected_drop(wset, mods), direct=True, vdrop=dropped))
    return out


def write_vectors(params, rng, path):
    sets = build_sets(params, rng)
    nl, na = params.layers, params.antennas
    lines = [f"P {nl} {na} {len(sets)} {THROUGHPUT_SETS}"]
    irc_start = next(i for i, item in enumerate(sets) if item.get("timing"))
    lines.append(f"IRC {irc_start} {IRC_ISOLATED} {IRC_THROUGHPUT}")
    for bank in range(2):
        for alloc in range(24):
            lines.append(f"TAB {bank} {alloc} {table_mod(bank, alloc)}")
    for item in sets:
        hset, factor, wset = item["hset"], item["factor"], item["wset"]
        erased = 1 if wset.erased else 0
        lines.append(f"SET {item['info']:x} {pack(hset.dexp, 8):x} {factor.passes} {erased} {int(item['direct'])}")
        for a in range(na):
            lines.append(f"Q {complex_word(hset.q[a]):x}")
        AI, AQ, load = item["gram"]
        lines.append(f"GA {pack(load, 32):x}")
        for k in range(nl):
            lines.append(f"A {pack([(AI[k][j] & 0xFFFFFFFF) | ((AQ[k][j] & 0xFFFFFFFF) << 32) if j <= k else 0 for j in range(nl)], 64):x}")
        lines.append(f"CL {pack(factor.load, 32):x} {factor.drop:x}")
        for k in range(nl):
            row = []
            for j in range(nl):
                if j < k:
                    row.append((factor.lI[k][j] & 0xFFFFFFFF) | ((factor.lQ[k][j] & 0xFFFFFFFF) << 32))
                elif j == k:
                    row.append((factor.ldiag[k] & 0xFFFFFFFF) | ((factor.rdiag[k] & 0xFFFFFFFF) << 32))
                else:
                    row.append(0)
            lines.append(f"L {pack(row, 64):x}")
        for a in range(na):
            lines.append(f"W {complex_word(wset.w[:, a]):x}")
        lines.append(f"SC {scalar_word(wset, nl, item['drop']):x}")
        lines.append(f"R {pack(wset.sinr, 32):x} {pack(wset.mu, 16):x} {item['drop']:x} {item.get('vdrop', 0):x}")
    lines.append("END")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return sets
