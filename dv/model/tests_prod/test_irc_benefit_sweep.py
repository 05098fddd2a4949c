import numpy as np
import pytest

import cm_interference as itf
import cm_irc as irc
import cm_layout as lay

SNRS = {lay.MOD_QPSK: [-12, -9, -6, -3, 0], lay.MOD_QAM16: [-6, -3, 0, 3, 6], lay.MOD_QAM64: [0, 3, 6, 9, 12]}


@pytest.mark.parametrize("channel", ["rayleigh", "correlated"])
@pytest.mark.parametrize("mod", sorted(SNRS))
def test_irc_ber_below_mmse_ber_sweep(mod, channel):
    icfg = itf.InterferenceConfig(rank=2, power_db=20, channel=channel)
    for snr_db in SNRS[mod]:
        rng = np.random.default_rng(5000 + 100 * mod + snr_db)
        errors, bits = irc.ber_comparison(rng, 1500, snr_db, mod, icfg, k_max=8, channel=channel)
        mmse, mmse_half = irc.ber_interval(errors[:, 0], bits)
        rejection, rejection_half = irc.ber_interval(errors[:, 1], bits)
        print(f"{channel} {lay.MOD_NAME[mod]} {snr_db} dB: MMSE {mmse:.4g} +- {mmse_half:.2g}, "
              f"IRC {rejection:.4g} +- {rejection_half:.2g}")
        assert rejection + rejection_half < mmse - mmse_half, snr_db
