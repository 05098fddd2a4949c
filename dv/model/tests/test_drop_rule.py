import numpy as np
import pytest

import cm_channel as chan
import cm_float as flt
import cm_int as ci
import cm_layout as lay
import gen_case

# largest demapper distance and the SINR codes below which the scale rounds every LLR to zero
DISTANCE_LIMIT = {lay.MOD_PI2BPSK: (370720, 6), lay.MOD_QPSK: (185360, 12), lay.MOD_QAM16: (812592, 13),
                  lay.MOD_QAM64: (3299456, 14), lay.MOD_QAM256: (13212992, 14)}


@pytest.mark.parametrize("mod", sorted(DISTANCE_LIMIT))
def test_distance_limit_of_each_modulation(mod):
    assert ci.distance_limit(mod) == DISTANCE_LIMIT[mod][0]


def test_unknown_modulation_takes_the_qpsk_limit():
    assert ci.distance_limit(None) == ci.distance_limit(7) == DISTANCE_LIMIT[lay.MOD_QPSK][0]


@pytest.mark.parametrize("mod", sorted(DISTANCE_LIMIT))
def test_scale_drop_matches_the_sinr_codes(mod):
    limit = DISTANCE_LIMIT[mod][1]
    for code in range(1 << 16):
        mult, shift = ci.llr_scale(code, mod)
        assert bool(ci.scale_drops([mult], [shift], [mod])) == (code < limit), code
        if code < limit:
            assert shift == 31


@pytest.mark.parametrize("mod", sorted(DISTANCE_LIMIT))
def test_a_kept_layer_has_a_nonzero_llr(mod):
    # the first SINR code that keeps the layer gives a nonzero LLR at the largest distance
    code = DISTANCE_LIMIT[mod][1]
    mult, shift = ci.llr_scale(code, mod)
    component = np.array([[32767, 32767], [-32768, -32768]], np.int64)
    d = ci.distances(component, mod, np.zeros(2, np.int64))
    values, _ = ci.requantize(d, mult, shift)
    assert np.abs(values).max() > 0


def zero_gain_set(seed=3, params=lay.SMALL, dead_layer=2, mods=None):
    rng = np.random.default_rng(seed)
    noise = np.full(params.antennas, 65536.0)
    h = np.sqrt(noise * 10.0)[:, None] * chan.rayleigh(rng, params.antennas, params.layers)
    h[:, dead_layer] = 0
    est = chan.Estimate(params, h, noise)
    mods = mods or [lay.MOD_QAM16] * params.layers
    return ci.w_path(est, (1 << params.layers) - 1, np.zeros(params.antennas, bool), mods)


def test_zero_gain_layer_is_dropped_and_keeps_its_scalars():
    hset, _, factor, wset = zero_gain_set()
    assert wset.mu[2] == 0 and wset.sinr[2] == 0 and wset.llr_mult[2] == 0
    assert factor.drop == 0 and wset.guard_drop == 0
    assert wset.drop == 1 << 2
    for k in (0, 1, 3):
        assert wset.mu[k] > 0 and wset.llr_mult[k] > 0


def test_guard_and_scale_drops_combine():
    hset, _, factor, wset = zero_gain_set()
    factor.drop = 1 << 0
    again = ci.solve(hset, factor, [lay.MOD_QAM16] * 4)
    assert again.guard_drop == 1 << 0 and again.drop == (1 << 0) | (1 << 2)
    assert again.mu == wset.mu and again.sinr == wset.sinr and again.llr_mult == wset.llr_mult


def _slot_with_zero_gain_layer(tp):
    params = lay.SMALL
    allocs = [gen_case.alloc_at(0, 0, 0, 2, [0, 1], lay.MOD_QAM16, gen_case.DATA13),
              gen_case.alloc_at(0, 1, 2, 2, [2], lay.MOD_QPSK, gen_case.DATA13, tp=tp),
              gen_case.alloc_at(0, 2, 0, 2, [3], lay.MOD_QPSK, gen_case.DATA13)]
    slot = lay.Slot(slot_id=0x7A, nupd=1, s0=2, allocs=allocs)
    gen_case.place_slot(slot, 0)
    result = lay.validate(slot, params)
    rng = np.random.default_rng(5)
    front, estimates, _ = chan.synthesize(params, slot, result, chan.SlotConfig(snr_db=15.0), rng)
    for p in range(params.prbs):
        est = estimates[0][p]
        if est is not None and p in (2, 3):
            est.re[2, :] = 0
            est.im[2, :] = 0
    inputs = flt.SlotInputs(params, slot, front, estimates, 0, dict(gen_case.DEFAULT_REGS))
    return slot, ci.run_slot(inputs, result)


def test_cp_ofdm_allocation_zeroes_and_counts_a_dropped_layer():
    slot, (llrs, stats, _, _) = _slot_with_zero_gain_layer(tp=False)
    st = stats[1]
    assert st.drop == 1
    assert st.zero[0] == lay.llr_count(slot.allocs[1])
    assert not llrs[1].any()
    assert st.mu_sum[0] == 0 and st.sets == 2
    assert stats[0].drop == 0 and stats[2].drop == 0


def test_transform_precoded_allocation_only_flags_the_drop(monkeypatch):
    slot, (llrs, stats, _, _) = _slot_with_zero_gain_layer(tp=True)
    monkeypatch.setattr(ci, "scale_drops", lambda mult, shift, mods: 0)
    _, (kept_llrs, kept_stats, _, _) = _slot_with_zero_gain_layer(tp=True)
    assert stats[1].drop == 1 and kept_stats[1].drop == 0
    assert np.array_equal(llrs[1], kept_llrs[1])
    assert stats[1].zero == kept_stats[1].zero and stats[1].sat == kept_stats[1].sat
