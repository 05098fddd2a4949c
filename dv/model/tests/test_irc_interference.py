import numpy as np
import pytest

import cm_channel as chan
import cm_float as flt
import cm_int as ci
import cm_interference as itf
import cm_irc as irc
import cm_layout as lay
import gen_case


# ESTIMATOR
@pytest.mark.parametrize("layers", [1, 4, 8, 11, 12, 13, 16])
def test_pilots_orthogonal_with_equal_leverage(layers):
    pilots = itf.dmrs_pilots(np.random.default_rng(layers), layers)
    res = pilots.shape[0]
    assert res == 12 * itf.dmrs_symbols_needed(layers)
    assert np.allclose(np.abs(pilots), 1)
    assert np.allclose(pilots.conj().T @ pilots, res * np.eye(layers))
    leverage = np.real(np.diag(pilots @ np.linalg.solve(pilots.conj().T @ pilots, pilots.conj().T)))
    assert np.allclose(leverage, layers / res)


@pytest.mark.parametrize("layers", [1, 4, 8, 11, 13, 16])
def test_residual_noise_power_unbiased(layers):
    rng = np.random.default_rng(10 + layers)
    antennas, trials = 16, 400
    noise = np.exp(rng.uniform(-0.7, 0.7, antennas))
    icfg = itf.InterferenceConfig(rank=0)
    power = np.zeros(antennas)
    error = np.zeros(antennas)
    for _ in range(trials):
        h = chan.rayleigh(rng, antennas, layers) * np.sqrt(10 * noise)[:, None]
        pilots = itf.dmrs_pilots(rng, layers)
        h_hat, residual = itf.ls_estimate(itf.dmrs_observation(rng, h, pilots, noise, None, icfg), pilots)
        power += np.mean(np.abs(residual) ** 2, axis=0) / trials
        error += np.mean(np.abs(h_hat - h) ** 2, axis=1) / trials
    assert np.all(np.abs(power / noise - 1) < 0.12), power / noise
    assert np.all(np.abs(error * pilots.shape[0] / noise - 1) < 0.2)
    assert abs(np.mean(power / noise) - 1) < 0.03


def test_residual_orthogonal_to_pilots_and_zero_without_room():
    rng = np.random.default_rng(3)
    noise = np.ones(8)
    icfg = itf.InterferenceConfig(rank=2, power_db=20)
    g = itf.interferer_channel(rng, icfg, noise)
    pilots = itf.dmrs_pilots(rng, 5)
    y = itf.dmrs_observation(rng, chan.rayleigh(rng, 8, 5), pilots, noise, g, icfg)
    _, residual = itf.ls_estimate(y, pilots)
    assert np.max(np.abs(pilots.conj().T @ residual)) < 1e-9 * np.max(np.abs(residual))
    full = itf.dmrs_pilots(rng, 12, symbols=1)
    _, residual = itf.ls_estimate(full @ chan.rayleigh(rng, 8, 12).T + chan.rayleigh(rng, 12, 8), full)
    assert not residual.any()


@pytest.mark.parametrize("kind", ["rayleigh", "correlated"])
def test_residual_covariance_holds_the_interferers(kind):
    rng = np.random.default_rng(21)
    antennas, layers, trials = 16, 4, 600
    noise = np.exp(rng.uniform(-0.5, 0.5, antennas))
    icfg = itf.InterferenceConfig(rank=2, power_db=10, channel=kind)
    g = itf.interferer_channel(rng, icfg, noise)
    h = chan.rayleigh(rng, antennas, layers) * np.sqrt(noise)[:, None]
    sample = np.zeros((antennas, antennas), complex)
    for _ in range(trials):
        pilots = itf.dmrs_pilots(rng, layers)
        _, residual = itf.ls_estimate(itf.dmrs_observation(rng, h, pilots, noise, g, icfg), pilots)
        sample += residual.T @ residual.conj() / (12 * trials)
    expected = np.diag(noise) + g @ g.conj().T
    assert np.linalg.norm(sample - expected) < 0.1 * np.linalg.norm(expected)


def test_interferer_power_over_noise():
    rng = np.random.default_rng(5)
    noise = np.exp(rng.uniform(-1, 1, 64))
    for power_db in (0, 20, 30):
        icfg = itf.InterferenceConfig(rank=4, power_db=power_db)
        total = np.zeros(64)
        for _ in range(200):
            total += np.sum(np.abs(itf.interferer_channel(rng, icfg, noise)) ** 2, axis=1) / 200
        assert abs(np.mean(total / noise) / (4 * 10 ** (power_db / 10)) - 1) < 0.05


# RECORD AND SLOT
def test_residual_record_size_and_value():
    rng = np.random.default_rng(8)
    values = 300.0 * chan.rayleigh(rng, 12, lay.PRODUCTION.antennas)
    record = itf.Residual(lay.PRODUCTION, values)
    data = record.record()
    na = lay.PRODUCTION.antennas
    assert len(data) == 49 * na
    assert not any(data[na // 2:na])
    for a in (0, 1, 37):
        assert (data[a // 2] >> (4 * (a & 1))) & 0xF == record.exp[a]
        for s in (0, 5, 11):
            offset = na + (s * na + a) * 4
            words = np.frombuffer(data[offset:offset + 4], "<i2")
            assert (words[0], words[1]) == (record.re[s, a], record.im[s, a])
    assert itf.residual_address(lay.PRODUCTION, 1 << 20, 1, 5) == (1 << 20) + (273 + 5) * 49 * na
    assert np.max(np.abs(record.value() - values)) <= 0.5 * np.sqrt(2) * 2.0 ** record.exp.max()
    assert np.all(record.exp == chan.block_exponent(values, axis=0))


def _slot():
    slot = lay.Slot(slot_id=1, nupd=2, s0=2, s1=11, allocs=[
        gen_case.alloc_at(0, 0, 0, 3, [0, 1], lay.MOD_QAM16, gen_case.DATA13),
        gen_case.alloc_at(0, 1, 3, 3, [2], lay.MOD_QPSK, gen_case.DATA13),
    ])
    gen_case.place_slot(slot, 0)
    return slot


def test_slot_synthesis_deterministic_and_interfered():
    params = lay.SMALL
    slot = _slot()
    result = lay.validate(slot, params)
    cfg = chan.SlotConfig(snr_db=10.0, noise_spread=1.0)
    icfg = itf.InterferenceConfig(rank=1, power_db=20)
    first = itf.synthesize(params, slot, result, cfg, icfg, np.random.default_rng(4))
    second = itf.synthesize(params, slot, result, cfg, icfg, np.random.default_rng(4))
    assert np.array_equal(first[0].re, second[0].re) and np.array_equal(first[0].exp, second[0].exp)
    for update in range(2):
        for p in range(3):
            assert np.array_equal(first[1][update][p].re, second[1][update][p].re)
            assert np.array_equal(first[2][update][p].re, second[2][update][p].re)
    assert not first[1][0][0].re[2:].any()
    front, estimates, residuals, signal = first

    # data power is signal, noise and interference
    power = []
    for p in range(3):
        for symbol in lay.data_symbols(gen_case.DATA13):
            y = front.value(symbol, p)
            power.append(np.mean(np.abs(y) ** 2) / cfg.noise_var)
    assert abs(np.mean(power) / (2 * 10 + 1 + 100) - 1) < 0.2

    # residuals without interference are near the noise
    quiet = itf.synthesize(params, slot, result, cfg, itf.InterferenceConfig(rank=0), np.random.default_rng(4))
    noise_only = np.mean([np.mean(np.abs(quiet[2][u][p].value()) ** 2) for u in range(2) for p in range(6)])
    loud = np.mean([np.mean(np.abs(residuals[u][p].value()) ** 2) for u in range(2) for p in range(6)])
    assert abs(noise_only / cfg.noise_var - 1) < 0.2
    assert loud / cfg.noise_var > 50


def test_set_builder_on_a_synthesized_slot():
    params = lay.SMALL
    slot = _slot()
    result = lay.validate(slot, params)
    cfg = chan.SlotConfig(snr_db=10.0)
    icfg = itf.InterferenceConfig(rank=1, power_db=20)
    front, estimates, residuals, _ = itf.synthesize(params, slot, result, cfg, icfg, np.random.default_rng(6))
    inputs = flt.SlotInputs(params, slot, front, estimates)
    hc = np.zeros(params.antennas, bool)
    build = irc.set_builder(residuals, 4, 4096, fallback={4})
    off = irc.set_builder(residuals, 0, 4096)
    for cmd in lay.prb_schedule(slot, result):
        for update in range(2):
            if not (cmd.upd_mask >> update) & 1:
                continue
            mods = [lay.MOD_QPSK] * params.layers
            on = build(inputs, cmd, update, hc, mods, False)
            hset, wset, p_res = on.hset, on.wset, on.p_res
            _, _, _, base = ci.w_path(estimates[update][cmd.prb], cmd.layer_mask, hc, mods)
            plain = off(inputs, cmd, update, hc, mods, False)
            assert plain.p_res == 0 and plain.kp == 0
            assert all(np.array_equal(plain.wset.w[k], base.w[k]) for k in range(params.layers))
            layers = bin(cmd.layer_mask).count("1")
            if cmd.prb == 4:
                assert p_res == 0 and on.fb and on.kv == 0 and np.array_equal(wset.w, base.w)
            else:
                assert p_res > 256 * int(hset.live.sum())
                assert irc.virtual_columns(4, 4096, params.layers, layers) == min(4, params.layers - layers)
                assert any(wset.sinr[k] != base.sinr[k] for k in range(params.layers) if (cmd.layer_mask >> k) & 1)
