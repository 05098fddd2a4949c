import numpy as np
import pytest

import cm_channel as chan
import cm_float as flt
import cm_int as ci
import cm_layout as lay
import gen_case

SNRS = [-5, 0, 5, 10, 15, 20, 25, 30]
KINDS = [("rayleigh", {}), ("correlated", {"rho_rx": 0.9, "rho_tx": 0.8}),
         ("colocated", {"pairs": ((0, 1),), "closeness": 0.15})]


def sinr_gaps(rng, params, layers, snr_db, kind, extra, trials):
    """Largest |SINR gap| in dB over non-dropped layers and the largest Gram condition number seen."""
    worst, worst_cond = 0.0, 0.0
    for _ in range(trials):
        noise = 65536.0 * np.exp(rng.uniform(-0.7, 0.7, params.antennas))
        if kind == "correlated":
            h = chan.correlated(rng, params.antennas, layers, **extra)
        elif kind == "colocated":
            h = chan.colocated(rng, params.antennas, layers, **extra)
        else:
            h = chan.rayleigh(rng, params.antennas, layers)
        h = np.sqrt(noise * 10 ** (snr_db / 10))[:, None] * h
        est = chan.Estimate(params, h, noise)
        mask = (1 << layers) - 1
        hset, _, factor, wset = ci.w_path(est, mask, np.zeros(params.antennas, bool), [lay.MOD_QAM16] * params.layers)
        hw = ci.whitened_value(hset)[:, :layers]
        eig = np.linalg.eigvalsh(hw.conj().T @ hw)
        cond = 10 * np.log10(eig[-1] / max(eig[0], 1e-300))
        if cond > 30:
            continue
        worst_cond = max(worst_cond, cond)
        _, _, sinr, _ = flt.mmse(hw, ci.applied_loading(hset, factor)[:layers])
        for k in range(layers):
            if (wset.drop >> k) & 1:
                continue
            got = ci.sinr_value(max(wset.sinr[k], 1))
            worst = max(worst, abs(10 * np.log10(got / sinr[k])))
    return worst, worst_cond


@pytest.mark.parametrize("snr_db", SNRS)
def test_sinr_within_0p3_db_small(snr_db):
    rng = np.random.default_rng(100 + snr_db)
    for kind, extra in KINDS:
        worst, _ = sinr_gaps(rng, lay.SMALL, 4, snr_db, kind, extra, 12)
        assert worst < 0.3, (kind, worst)


@pytest.mark.parametrize("snr_db", [-5, 10, 20, 25, 30])
def test_sinr_within_0p3_db_production(snr_db):
    rng = np.random.default_rng(200 + snr_db)
    for kind, extra in KINDS:
        worst, _ = sinr_gaps(rng, lay.PRODUCTION, 16, snr_db, kind, extra, 1)
        assert worst < 0.3, (kind, worst)


def slot_ber(snr_db, seed, channel="rayleigh"):
    """Bit errors from the LLR signs of the integer and the double model, pooled per modulation."""
    params = lay.SMALL
    slot = lay.Slot(slot_id=1, nupd=1, s0=2, allocs=[
        gen_case.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM16, gen_case.DATA13),
        gen_case.alloc_at(0, 1, 0, 6, [2], lay.MOD_QPSK, gen_case.DATA13),
        gen_case.alloc_at(0, 2, 0, 6, [3], lay.MOD_QAM64, gen_case.DATA13),
    ])
    gen_case.place_slot(slot, 0)
    result = lay.validate(slot, params)
    rng = np.random.default_rng(seed)
    cfg = chan.SlotConfig(snr_db=snr_db, channel=channel)
    front, estimates, signal = chan.synthesize(params, slot, result, cfg, rng)
    inputs = flt.SlotInputs(params, slot, front, estimates)
    int_llr, _, _, _ = ci.run_slot(inputs, result)
    _, soft, _ = flt.run_slot(inputs, result)
    out = {}
    for index in int_llr:
        bits = signal.bits[index]
        mod = slot.allocs[index].mod
        errors_int = flt.ber(int_llr[index], bits) * len(bits)
        errors_double = flt.ber(soft[index], bits) * len(bits)
        old = out.get(mod, (0.0, 0.0, 0))
        out[mod] = (old[0] + errors_int, old[1] + errors_double, old[2] + len(bits))
    return out


def pooled_ber(snr_db, seeds):
    total = {}
    for seed in seeds:
        for mod, (ei, ed, n) in slot_ber(snr_db, seed).items():
            old = total.get(mod, (0.0, 0.0, 0))
            total[mod] = (old[0] + ei, old[1] + ed, old[2] + n)
    return total


@pytest.mark.parametrize("snr_db", [-5, 0, 5, 10, 15])
def test_ber_within_5_percent(snr_db):
    checked = 0
    for mod, (errors_int, errors_double, bits) in pooled_ber(snr_db, range(1, 5)).items():
        # the 5 % target is only resolvable with enough errors, so fewer than 100 are not judged
        if errors_double / bits > 1e-3 and errors_double >= 100:
            checked += 1
            assert abs(errors_int - errors_double) <= 0.05 * errors_double, (mod, errors_int, errors_double, bits)
    assert checked or snr_db >= 10


def fault_slot(seed):
    """The fault scenario at the small size: BER of the integer model and of the double model
    that knows the faulty antennas and the burst power."""
    params = lay.SMALL
    slot = lay.Slot(slot_id=0x700, nupd=1, s0=2, allocs=[
        gen_case.alloc_at(0, 0, 0, 6, [0], lay.MOD_QPSK, gen_case.DATA13),
        gen_case.alloc_at(0, 1, 0, 6, [1], lay.MOD_QAM16, gen_case.DATA13),
    ])
    gen_case.place_slot(slot, 0)
    result = lay.validate(slot, params)
    rng = np.random.default_rng(seed)
    cfg = chan.SlotConfig(snr_db=5.0, dead_antennas=(2, 3), junk_antennas=(0, 1), clip_antennas=(4, 5),
                          clip_fraction=0.3, burst=(5, lambda p: p % 4 == 0, 20.0))
    front, estimates, signal = chan.synthesize(params, slot, result, cfg, rng)
    inputs = flt.SlotInputs(params, slot, front, estimates, health=0b11)
    int_llr, stats, _, flags = ci.run_slot(inputs, result)
    known = {p: np.array([a < 6 for a in range(8)]) for p in range(6)}
    override = {key: 1 + 10 ** 2.0 for key in signal.burst_keys}
    _, soft, _ = flt.run_slot(inputs, result, noise_override=override, known_mask=known)
    out = {}
    for index in int_llr:
        bits = signal.bits[index]
        out[index] = (flt.ber(int_llr[index], bits) * len(bits), flt.ber(soft[index], bits) * len(bits), len(bits))
    return out, stats, flags


def test_fault_scenario_ber_within_10_percent():
    totals = {}
    for seed in (1, 2, 3):
        out, stats, flags = fault_slot(seed)
        for index, (ei, ed, n) in out.items():
            old = totals.get(index, (0.0, 0.0, 0))
            totals[index] = (old[0] + ei, old[1] + ed, old[2] + n)
        # every fault shows up: clip and dead flags on every PRB, bursts counted
        assert all(flags[p][0] == 0b110000 and flags[p][1] == 0b1100 for p in flags)
        assert all(st.power + st.distance > 0 for st in stats.values())
    for index, (errors_int, errors_double, bits) in totals.items():
        assert errors_double >= 100
        assert abs(errors_int - errors_double) <= 0.10 * errors_double, (index, errors_int, errors_double, bits)
