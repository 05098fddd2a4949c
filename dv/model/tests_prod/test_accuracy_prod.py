import numpy as np

import cm_accuracy as acc
import cm_layout as lay


def test_sinr_sweep_production_short():
    snrs = [snr_db for snr_db in acc.SNRS if snr_db < 30]
    points = acc.sinr_sweep(lay.PRODUCTION, trials=6, seed=7, snrs=snrs, chunk=6)
    misses = acc.sinr_misses(points, near_per_snr=0)
    assert not misses, misses
    for snr_db in snrs:
        assert sum(p.channels for p in points.values() if p.snr_db == snr_db) >= 12, snr_db
    assert sum(p.near for p in points.values()) >= 5


def test_ber_production_short():
    counts, _ = acc.ber_sweep(lay.PRODUCTION, 16, (-4.0,), max_slots=3, seed=7, log=lambda text: None)
    misses = acc.ber_misses(counts)
    assert not misses, misses
    assert sorted(mod for mod, count in counts[-4.0].items() if count.judged) == sorted(acc.MOD_NAMES)


def test_paired_rule_fails_a_planted_excess_and_passes_equal_counts():
    rng = np.random.default_rng(3)
    double = (rng.random(200_000) < 0.02).astype(float)
    planted = double.copy()
    planted[rng.choice(np.flatnonzero(double == 0), 400, replace=False)] = 1.0  # about 10% more errors
    excess = acc.ErrorCount()
    excess.add(planted, double)
    assert excess.verdict(acc.BER_LIMIT) == "fail"
    grouped = acc.ErrorCount()
    grouped.add(planted, double, np.arange(len(double)) // 40)
    assert grouped.verdict(acc.BER_LIMIT) == "fail"
    assert grouped.spread() >= excess.spread()
    same = acc.ErrorCount()
    same.add(double, double)
    assert same.verdict(acc.BER_LIMIT) == "pass"
    few = acc.ErrorCount()
    few.add(double[:5_000], double[:5_000])
    assert few.verdict(acc.BER_LIMIT) == "open"


def test_zero_llr_counts_half_an_error():
    assert list(acc.bit_errors([0, 5, -5, -1], [0, 1, 1, 0])) == [0.5, 1.0, 0.0, 1.0]


def test_sinr_sweep_sees_a_wrong_scale(monkeypatch):
    monkeypatch.setattr(acc, "SINR_FRAC", acc.SINR_FRAC - 1)
    points = acc.sinr_sweep(lay.PRODUCTION, trials=1, snrs=[10], kinds=["rayleigh"])
    assert acc.sinr_misses(points, near_per_snr=0)


def test_burst_positions_cover_exactly_the_burst_chunks():
    import cm_scenarios_prod as prod
    slot, _ = prod.fault_slot(lay.PRODUCTION, 12, 0.0)
    alloc = slot.allocs[1]
    keys = {(5, p) for p in range(0, 12, 4)} | {(2, 0)}  # symbol 2 carries no data
    positions = prod._burst_positions(alloc, keys)
    assert len(positions) == 3 * lay.chunk_bytes(alloc)
    assert len(set(positions.tolist())) == len(positions)
    groups = acc.prb_groups(alloc)
    assert sorted(set(groups[positions].tolist())) == [0, 4, 8]
