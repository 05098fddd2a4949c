"""Carry sets for the conditioning set bench, whose norm, residual and power sums carry at
every bit position, and the carries that the bench would see go wrong."""
import functools
from math import isqrt

import numpy as np

import cm_int as ci
import cond_power as cp

BIG_CODE = 1  # c = -15, the only code that reaches x = 0
FINE_CODE = 1024 | (10 << 11)  # c = -30 with the same r as BIG_CODE
FINE_EXP = 6  # x = -24 on FINE_CODE, where each step of m moves v by at most one
SPREAD_CODES = (1, 2, 3, 4, 700 | (4 << 11), 1500 | (6 << 11), 600 | (8 << 11))
MAGNITUDES = np.arange(32768, dtype=np.int64)


def bitlen(values):
    return np.frexp(values.astype(np.float64))[1].astype(np.int64)


@functools.lru_cache(maxsize=None)
def whiten_of(code):
    r, c, _ = ci.noise_whitening(code, 1)
    return int(r), int(c)


# ENTRY SEARCH
@functools.lru_cache(maxsize=None)
def part_table(r, x):
    """Energy shift, larger-part value and bit length of every part magnitude at r, x."""
    p = MAGNITUDES * r
    b = bitlen(p)
    small = (p == 0) | (b + x <= 7)
    f = np.where(small, 0, b + x - 7)
    s = -(x + 8)
    v = (p + (1 << (s - 1))) >> s if s >= 1 else p << -s
    a = np.where(b <= 15, p << np.clip(15 - b, 0, None), p >> np.clip(b - 15, 0, None))
    head = np.where(small, np.minimum(v, 32767), a)
    return p, b, small, f, head


def best_partner(r, x, p, b, small, head, bound):
    """Largest smaller part, for every larger part, with the square sum within bound."""
    a2 = head * head
    rem = bound - a2
    ok = rem >= 0
    rem = np.where(ok, rem, 0)
    root = np.floor(np.sqrt(rem.astype(np.float64))).astype(np.int64)
    root = np.where((root + 1) * (root + 1) <= rem, root + 1, root)
    root = np.where(root * root > rem, root - 1, root)
    root = np.minimum(root, head)
    s = -(x + 8)
    if s >= 1:
        m_small = (((root + 1) << s) - (1 << (s - 1)) - 1) // r
    else:
        m_small = root // (r << -s)
    m_small = np.where(root >= 32767, MAGNITUDES, m_small)
    up = np.clip(b - 15, 0, None)
    m_big = np.where(b >= 15, (((root + 1) << up) - 1) // r, root // (r << np.clip(15 - b, 0, None)))
    m_q = np.clip(np.where(small, m_small, m_big), 0, MAGNITUDES)
    pq = p[m_q]
    part = np.where(small, head[m_q], np.where(b <= 15, pq << np.clip(15 - b, 0, None), pq >> up))
    return ok, m_q, a2 + part * part


@functools.lru_cache(maxsize=None)
def exp_top(r, x):
    p = int(part_table(r, x)[0][-1])
    return cp.entry_energy(p, p, x)


def closest_below(r, c, target, exps=range(16)):
    """Part magnitudes and exponent of the largest entry energy at or below target. Of the
    exponents that reach target, the two lowest give the finest steps."""
    reach = [int(e) for e in sorted(exps) if exp_top(r, int(e) + c) >= target]
    best = (0, 0, 0, 0)
    for e in reach[:2] or [int(max(exps))]:
        x = e + c
        p, b, small, f, head = part_table(r, x)
        bound = np.array([min(target >> (2 * k), 1 << 62) for k in range(int(f.max()) + 1)], np.int64)[f]
        ok, m_q, base = best_partner(r, x, p, b, small, head, bound)
        if not ok.any():
            continue
        value = np.where(ok, base.astype(np.float64) * 4.0 ** f, -1.0)
        for m_i in np.argsort(value)[-4:]:
            if not ok[m_i]:
                continue
            w2 = cp.entry_energy(int(m_i) * r, int(m_q[m_i]) * r, x)
            if best[3] < w2 <= target:
                best = (int(m_i), int(m_q[m_i]), e, w2)
    return best


def entry_at(rng, r, c, level, exps=range(16)):
    """A random-phase entry whose energy is about 2^level, or the nearest the exponents allow."""
    exps = [int(e) for e in exps]
    amplitude = 2.0 ** ((level - 16) / 2) / r
    fits = [e for e in exps if 2 ** 7 <= amplitude / 2.0 ** (e + c) < 32767]
    if fits:
        e = int(rng.choice(fits))
    else:
        e = max(exps) if amplitude / 2.0 ** (max(exps) + c) >= 32767 else min(exps)
    magnitude = min(amplitude / 2.0 ** (e + c), 32767.0 * np.sqrt(2))
    phase = rng.uniform(0, 2 * np.pi)
    m_i = int(np.clip(np.round(magnitude * np.cos(phase)), -32767, 32767))
    m_q = int(np.clip(np.round(magnitude * np.sin(phase)), -32767, 32767))
    return m_i, m_q, e


def turned(rng, r, x, m_i, m_q):
    """The entry with random signs and parts swapped, where that keeps its energy."""
    w2 = cp.entry_energy(m_i * r, m_q * r, x)
    s_i, s_q = rng.choice([-1, 1], 2)
    n_i, n_q = (m_q, m_i) if rng.random() < 0.5 else (m_i, m_q)
    n_i, n_q = int(s_i * n_i), int(s_q * n_q)
    if cp.entry_energy(n_i * r, n_q * r, x) == w2:
        return n_i, n_q
    return m_i, m_q


# EXACT REMAINDERS
def two_squares(n, limit):
    for a in range(min(isqrt(n), limit), isqrt(n // 2) - 1, -1):
        b = isqrt(n - a * a)
        if b * b == n - a * a and b <= limit:
            return [a, b]
    return None


def squares(n, count, limit, rng):
    """count values up to limit whose squares sum to n."""
    values = []
    while n > 0 and len(values) < count - 4:
        v = min(limit, isqrt(n))
        if v > 64 and rng.random() < 0.5:
            v -= int(rng.integers(0, 8))
        values.append(v)
        n -= v * v
    # Four squares that sum to a multiple of 8 are all even, so the search runs on n / 4
    scale = 0
    while n and n % 8 == 0:
        n //= 4
        scale += 1
    first = min(limit >> scale, isqrt(n))
    for a in range(first, max(-1, first - 64), -1):
        second = min(a, isqrt(n - a * a))
        for b in range(second, max(-1, second - 64), -1):
            rest = two_squares(n - a * a - b * b, limit >> scale)
            if rest is not None:
                return values + [v << scale for v in [a, b] + rest] + [0] * (count - 4 - len(values))
    raise ValueError(f"no sum of {count} squares up to {limit}^2 is {n << 2 * scale}")


def fine_magnitude(r, v):
    """Smallest m >= 0 whose Q.8 part at x = -24 is v."""
    m = 0 if v == 0 else -((32768 - v * 65536) // r)
    assert (m * r + 32768) >> 16 == v
    return m


def fine_limit(r):
    return (32767 * r + 32768) >> 16


# SUM BUILDERS
def top_energy(r, c):
    x = 15 + c
    return max(cp.entry_energy(-32768 * r, -32768 * r, x), cp.entry_energy(32767 * r, 32767 * r, x))


def spread_levels(rng, caps, total):
    """Levels of energies up to caps whose sum is about total. A quarter of them stay
    log-uniform from 2^12, so that every bit position has terms below it."""
    count = len(caps)
    fixed = count // 4
    total = min(total, 0.95 * caps.sum())
    low = min(12.0, np.log2(total) - 10)
    level = low + (np.log2(total) - 4 - low) * rng.random(count)
    for _ in range(80):
        energy = np.minimum(2.0 ** level, caps)
        gap = np.log2(total / energy.sum())
        if abs(gap) < 0.002:
            break
        level[fixed:] = np.minimum(level[fixed:] + gap, np.log2(caps[fixed:]))
    return level


class Builder:
    """Antenna roles of one set: spread entries of random level, greedy entries that cut the
    rest to a few bits, and fine entries of one Q.8 step that take the rest exactly."""

    def __init__(self, rng, antennas):
        fine = 4 if antennas >= 32 else 2
        low = 2 if antennas >= 32 else 1
        order = [int(a) for a in rng.permutation(antennas)]
        self.fine = sorted(order[:fine])
        self.greedy = order[fine + low:fine + low + 2] + order[fine:fine + low]
        self.spread = sorted(order[fine + low + 2:])
        self.codes = [BIG_CODE] * antennas
        for a in self.fine + order[fine:fine + low]:
            self.codes[a] = FINE_CODE
        for a in self.spread:
            if rng.random() < 0.3:
                self.codes[a] = int(rng.choice(SPREAD_CODES))
        self.whiten = [whiten_of(code) for code in self.codes]
        self.caps = np.array([float(top_energy(*self.whiten[a])) for a in self.spread])
        self.big = top_energy(*self.whiten[self.greedy[0]])
        self.limit = fine_limit(self.whiten[self.fine[0]][0])
        self.column_max = int(self.caps.sum()) + 2 * self.big
        self.residual_max = 12 * (int(self.caps.sum()) // 2 + self.big)

    def energy(self, a, m_i, m_q, e):
        r, c = self.whiten[a]
        return cp.entry_energy(int(m_i) * r, int(m_q) * r, int(e) + c)

    def column(self, rng, target):
        """Entries (m_i, m_q, e) of one layer whose energies sum to target."""
        antennas = len(self.codes)
        gain = 1.0
        for _ in range(40):
            entries = [(0, 0, 0)] * antennas
            keep = min(target * rng.uniform(0.3, 0.7), self.big * rng.uniform(0.3, 0.85))
            energy = {a: 0 for a in self.spread}
            if target - keep > 2 ** 14:
                for a, level in zip(self.spread, spread_levels(rng, self.caps, (target - keep) * gain)):
                    entries[a] = entry_at(rng, *self.whiten[a], level)
                    energy[a] = self.energy(a, *entries[a])
                gain *= min(4.0, max(0.25, (target - keep) / max(sum(energy.values()), 1)))
            rest = target - sum(energy.values())
            # Move the largest spread entries until the greedy ones can take the rest
            for a in sorted(self.spread, key=lambda a: -energy[a]):
                if 0 <= rest <= self.big:
                    break
                r, c = self.whiten[a]
                m_i, m_q, e, w2 = closest_below(r, c, max(0, energy[a] + rest - self.big // 2))
                entries[a] = (*turned(rng, r, e + c, m_i, m_q), e)
                rest += energy[a] - w2
                energy[a] = w2
            if rest < 0 or rest > self.big:
                continue
            for a in self.greedy:
                if rest <= len(self.fine) * self.limit ** 2 // 2:
                    break
                r, c = self.whiten[a]
                m_i, m_q, e, w2 = closest_below(r, c, rest)
                entries[a] = (*turned(rng, r, e + c, m_i, m_q), e)
                rest -= w2
            if rest > len(self.fine) * self.limit ** 2 // 2:
                continue
            r = self.whiten[self.fine[0]][0]
            values = squares(rest, 2 * len(self.fine), self.limit, rng)
            for n, a in enumerate(self.fine):
                entries[a] = (fine_magnitude(r, values[2 * n]), fine_magnitude(r, values[2 * n + 1]), FINE_EXP)
            assert sum(self.energy(a, *entries[a]) for a in range(antennas)) == target
            return entries
        raise ValueError(f"no column sums to {target}")

    def residual(self, rng, target):
        """Residual mantissas [12, antennas] and exponents whose energies sum to target."""
        antennas = len(self.codes)
        cap = 2 ** 33
        gain = 1.0
        for _ in range(40):
            re = np.zeros((12, antennas), np.int64)
            im = np.zeros((12, antennas), np.int64)
            exps = np.zeros(antennas, np.int64)
            keep = min(target * rng.uniform(0.3, 0.7), 12 * self.big * rng.uniform(0.3, 0.85))
            energy = {(s, a): 0 for s in range(12) for a in self.spread}
            if target - keep > 2 ** 14:
                for a, level in zip(self.spread, spread_levels(rng, self.caps, (target - keep) * gain / 12)):
                    r, c = self.whiten[a]
                    exps[a] = entry_at(rng, r, c, level)[2]
                    for s in range(12):
                        re[s, a], im[s, a], _ = entry_at(rng, r, c, level - 2 * rng.random(), [exps[a]])
                        energy[s, a] = self.energy(a, re[s, a], im[s, a], exps[a])
                gain *= min(4.0, max(0.25, (target - keep) / max(sum(energy.values()), 1)))
            rest = target - sum(energy.values())
            for s, a in sorted(energy, key=lambda key: -energy[key]):
                if 0 <= rest <= 12 * self.big:
                    break
                r, c = self.whiten[a]
                m_i, m_q, e, w2 = closest_below(r, c, max(0, energy[s, a] + rest - 6 * self.big), [exps[a]])
                re[s, a], im[s, a] = turned(rng, r, e + c, m_i, m_q)
                rest += energy[s, a] - w2
                energy[s, a] = w2
            if rest < 0 or rest > 12 * self.big:
                continue
            for a in self.greedy:
                r, c = self.whiten[a]
                for s in range(12):
                    if rest <= cap:
                        break
                    m_i, m_q, e, w2 = closest_below(r, c, rest, [exps[a]] if s else range(16))
                    if s and 2 * w2 < min(rest, exp_top(r, e + c)):
                        break
                    exps[a] = e
                    re[s, a], im[s, a] = turned(rng, r, e + c, m_i, m_q)
                    rest -= w2
            if rest > cap:
                continue
            r = self.whiten[self.fine[0]][0]
            values = squares(rest, 24 * len(self.fine), self.limit, rng)
            for n, a in enumerate(self.fine):
                exps[a] = FINE_EXP
                for s in range(12):
                    re[s, a] = fine_magnitude(r, values[24 * n + 2 * s])
                    im[s, a] = fine_magnitude(r, values[24 * n + 2 * s + 1])
            assert sum(self.energy(a, re[s, a], im[s, a], exps[a]) for s in range(12)
                       for a in range(antennas)) == target
            return re, im, exps
        raise ValueError(f"no residual sums to {target}")


def split_power(rng, total, count, cap):
    """count rounded norm values, each a 30-bit mantissa and exponent at most cap, summing to total."""
    values = []
    keep = int(min(total, cap) * rng.uniform(0.2, 0.9))
    budget = total - keep
    for n in range(count - 3):
        share = budget // (count - 3 - n)
        if n < count - 4:
            share = int(share * rng.uniform(0.7, 1.3))
        value = cp.fl_value(cp.fl(min(share, cap, budget), cp.MAN_W))
        values.append(value)
        budget -= value
    rest = keep + budget
    for _ in range(3):
        value = cp.fl_value(cp.fl(rest, cp.MAN_W))
        values.append(value)
        rest -= value
    assert rest == 0 and max(values) <= cap, (total, values)
    order = rng.permutation(count)
    return [values[n] for n in order]


def norm_target(rng, nq):
    """A column norm N with fl((N + 128) >> 8, 30) equal to the value nq."""
    if nq == 0:
        return int(rng.integers(0, 128))
    step = 1 << (max(0, nq.bit_length() - cp.MAN_W) + 8)
    return 256 * nq - 128 + (int(rng.integers(0, step)) if rng.random() < 0.5 else 0)


def edge_norm(rng, m, kind):
    """By kind, N just past 2^m, N + 128 just past 2^m, or N + 128 just below 2^m."""
    spare = int(rng.integers(0, 128))
    return ((1 << m) + spare, (1 << m) - 128 + spare, (1 << m) - 129 - spare)[kind]


def edge_residual(rng, k, up):
    """Sres whose product with 2731, rounded by 2^23, lands at or just below 2^(k - 23)."""
    if up:
        return -((2 ** 22 - 2 ** k) // 2731) + int(rng.integers(0, 4))
    return (2 ** k - 2 ** 22 - 1) // 2731 - int(rng.integers(0, 4))


# SET RECORDS
def flavor_of(index):
    return "top" if index % 16 == 15 else ("uniform", "edge", "uniform", "power")[index % 4]


def carry_record(rng, layers, antennas, index):
    """Estimates and residuals of one set of the carry sweep."""
    flavor = flavor_of(index)
    turn = sum(1 for n in range(index) if flavor_of(n) == flavor)
    est = np.zeros((2, layers, antennas), np.int64)
    est_exp = np.zeros((layers, antennas), np.int64)
    res = np.zeros((2, 12, antennas), np.int64)
    res_exp = np.zeros(antennas, np.int64)
    full = (1 << layers) - 1

    if flavor == "uniform":
        # Every entry of a column at one level just below 2^j, and every residual at one
        # level, with FINE_CODE below 2^48 and BIG_CODE above
        low = turn % 2 == 1
        code = FINE_CODE if low else BIG_CODE
        codes = [code] * antennas
        r, c = whiten_of(code)
        levels = list(range(16, 48)) if low else list(range(46, 78))
        layer_mask, kp = full & ~(1 << int(rng.integers(0, layers))), 1
        active = [k for k in range(layers) if (layer_mask >> k) & 1]
        for n, k in enumerate(active):
            m_i, m_q, e, _ = closest_below(r, c, (1 << levels[(turn // 2 * len(active) + n) % 32]) - 1)
            for a in range(antennas):
                est[0, k, a], est[1, k, a] = turned(rng, r, e + c, m_i, m_q)
            est_exp[k] = e
        m_i, m_q, e, _ = closest_below(r, c, (1 << levels[turn // 2 % 32]) - 1)
        res_exp[:] = e
        for s in range(12):
            for a in range(antennas):
                res[0, s, a], res[1, s, a] = turned(rng, r, e + c, m_i, m_q)

    elif flavor == "top":
        # Every entry at the largest energy, with every layer, or with K = 1 or K = 12
        codes = [BIG_CODE] * antennas
        kp = (0, 1, min(12, layers - 1))[turn % 3]
        layer_mask = full >> kp
        est[:] = -32768
        est_exp[:] = 15
        res[:] = -32768
        res_exp[:] = 15

    elif flavor == "edge":
        # Column norms on a power-of-two edge, big and small in turn, and Sres on the edge
        # of P_res or of a power of two
        build = Builder(rng, antennas)
        codes = build.codes
        kp = 4 if layers > 4 else 1
        layer_mask = full >> kp
        top_m = (build.column_max * 6 // 10).bit_length() - 1
        for n, k in enumerate(k for k in range(layers) if (layer_mask >> k) & 1):
            if n % 2 == 0:
                m = top_m - (turn * 5 + n * 3) % (top_m - 59)
            else:
                m = 24 + (turn * 11 + n * 7) % 36
            fill_layer(rng, build, k, edge_norm(rng, m, (n + turn) % 3), est, est_exp)
        if turn % 4 < 2:
            top_k = (build.residual_max * 2731).bit_length() - 1
            target = edge_residual(rng, top_k - (turn * 7) % (top_k - 36), turn % 2 == 0)
        else:
            top_k = build.residual_max.bit_length() - 1
            target = edge_norm(rng, top_k - (turn * 7) % (top_k - 24), 0 if turn % 2 == 0 else 2) + 128
        res[0], res[1], res_exp = build.residual(rng, target)

    else:
        # Rounded norms that sum with the noise term to 2^m or to just below it, the noise
        # term being P_res in every fourth set, or all of one value just below 2^j
        build = Builder(rng, antennas)
        codes = build.codes
        variant = turn % 4
        kp = 1 if variant == 2 else 0
        layer_mask = full >> kp
        active = [k for k in range(layers) if (layer_mask >> k) & 1]
        nq_cap = cp.fl_value(cp.fl((build.column_max * 6 // 10) >> 8, cp.MAN_W))
        noise = 256 * antennas
        if kp:
            top_k = min((build.residual_max * 2731).bit_length() - 1, nq_cap.bit_length() + 21)
            target = edge_residual(rng, top_k - (turn * 13) % (top_k - 50), turn % 8 < 4)
            res[0], res[1], res_exp = build.residual(rng, target)
            r, c = zip(*build.whiten)
            noise = max(noise, cp.fl_value(cp.residual_power(res[0], res[1], res_exp, r, c, [True] * antennas)))
        if variant == 3:
            j = 15 + turn // 4 * 5 % 26
            values = [(1 << j) - (1 << max(0, j - 30)) * (int(rng.integers(1, 4)) if j <= 36 else 1)
                      for _ in active]
        else:
            top_m = (max(1, len(active) - 2) * nq_cap * 19 // 20 + noise).bit_length() - 1
            m = max(top_m - (turn * 9) % max(1, top_m - 24), noise.bit_length())
            spare = int(rng.integers(0, 1 << 8))
            total = (1 << m) + spare if variant != 1 else (1 << m) - 1 - spare
            values = split_power(rng, total - noise, len(active), nq_cap)
        for k, value in zip(active, values):
            fill_layer(rng, build, k, norm_target(rng, value), est, est_exp)
    return dict(layer_mask=layer_mask, kp=kp, est_re=est[0], est_im=est[1], est_exp=est_exp, codes=codes,
                res_re=res[0], res_im=res[1], res_exp=res_exp)


def fill_layer(rng, build, k, target, est, est_exp):
    for a, (m_i, m_q, e) in enumerate(build.column(rng, target)):
        est[0, k, a], est[1, k, a], est_exp[k, a] = m_i, m_q, e


# CARRY COVER
def carries(terms, j):
    return sum(t & ((1 << j) - 1) for t in terms) >> j


def norm_seen(total, half=1):
    return cp.fl((total + half * 128) >> 8, cp.MAN_W)


def residual_seen(total, live, half=1):
    p_res = cp.fl((total * 2731 + half * (1 << 22)) >> 23, cp.MAN_W)
    return p_res, cp.report_share(p_res, live, True)


def power_seen(total, half=1):
    return cp.fl(total, cp.POW_MAN_W)


class Cover:
    """Carry positions of the norm, residual and power sums at which a carry dropped,
    doubled or moved to the next sum of its kind changes a value that the bench checks."""

    WIDTHS = {"norm": 85, "residual": 89, "power": 82}

    def __init__(self):
        self.sums = {kind: [] for kind in self.WIDTHS}

    def add_set(self, est_re, est_im, est_exp, r, c, layer_mask, hc, live, nq, with_data, p_res, residual):
        layers, antennas = est_re.shape
        quarter = antennas // 4
        r, c = [int(v) for v in r], [int(v) for v in c]
        beats = [list(range(b * quarter, (b + 1) * quarter)) for b in range(4)]
        for k in range(layers):
            if (layer_mask >> k) & 1:
                terms = [0 if hc[a] else cp.entry_energy(int(est_re[k, a]) * r[a], int(est_im[k, a]) * r[a],
                                                         int(est_exp[k, a]) + c[a]) for a in range(antennas)]
                self.sums["norm"].append((terms, beats, norm_seen))
        if residual is not None:
            re, im, exps = residual
            terms = [cp.entry_energy(int(re[s, a]) * r[a], int(im[s, a]) * r[a], int(exps[a]) + c[a]) if live[a]
                     else 0 for s in range(12) for a in range(antennas)]
            beats = [list(range(s * antennas + b * quarter, s * antennas + (b + 1) * quarter))
                     for s in range(12) for b in range(4)]
            self.sums["residual"].append((terms, beats, lambda s, half=1, live=live: residual_seen(s, live, half)))
        if with_data:
            noise = max(256 * sum(bool(v) for v in live), cp.fl_value(p_res))
            terms = [cp.fl_value(nq[k]) for k in with_data] + [noise]
            self.sums["power"].append((terms, None, power_seen))

    def report(self):
        """Report lines, and the kinds and bits from 16 up at which a dropped, doubled or late
        carry would not show."""
        lines, gaps = [], []
        for kind, width in self.WIDTHS.items():
            if self.sums[kind]:
                kind_lines, kind_gaps = self.report_kind(kind, width, self.sums[kind])
                lines += kind_lines
                gaps += kind_gaps
        return lines, gaps

    @staticmethod
    def report_kind(kind, width, sums):
        names = ("carry", "drop", "double", "late", "in a beat", "between beats")
        seen = {name: set() for name in names}
        most, beat_most, chain, chain_at, beat_top, halves = {}, {}, 0, 0, 0, [0, 0]
        for n, (terms, beats, observe) in enumerate(sums):
            total = sum(terms)
            base = observe(total)
            after = sums[n + 1] if n + 1 < len(sums) else None
            halves[0] += observe(total, 0) != base
            halves[1] += observe(total, 2) != base
            if beats:
                beat_top = max([beat_top] + [sum(terms[i] for i in group).bit_length() - 1 for group in beats])
            for j in range(1, total.bit_length()):
                count = carries(terms, j)
                if not count:
                    continue
                seen["carry"].add(j)
                most[j] = max(most.get(j, 0), count)
                high = sum(t >> j for t in terms)
                run = longest_run((high + count) ^ high ^ count)
                if run > chain:
                    chain, chain_at = run, j
                dropped = observe(total - (1 << j)) != base
                if dropped:
                    seen["drop"].add(j)
                if observe(total + (1 << j)) != base:
                    seen["double"].add(j)
                if dropped or (after and after[2](sum(after[0]) + (1 << j)) != after[2](sum(after[0]))):
                    seen["late"].add(j)
                if beats:
                    each = [carries([terms[i] for i in group], j) for group in beats]
                    beat_most[j] = max(beat_most.get(j, 0), max(each))
                    if dropped and sum(each):
                        seen["in a beat"].add(j)
                    if dropped and count > sum(each):
                        seen["between beats"].add(j)

        top = max(sum(t) for t, _, _ in sums).bit_length() - 1
        terms_most = max(len(t) for t, _, _ in sums)
        lines = [f"CARRY {kind}: {len(sums)} sums of up to {terms_most} terms, top bit {top} of a {width}-bit "
                 f"sum, longest carry chain {chain} bits from bit {chain_at}"]
        gaps = []
        for name in names if sums[0][1] else names[:4]:
            found = seen[name]
            missing = [j for j in range(16, (beat_top if name == "in a beat" else top) + 1) if j not in found]
            if missing and name in ("drop", "double", "late"):
                gaps.append(f"{kind} {name} {ranges(missing)}")
            lines.append(f"CARRY {kind} {name if name == 'carry' else name + ' visible'}: {ranges(sorted(found))}"
                         + (f"; missing from 16 up: {ranges(missing)}" if missing else ""))
        bits = (terms_most - 1).bit_length()
        full = sorted(j for j, v in most.items() if v >> (bits - 1))
        lines.append(f"CARRY {kind} carry count: most {max(most.values())} of {terms_most - 1}, "
                     f"top bit of {bits} set at {ranges(full)}")
        if beat_most:
            size = len(sums[0][1][0])
            bits = (size - 1).bit_length()
            full = sorted(j for j, v in beat_most.items() if v >> (bits - 1))
            lines.append(f"CARRY {kind} carry count in a beat: most {max(beat_most.values())} of {size - 1}, "
                         f"top bit of {bits} set at {ranges(full)}, top bit of a beat sum {beat_top}")
        if kind != "power":
            lines.append(f"CARRY {kind} rounding half visible: left out in {halves[0]} sums, doubled in "
                         f"{halves[1]} sums")
        return lines, gaps


def longest_run(value):
    run = 0
    while value:
        value &= value >> 1
        run += 1
    return run


def ranges(values):
    if not values:
        return "none"
    out, start, last = [], values[0], values[0]
    for v in values[1:] + [None]:
        if v is not None and v == last + 1:
            last = v
            continue
        out.append(f"{start}" if start == last else f"{start}-{last}")
        if v is not None:
            start = last = v
    return " ".join(out)
