import numpy as np
import pytest

import cm_accuracy as acc
import cm_channel as chan
import cm_float as flt
import cm_interference as itf
import cm_irc as irc
import cm_irc_accuracy as ira
import cm_layout as lay
import gen_case


def _slot_inputs(params, k_max, gamma, icfg, seed):
    slot = lay.Slot(slot_id=9, nupd=2, s0=2, s1=11, k_max=k_max, gamma=gamma, allocs=[
        gen_case.alloc_at(0, 0, 0, 6, [0], lay.MOD_PI2BPSK, gen_case.DATA13),
        gen_case.alloc_at(0, 1, 0, 6, [1, 2], lay.MOD_QAM16, gen_case.DATA13),
        gen_case.alloc_at(0, 2, 2, 3, [3], lay.MOD_QPSK, gen_case.DATA13)])
    gen_case.place_slot(slot, 0)
    result = lay.validate(slot, params)
    interference = itf.SlotInterference(params, icfg)
    front, estimates, signal = chan.synthesize(params, slot, result, chan.SlotConfig(snr_db=3.0),
                                               np.random.default_rng(seed), interference)
    return flt.SlotInputs(params, slot, front, estimates), result, interference, signal


# DOUBLE IRC SLOT MODEL
def test_double_irc_slot_without_virtual_columns_is_double_mmse():
    icfg = itf.InterferenceConfig(rank=2, power_db=15.0)
    inputs, result, interference, _ = _slot_inputs(lay.SMALL, 0, 0, icfg, 21)
    double, _ = ira.double_irc_slot(inputs, result, interference.residuals, 0, 0)
    _, plain, _ = flt.run_slot(inputs, result)
    for index in plain:
        assert np.allclose(double[index], plain[index], rtol=1e-9, atol=1e-9)


def test_double_irc_slot_rejects_interference_that_double_mmse_does_not():
    icfg = itf.InterferenceConfig(rank=1, power_db=25.0)
    inputs, result, interference, signal = _slot_inputs(lay.SMALL, 3, 4096, icfg, 22)
    double, _ = ira.double_irc_slot(inputs, result, interference.residuals, 3, 4096)
    _, plain, _ = flt.run_slot(inputs, result)
    errors = [sum(flt.ber(soft[index], signal.bits[index]) for index in soft) for soft in (double, plain)]
    assert errors[0] < 0.8 * errors[1], errors


# SLOTS AND CASES
@pytest.mark.parametrize("plan", sorted(ira.PLANS))
def test_ber_slot_plans_fit_the_production_build(plan):
    params = lay.PRODUCTION
    slot, cfg = ira.ber_slot(params, 273, 0.0, plan, 12, "rayleigh")
    gen_case.place_slot(slot, 0)
    result = lay.validate(slot, params)
    assert all(r.cls == lay.ACTIVE for r in result.results)
    assert {alloc.mod for alloc in slot.allocs} == set(acc.MOD_NAMES)
    for cmd in lay.prb_schedule(slot, result):
        assert len(cmd.owner) == plan
    for alloc in slot.allocs:
        assert all(cfg.layer_gain_db(k) == ira.OFFSETS_DB[alloc.mod] for k in alloc.layers)


def test_slot_cases_cover_the_range():
    cases = ira.SLOT_CASES
    assert {rank for _, _, rank, _ in cases} == {1, 2, 3, 4}
    assert min(power for *_, power in cases) == 0 and max(power for *_, power in cases) == 30
    assert {1, 12} <= {k_max for _, k_max, _, _ in cases}
    for layers, k_max, _, _ in cases:
        assert irc.virtual_columns(k_max, ira.GAMMA_ONE, lay.PRODUCTION.layers, layers) == k_max
    assert ira.BENEFIT_CASE == (8, 8, 2, 20)
