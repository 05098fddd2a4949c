import math

import numpy as np
import pytest

import cm_channel as chan
import cm_float as flt
import cm_int as ci
import cm_layout as lay


def test_reciprocal_cells_error():
    rng = np.random.default_rng(7)
    xs = list(rng.integers(1, 2 ** 40, 20000)) + list(range(1, 3000)) + [2 ** 23 + i for i in range(0, 2 ** 23, 4099)]
    worst_recip = worst_rsqrt = 0.0
    for x in xs:
        x = int(x)
        y, e = ci.recip(x)
        fn = x >> max(ci.msb(x) - 23, 0)
        exact = 1.0 / (fn * 2.0 ** max(ci.msb(x) - 23, 0))
        worst_recip = max(worst_recip, abs(y * 2.0 ** -(17 + e) / exact - 1))
        s, f = ci.rsqrt(x)
        exact = 1.0 / math.sqrt(fn * 2.0 ** max(ci.msb(x) - 23, 0))
        worst_rsqrt = max(worst_rsqrt, abs(s * 2.0 ** -(17 + f // 2) / exact - 1))
    assert worst_recip < 2 ** -16.46
    assert worst_rsqrt < 2 ** -16.25


def test_wide_reciprocal_over_every_mantissa():
    fn = np.arange(1 << 23, 1 << 24, 97, dtype=np.int64)
    worst = 0.0
    for x in fn.tolist():
        y, e = ci.recip_wide(x)
        assert e == 23 and y <= 1 << 23
        worst = max(worst, abs(y * x * 2.0 ** -46 - 1))
    assert worst <= 2 ** -23
    for x in (4, 5, 1000, (1 << 31) - 1):
        y, e = ci.recip_wide(x)
        assert abs(y * 2.0 ** -(23 + e) * x - 1) < 2 ** -22


def test_whitening_factor_every_mantissa():
    worst = 0.0
    for exponent in (0, 3, 31):
        for mant in range(1, 2048):
            code = (exponent << 11) | mant
            r, c, floored = ci.noise_whitening(code, 1)
            assert not floored
            assert 23176 <= r <= 46325
            worst = max(worst, abs(r * 2.0 ** c * math.sqrt(lay.noise_value(code)) - 1))
    assert worst < 3.5e-4


def test_noise_floor_and_zero_noise():
    floor = (2 << 11) | 100  # 1600
    assert ci.noise_whitening((1 << 11) | 399, floor)[2]  # 1596 below the floor
    assert not ci.noise_whitening((0 << 11) | 1600, floor)[2]
    r, c, floored = ci.noise_whitening(0, 0)
    assert floored and (r, c) == ci.noise_whitening(1, 0)[:2]


def random_estimate(rng, params, layers, snr_db=10.0, kind="rayleigh", **kwargs):
    noise = 65536.0 * np.exp(rng.uniform(-0.7, 0.7, params.antennas))
    if kind == "correlated":
        h = chan.correlated(rng, params.antennas, layers, **kwargs)
    elif kind == "colocated":
        h = chan.colocated(rng, params.antennas, layers, **kwargs)
    else:
        h = chan.rayleigh(rng, params.antennas, layers)
    h = np.sqrt(noise * 10 ** (snr_db / 10))[:, None] * h
    return chan.Estimate(params, h, noise)


def test_cholesky_backward_error_bound():
    rng = np.random.default_rng(11)
    params = lay.PRODUCTION
    for trial in range(6):
        kind = ["rayleigh", "correlated", "colocated"][trial % 3]
        extra = {"pairs": ((0, 1), (5, 9))} if kind == "colocated" else {}
        est = random_estimate(rng, params, 16, snr_db=[0, 15, 30][trial % 3], kind=kind, **extra)
        hset, (AI, AQ, load0), factor, _ = ci.w_path(est, 0xFFFF, np.zeros(64, bool), [lay.MOD_QPSK] * 16)
        n = 16
        L = np.zeros((n, n), complex)
        for i in range(n):
            L[i, i] = factor.ldiag[i]
            for j in range(i):
                L[i, j] = factor.lI[i][j] + 1j * factor.lQ[i][j]
        A3 = np.zeros((n, n), complex)
        for i in range(n):
            for j in range(i + 1):
                A3[i, j] = AI[i][j] + 1j * AQ[i][j]
        A3 = A3 + np.tril(A3, -1).conj().T
        A3[np.diag_indices(n)] += np.array(factor.load) - np.array(load0)
        L = L * 2.0 ** -22
        A3 = A3 * 2.0 ** -22
        error = np.abs(L @ L.conj().T - A3).max()
        bound = 2.0 ** -16 * np.real(np.trace(A3)) + 2.0 ** -13
        assert error <= bound, (trial, error, bound)
        for k in range(n):
            assert abs(factor.rdiag[k] * 2.0 ** -20 * factor.ldiag[k] * 2.0 ** -22 - 1) < 2 ** -15


def test_guard_on_identical_columns():
    rng = np.random.default_rng(12)
    params = lay.SMALL
    passes = []
    for trial in range(20):
        est = random_estimate(rng, params, 4, snr_db=30.0, kind="colocated", pairs=((0, 1),), closeness=0.0)
        hset, _, factor, wset = ci.w_path(est, 0xF, np.zeros(8, bool), [lay.MOD_QPSK] * 4)
        passes.append(factor.passes)
        hw = ci.whitened_value(hset)
        _, mu, sinr, _ = flt.mmse(hw, ci.applied_loading(hset, factor))
        for k in range(4):
            got = ci.sinr_value(wset.sinr[k])
            # layers 0 and 1 are inseparable, so both sit near 0 dB and must never look confident
            if k < 2:
                assert got < 4.0
            # above 30 dB the gain resolution of the scalars dominates, which the sweep measures
            if (wset.drop >> k) & 1 == 0 and 0.05 < sinr[k] < 1000:
                assert abs(10 * np.log10(max(got, 1e-9) / sinr[k])) < 0.3, (trial, k, got, sinr[k])


def full_scale_set(rng, pairs):
    q = np.zeros((64, 16, 2), np.int64)
    q[..., 0] = rng.integers(-23000, 23000, (64, 16))
    q[..., 1] = rng.integers(-23000, 23000, (64, 16))
    for first, second in pairs:
        q[:, second] = q[:, first]
    return ci.HSet(q, [7] * 16, 0xFFFF, False, np.ones(64, bool), np.zeros(64, bool), np.zeros(64, bool),
                   [0] * 64, [0] * 64, [0] * 16)


def test_guard_reruns_on_full_scale_identical_columns():
    # Whitened entries near 128 with the loading at its floor of 2^-14 leave the pivots of
    # identical columns within the base reciprocal's error, so the guard has to rerun.
    rng = np.random.default_rng(1)
    pairs = ((0, 1), (2, 3), (4, 5), (6, 7))
    passes = []
    for trial in range(8):
        hset = full_scale_set(rng, pairs)
        AI, AQ, load = ci.gram(hset)
        factor = ci.cholesky(AI, AQ, load)
        wset = ci.solve(hset, factor, [lay.MOD_QPSK] * 16)
        passes.append(factor.passes)
        hw = ci.whitened_value(hset)
        _, _, sinr, _ = flt.mmse(hw, ci.applied_loading(hset, factor))
        for first, second in pairs:
            for k in (first, second):
                assert ci.sinr_value(wset.sinr[k]) < 4.0 and sinr[k] < 4.0
        if factor.passes > 1:
            assert all(factor.load[k] >= load[k] for k in range(16))
    assert max(passes) >= 2


def test_wide_reciprocal_keeps_full_scale_pivots():
    # The pass-1 pivot error of the wide reciprocal is at most 2^-23 of the diagonal, 64 LSBs
    # at full scale, so identical columns at the loading floor of 256 never reach the guard
    # floor of 128.
    rng = np.random.default_rng(1)
    pairs = ((0, 1), (2, 3), (4, 5), (6, 7))
    for trial in range(8):
        hset = full_scale_set(rng, pairs)
        AI, AQ, load = ci.gram(hset)
        factor = ci.cholesky(AI, AQ, load, wide=True)
        assert factor.passes == 1 and factor.load == load
        assert max(AI[k][k] for k in range(16)) < 1 << 30
        for first, second in pairs:
            pivot = factor.ldiag[second] ** 2 * 2.0 ** -22
            assert abs(pivot - 256 * (1 + AI[second][first] / AI[first][first])) < 80


def test_release_reciprocal_is_the_wide_step_on_y1():
    rng = np.random.default_rng(2)
    for x in list(rng.integers(4, 2 ** 40, 3000)) + [4, 5, 1000, (1 << 31) - 1]:
        y1, e = ci.recip(int(x))
        for p in (int(v) for v in rng.integers(-2 ** 62, 2 ** 62, 4)):
            assert ci.rhu(p * y1, 17 + e) == ci.rhu(p * (y1 << 6), 23 + e)


@pytest.mark.parametrize("mod", [lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256])
def test_llr_scale_matches_target(mod):
    for sinr in [1, 7, 65535, 65536, 1 << 20, 123456789, (1 << 32) - 1]:
        mult, shift = ci.llr_scale(sinr, mod)
        target = 4 * ci.sinr_value(sinr) / lay.NORM[mod] * 2.0 ** -11
        assert 6 <= shift <= 31
        if shift < 31:
            assert (1 << 15) <= mult < (1 << 16)
            assert abs(mult * 2.0 ** -shift / target - 1) < 2 ** -14
    assert ci.llr_scale(0, mod) == (0, 31)


def test_demapper_distances_closed_forms():
    U = 2048
    u = np.arange(-20000, 20000, 37)
    qpsk = ci.dimension_distances(u, 1)[:, 0]
    assert np.all(qpsk == 4 * u)
    qam16 = ci.dimension_distances(u, 2)
    v, s = np.abs(u), np.sign(u)
    assert np.all(qam16[:, 0] == np.where(v <= 2 * U, 4 * u, 8 * u - 8 * U * s))
    assert np.all(qam16[:, 1] == 8 * U - 4 * v)


@pytest.mark.parametrize("mod", [lay.MOD_PI2BPSK, lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256])
def test_demapper_against_double_maxlog(mod):
    rng = np.random.default_rng(30 + mod)
    bits = rng.integers(0, 2, 96 * lay.QM[mod])
    x = chan.modulate(bits, mod) + 0.05 * (rng.standard_normal(96) + 1j * rng.standard_normal(96))
    xi = np.stack([np.round(x.real * 2048), np.round(x.imag * 2048)], axis=-1).astype(np.int64)
    sinr = 20 << ci.SINR_FRAC
    mult, shift = ci.llr_scale(sinr, mod)
    index = np.arange(96)
    d = ci.distances(xi, mod, index)
    llr, _ = ci.requantize(d, mult, shift)
    xq = (xi[:, 0] + 1j * xi[:, 1]) / 2048
    expected = flt.llr_bytes(flt.maxlog(xq, 20.0, mod, index))
    assert np.abs(llr - expected).max() <= 1
    assert np.all((llr.reshape(-1) < 0) == (bits == 1)) or mod == lay.MOD_QAM256


def test_requantize_rounding_and_deweight():
    y, saturated = ci.requantize(np.array([3, -3, 1000, -5]), 1 << 15, 16)
    assert list(y) == [2, -1, 127, -2] and list(saturated) == [False, False, True, False]
    y, _ = ci.requantize(np.array([64]), 1 << 15, 0, deweight=True)
    assert y[0] == 127
    y, _ = ci.requantize(np.array([64]), 1, 0, deweight=True)
    assert y[0] == 8


def test_combiner_single_rounding():
    rng = np.random.default_rng(40)
    params = lay.SMALL
    est = random_estimate(rng, params, 4, snr_db=12.0)
    hset, _, factor, wset = ci.w_path(est, 0xF, np.zeros(8, bool), [lay.MOD_QAM16] * 4)
    mant_re = rng.integers(-3000, 3000, (12, 8))
    mant_im = rng.integers(-3000, 3000, (12, 8))
    s, sexp = ci.cond_samples(mant_re, mant_im, np.zeros(8, np.int64), hset)
    x = ci.combine(wset, s, sexp)
    w = (wset.w[..., 0] + 1j * wset.w[..., 1]) * 2.0 ** (np.array(wset.wexp)[:, None] - 15)
    z = (s[..., 0] + 1j * s[..., 1]) * 2.0 ** sexp @ w.T
    unb = np.array(wset.unb) * 2.0 ** (np.array(wset.uexp) - 15)
    exact = z * unb[None, :] * 2048
    assert np.abs(x[..., 0] - exact.real).max() <= 0.5 + 1e-6
    assert np.abs(x[..., 1] - exact.imag).max() <= 0.5 + 1e-6
    mu = np.array(wset.mu) / 65536
    assert np.all(np.abs(unb * mu - 1) < 2 ** -13)
