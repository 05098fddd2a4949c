import math

import numpy as np
import pytest

import cm_channel as chan
import cm_int as ci
import cm_interference as itf
import cm_irc as irc
import cm_layout as lay

PARAMS = lay.PRODUCTION
GAMMA_ONE = 4096
NO_MASK = np.zeros(PARAMS.antennas, bool)


def _records(rng, layer_list, snr_db=10.0, icfg=None, noise=None):
    """Estimate and residual records with the given layers filled, in sample units."""
    na = PARAMS.antennas
    noise = 65536.0 * np.exp(rng.uniform(-0.7, 0.7, na)) if noise is None else noise
    icfg = icfg or itf.InterferenceConfig(rank=2, power_db=20)
    h = np.sqrt(noise * 10 ** (snr_db / 10))[:, None] * chan.rayleigh(rng, na, len(layer_list))
    h_hat, residual, _, _, _ = itf.prb_trial(rng, h, noise, icfg, 0, lay.MOD_QPSK)
    full = np.zeros((na, PARAMS.layers), complex)
    full[:, layer_list] = h_hat
    return chan.Estimate(PARAMS, full, noise), itf.Residual(PARAMS, residual)


def _mask(layer_list):
    return sum(1 << k for k in layer_list)


# SLOT CONSTANTS
def test_gamma_scale_over_every_code():
    worst = 0.0
    for code in range(1, 1 << 16):
        gm, gexp = irc.gamma_scale(code)
        assert (1 << 15) <= gm <= 65535 and -23 <= gexp <= -15
        worst = max(worst, abs(gm * 2.0 ** gexp / math.sqrt(code / 4096 / 12) - 1))
    assert worst < 2.5e-5
    assert irc.gamma_scale(1)[1] == -23 and irc.gamma_scale(65535)[1] == -15
    assert irc.gamma_scale(0) == (0, 0)


# VIRTUAL COLUMNS
@pytest.mark.parametrize("groups", [1, 3, 5, 12])
def test_virtual_columns_match_the_double_values(groups):
    rng = np.random.default_rng(70 + groups)
    est, res = _records(rng, [0, 1, 2])
    health = np.zeros(PARAMS.antennas, bool)
    health[[5, 40]] = True
    hset = ci.cond_estimate(est.re, est.im, est.exp, est.codes, 0x7, health, 0x100, 1)
    gm, gexp = irc.gamma_scale(GAMMA_ONE)
    q, dexp = irc.cond_residual(res.re, res.im, res.exp, hset, groups, gm, gexp)
    sigma = np.sqrt(est.noise_values())
    v = irc.virtual_channel(res.value() / sigma[None, :], 1.0, groups)
    got = (q[..., 0] + 1j * q[..., 1]) * 2.0 ** (np.array(dexp, float) - 15)[None, :]
    assert not q[[5, 40]].any()
    v[[5, 40]] = 0
    for g in range(groups):
        peak = max(np.max(np.abs(v[:, g].real)), np.max(np.abs(v[:, g].imag)))
        assert np.max(np.abs(got[:, g] - v[:, g])) < 2e-3 * peak
        assert 2.0 ** (dexp[g] - 1) <= 1.001 * peak < 1.002 * 2.0 ** dexp[g]


def test_zero_and_full_scale_residuals_stay_in_range():
    rng = np.random.default_rng(75)
    est, _ = _records(rng, [0])
    gm, gexp = irc.gamma_scale(65535)
    hset = ci.cond_estimate(est.re, est.im, est.exp, [lay.noise_code(1.0)] * PARAMS.antennas, 0x1, NO_MASK,
                            0, 1)
    zero = itf.Residual(PARAMS, np.zeros((12, PARAMS.antennas), complex))
    q, dexp = irc.cond_residual(zero.re, zero.im, zero.exp, hset, 4, gm, gexp)
    assert not q.any() and dexp == [0] * 4
    assert irc.residual_power(zero.re, zero.im, zero.exp, hset) == 0

    full = itf.Residual(PARAMS, np.zeros((12, PARAMS.antennas), complex))
    full.re[:] = -32768
    full.im[:] = 32767
    full.exp[:] = 15
    q, dexp = irc.cond_residual(full.re, full.im, full.exp, hset, 1, gm, gexp)
    assert max(dexp) <= 36 and np.max(np.abs(q)) <= 32767
    xv = full.exp + np.array(hset.c) + gexp + 16
    assert -58 <= xv.min() and xv.max() <= 1
    value = 12 * 32768 * 2.0 ** 15 * math.sqrt(65535 / 4096 / 12) * hset.r[0] * 2.0 ** hset.c[0]
    assert abs(abs(q[0, 0, 0]) * 2.0 ** (dexp[0] - 15) / value - 1) < 1e-3

    # every part far above 128 noise standard deviations: the residual power follows them
    r, c = int(hset.r[0]), int(hset.c[0])
    bits = (32768 * r).bit_length()
    scale = bits + 15 + c - 7
    energy = (((32768 * r) >> (bits - 15)) ** 2 + ((32767 * r) >> (bits - 15)) ** 2) << (2 * scale)
    p_res = irc.residual_power(full.re, full.im, full.exp, hset)
    assert p_res == ci.fl_value(ci.rhu(12 * PARAMS.antennas * energy * 2731, 23), 30)
    exact = PARAMS.antennas * (32768 ** 2 + 32767 ** 2) * (r * 2.0 ** (15 + c)) ** 2 * 256
    assert p_res == pytest.approx(exact, rel=5e-4) and p_res > 1 << 32


# POSITIONS AND WRITES
def test_positions_map_back_to_the_layers():
    rng = np.random.default_rng(80)
    layer_list = [3, 7, 12]
    est, res = _records(rng, layer_list, snr_db=5.0, icfg=itf.InterferenceConfig(rank=3, power_db=25))
    gm, gexp = irc.gamma_scale(GAMMA_ONE)
    mods = [lay.MOD_QAM16] * PARAMS.layers
    out = irc.w_path(est, res, _mask(layer_list), NO_MASK, mods, 9, gm, gexp)
    assert out.cmap[:3] == layer_list and out.kv == 9 and out.pset.layer_mask == (1 << 12) - 1
    assert out.pset.dexp[12:] == [0] * 4
    ref = irc.double_reference(est, res, layer_list, 1.0, 9)
    for position, layer in enumerate(layer_list):
        assert abs(10 * np.log10(ci.sinr_value(out.wset.sinr[layer]) / ref["sinr"][position])) < 0.3
        assert np.array_equal(out.wset.w[layer], out.wpos.w[position])
    for layer in set(range(PARAMS.layers)) - set(layer_list):
        assert not out.wset.w[layer].any()
        assert out.wset.mu[layer] == out.wset.sinr[layer] == out.wset.llr_shift[layer] == 0


def _same_layers(first, second, layer_list):
    for k in layer_list:
        assert np.array_equal(first.w[k], second.w[k])
        for name in ("wexp", "mu", "var", "sinr", "unb", "uexp", "llr_mult", "llr_shift"):
            assert getattr(first, name)[k] == getattr(second, name)[k], name
    assert first.drop == second.drop


def test_no_column_or_fallback_is_the_base_set():
    rng = np.random.default_rng(81)
    layer_list = [0, 4, 5]
    est, res = _records(rng, layer_list)
    gm, gexp = irc.gamma_scale(GAMMA_ONE)
    mods = [lay.MOD_QPSK] * PARAMS.layers
    hset = ci.cond_estimate(est.re, est.im, est.exp, est.codes, _mask(layer_list), NO_MASK, 0x100, 1)
    AI, AQ, load = ci.gram(hset)
    base = ci.solve(hset, ci.cholesky(AI, AQ, load), mods)
    _, _, _, release = ci.w_path(est, _mask(layer_list), NO_MASK, mods)
    for kp, fallback in ((0, False), (8, True)):
        out = irc.w_path(est, res, _mask(layer_list), NO_MASK, mods, kp, gm, gexp, fallback=fallback)
        assert out.kv == 0 and out.p_res == 0 and out.pa == 0 and out.cmap == list(range(PARAMS.layers))
        _same_layers(out.wset, base, range(PARAMS.layers))
        for k in layer_list:
            assert abs(out.wset.sinr[k] / release.sinr[k] - 1) < 1e-3


def test_zero_residuals_give_the_llrs_of_irc_off():
    rng = np.random.default_rng(82)
    layer_list = [1, 2, 9, 10]
    gm, gexp = irc.gamma_scale(GAMMA_ONE)
    mods = [lay.MOD_QAM16] * PARAMS.layers
    quiet = itf.InterferenceConfig(rank=0)
    for trial in range(6):
        noise = 65536.0 * np.exp(rng.uniform(-0.7, 0.7, PARAMS.antennas))
        h = np.sqrt(noise * 10)[:, None] * chan.rayleigh(rng, PARAMS.antennas, 4)
        h_hat, _, y, _, _ = itf.prb_trial(rng, h, noise, quiet, 2, lay.MOD_QAM16)
        full = np.zeros((PARAMS.antennas, PARAMS.layers), complex)
        full[:, layer_list] = h_hat
        est = chan.Estimate(PARAMS, full, noise)
        zero = itf.Residual(PARAMS, np.zeros((12, PARAMS.antennas), complex))
        base = irc.w_path(est, zero, _mask(layer_list), NO_MASK, mods, 0, gm, gexp)
        out = irc.w_path(est, zero, _mask(layer_list), NO_MASK, mods, 12, gm, gexp)
        assert out.kv == 0 and out.kp == 12 and out.read and out.p_res == 0 and out.pa == 0
        assert out.cmap == list(range(PARAMS.layers))
        _same_layers(out.wset, base.wset, range(PARAMS.layers))
        blocks = irc.sample_blocks(y)
        first, _ = irc.llr_bytes_int(base, blocks, layer_list, mods)
        second, _ = irc.llr_bytes_int(out, blocks, layer_list, mods)
        assert np.array_equal(first, second)


# POWER CHECK AND REPORT
def test_residual_power_matches_the_double_value():
    rng = np.random.default_rng(83)
    for power_db in (0, 20, 30):
        est, res = _records(rng, [0, 1], icfg=itf.InterferenceConfig(rank=2, power_db=power_db))
        hset = ci.cond_estimate(est.re, est.im, est.exp, est.codes, 0x3, NO_MASK, 0x100, 1)
        p_res = irc.residual_power(res.re, res.im, res.exp, hset)
        sigma = np.sqrt(est.noise_values())
        expected = np.sum(np.abs(res.value()[:, hset.live] / sigma[None, hset.live]) ** 2) / 12
        assert abs(p_res / 256 / expected - 1) < 2e-3
        assert irc.residual_power_report(p_res, hset, True) == min(256 * p_res // PARAMS.antennas, (1 << 32) - 1)
        assert irc.residual_power_report(p_res, hset, False) == 0


def test_zero_residuals_at_low_snr_flag_no_burst():
    rng = np.random.default_rng(84)
    gm, gexp = irc.gamma_scale(GAMMA_ONE)
    mods = [lay.MOD_QPSK] * PARAMS.layers
    quiet = itf.InterferenceConfig(rank=0)
    for layer_list in ([0], list(range(16))):
        noise = 65536.0 * np.exp(rng.uniform(-0.7, 0.7, PARAMS.antennas))
        h = np.sqrt(noise * 10 ** -0.5)[:, None] * chan.rayleigh(rng, PARAMS.antennas, len(layer_list))
        h_hat, _, y, _, _ = itf.prb_trial(rng, h, noise, quiet, 13, lay.MOD_QPSK)
        full = np.zeros((PARAMS.antennas, PARAMS.layers), complex)
        full[:, layer_list] = h_hat
        est = chan.Estimate(PARAMS, full, noise)
        zero = itf.Residual(PARAMS, np.zeros((12, PARAMS.antennas), complex))
        kp = irc.virtual_columns(12, GAMMA_ONE, PARAMS.layers, len(layer_list))
        out = irc.w_path(est, zero, _mask(layer_list), NO_MASK, mods, kp, gm, gexp)
        _, bursts = irc.llr_bytes_int(out, irc.sample_blocks(y), layer_list, mods)
        assert bursts == 0


def test_interference_on_data_only_is_a_burst():
    rng = np.random.default_rng(85)
    gm, gexp = irc.gamma_scale(GAMMA_ONE)
    mods = [lay.MOD_QPSK] * PARAMS.layers
    for on_dmrs, expected in ((True, 0), (False, 4)):
        icfg = itf.InterferenceConfig(rank=2, power_db=20, on_dmrs=on_dmrs)
        noise = 65536.0 * np.ones(PARAMS.antennas)
        h = np.sqrt(noise * 10)[:, None] * chan.rayleigh(rng, PARAMS.antennas, 4)
        h_hat, residual, y, _, _ = itf.prb_trial(rng, h, noise, icfg, 4, lay.MOD_QPSK)
        full = np.zeros((PARAMS.antennas, PARAMS.layers), complex)
        full[:, :4] = h_hat
        out = irc.w_path(chan.Estimate(PARAMS, full, noise), itf.Residual(PARAMS, residual), 0xF, NO_MASK, mods,
                         8, gm, gexp)
        _, bursts = irc.llr_bytes_int(out, irc.sample_blocks(y), [0, 1, 2, 3], mods)
        assert bursts == expected


# CORNER CASES
def test_residual_equal_to_a_user_column():
    rng = np.random.default_rng(86)
    gm, gexp = irc.gamma_scale(GAMMA_ONE)
    layer_list = [12, 13, 14, 15]
    for kp in (1, 4, 12):
        noise = 65536.0 * np.ones(PARAMS.antennas)
        h = chan.rayleigh(rng, PARAMS.antennas, 4) * np.sqrt(noise * 10)[:, None]
        full = np.zeros((PARAMS.antennas, PARAMS.layers), complex)
        full[:, layer_list] = h
        est = chan.Estimate(PARAMS, full, noise)
        res = itf.Residual(PARAMS, np.repeat(10 * h[None, :, 0], 12, axis=0))
        out = irc.w_path(est, res, 0xF000, NO_MASK, [lay.MOD_QAM16] * PARAMS.layers, kp, gm, gexp)
        ref = irc.double_reference(est, res, layer_list, 1.0, kp)
        assert out.wset.guard_drop == 0 and out.dropped_virtual == 0 and out.factor.passes == 1
        collapsed = ci.sinr_value(out.wset.sinr[12])
        assert ref["sinr"][0] < 10 ** -1.5
        assert abs(collapsed - ref["sinr"][0]) <= max(0.07 * ref["sinr"][0], 2.0 ** -ci.SINR_FRAC)
        for position in (1, 2, 3):
            got = ci.sinr_value(out.wset.sinr[layer_list[position]])
            assert abs(10 * np.log10(got / ref["sinr"][position])) < 0.3


# ACCURACY
CASES = [(layers, rank, power_db, snr_db, k_max, channel)
         for layers, rank, power_db, snr_db, k_max, channel in [
             (1, 1, 0, -5, 1, "rayleigh"), (1, 4, 30, 30, 12, "correlated"), (4, 4, 30, 30, 12, "rayleigh"),
             (4, 2, 20, 10, 4, "correlated"), (8, 2, 20, 0, 8, "rayleigh"), (8, 4, 30, 30, 8, "correlated"),
             (11, 3, 10, 20, 5, "rayleigh"), (15, 1, 30, -5, 12, "correlated"), (6, 4, 0, 25, 7, "rayleigh"),
             (2, 3, 25, 15, 10, "correlated")]]


@pytest.mark.parametrize("layers, rank, power_db, snr_db, k_max, channel", CASES)
def test_sinr_within_0p3_db(layers, rank, power_db, snr_db, k_max, channel):
    rng = np.random.default_rng(900 + 7 * layers + snr_db)
    icfg = itf.InterferenceConfig(rank=rank, power_db=power_db, channel=channel)
    for _ in range(4):
        gap, out = irc.sinr_gap(rng, PARAMS, layers, icfg, snr_db, k_max, GAMMA_ONE, channel)
        assert out.wset.guard_drop == 0
        assert gap < 0.3, gap


@pytest.mark.parametrize("layers, mod, snr_db, channel", [
    (4, lay.MOD_QPSK, -5, "rayleigh"), (8, lay.MOD_QAM16, 5, "correlated")])
def test_ber_within_5_percent(layers, mod, snr_db, channel):
    rng = np.random.default_rng(950 + layers)
    icfg = itf.InterferenceConfig(rank=2, power_db=20, channel=channel)
    errors, total, bursts = irc.ber_pair(rng, PARAMS, 12, layers, mod, icfg, snr_db, 8, GAMMA_ONE, channel)
    integer, double = errors / total
    assert double > 1e-3 and bursts == 0
    assert abs(integer - double) < 0.05 * double, (integer, double)


def _same_factor(first, second):
    assert (first.passes, first.load, first.drop) == (second.passes, second.load, second.drop)
    assert (first.lI, first.lQ, first.ldiag, first.rdiag) == (second.lI, second.lQ, second.ldiag, second.rdiag)


def test_zero_residuals_keep_the_base_guard_rerun():
    # Twelve identical layers at the loading floor rerun the guard with the base reciprocal.
    # Zero residuals leave no virtual column, so the set is the base set, rerun included.
    gm, gexp = irc.gamma_scale(GAMMA_ONE)
    mods = [lay.MOD_QAM16] * PARAMS.layers
    layer_list = list(range(12))
    h = np.full((PARAMS.antennas, 12), complex(20311, 20311))
    est = chan.Estimate(PARAMS, h, np.full(PARAMS.antennas, 65536.0))
    zero = itf.Residual(PARAMS, np.zeros((12, PARAMS.antennas), complex))
    _, _, factor, release = ci.w_path(est, _mask(layer_list), NO_MASK, mods)
    assert factor.passes == 2
    kp = irc.virtual_columns(12, GAMMA_ONE, PARAMS.layers, 12)
    on = irc.w_path(est, zero, _mask(layer_list), NO_MASK, mods, kp, gm, gexp)
    assert kp == 4 and on.kv == 0 and on.read and on.pset is None
    _same_factor(on.factor, factor)
    _same_layers(on.wset, release, range(PARAMS.layers))


def test_residuals_below_one_lsb_leave_no_virtual_column():
    # One mantissa LSB against a noise of 2^26 at the smallest gamma rounds to zero in every
    # virtual entry and in P_res, so the set is the base set with P_res reported as zero.
    gm, gexp = irc.gamma_scale(1)
    mods = [lay.MOD_QPSK] * PARAMS.layers
    layer_list = [0, 5]
    rng = np.random.default_rng(90)
    noise = np.full(PARAMS.antennas, 2.0 ** 26)
    h = np.sqrt(noise * 10)[:, None] * chan.rayleigh(rng, PARAMS.antennas, 2)
    full = np.zeros((PARAMS.antennas, PARAMS.layers), complex)
    full[:, layer_list] = h
    est = chan.Estimate(PARAMS, full, noise)
    tiny = itf.Residual(PARAMS, np.ones((12, PARAMS.antennas), complex))
    assert tiny.re.max() == 1 and not tiny.exp.any()
    hset = ci.cond_estimate(est.re, est.im, est.exp, est.codes, _mask(layer_list), NO_MASK, 0x100, 1)
    q, _ = irc.cond_residual(tiny.re, tiny.im, tiny.exp, hset, 12, gm, gexp)
    assert not q.any()
    _, _, factor, release = ci.w_path(est, _mask(layer_list), NO_MASK, mods)
    on = irc.w_path(est, tiny, _mask(layer_list), NO_MASK, mods, 12, gm, gexp)
    assert on.kv == 0 and on.kp == 12 and on.read and on.dropped_virtual == 0
    assert on.p_res == irc.residual_power(tiny.re, tiny.im, tiny.exp, hset)
    assert on.pa == irc.residual_power_report(on.p_res, hset, True)
    _same_factor(on.factor, factor)
    _same_layers(on.wset, release, range(PARAMS.layers))


def test_sets_with_virtual_columns_take_the_wide_reciprocal():
    rng = np.random.default_rng(91)
    gm, gexp = irc.gamma_scale(GAMMA_ONE)
    mods = [lay.MOD_QPSK] * PARAMS.layers
    layer_list = [1, 6, 7]
    est, res = _records(rng, layer_list, icfg=itf.InterferenceConfig(rank=2, power_db=20))
    out = irc.w_path(est, res, _mask(layer_list), NO_MASK, mods, 4, gm, gexp)
    assert out.kv == 4
    AI, AQ, load = irc.gram(out.pset, 3, 4)
    _same_factor(out.factor, ci.cholesky(AI, AQ, load, wide=True))
    narrow = ci.cholesky(AI, AQ, load)
    assert (narrow.lI, narrow.lQ) != (out.factor.lI, out.factor.lQ)


def test_virtual_loading_clamp_keeps_unit_loading_above_dexp_7():
    rng = np.random.default_rng(88)
    seen = set()
    for snr_db, k_max, code in ((-5, 1, 16384), (0, 2, 16384), (-5, 4, 65535)):
        icfg = itf.InterferenceConfig(rank=3, power_db=30, channel="correlated")
        gap, out = irc.sinr_gap(rng, PARAMS, 12, icfg, snr_db, k_max, code, "correlated")
        for k in range(12, 12 + out.kv):
            dexp = out.pset.dexp[k]
            seen.add(dexp)
            assert out.factor.load[k] == 1 << (22 - 2 * min(max(dexp, -4), 10))
        assert gap < 0.3, (snr_db, k_max, gap)
    assert max(seen) > 7


# DESCRIPTOR FIELDS
def test_header_fields_and_validation():
    slot = lay.Slot(slot_id=3, allocs=[])
    desc = bytearray(lay.encode_descriptor(slot, PARAMS))
    desc[48:60] = irc.header_bytes(0x12_3456_7840, 12, 0xFFFF)
    assert irc.decode_header(bytes(desc)) == (0x12_3456_7840, 12, 0xFFFF)
    assert lay.decode_descriptor(bytes(desc), PARAMS).health_address == slot.health_address
    assert int.from_bytes(desc[56:60], "little") == 12 | (0xFFFF << 16)
    assert not irc.header_fault(0x1000, 12, 4096)
    assert irc.header_fault(0x1000, 13, 4096) and irc.header_fault(0x1020, 4, 4096)
    assert not irc.header_fault(0x1021, 13, 0) and not irc.header_fault(0x1021, 0, 4096)


def test_masked_antennas_within_0p3_db():
    rng = np.random.default_rng(89)
    gm, gexp = irc.gamma_scale(GAMMA_ONE)
    health = np.zeros(PARAMS.antennas, bool)
    health[[0, 9, 33, 63]] = True
    for layers, k_max in ((4, 8), (8, 4)):
        icfg = itf.InterferenceConfig(rank=2, power_db=25)
        est, res = irc.record_case(rng, PARAMS, layers, icfg, 10.0)
        est.re[:, 20] = 0
        est.im[:, 20] = 0
        out = irc.w_path(est, res, (1 << layers) - 1, health, [None] * PARAMS.layers, k_max, gm, gexp)
        assert not out.hset.live[[0, 9, 20, 33, 63]].any() and out.hset.dead[20]
        assert not out.pset.q[[0, 9, 20, 33, 63]].any()
        ref = irc.double_reference(est, res, list(range(layers)), 1.0, k_max, live=out.hset.live)
        for k in range(layers):
            assert abs(10 * np.log10(ci.sinr_value(out.wset.sinr[k]) / ref["sinr"][k])) < 0.3
