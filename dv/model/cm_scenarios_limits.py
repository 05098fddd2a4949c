import numpy as np

import cm_channel as chan
import cm_int as ci
import cm_layout as lay
import cm_scenarios_extra as extra

THRESH_LIMIT = (1 << 42) - 1  # the combiner's saturated power threshold
LOUD_GAIN_DB = {4: 84.0, 5: 90.0}  # samples near exponents 13 and 14
FLOOR_CODE = 0x0001
FULL_SCALE_CODE = 0xFFFF

# noise code of every antenna per PRB, None for the estimator's own code
LADDER_CODES = {0: None, 1: 0x5400 | 0x7FF, 2: 0x7000 | 0x7FF, 3: FULL_SCALE_CODE, 4: FLOOR_CODE, 5: FLOOR_CODE}
LIMIT_REGS = {"dead_thresh": 0}


def _gen():
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise extra.GenerationError(message)


# POWER THRESHOLD AT ITS LIMITS
def threshold_terms(inputs, result, regs):
    """(prb, symbol, shift k, T, R, live antennas) of every PRB-symbol, with k = 2 sexp + 20."""
    params, slot = inputs.params, inputs.slot
    na = params.antennas
    health = np.array([(inputs.health >> a) & 1 for a in range(na)], bool)
    terms = []
    for cmd in lay.prb_schedule(slot, result):
        clip = ci.clip_mask(inputs.front, cmd.prb, cmd.sym_map, regs["clip_thresh"], na)
        mods = [slot.allocs[cmd.owner[k]].mod if k in cmd.owner else None for k in range(params.layers)]
        est = inputs.estimates[0][cmd.prb]
        hset, _, _, _ = ci.w_path(est, cmd.layer_mask, health | clip, mods, regs["dead_thresh"],
                                  regs["noise_floor"])
        for symbol in lay.data_symbols(cmd.sym_map):
            s, sexp = ci.cond_samples(inputs.front.re[symbol, cmd.prb], inputs.front.im[symbol, cmd.prb],
                                      inputs.front.exp[symbol, cmd.prb], hset)
            with_data = [k for k, owner in cmd.owner.items() if (slot.allocs[owner].bitmap >> symbol) & 1]
            epow = ci.expected_power(hset, with_data)
            t = 12 * (epow & 0xFFFFFFFF) * regs["burst_thresh"]
            r = int((s[..., 0].astype(np.int64) ** 2 + s[..., 1].astype(np.int64) ** 2).sum())
            terms.append((cmd.prb, symbol, 2 * sexp + 20 - (epow >> 32), t, r, int(hset.live.sum())))
    return terms


def scenario_power_thresh_limits(case, rng, zero_thresh=False):
    """Whitened sample exponents at both ends of their range, so the power threshold saturates.

    Noise codes far above the true noise push the block exponent of the whitened samples
    down, and the floor code on loud samples pushes it up. On PRB 4 the loud estimate
    raises the expected power's exponent with them. PRB 5 has a zero estimate under its
    loud samples, so its threshold shifts out to zero. DEAD_THRESH is zero so that no
    antenna is masked for its tiny whitened estimate. With zero_thresh the same slot runs
    with BURST_THRESH 0, where every PRB-symbol with any received power is a burst.
    """
    gen = _gen()
    limit_regs = dict(LIMIT_REGS, burst_thresh=0) if zero_thresh else LIMIT_REGS
    slot = lay.Slot(slot_id=0xF10, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 0, 3, [2, 3], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 2, 3, 3, [2], lay.MOD_QAM64, gen.DATA13),
        gen.alloc_at(0, 3, 3, 3, [3], lay.MOD_QPSK, gen.DATA13, tp=True),
    ])
    overrides = {(0, p, a): code for p, code in LADDER_CODES.items() if code is not None
                 for a in range(case.params.antennas)}
    cfg = chan.SlotConfig(snr_db=12.0, noise_code_override=overrides,
                          prb_gain_db=lambda p: LOUD_GAIN_DB.get(p, 0.0),
                          burst=(6, lambda p: True, 20.0), degenerate={(0, 5): "zero"})
    plan = gen.SlotPlan(slot, 0, cfg)
    regs = extra.slot_regs(limit_regs)
    inputs, result, _ = extra.preview(case, plan, rng, regs)
    terms = threshold_terms(inputs, result, regs)
    _require(all(live == case.params.antennas for *_, live in terms), "power_thresh_limits: an antenna was masked")
    if zero_thresh:
        _require(all(t == 0 and r > 0 for _, _, _, t, r, _ in terms),
                 "power_thresh_zero: a PRB-symbol with no received power or a nonzero threshold")
        case.config("MAXCYCLES 300000")
        gen.build(case, [plan], rng, regs=limit_regs)
        return
    saturated = [(prb, symbol) for prb, symbol, k, t, r, _ in terms if k < 0 and t << -k > THRESH_LIMIT]
    wrapped = [(prb, symbol) for prb, symbol, k, t, r, _ in terms
               if k < 0 and t << -k > THRESH_LIMIT and r > (t << -k) % (1 << 42)]
    emptied = [(prb, symbol) for prb, symbol, k, t, r, _ in terms if k >= 0 and t >> k == 0]
    _require(len(wrapped) >= 13, "power_thresh_limits: fewer than 13 saturated thresholds would fire if cut to 42 bits")
    _require(len(emptied) >= 13, "power_thresh_limits: fewer than 13 thresholds shift out to zero")
    case.comment(f"{len(saturated)} PRB-symbols saturate the power threshold, {len(wrapped)} of them "
                 f"would be flagged with the threshold cut to 42 bits, {len(emptied)} shift it out to zero")
    for prb, symbol, k, t, r, live in terms:
        case.comment(f"PRB {prb} symbol {symbol}: shift {k}, T {t:#x}, R {r:#x}")
    case.config("MAXCYCLES 300000")
    gen.build(case, [plan], rng, regs=limit_regs)


def scenario_power_thresh_zero(case, rng):
    scenario_power_thresh_limits(case, rng, zero_thresh=True)


# READ TIMEOUTS ON MANAGER C
def scenario_c_timeouts(case, rng):
    """Hung reads on manager C: an estimate record, a descriptor and a health mask.

    Hung bursts never return, so each one must end by the read timeout. The descriptor
    refuses its slot, the health mask leaves every antenna healthy, and the estimate
    erases its PRB. A last ordinary slot shows that the manager still serves reads.
    """
    gen = _gen()
    params = case.params

    def normal(number, slot_id):
        return lay.Slot(slot_id=slot_id, nupd=1, s0=2, allocs=[
            gen.alloc_at(number, 0, 0, 6, [0, 1], lay.MOD_QPSK, gen.DATA13),
            gen.alloc_at(number, 1, 1, 4, [2], lay.MOD_QAM16, gen.DATA13),
            gen.alloc_at(number, 2, 2, 2, [3], lay.MOD_QPSK, gen.DATA13, tp=True)])

    slots = [normal(number, 0xF20 + number) for number in range(4)]
    for number, slot in enumerate(slots):
        gen.place_slot(slot, number)
    estimate = lay.estimate_address(params, slots[0].estimate_base, 0, 2) + params.antennas
    descriptor = lay.ring_entry_address(gen.RING_BASE, 1, 16, lay.DESC_BYTES)
    cfg = chan.SlotConfig(snr_db=14.0)
    plans = [
        gen.SlotPlan(slots[0], 0, cfg, erased={2}, faults=[f"HANG c {estimate:x}"]),
        gen.SlotPlan(slots[1], 1, cfg, desc_error=True, faults=[f"HANG c {descriptor:x}"]),
        gen.SlotPlan(slots[2], 2, cfg, health=0b1001, health_error=True,
                     faults=[f"HANG c {slots[2].health_address:x}"]),
        gen.SlotPlan(slots[3], 3, cfg, health=0b0100),
    ]
    case.config("MAXCYCLES 300000")
    gen.build(case, plans, rng, regs={"RD_TIMEOUT": 0x800}, serialize=True)


SCENARIOS = {
    "power_thresh_limits": (scenario_power_thresh_limits, lay.SMALL),
    "power_thresh_zero": (scenario_power_thresh_zero, lay.SMALL),
    "c_timeouts": (scenario_c_timeouts, lay.SMALL),
}
