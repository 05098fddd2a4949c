import cm_accuracy as acc
import cm_layout as lay


def test_sinr_at_30db_production_short():
    points = acc.sinr_sweep(lay.PRODUCTION, trials=6, seed=7, snrs=[30], chunk=6)
    misses = acc.sinr_misses(points, near_per_snr=0)
    assert not misses, misses
    assert sum(p.channels for p in points.values()) >= 12
