import numpy as np
import pytest

import cm_interference as itf
import cm_irc as irc
import cm_layout as lay

POINTS = [(lay.MOD_QPSK, -9), (lay.MOD_QPSK, -6), (lay.MOD_QPSK, -3),
          (lay.MOD_QAM16, -3), (lay.MOD_QAM16, 0), (lay.MOD_QAM16, 3)]


@pytest.mark.parametrize("mod, snr_db", POINTS)
def test_irc_ber_below_mmse_ber(mod, snr_db):
    rng = np.random.default_rng(1000 + 10 * mod + snr_db)
    icfg = itf.InterferenceConfig(rank=2, power_db=20)
    errors, bits = irc.ber_comparison(rng, 300, snr_db, mod, icfg, k_max=8)
    mmse, mmse_half = irc.ber_interval(errors[:, 0], bits)
    rejection, rejection_half = irc.ber_interval(errors[:, 1], bits)
    print(f"{lay.MOD_NAME[mod]} {snr_db} dB: MMSE {mmse:.4g} +- {mmse_half:.2g}, "
          f"IRC {rejection:.4g} +- {rejection_half:.2g}")
    assert rejection > 1e-3
    assert rejection + rejection_half < mmse - mmse_half
