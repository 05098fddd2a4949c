from fractions import Fraction
from types import SimpleNamespace

import numpy as np
import pytest

import cm_int as ci
import cm_irc as irc
import cm_layout as lay
import gen_case


def exact_q16(pI, pQ, x):
    """Squared magnitude of p 2^(x+8) as an exact fraction, in Q.16."""
    return Fraction(int(pI) ** 2 + int(pQ) ** 2) * Fraction(2) ** (2 * (int(x) + 8))


def release_w2(pI, pQ, x):
    vI = ci.sat16s(ci.rnd(int(pI), -(int(x) + 8)))
    vQ = ci.sat16s(ci.rnd(int(pQ), -(int(x) + 8)))
    return vI * vI + vQ * vQ


def energies(pI, pQ, x):
    pI, pQ = np.asarray(pI, np.int64), np.asarray(pQ, np.int64)
    x = np.broadcast_to(np.asarray(x, np.int64), pI.shape)
    vI = np.clip(ci.np_rnd(pI, -(x + 8)), -32767, 32767)
    vQ = np.clip(ci.np_rnd(pQ, -(x + 8)), -32767, 32767)
    return ci.entry_energy(pI, pQ, x, vI, vQ)


# MANTISSA AND EXPONENT
@pytest.mark.parametrize("z, n, expected", [
    (0, 30, (0, 0)), (1, 30, (1, 0)), ((1 << 30) - 1, 30, ((1 << 30) - 1, 0)), (1 << 30, 30, (1 << 29, 1)),
    ((1 << 40) + 5, 32, (1 << 31, 9)), ((1 << 82) - 1, 32, ((1 << 32) - 1, 50))])
def test_fl_truncates_to_its_mantissa(z, n, expected):
    assert ci.fl(z, n) == expected
    mant, t = expected
    assert mant < (1 << n) and (mant << t) <= z < ((mant + 1) << t)


# ENTRY ENERGY
def test_entry_energy_is_the_release_value_up_to_128_standard_deviations():
    rng = np.random.default_rng(5)
    x = rng.integers(-51, 1, 4000)
    length = rng.integers(-20, 8, 4000)  # L <= 7
    limit = np.left_shift(np.int64(1), np.clip(length - x, 0, 31))
    pI = (rng.random(4000) * limit).astype(np.int64) * rng.choice([-1, 1], 4000)
    pQ = (rng.random(4000) * limit).astype(np.int64) * rng.choice([-1, 1], 4000)
    w2 = energies(pI, pQ, x)
    for i in range(4000):
        assert w2[i] == release_w2(pI[i], pQ[i], x[i])


def test_entry_energy_follows_the_whitened_power_above_128_standard_deviations():
    rng = np.random.default_rng(6)
    count = 4000
    x = rng.integers(-51, 1, count)
    pI = rng.integers(-(2 ** 31) + 1, 2 ** 31, count)
    pQ = rng.integers(-(2 ** 31) + 1, 2 ** 31, count) >> rng.integers(0, 31, count)
    w2 = energies(pI, pQ, x)
    large = 0
    for i in range(count):
        b = max(abs(int(pI[i])), abs(int(pQ[i]))).bit_length()
        exact = exact_q16(pI[i], pQ[i], x[i])
        if b + x[i] <= 7:
            assert w2[i] == release_w2(pI[i], pQ[i], x[i])
            continue
        large += 1
        assert w2[i] <= exact
        assert w2[i] > exact * (1 - Fraction(173, 10 ** 6))
        assert w2[i] < 1 << 79
    assert large > count // 4


def test_entry_energy_keeps_growing_where_the_release_value_stopped():
    # one real part at 100, 128, 200 and 10,000 noise standard deviations (x = -8, p in Q.8 units)
    parts = [100 * 256, 128 * 256, 200 * 256, 10_000 * 256]
    w2 = energies(parts, [0] * 4, [-8] * 4)
    assert w2[0] == (100 * 256) ** 2
    assert all(later > earlier for earlier, later in zip(w2, w2[1:]))
    assert w2[3] == (10_000 * 256) ** 2  # exact, because 10,000 needs only 14 bits
    assert release_w2(parts[3], 0, -8) == 32767 ** 2


# EXPECTED POWER AND THE POWER CHECK
def one_antenna_set(live, nq):
    return SimpleNamespace(live=np.array(live, bool), nq=list(nq))


def test_expected_power_is_the_release_value_below_2_to_the_32():
    hset = one_antenna_set([True] * 64, [12345, 1 << 28, 0, 77])
    assert ci.expected_power(hset, [0, 1, 3]) == 12345 + (1 << 28) + 77 + 256 * 64
    assert ci.expected_power(hset, [1], p_res=1 << 20) == (1 << 28) + (1 << 20)


def test_expected_power_carries_an_exponent_instead_of_saturating():
    nq = [ci.fl_value((1 << 70) + 12345, 30), ci.fl_value(3 << 50, 30)]
    hset = one_antenna_set([True] * 8, nq)
    epow = ci.expected_power(hset, [0, 1])
    em, ee = epow & 0xFFFFFFFF, epow >> 32
    total = nq[0] + nq[1] + 256 * 8
    assert (em, ee) == ci.fl(total, 32)
    assert ee == total.bit_length() - 32 and em >> 31 == 1
    assert ci.epow_value(epow) <= total < ci.epow_value(epow) + (1 << ee)


@pytest.mark.parametrize("sexp", [-35, -10, 0, 16])
@pytest.mark.parametrize("ee", [0, 1, 17, 50])
def test_power_burst_is_exact_for_every_exponent(sexp, ee):
    rng = np.random.default_rng((sexp + 100, ee))
    s = rng.integers(-32767, 32768, (12, 8, 2))
    r = int((s.astype(np.int64) ** 2).sum())
    for burst_thresh in (0x1000, 0x2000, 0xFFFF):
        # an expected power just above and just below the received one at this threshold
        target = Fraction(r) * Fraction(2) ** (2 * sexp + 20) / (12 * burst_thresh * Fraction(2) ** ee)
        for em in (0, 1, int(target) - 1, int(target), int(target) + 1, (1 << 32) - 1):
            if not 0 <= em < 1 << 32:
                continue
            flagged = ci.power_burst(s, sexp, em | (ee << 32), burst_thresh)
            assert flagged == (Fraction(r) * Fraction(2) ** (2 * sexp + 20) > 12 * em * burst_thresh * Fraction(2) ** ee)


# COLUMN NORMS AND RESIDUAL POWER
def constant_estimate(amplitude, layers=4, antennas=8):
    """Every entry amplitude (1 + j) / sqrt(2) in noise standard deviations at noise code 1."""
    mant = int(round(amplitude / np.sqrt(2)))
    re = np.full((layers, antennas), mant, np.int64)
    return re, re.copy(), np.zeros((layers, antennas), np.int64), [1] * antennas


@pytest.mark.parametrize("amplitude", [10.0, 100.0, 300.0, 10_000.0])
def test_column_norms_follow_the_channel(amplitude):
    re, im, exp, codes = constant_estimate(amplitude)
    hset = ci.cond_estimate(re, im, exp, codes, 0b1111, np.zeros(8, bool), 0x100, 1)
    r, c, _ = ci.noise_whitening(1, 1)
    exact = 8 * 2 * (int(re[0, 0]) * r * 2.0 ** c) ** 2  # noise units
    for k in range(4):
        assert hset.nq[k] / 256 == pytest.approx(exact, rel=2e-4)
    assert ci.epow_value(ci.expected_power(hset, range(4))) / 256 == pytest.approx(4 * exact + 8, rel=2e-4)


def test_residual_power_does_not_saturate():
    antennas = 8
    r, c, _ = ci.noise_whitening(1, 1)
    hset = SimpleNamespace(live=np.ones(antennas, bool), r=[r] * antennas, c=[c] * antennas)
    for mant, exponent in ((50, 0), (5_000, 4), (30_000, 15)):
        re = np.full((12, antennas), mant, np.int64)
        im = np.zeros((12, antennas), np.int64)
        exps = np.full(antennas, exponent, np.int64)
        p_res = irc.residual_power(re, im, exps, hset)
        exact = antennas * (mant * r * 2.0 ** (exponent + c)) ** 2 * 256  # UQ.8 per RE
        assert p_res == pytest.approx(exact, rel=3e-4)
        assert p_res == ci.fl_value(p_res, 30)


# SCENARIOS
@pytest.mark.parametrize("name, count", [("power_hot_antenna_two", 12), ("power_irc_residual", 2),
                                         ("power_full_range", 6)])
def test_power_cases_expect_no_flag_at_the_port(name, count):
    case = gen_case.generate(name, 1)
    masked = [line.split() for line in case.text().splitlines() if line.startswith("E M ")]
    flags_mask = lay.pack_words((lay.RF_POWER_BURST, 0, 0, 0xFFFFFFFF)).hex()
    port_checks = [fields for fields in masked if fields[4] == flags_mask]
    assert len(port_checks) == count
    assert all(fields[3] == "00" * 16 for fields in port_checks)
