import itertools

import numpy as np
import pytest

import cm_interference as itf
import cm_irc as irc
import cm_layout as lay

PARAMS = lay.PRODUCTION
GAMMAS = [1024, 4096, 16384]


@pytest.mark.parametrize("channel", ["rayleigh", "correlated"])
@pytest.mark.parametrize("layers", [1, 4, 8, 12, 15])
def test_sinr_within_0p3_db_over_the_range(layers, channel):
    rng = np.random.default_rng(3000 + 10 * layers + (channel == "correlated"))
    worst = 0.0
    grid = itertools.product([1, 2, 3, 4], [0, 10, 20, 30], [-5, 0, 10, 20, 30], [1, 2, 4, 8, 12])
    for index, (rank, power_db, snr_db, k_max) in enumerate(grid):
        icfg = itf.InterferenceConfig(rank=rank, power_db=power_db, channel=channel)
        gap, out = irc.sinr_gap(rng, PARAMS, layers, icfg, snr_db, k_max, GAMMAS[index % 3], channel)
        assert out.wset.guard_drop == 0, (rank, power_db, snr_db, k_max)
        assert gap < 0.3, (rank, power_db, snr_db, k_max, gap)
        worst = max(worst, gap)
    print(f"{channel} {layers} layers: worst SINR gap {worst:.3f} dB")
