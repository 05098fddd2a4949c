import numpy as np

import cm_accuracy as acc
import cm_irc as irc
import cm_irc_accuracy as ira
import cm_layout as lay

PARAMS = lay.PRODUCTION


def test_irc_sinr_sweep_short():
    results = ira.sinr_sweep(PARAMS, trials=24, seed=11, chunk=24)
    misses = ira.sinr_misses(results, min_judged=0)
    assert not misses, misses
    points = ira.sinr_points(results)
    assert sorted(points) == sorted((snr_db, channel) for snr_db in ira.SNRS for channel in ira.CHANNELS)
    assert all(point.judged >= 8 for point in points.values()), {k: p.judged for k, p in points.items()}
    assert sum(trial["kv"] > 0 for trial in results) >= len(results) // 2
    assert {trial["rank"] for trial in results} == set(ira.RANKS)


def test_irc_ber_short():
    cases = [(4, 12, 4, 30), (8, 2, 3, 10), (12, 4, 4, 20)]
    points = ira.ber_sweep(PARAMS, 48, cases, ira.CHANNELS, (0.0,), max_slots=2, seed=11, log=lambda text: None)
    misses = ira.ber_misses(points)
    assert not misses, misses
    judged = {mod for point in points.values() for mod, count in point.counts.items() if count.judged}
    assert judged == set(acc.MOD_NAMES)


def test_irc_benefit_short():
    points = ira.benefit(PARAMS, 48, ira.CHANNELS, (0.0,), slots=1, seed=11)
    misses = ira.benefit_misses(points)
    assert not misses, misses
    for point in points.values():
        judged = [mod for mod, count in point.versus.items() if count.ber_int > acc.BER_FLOOR]
        assert len(judged) >= 3
        for mod in judged:
            assert point.versus[mod].ber_int > point.counts[mod].ber_double


def test_irc_sinr_sweep_sees_conjugated_virtual_columns(monkeypatch):
    virtual_channel = irc.virtual_channel
    monkeypatch.setattr(irc, "virtual_channel", lambda *args: np.conj(virtual_channel(*args)))
    results = ira.sinr_sweep(PARAMS, trials=6, seed=12, snrs=[10], channels=["rayleigh"], chunk=6)
    assert ira.sinr_misses(results, min_judged=0)


def test_irc_ber_sees_mmse_in_place_of_irc(monkeypatch):
    monkeypatch.setattr(irc, "virtual_columns", lambda *args: 0)
    points = ira.benefit(PARAMS, 24, ["rayleigh"], (0.0,), slots=1, seed=13)
    assert ira.benefit_misses(points)
