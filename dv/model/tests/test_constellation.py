import numpy as np
import pytest
from py3gpp import nrLayerMap, nrSymbolDemodulate, nrSymbolModulate

import cm_channel as chan
import cm_float as flt
import cm_layout as lay

ALL_MODS = [lay.MOD_PI2BPSK, lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256]


@pytest.mark.parametrize("mod", ALL_MODS)
def test_modulation_matches_py3gpp(mod):
    rng = np.random.default_rng(mod)
    bits = rng.integers(0, 2, 48 * lay.QM[mod])
    ours = chan.modulate(bits, mod)
    theirs = nrSymbolModulate(bits, lay.MOD_NAME[mod])
    assert np.allclose(ours, theirs, atol=1e-12)
    assert np.isclose(np.mean(np.abs(chan.constellation(mod)[0]) ** 2) / lay.NORM[mod], 1.0)


@pytest.mark.parametrize("mod", ALL_MODS)
def test_maxlog_hard_decisions_recover_bits(mod):
    rng = np.random.default_rng(10 + mod)
    bits = rng.integers(0, 2, 64 * lay.QM[mod])
    symbols = chan.modulate(bits, mod)
    llr = flt.maxlog(symbols, 100.0, mod)
    assert np.all((llr.reshape(-1) < 0).astype(int) == bits)
    assert np.all(np.abs(llr) > 0)


@pytest.mark.parametrize("mod,name", [(lay.MOD_QPSK, "QPSK"), (lay.MOD_QAM16, "16QAM")])
def test_llr_sign_matches_py3gpp(mod, name):
    rng = np.random.default_rng(20 + mod)
    bits = rng.integers(0, 2, 400 * lay.QM[mod])
    x = chan.modulate(bits, mod) + 0.2 * (rng.standard_normal(400) + 1j * rng.standard_normal(400))
    ours = flt.maxlog(x, 1.0, mod).reshape(-1)
    theirs = nrSymbolDemodulate(x, name, 1.0)
    assert np.all(np.sign(ours) == np.sign(theirs))


def test_pi2bpsk_derotation_and_sign():
    rng = np.random.default_rng(3)
    bits = rng.integers(0, 2, 200)
    x = chan.modulate(bits, lay.MOD_PI2BPSK) + 0.3 * (rng.standard_normal(200) + 1j * rng.standard_normal(200))
    ours = flt.maxlog(x, 1.0, lay.MOD_PI2BPSK).reshape(-1)
    derotated = x * (1j ** (-(np.arange(200) % 2)))
    theirs = nrSymbolDemodulate(derotated, "BPSK", 1.0)
    assert np.all(np.sign(ours) == np.sign(theirs))
    # symbol 1 with bit 0 sits at j (1 + j)/sqrt(2)
    assert np.isclose(chan.modulate([0, 0], lay.MOD_PI2BPSK)[1], (-1 + 1j) / np.sqrt(2))


def test_maxlog_units_qpsk():
    # QPSK: D = |x - s1|^2 - |x - s0|^2 = 2 sqrt(2) Re(x) for the first bit
    x = np.array([0.3 - 0.1j])
    llr = flt.maxlog(x, 5.0, lay.MOD_QPSK)
    assert np.allclose(llr[0], [5.0 * 2 * np.sqrt(2) * 0.3, -5.0 * 2 * np.sqrt(2) * 0.1])
    assert flt.llr_bytes(np.array([31.74]))[0] == 127
    assert flt.llr_bytes(np.array([-0.125]))[0] == 0
    assert flt.llr_bytes(np.array([-0.126]))[0] == -1
    assert flt.llr_bytes(np.array([10.0]), shift=3)[0] == 5


@pytest.mark.parametrize("nu", [1, 2, 3, 4])
def test_layer_mapping(nu):
    symbols = np.arange(12 * nu) + 0j
    mapped = chan.layer_map(symbols, nu)
    shape = nrLayerMap(symbols.reshape(-1, 1), nu)
    assert mapped.shape == (nu, int(shape[0][0]))
    assert int(shape[0][1]) == nu
    for layer in range(nu):
        assert np.all(mapped[layer] == symbols[layer::nu])
