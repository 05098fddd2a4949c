import numpy as np
import pytest

import cm_channel as chan
import cm_float as flt
import cm_interference as itf
import cm_irc as irc
import cm_layout as lay


def _case(rng, layers, rank, power_db, snr_db, antennas=64, kind="rayleigh"):
    """Whitened LS estimate and residuals of one PRB."""
    noise = np.ones(antennas)
    icfg = itf.InterferenceConfig(rank=rank, power_db=power_db, channel=kind)
    h = chan.correlated(rng, antennas, layers) if kind == "correlated" else chan.rayleigh(rng, antennas, layers)
    h = np.sqrt(10 ** (snr_db / 10)) * h
    h_hat, residual, _, _, _ = itf.prb_trial(rng, h, noise, icfg, 0, lay.MOD_QPSK)
    return h_hat, residual


# VIRTUAL COLUMN COUNT
@pytest.mark.parametrize("k_max, gamma, layer_count, prb_layers, expected", [
    (8, 1.0, 16, 8, 8),
    (12, 1.0, 16, 1, 12),
    (12, 1.0, 16, 15, 1),
    (4, 1.0, 16, 16, 0),
    (4, 0.0, 16, 4, 0),
    (0, 1.0, 16, 4, 0),
    (12, 1.0, 4, 1, 3),
    (12, 0.5, 4, 4, 0),
    (3, 2.0, 4, 1, 3),
])
def test_virtual_column_count(k_max, gamma, layer_count, prb_layers, expected):
    assert irc.virtual_columns(k_max, gamma, layer_count, prb_layers) == expected


# GROUPS
def test_group_sums_and_rank():
    rng = np.random.default_rng(2)
    residual = chan.rayleigh(rng, 12, 16)
    for groups in range(1, 13):
        u = irc.group_sums(residual, groups)
        assert np.allclose(u.sum(axis=1), residual.sum(axis=0))
        assert np.allclose(u[:, 0], residual[0::groups].sum(axis=0))
        covariance = irc.covariance(residual, 1.0, groups)
        eig = np.linalg.eigvalsh(covariance)
        assert eig[0] > 1 - 1e-12
        assert np.sum(eig > 1 + 1e-9) == groups
    assert np.allclose(irc.covariance(residual, 1.0, 12), np.eye(16) + residual.T @ residual.conj() / 12)


# TWO FORMS
@pytest.mark.parametrize("kind", ["rayleigh", "correlated"])
def test_covariance_and_augmented_forms_agree(kind):
    rng = np.random.default_rng(31)
    worst = dict(w=0.0, mu=0.0, sinr=0.0)
    for layers in (1, 4, 8, 11):
        for rank in (1, 2, 4):
            for power_db in (0, 20, 30):
                for snr_db in (-5, 10, 30):
                    h_hat, residual = _case(rng, layers, rank, power_db, snr_db, kind=kind)
                    for groups in (1, 2, 5, 8, 12):
                        cov = irc.irc_covariance(h_hat, residual, 1.0, groups)
                        aug = irc.irc_augmented(h_hat, residual, 1.0, groups)
                        worst["w"] = max(worst["w"], np.max(np.abs(cov["w"] - aug["w"])) / np.max(np.abs(aug["w"])))
                        worst["mu"] = max(worst["mu"], np.max(np.abs(cov["mu"] - aug["mu"])))
                        worst["sinr"] = max(worst["sinr"], np.max(np.abs(cov["sinr"] / aug["sinr"] - 1)))
    assert worst["w"] < 1e-8 and worst["mu"] < 1e-11 and worst["sinr"] < 1e-8, worst


def test_mu_is_gain_and_sinr_matches_covariance():
    rng = np.random.default_rng(32)
    h_hat, residual = _case(rng, 6, 3, 25, 5)
    aug = irc.irc_augmented(h_hat, residual, 1.0, 10)
    r = irc.covariance(residual, 1.0, 10)
    gain = aug["w"] @ h_hat
    assert np.allclose(np.diag(gain), aug["mu"], rtol=0, atol=1e-12)
    assert np.allclose(1 - np.real(np.diag(aug["a_inv"]))[:6], aug["mu"], rtol=0, atol=1e-15)
    assert np.allclose(irc.post_sinr(aug["w"], h_hat, r), aug["sinr"], rtol=1e-9)
    assert np.all((aug["mu"] > 0) & (aug["mu"] < 1))


def test_applied_loading_follows_the_solve_formulas():
    rng = np.random.default_rng(33)
    h_hat, residual = _case(rng, 4, 2, 20, 10)
    unit = irc.irc_augmented(h_hat, residual, 1.0, 6)
    loaded = irc.irc_augmented(h_hat, residual, 1.0, 6, load=np.ones(10))
    assert np.allclose(loaded["sinr"], unit["sinr"], rtol=1e-9) and np.allclose(loaded["w"], unit["w"])
    raised = irc.irc_augmented(h_hat, residual, 1.0, 6, load=[1.0] * 4 + [300.0] + [1.0] * 5)
    _, mu, sinr, _ = flt.mmse(np.concatenate([h_hat, irc.virtual_channel(residual, 1.0, 6)], axis=1),
                              [1.0] * 4 + [300.0] + [1.0] * 5)
    assert np.allclose(raised["sinr"], sinr[:4]) and np.allclose(raised["mu"], mu[:4])
    assert np.all(raised["sinr"] < unit["sinr"])


# REDUCTION TO MMSE
@pytest.mark.parametrize("layers", [1, 4, 8, 16])
def test_zero_residuals_or_no_columns_give_mmse(layers):
    rng = np.random.default_rng(40 + layers)
    h = np.sqrt(10.0) * chan.rayleigh(rng, 64, layers)
    zero = np.zeros((12, 64), complex)
    base = irc.irc_augmented(h, zero, 1.0, 0)
    assert np.array_equal(irc.covariance(zero, 3.0, 7), np.eye(64))
    for groups in (1, 4, 12):
        filt = irc.irc_augmented(h, zero, 2.0, groups)
        for key in ("w", "mu", "sinr"):
            assert np.array_equal(filt[key], base[key])
    residual = chan.rayleigh(rng, 12, 64)
    for key in ("w", "mu", "sinr"):
        assert np.array_equal(irc.irc_augmented(h, residual, 1.0, 0)[key], base[key])
    w, mu, sinr, _ = flt.mmse(h)
    assert np.max(np.abs(base["w"] - w)) < 1e-12 * np.max(np.abs(w))
    assert np.allclose(base["mu"], mu, rtol=0, atol=1e-13)
    assert np.allclose(base["sinr"], sinr, rtol=1e-10)


def test_irc_suppresses_a_strong_interferer():
    rng = np.random.default_rng(50)
    noise = np.ones(64)
    icfg = itf.InterferenceConfig(rank=2, power_db=20)
    h = np.sqrt(10.0) * chan.rayleigh(rng, 64, 8)
    h_hat, residual, _, _, g = itf.prb_trial(rng, h, noise, icfg, 0, lay.MOD_QPSK)
    true = np.eye(64) + g @ g.conj().T
    mmse = irc.post_sinr(irc.irc_augmented(h_hat, residual, 1.0, 0)["w"], h, true)
    rejection = irc.post_sinr(irc.irc_augmented(h_hat, residual, 1.0, 8)["w"], h, true)
    assert np.min(10 * np.log10(rejection / mmse)) > 10


# POWER CHECK
BURST_RATIO = 2.0  # BURST_THRESH reset value


def _power_ratio(rng, layers, snr_db, icfg, residual_kind):
    """Mean received over expected whitened power of the data REs of one PRB."""
    noise = np.ones(64)
    h = np.sqrt(10 ** (snr_db / 10)) * chan.rayleigh(rng, 64, layers)
    h_hat, residual, y, _, _ = itf.prb_trial(rng, h, noise, icfg, 13, lay.MOD_QPSK)
    if residual_kind == "zero":
        residual = np.zeros_like(residual)
    elif residual_kind == "none":
        residual = None
    expected = irc.expected_power(h_hat, range(layers), residual, np.ones(64, bool))
    return np.mean(np.sum(np.abs(y) ** 2, axis=1)) / expected


def test_expected_power_keeps_the_noise_term():
    rng = np.random.default_rng(60)
    quiet = itf.InterferenceConfig(rank=0)
    for layers, kind in ((1, "zero"), (1, "none"), (16, "none"), (1, "scaled")):
        ratio = _power_ratio(rng, layers, -5, quiet, kind)
        assert 0.8 < ratio < 1.25, (layers, kind, ratio)


def test_interferer_on_the_dmrs_is_no_burst_but_one_on_data_only_is():
    rng = np.random.default_rng(61)
    for power_db in (10, 20, 30):
        both = itf.InterferenceConfig(rank=2, power_db=power_db)
        data_only = itf.InterferenceConfig(rank=2, power_db=power_db, on_dmrs=False)
        assert _power_ratio(rng, 4, 0, both, "scaled") < BURST_RATIO
        assert _power_ratio(rng, 4, 0, data_only, "scaled") > BURST_RATIO
