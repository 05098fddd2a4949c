"""Expected power, residual power and its report share, written from the conditioning and
MMSE-IRC numerics for the conditioning benches, with a check of each value against the
exact power of the unrounded whitened entries."""
from fractions import Fraction

MAN_W = 30  # mantissa of a column norm or residual power
POW_MAN_W = 32  # mantissa of the expected power
ENERGY_BOUND = Fraction(173, 1000000)  # relative shortfall of an energy with f > 0


def rnd(z, n):
    return (z + (1 << (n - 1))) >> n if n >= 1 else z << -n


def sat(z):
    return max(-32767, min(32767, z))


def fl(z, n):
    """Mantissa and exponent: z truncated to n significant bits."""
    t = max(0, z.bit_length() - n)
    return z >> t, t


def fl_value(pair):
    return pair[0] << pair[1]


def fl_pack(pair, man_w):
    return (pair[1] << man_w) | pair[0]


def entry_energy(p_i, p_q, x):
    """w2 of one whitened entry p 2^x, Q.16."""
    b = max(abs(p_i), abs(p_q)).bit_length()
    if b == 0 or b + x <= 7:
        v_i, v_q = sat(rnd(p_i, -(x + 8))), sat(rnd(p_q, -(x + 8)))
        return v_i * v_i + v_q * v_q
    a_i, a_q = (abs(p_i) << 15) >> b, (abs(p_q) << 15) >> b
    return (a_i * a_i + a_q * a_q) << (2 * (b + x - 7))


def exact_energy(p_i, p_q, x):
    return Fraction(p_i * p_i + p_q * p_q) * Fraction(2) ** (2 * x + 16)


def check_energy(p_i, p_q, x, w2):
    exact = exact_energy(p_i, p_q, x)
    b = max(abs(p_i), abs(p_q)).bit_length()
    if b == 0 or b + x <= 7:
        # Half an LSB per part, or below one LSB where a part rounds up to 32,768 and saturates
        bound = 0
        for part in (p_i, p_q):
            rounded = rnd(part, -(x + 8))
            step = Fraction(1) if abs(rounded) > 32767 else Fraction(1, 2)
            bound += step * (2 * abs(sat(rounded)) + step)
        assert abs(w2 - exact) <= bound, (p_i, p_q, x)
    else:
        assert w2 <= exact < w2 * (1 + ENERGY_BOUND), (p_i, p_q, x)


def set_power(est_re, est_im, est_exp, r, c, layer_mask, hc, dead_thresh):
    """Live mask and rounded column norms (mantissa, exponent) of one update."""
    layers, antennas = est_re.shape
    r, c = [int(v) for v in r], [int(v) for v in c]
    energy = [0] * antennas
    norms = [0] * layers
    for k in range(layers):
        for a in range(antennas):
            p_i, p_q = int(est_re[k, a]) * r[a], int(est_im[k, a]) * r[a]
            x = int(est_exp[k, a]) + c[a]
            w2 = entry_energy(p_i, p_q, x)
            check_energy(p_i, p_q, x, w2)
            if (layer_mask >> k) & 1:
                energy[a] += w2
            if not hc[a]:
                norms[k] += w2
    live = [not hc[a] and energy[a] >= dead_thresh for a in range(antennas)]
    nq = [fl((norms[k] + 128) >> 8, MAN_W) if (layer_mask >> k) & 1 else (0, 0) for k in range(layers)]
    return live, nq


def residual_power(res_re, res_im, res_exp, r, c, live):
    """P_res as (mantissa, exponent)."""
    r, c = [int(v) for v in r], [int(v) for v in c]
    total = 0
    for s in range(12):
        for a, is_live in enumerate(live):
            if is_live:
                p_i, p_q = int(res_re[s, a]) * r[a], int(res_im[s, a]) * r[a]
                x = int(res_exp[a]) + c[a]
                w2 = entry_energy(p_i, p_q, x)
                check_energy(p_i, p_q, x, w2)
                total += w2
    return fl((total * 2731 + (1 << 22)) >> 23, MAN_W)


def report_share(p_res, live, read):
    count = sum(bool(v) for v in live)
    if not read or count == 0:
        return 0
    return min(256 * fl_value(p_res) // count, (1 << 32) - 1)


def expected_power(nq, layers_with_data, live, p_res):
    """epow as (mantissa, exponent), for the layers with data on the symbol."""
    noise = max(256 * sum(bool(v) for v in live), fl_value(p_res))
    total = sum(fl_value(nq[k]) for k in layers_with_data) + noise
    pair = fl(total, POW_MAN_W)
    assert total - (1 << pair[1]) < fl_value(pair) <= total
    return pair
