import itertools

import numpy as np
import pytest

import cm_interference as itf
import cm_irc as irc
import cm_layout as lay

PARAMS = lay.PRODUCTION
GAMMAS = [1024, 4096, 16384, 65535]
BER_POINTS = [(4, lay.MOD_QPSK, -5), (8, lay.MOD_QPSK, -5), (4, lay.MOD_QAM16, 5), (8, lay.MOD_QAM16, 5),
              (4, lay.MOD_QAM64, 15), (1, lay.MOD_QAM256, 10)]


@pytest.mark.parametrize("channel", ["rayleigh", "correlated"])
@pytest.mark.parametrize("layers, mod, snr_db", BER_POINTS)
def test_ber_within_5_percent_over_the_range(layers, mod, snr_db, channel):
    rng = np.random.default_rng(4000 + 10 * layers + snr_db + (channel == "correlated"))
    for rank, power_db, k_max in [(1, 0, 2), (2, 20, 8), (4, 30, 12)]:
        icfg = itf.InterferenceConfig(rank=rank, power_db=power_db, channel=channel)
        errors, total, bursts = irc.ber_pair(rng, PARAMS, 30, layers, mod, icfg, snr_db, k_max, 4096, channel)
        integer, double = errors / total
        print(f"{channel} {layers} layers {lay.MOD_NAME[mod]} {snr_db} dB rank {rank} at {power_db} dB, "
              f"K_max {k_max}: integer {integer:.4g}, double {double:.4g}")
        assert bursts == 0
        if double > 1e-3:
            assert abs(integer - double) < 0.05 * double


@pytest.mark.parametrize("channel", ["rayleigh", "correlated"])
@pytest.mark.parametrize("layers", [1, 4, 8, 12, 15])
def test_sinr_within_0p3_db_of_the_applied_loading(layers, channel):
    rng = np.random.default_rng(3500 + 10 * layers + (channel == "correlated"))
    worst = 0.0
    grid = itertools.product([1, 2, 3, 4], [0, 10, 20, 30], [-5, 0, 10, 20, 30], [1, 2, 4, 8, 12])
    for index, (rank, power_db, snr_db, k_max) in enumerate(grid):
        icfg = itf.InterferenceConfig(rank=rank, power_db=power_db, channel=channel)
        gap, out = irc.sinr_gap(rng, PARAMS, layers, icfg, snr_db, k_max, GAMMAS[index % 4], channel, applied=True)
        assert out.wset.guard_drop == 0, (rank, power_db, snr_db, k_max)
        assert gap < 0.3, (rank, power_db, snr_db, k_max, gap)
        worst = max(worst, gap)
    print(f"{channel} {layers} layers: worst SINR gap {worst:.3f} dB")
