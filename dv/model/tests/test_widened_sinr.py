import math

import numpy as np
import pytest

import cm_channel as chan
import cm_float as flt
import cm_int as ci
import cm_layout as lay

FORMER_LIMIT = 65536.0  # linear, where a UQ16.16 field saturates (48.2 dB)


def single_layer(rng, snr_db, params=lay.PRODUCTION, layers=1):
    noise = 65536.0 * np.exp(rng.uniform(-0.7, 0.7, params.antennas))
    h = np.sqrt(noise * 10 ** (snr_db / 10))[:, None] * chan.rayleigh(rng, params.antennas, layers)
    est = chan.Estimate(params, h, noise)
    mask = (1 << layers) - 1
    hset, _, factor, wset = ci.w_path(est, mask, np.zeros(params.antennas, bool), [lay.MOD_QAM256] * params.layers)
    hw = ci.whitened_value(hset)[:, :layers]
    _, mu, sinr, _ = flt.mmse(hw, ci.applied_loading(hset, factor)[:layers])
    return wset, mu, sinr


def test_sinr_above_the_former_limit_tracks_the_double_model():
    rng = np.random.default_rng(61)
    above = 0
    for trial in range(24):
        wset, _, sinr = single_layer(rng, 30.0 + trial % 8)
        got = ci.sinr_value(wset.sinr[0])
        if sinr[0] > 1.1 * FORMER_LIMIT:
            above += 1
            assert got > FORMER_LIMIT
        assert abs(10 * math.log10(got / sinr[0])) < 0.3, (trial, got, sinr[0])
    assert above >= 12


def test_sinr_saturates_at_60_db():
    rng = np.random.default_rng(62)
    for snr_db in (50.0, 60.0, 70.0):
        wset, _, sinr = single_layer(rng, snr_db)
        assert sinr[0] > 2 ** 20
        assert wset.sinr[0] == (1 << 32) - 1
    assert 10 * math.log10(ci.sinr_value((1 << 32) - 1)) == pytest.approx(60.2, abs=0.01)


@pytest.mark.parametrize("params,layers", [(lay.SMALL, 4), (lay.PRODUCTION, 1), (lay.PRODUCTION, 16)])
def test_error_variance_in_uq0_24_tracks_the_double_model(params, layers):
    # v = mu^2 / SINR; at 30 dB over 64 antennas it is about 300 LSBs, where UQ0.16 held one
    rng = np.random.default_rng(63 + layers)
    for snr_db in (0.0, 10.0, 20.0, 30.0):
        wset, mu, sinr = single_layer(rng, snr_db, params, layers)
        for k in range(layers):
            if (wset.drop >> k) & 1:
                continue
            want = mu[k] ** 2 / sinr[k]
            got = wset.var[k] * 2.0 ** -ci.VAR_FRAC
            assert 0 <= wset.var[k] <= ci.VAR_MAX
            assert abs(got - want) <= 0.02 * want + 2.0 ** -ci.VAR_FRAC, (snr_db, k, got, want)


@pytest.mark.parametrize("mod", [lay.MOD_PI2BPSK, lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256])
def test_llr_scale_over_the_whole_uq20_12_range(mod):
    for e in range(32):
        for sinr in sorted({1 << e, (1 << e) + 1, (2 << e) - 1}):
            mult, shift = ci.llr_scale(sinr, mod)
            target = 4 * ci.sinr_value(sinr) / lay.NORM[mod] * 2.0 ** -11
            assert 6 <= shift <= 31, (sinr, shift)
            if shift < 31:
                assert (1 << 15) <= mult < (1 << 16)
                assert abs(mult * 2.0 ** -shift / target - 1) < 2 ** -14
            else:
                assert abs(mult * 2.0 ** -31 - target) <= 2.0 ** -31 + target * 2 ** -14
    assert ci.llr_scale((1 << 32) - 1, lay.MOD_QPSK)[1] == 6
