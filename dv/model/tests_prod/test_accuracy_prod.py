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
