import numpy as np

import cm_channel as chan
import cm_int as ci
import cm_layout as lay
import cm_scenarios_extra as extra

GUARD_PRBS = 2
GUARD_NOISE = 65536.0  # noise code 0x1c00 on every antenna
GUARD_NOISE_CODE = 0x1C00
GUARD_LOAD0 = 256  # regularization floor at dexp 7
GUARD_DEXP = 7
GUARD_MODS = (lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256)
GUARD_REGS = {"noise_floor": 1, "dead_thresh": 0x100}

# estimate mantissa, then what the W path must do with it
GUARD_PATHS = {
    "raise": dict(slot_id=0xE00, mantissa=20311, a00=206_227_997, passes=2,
                  load=[GUARD_LOAD0] + [0x8200] * 15, drop=0xFFFE),  # layers 1 to 15 at gain 0
    "drop": dict(slot_id=0xE01, mantissa=22354, a00=249_806_208, passes=3,
                 load=[0x81000] * 16, drop=0x8000),
}


def _gen():
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise extra.GenerationError(message)


def _check_estimates(name, inputs, mantissa):
    for est in inputs.estimates[0][:GUARD_PRBS]:
        _require(np.all(est.exp == 0) and np.all(est.re == mantissa) and np.all(est.im == mantissa),
                 f"{name}: estimate is not {mantissa} + j{mantissa} at exponent 0 on every antenna")
        _require(all(code == GUARD_NOISE_CODE for code in est.codes), f"{name}: noise code is not 0x1c00")


def _check_sets(name, sets, path):
    _require(len(sets) == GUARD_PRBS, f"{name}: {len(sets)} W sets for {GUARD_PRBS} PRBs")
    for prb, _, hset, wset in sets:
        AI, _, load0 = ci.gram(hset)
        where = f"{name}: PRB {prb}"
        _require(list(hset.dexp) == [GUARD_DEXP] * 16, f"{where}: dexp {list(hset.dexp)}")
        _require(AI[0][0] == path["a00"], f"{where}: A00 {AI[0][0]}, not {path['a00']}")
        _require(list(load0) == [GUARD_LOAD0] * 16, f"{where}: first-pass loading {list(load0)}")
        _require(wset.passes == path["passes"], f"{where}: {wset.passes} guard passes, not {path['passes']}")
        _require(list(wset.load) == path["load"], f"{where}: loading {[hex(v) for v in wset.load]}")
        _require(wset.drop == path["drop"], f"{where}: drop mask {wset.drop:#x}, not {path['drop']:#x}")


def _check_drops(name, slot, stats, int_llrs, drop):
    """Every dropped layer flagged, counted as forced zero and zero in every chunk."""
    for index, alloc in enumerate(slot.allocs):
        st = stats[index]
        qm = lay.QM[alloc.mod]
        chunks = int_llrs[index].reshape(-1, 12, alloc.nu, qm)
        expected = sum(1 << position for position, layer in enumerate(alloc.layers) if (drop >> layer) & 1)
        _require(st.drop == expected, f"{name}: allocation {index} drop flags {st.drop:#x}, not {expected:#x}")
        for position in range(alloc.nu):
            full = 12 * qm * len(lay.data_symbols(alloc.bitmap)) * alloc.nprb
            if (expected >> position) & 1:
                _require(st.zero[position] == full and not chunks[:, :, position, :].any(),
                         f"{name}: dropped layer at position {position} of allocation {index} is not all zero")
            else:
                _require(st.zero[position] == 0,
                         f"{name}: live layer at position {position} of allocation {index} has forced zeros")

        # The zero LLRs of a dropped layer tell only beside live layers that carry some.
        live = [position for position in range(alloc.nu) if not (expected >> position) & 1]
        if expected:
            _require(all(chunks[:, :, position, :].any() for position in live),
                     f"{name}: a live layer beside the dropped one in allocation {index} has only zero LLRs")


def scenario_guard(case, rng, kind):
    """16 identical layers on every antenna at the regularization floor, so the pivot guard reruns."""
    gen = _gen()
    path = GUARD_PATHS[kind]
    name = f"guard_{kind}_prod"
    allocs = [gen.alloc_at(0, i, 0, GUARD_PRBS, [4 * i + k for k in range(4)], mod, gen.DATA13)
              for i, mod in enumerate(GUARD_MODS)]
    slot = lay.Slot(slot_id=path["slot_id"], nupd=1, s0=2, allocs=allocs)

    # unit SNR, so the channel entry is the estimate mantissa
    amplitude = np.sqrt(GUARD_NOISE)
    cfg = chan.SlotConfig(snr_db=0.0, noise_var=GUARD_NOISE, noise_spread=1.0, channel="constant",
                          constant=complex(path["mantissa"], path["mantissa"]) / amplitude)
    plan = gen.SlotPlan(slot, 0, cfg)
    regs = extra.slot_regs(GUARD_REGS)
    inputs, result, _ = extra.preview(case, plan, rng, regs)
    _require(all(r.cls == lay.ACTIVE for r in result.results), f"{name}: an allocation was not admitted")
    _check_estimates(name, inputs, path["mantissa"])

    sets = []
    int_llrs, stats, _, _ = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"], keep=sets)
    _check_sets(name, sets, path)
    _check_drops(name, slot, stats, int_llrs, path["drop"])
    case.comment(f"{kind}: A00 {path['a00']}, {path['passes']} passes, loading "
                 f"{' '.join(hex(v) for v in path['load'])}, drop mask {path['drop']:#x} on every PRB")
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng, regs=GUARD_REGS)


def scenario_guard_raise_prod(case, rng):
    scenario_guard(case, rng, "raise")


def scenario_guard_drop_prod(case, rng):
    scenario_guard(case, rng, "drop")


SCENARIOS = {
    "guard_raise_prod": (scenario_guard_raise_prod, lay.PRODUCTION),
    "guard_drop_prod": (scenario_guard_drop_prod, lay.PRODUCTION),
}
