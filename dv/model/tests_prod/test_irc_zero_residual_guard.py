import numpy as np

import cm_channel as chan
import cm_int as ci
import cm_interference as itf
import cm_irc as irc
import cm_layout as lay

PARAMS = lay.PRODUCTION


def test_zero_residuals_match_irc_off_when_the_guard_reruns():
    # Whitened entries near 128 noise standard deviations in identical pairs make the pivot
    # guard rerun, and its loading comes from the trace of A.
    rng = np.random.default_rng(1)
    gm, gexp = irc.gamma_scale(4096)
    mods = [lay.MOD_QPSK] * PARAMS.layers
    no_mask = np.zeros(PARAMS.antennas, bool)
    zero = itf.Residual(PARAMS, np.zeros((12, PARAMS.antennas), complex))
    reruns = 0
    for _ in range(10):
        q = rng.integers(-23000, 23000, (PARAMS.antennas, 8)) + 1j * rng.integers(-23000, 23000, (PARAMS.antennas, 8))
        for first, second in ((0, 1), (2, 3), (4, 5), (6, 7)):
            q[:, second] = q[:, first]
        full = np.zeros((PARAMS.antennas, PARAMS.layers), complex)
        full[:, :8] = q
        est = chan.Estimate(PARAMS, full, 65536.0 * np.ones(PARAMS.antennas))
        _, _, factor, base = ci.w_path(est, 0xFF, no_mask, mods)
        out = irc.w_path(est, zero, 0xFF, no_mask, mods, 8, gm, gexp)
        reruns += factor.passes > 1
        for k in range(8):
            assert np.array_equal(out.wset.w[k], base.w[k]), k
            assert (out.wset.sinr[k], out.wset.mu[k]) == (base.sinr[k], base.mu[k]), k
    assert reruns > 0
