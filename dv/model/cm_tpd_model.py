import functools
import math
from dataclasses import dataclass, field

import numpy as np

import cm_int as ci
import cm_layout as lay

Z_MIN, Z_MAX = -(1 << 23), (1 << 23) - 1
X_LIMIT = 32767
MAX_M = 3240

# BUTTERFLY CONSTANTS
K3 = 56756
KC1, KC2 = 20252, -53020
KS1, KS2 = 62328, 38521

TABLE_SIZES = (1024, 729, 125)


def round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def _table(size):
    rows = [(round_away(65536 * math.cos(2 * math.pi * t / size)),
             round_away(65536 * math.sin(2 * math.pi * t / size))) for t in range(size)]
    return np.array(rows, np.int64)


TABLES = {size: _table(size) for size in TABLE_SIZES}


def lengths():
    """Every transform length 12 N with N = 2^a 3^b 5^c, up to 3,240."""
    return [12 * n for n in range(1, MAX_M // 12 + 1) if lay.is_235_smooth(n)]


# PASS PLAN
@dataclass(frozen=True)
class Plan:
    m: int
    radices: tuple
    cumulative: tuple  # C_0 .. C_P
    moduli: tuple  # 2^al, 3^be, 5^ga
    iota: tuple

    @property
    def exponent(self):
        return self.cumulative[-1]

    def shift(self, p):
        return self.cumulative[p + 1] - self.cumulative[p]


@functools.lru_cache(maxsize=None)
def plan(m):
    counts = []
    rest = m
    for prime in (2, 3, 5):
        count = 0
        while rest % prime == 0:
            rest //= prime
            count += 1
        counts.append(count)
    al, be, ga = counts
    if rest != 1 or al < 2 or be < 1:
        raise ValueError(f"no pass plan for M = {m}")
    radices = [4] * (al // 2) + [2] * (al % 2) + [3] * be + [5] * ga
    cumulative = [0]
    product = 1
    for radix in radices:
        product *= radix
        c = 0
        while 4 ** (c + 1) <= 2 * product:
            c += 1
        cumulative.append(c)
    moduli = (2 ** al, 3 ** be, 5 ** ga)
    iota = tuple(pow(m // modulus, -1, modulus) if modulus > 1 else 0 for modulus in moduli)
    return Plan(m, tuple(radices), tuple(cumulative), moduli, iota)


def output_constant(m):
    """KN = round(2^(C + 15) / sqrt(M))."""
    return round_away(2.0 ** (plan(m).exponent + 15) / math.sqrt(m))


def reciprocal_n(nprb):
    """RN[N] = round(2^24 / N)."""
    return (2 * (1 << 24) + nprb) // (2 * nprb)


# COMPLEX HELPERS
def rhu(value, shift):
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def product_rounded(ai, aq, bi, bq, shift):
    return rhu(ai * bi - aq * bq, shift), rhu(ai * bq + aq * bi, shift)


# TWIDDLES
def table_indices(e, pl):
    """Table indices t2, t3, t5 of exp(+j 2 pi e / M) for integer arrays e."""
    e = np.asarray(e, np.int64)
    out = []
    for modulus, iota, size in zip(pl.moduli, pl.iota, TABLE_SIZES):
        if modulus == 1:
            out.append(np.zeros_like(e))
        else:
            out.append((e * iota % modulus) * (size // modulus))
    return out


def stepped_indices(pl, p, i0, q):
    """The same indices as the hardware steps them: base i0 d_n mod n, times q mod n."""
    blocks = 1
    for radix in pl.radices[:p]:
        blocks *= radix
    out = []
    for modulus, iota, size in zip(pl.moduli, pl.iota, TABLE_SIZES):
        step = (blocks * iota % modulus) * (size // modulus) if modulus > 1 else 0
        base = np.asarray(i0, np.int64) * step % size
        out.append(q * base % size)
    return out


def twiddle(e, pl):
    t2, t3, t5 = table_indices(e, pl)
    a, b, c = TABLES[1024][t2], TABLES[729][t3], TABLES[125][t5]
    pi, pq = product_rounded(a[..., 0], a[..., 1], b[..., 0], b[..., 1], 16)
    return product_rounded(pi, pq, c[..., 0], c[..., 1], 16)


# BUTTERFLIES
def butterfly(radix, ai, aq):
    """u_q = 4 sum a_m exp(+j 2 pi m q / r), with the constant roundings of radix 3 and 5."""
    if radix == 2:
        return [4 * (ai[0] + ai[1]), 4 * (ai[0] - ai[1])], [4 * (aq[0] + aq[1]), 4 * (aq[0] - aq[1])]
    if radix == 4:
        e0i, e0q = ai[0] + ai[2], aq[0] + aq[2]
        e1i, e1q = ai[0] - ai[2], aq[0] - aq[2]
        e2i, e2q = ai[1] + ai[3], aq[1] + aq[3]
        e3i, e3q = ai[1] - ai[3], aq[1] - aq[3]
        ui = [4 * (e0i + e2i), 4 * (e1i - e3q), 4 * (e0i - e2i), 4 * (e1i + e3q)]
        uq = [4 * (e0q + e2q), 4 * (e1q + e3i), 4 * (e0q - e2q), 4 * (e1q - e3i)]
        return ui, uq
    if radix == 3:
        si, sq = ai[1] + ai[2], aq[1] + aq[2]
        di, dq = ai[1] - ai[2], aq[1] - aq[2]
        ti, tq = 4 * ai[0] - 2 * si, 4 * aq[0] - 2 * sq
        vi, vq = rhu(K3 * di, 14), rhu(K3 * dq, 14)
        return [4 * (ai[0] + si), ti - vq, ti + vq], [4 * (aq[0] + sq), tq + vi, tq - vi]
    if radix != 5:
        raise ValueError(f"radix {radix}")
    s1i, s1q = ai[1] + ai[4], aq[1] + aq[4]
    d1i, d1q = ai[1] - ai[4], aq[1] - aq[4]
    s2i, s2q = ai[2] + ai[3], aq[2] + aq[3]
    d2i, d2q = ai[2] - ai[3], aq[2] - aq[3]
    a1i, a1q = rhu(KC1 * s1i + KC2 * s2i, 14), rhu(KC1 * s1q + KC2 * s2q, 14)
    a2i, a2q = rhu(KC2 * s1i + KC1 * s2i, 14), rhu(KC2 * s1q + KC1 * s2q, 14)
    b1i, b1q = rhu(KS1 * d1i + KS2 * d2i, 14), rhu(KS1 * d1q + KS2 * d2q, 14)
    b2i, b2q = rhu(KS2 * d1i - KS1 * d2i, 14), rhu(KS2 * d1q - KS1 * d2q, 14)
    fi, fq = 4 * ai[0], 4 * aq[0]
    ui = [4 * (ai[0] + s1i + s2i), fi + a1i - b1q, fi + a2i - b2q, fi + a2i + b2q, fi + a1i + b1q]
    uq = [4 * (aq[0] + s1q + s2q), fq + a1q + b1i, fq + a2q + b2i, fq + a2q - b2i, fq + a1q - b1i]
    return ui, uq


# TRANSFORM
def readout_order(pl):
    """Store address of every output sample t, in time order."""
    t = np.arange(pl.m)
    address = np.zeros(pl.m, np.int64)
    weight = pl.m
    for radix in pl.radices:
        weight //= radix
        address += (t % radix) * weight
        t //= radix
    return address


def transform(xi, xq):
    """Integer IDFT of the store rows xi, xq [..., M]: z in time order and the exponent C."""
    zi = np.array(xi, np.int64)
    zq = np.array(xq, np.int64)
    m = zi.shape[-1]
    pl = plan(m)
    blocks = 1
    for p, radix in enumerate(pl.radices):
        length = m // blocks
        leg = length // radix
        i0 = np.tile(np.arange(leg), blocks)
        base = np.repeat(np.arange(blocks), leg) * length + i0
        ai = [zi[..., base + k * leg] for k in range(radix)]
        aq = [zq[..., base + k * leg] for k in range(radix)]
        ui, uq = butterfly(radix, ai, aq)
        shift = 18 + pl.shift(p)
        for q in range(radix):
            wi, wq = twiddle(i0 * q * blocks, pl)
            oi, oq = product_rounded(ui[q], uq[q], wi, wq, shift)
            zi[..., base + q * leg] = np.clip(oi, Z_MIN, Z_MAX)
            zq[..., base + q * leg] = np.clip(oq, Z_MIN, Z_MAX)
        blocks *= radix
    order = readout_order(pl)
    return zi[..., order], zq[..., order], pl.exponent


# SCALARS
@dataclass
class Scalars:
    mu_avg: int
    factor: int
    shift: int
    sinr: int
    llr_mult: int
    llr_shift: int


def scalars(mu_sum, square_sum, nprb, mod):
    """mu_avg, output factor, SINR and LLR scale of one update from Sm and Sq."""
    mu_avg = min(ci.rhu(mu_sum * reciprocal_n(nprb), 24), 65535)
    if mu_avg == 0:
        factor, shift = 0, 0
    else:
        y, e = ci.recip(mu_avg)
        factor, shift = ci.rhu(output_constant(12 * nprb) * y, 16), e
    num = mu_sum * mu_sum
    den = nprb * square_sum - num
    if num == 0:
        sinr = 0
    elif den == 0:
        sinr = (1 << 32) - 1
    else:
        y, e = ci.recip(den)
        sinr = ci.usat(ci.rhu(num * y, 5 + e), 32)
    mult, shift_llr = ci.llr_scale(sinr, mod)
    return Scalars(mu_avg, factor, shift, sinr, mult, shift_llr)


def scale_output(zi, zq, sc):
    xi = np.clip(rhu(zi * sc.factor, sc.shift), -X_LIMIT, X_LIMIT)
    xq = np.clip(rhu(zq * sc.factor, sc.shift), -X_LIMIT, X_LIMIT)
    return xi, xq


# CHUNKS
@dataclass
class PrbInput:
    x: np.ndarray  # [12, 2] biased estimates of the combiner
    mu: int
    var: int
    burst: bool
    erased: bool


@dataclass
class Chunk:
    j: int
    update: int
    scalars: Scalars
    burst: bool
    erased: bool
    distance: bool
    x: np.ndarray  # [M, 2] in time order
    llr: np.ndarray  # [M Qm]
    saturated: int
    forced_zero: int


@dataclass
class AllocResult:
    chunks: list = field(default_factory=list)
    llr: np.ndarray = None

    @property
    def saturated(self):
        return sum(c.saturated for c in self.chunks)

    @property
    def forced_zero(self):
        return sum(c.forced_zero for c in self.chunks)


def update_sums(alloc, slot, prb_inputs):
    """Sm and Sq per used update, from the first data symbol that uses the update."""
    sums = {}
    for j, symbol in enumerate(lay.data_symbols(alloc.bitmap)):
        update = lay.update_of_symbol(slot, symbol)
        if update in sums:
            continue
        mu_sum = square_sum = 0
        for prb in range(alloc.p0, alloc.p0 + alloc.nprb):
            item = prb_inputs[(j, prb)]
            mu_sum += item.mu
            square_sum += (item.var << 8) + item.mu * item.mu
        sums[update] = (mu_sum, square_sum)
    return sums


def demap_chunk(x, mod, sc, burst, erased, evm_thresh):
    """LLR bytes of one chunk in time order, with saturation and forced-zero counts."""
    m = x.shape[0]
    qm = lay.QM[mod]
    if erased:
        return np.zeros(m * qm, np.int64), 0, m * qm, False
    index = np.arange(m)
    d = ci.distances(x, mod, index)
    values, saturated = ci.requantize(d, sc.llr_mult, sc.llr_shift, burst)
    distance = ci.distance_burst(x, mod, index, sc.llr_mult, sc.llr_shift, evm_thresh)
    return values.reshape(-1), int(saturated.sum()), 0, bool(distance)


def deprecode(alloc, slot, prb_inputs, evm_thresh=0x4000):
    """Chunks and LLR bytes of one transform-precoded allocation.

    prb_inputs maps (j, prb) to the PrbInput of data symbol j on that PRB.
    """
    prbs = range(alloc.p0, alloc.p0 + alloc.nprb)
    m = 12 * alloc.nprb
    sums = update_sums(alloc, slot, prb_inputs)
    per_update = {u: scalars(s[0], s[1], alloc.nprb, alloc.mod) for u, s in sums.items()}
    symbols = lay.data_symbols(alloc.bitmap)
    rows = np.array([np.concatenate([prb_inputs[(j, p)].x for p in prbs]) for j in range(len(symbols))], np.int64)
    zi, zq, _ = transform(rows[..., 0], rows[..., 1])
    result = AllocResult(llr=np.zeros(lay.llr_count(alloc), np.int64))
    size = lay.chunk_bytes(alloc)
    for j, symbol in enumerate(symbols):
        update = lay.update_of_symbol(slot, symbol)
        sc = per_update[update]
        burst = any(prb_inputs[(j, p)].burst for p in prbs)
        erased = all(prb_inputs[(j, p)].erased for p in prbs)
        xi, xq = scale_output(zi[j], zq[j], sc)
        x = np.stack([xi, xq], axis=-1)
        llr, saturated, zero, distance = demap_chunk(x, alloc.mod, sc, burst, erased, evm_thresh)
        result.llr[j * size:(j + 1) * size] = llr
        result.chunks.append(Chunk(j, update, sc, burst, erased, distance, x, llr, saturated, zero))
    assert m * lay.QM[alloc.mod] == size
    return result
