import numpy as np

import cm_channel as chan
import cm_int as ci
import cm_interference as itf
import cm_layout as lay
import cm_scenarios_extra as extra
from cm_scenarios_extra import GenerationError, SLOT_TARGET

GAMMA_ONE = 4096
GAMMA_MAX = 65535


def _gen():
    # imported on use, because gen_case imports this module to fill its scenario table
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise GenerationError(message)


def irc_slot(slot_id, allocs, k_max, gamma, **fields):
    return lay.Slot(slot_id=slot_id, allocs=allocs, k_max=k_max, gamma=gamma, **fields)


def interference(case, rank=0, power_db=20.0, hook=None, **fields):
    return itf.SlotInterference(case.params, itf.InterferenceConfig(rank=rank, power_db=power_db, **fields), hook)


def zero_residuals(update, prb, h_hat, residual):
    return np.zeros_like(residual)


# CHECKS ON THE DRAWN SLOT
def same_as_irc_off(name):
    """The slot's LLRs and report statistics equal those of the base path on the same inputs."""

    def check(inputs, result, llrs, stats, builder):
        base_llrs, base_stats, _, _ = ci.run_slot(inputs, result, inputs.cfg["burst_thresh"],
                                                  inputs.cfg["evm_thresh"])
        for index in llrs:
            _require(np.array_equal(llrs[index], base_llrs[index]),
                     f"{name}: allocation {index} LLRs differ from MMSE-IRC off")
            _require(stats[index].sinr_sum == base_stats[index].sinr_sum and
                     stats[index].power == base_stats[index].power,
                     f"{name}: allocation {index} report differs from MMSE-IRC off")

    return check


def no_burst(name, then=None):
    def check(inputs, result, llrs, stats, builder):
        for index, st in stats.items():
            _require(st.power == 0, f"{name}: allocation {index} flags {st.power} power bursts")
        if then is not None:
            then(inputs, result, llrs, stats, builder)

    return check


def no_layer_dropped(name, virtual_dropped=None):
    def check(inputs, result, llrs, stats, builder):
        for index, st in stats.items():
            _require(st.drop == 0, f"{name}: allocation {index} drops layers {st.drop:#x}")
            _require(st.virtual_sets == st.sets > 0,
                     f"{name}: allocation {index} keeps virtual columns in {st.virtual_sets} of {st.sets} sets")
            if virtual_dropped is not None:
                virtual_dropped.append(st.virtual_dropped)

    return check


# ZERO RESIDUALS, NO READ, SMALL ROOM
def scenario_irc_zero_residual(case, rng):
    # One QPSK layer at -5 dB with K_max = 12 and zero residuals keeps the noise term of the
    # expected power, so no burst is flagged and every LLR is that of MMSE-IRC off.
    gen = _gen()
    name = "irc_zero_residual"
    slot = irc_slot(0x1100, [
        gen.alloc_at(0, 0, 0, 6, [0], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 1, 0, 3, [2, 3], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 2, 3, 3, [1], lay.MOD_QAM64, gen.DATA13)], 12, GAMMA_ONE, nupd=2, s0=2, s1=11)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=-5.0), interference=interference(case, hook=zero_residuals),
                        check=no_burst(name, same_as_irc_off(name)))
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


def scenario_irc_gamma_zero(case, rng):
    # gamma = 0 with K_max = 4 and residual_base zero: MMSE-IRC is off, nothing is validated
    # and no residual is read. Every record address below the ring carries SLVERR.
    gen = _gen()
    slot = lay.Slot(slot_id=0x1110, nupd=1, s0=2, k_max=4, gamma=0, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 2, 4, [1, 2], lay.MOD_QPSK, gen.DATA13)])
    second = lay.Slot(slot_id=0x1111, nupd=1, s0=2, k_max=0, gamma=GAMMA_ONE, residual_base=0x21, allocs=[
        gen.alloc_at(1, 0, 0, 6, [3], lay.MOD_QAM64, gen.DATA13)])
    plans = [gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=8.0)), gen.SlotPlan(second, 1, chan.SlotConfig(snr_db=8.0))]
    for plan in plans:
        _require(not plan.slot.irc and not lay.header_fault(plan.slot), f"irc_gamma_zero: slot {plan.slot.slot_id:#x}")
    case.config("MAXCYCLES 400000")
    gen.build(case, plans, rng)


def vanishing_sets(name):
    """Some sets read a residual and keep no virtual column, others keep theirs, in every allocation."""

    def check(inputs, result, llrs, stats, builder):
        for index, st in stats.items():
            _require(0 < st.virtual_sets < st.pa_sets == st.sets,
                     f"{name}: allocation {index} has {st.virtual_sets} sets with virtual columns, "
                     f"{st.pa_sets} that read a residual, of {st.sets}")

    return check


def scenario_irc_mixed_residuals(case, rng):
    # Zero residuals on the even PRBs and residuals of a rank-2 interferer on the odd ones.
    # The even PRBs' sets have no virtual column but still count in the residual power mean.
    gen = _gen()
    name = "irc_mixed_residuals"

    def hook(update, prb, h_hat, residual):
        return np.zeros_like(residual) if prb % 2 == 0 else residual

    slot = irc_slot(0x1220, [
        gen.alloc_at(0, 0, 0, 6, [0], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 1, 4, [1, 2], lay.MOD_QPSK, gen.DATA13)], 4, GAMMA_ONE, nupd=2, s0=2, s1=11)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=10.0),
                        interference=interference(case, rank=2, power_db=15.0, hook=hook), check=vanishing_sets(name))
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


def scenario_irc_full_layers(case, rng):
    # PRBs 0 to 2 carry every layer (K_p = 0, no read), PRBs 3 to 5 one layer (K_p = 3), at
    # -5 dB with interference on neither the DMRS nor the data.
    gen = _gen()
    name = "irc_full_layers"
    slot = irc_slot(0x1120, [
        gen.alloc_at(0, 0, 0, 3, [0, 1], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 1, 0, 3, [2, 3], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 2, 3, 3, [3], lay.MOD_QPSK, gen.DATA13)], 12, GAMMA_ONE)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=-5.0), interference=interference(case),
                        check=no_burst(name))
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


def scenario_irc_small_room(case, rng):
    # K_max = 12 in the 4-layer build: one layer leaves 3 free positions, three layers leave 1
    gen = _gen()
    slot = irc_slot(0x1130, [
        gen.alloc_at(0, 0, 0, 3, [2], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 3, 3, [0, 1, 3], lay.MOD_QPSK, gen.DATA13)], 12, 2 * GAMMA_ONE)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=12.0), interference=interference(case, rank=2, power_db=15.0))
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


# RESIDUAL VALUES
def scenario_irc_residual_equals_layer(case, rng):
    # Layers 12 to 15 at 30 dB, K_max = 12 and every residual equal to layer 12's channel:
    # the virtual columns collapse onto the layer, and no layer may be dropped. With the 24-bit
    # reciprocal no collapsed virtual pivot reaches the guard floor, so the dropped count is
    # recorded here and expected as zero in the report.
    gen = _gen()
    name = "irc_residual_equals_layer"

    def hook(update, prb, h_hat, residual):
        return np.repeat(h_hat[None, :, 12], itf.DMRS_RES, axis=0)

    dropped = []
    slot = irc_slot(0x1140, [gen.alloc_at(0, 0, 0, 4, [12, 13, 14, 15], lay.MOD_QAM16, gen.DATA13)], 12, GAMMA_ONE)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=30.0, noise_spread=1.0),
                        interference=interference(case, hook=hook), check=no_layer_dropped(name, dropped))
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)
    case.comment(f"{name}: virtual columns dropped per allocation {dropped}")


def guard_reruns(name, passes):
    def check(inputs, result, llrs, stats, builder):
        sets = []
        ci.run_slot(inputs, result, inputs.cfg["burst_thresh"], inputs.cfg["evm_thresh"], keep=sets, builder=builder)
        seen = sorted({wset.passes for *_, wset in sets})
        passes.extend(seen)
        _require(max(seen) >= 2, f"{name}: no set reruns the guard, passes {seen}")
        for prb, update, _, wset in sets:
            _require(wset.guard_drop == 0, f"{name}: the guard drops layers {wset.guard_drop:#x} on PRB {prb}")

    return check


def scenario_irc_guard_rerun_prod(case, rng):
    # Residuals in the span of layers 12 and 13 at 40 dB over the noise leave the later virtual
    # pivots at their loading, where the rounding of the earlier updates fails some of them.
    # The guard reruns with raised loading on those positions and drops no layer itself.
    # Layers 12 and 13 are nulled by the filter, so the LLR-scale rule may still drop them.
    gen = _gen()
    name = "irc_guard_rerun_prod"
    mix = rng.standard_normal((itf.DMRS_RES, 2)) + 1j * rng.standard_normal((itf.DMRS_RES, 2))

    def hook(update, prb, h_hat, residual):
        return 100.0 * mix @ h_hat[:, 12:14].T

    passes = []
    slot = irc_slot(0x1210, [gen.alloc_at(0, 0, 0, 4, [12, 13, 14, 15], lay.MOD_QAM16, gen.DATA13)], 12, GAMMA_ONE)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=30.0, noise_spread=1.0),
                        interference=interference(case, hook=hook), check=guard_reruns(name, passes))
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)
    case.comment(f"{name}: guard passes {sorted(set(passes))}")


def scenario_irc_full_scale(case, rng):
    # Residual mantissas at full scale (-32768 and 32767) with exponent 15 on every antenna
    gen = _gen()

    def hook(update, prb, h_hat, residual):
        record = itf.Residual(case.params, np.zeros_like(residual))
        record.re[:] = np.where(np.arange(itf.DMRS_RES)[:, None] % 2 == 0, -32768, 32767)
        record.im[:] = 32767
        record.exp[:] = 15
        return record

    slot = irc_slot(0x1150, [
        gen.alloc_at(0, 0, 0, 6, [0], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 1, 2, 4, [1, 2], lay.MOD_QAM16, gen.DATA13)], 12, GAMMA_MAX)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=15.0), interference=interference(case, hook=hook))
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


def scenario_irc_masked_antennas(case, rng):
    # Health-masked, dead and clipping antennas: their residuals are large and must be ignored
    gen = _gen()
    slot = irc_slot(0x1160, [
        gen.alloc_at(0, 0, 0, 6, [0], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [1], lay.MOD_QPSK, gen.DATA13)], 2, GAMMA_ONE, nupd=2, s0=2, s1=11)
    cfg = chan.SlotConfig(snr_db=12.0, dead_antennas=(2,), clip_antennas=(5,), clip_fraction=0.3)

    def hook(update, prb, h_hat, residual):
        residual = residual.copy()
        residual[:, [0, 2]] *= 300.0
        return residual

    plan = gen.SlotPlan(slot, 0, cfg, health=1 << 0, interference=interference(case, rank=1, power_db=20.0, hook=hook))
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


# READ ERRORS
def scenario_irc_residual_error(case, rng):
    # SLVERR on the residual of PRB 1 and a hang on that of PRB 4 (update 1): both PRBs fall
    # back to plain MMSE, are not erased, and the low SNR must not flag a burst.
    gen = _gen()
    name = "irc_residual_error"
    slot = irc_slot(0x1170, [
        gen.alloc_at(0, 0, 0, 6, [0], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 1, 3, 3, [1, 2], lay.MOD_QPSK, gen.DATA13)], 12, GAMMA_ONE, nupd=2, s0=2, s1=11)
    gen.place_slot(slot, 0)
    failing = [("SLVERR", itf.residual_address(case.params, slot.residual_base, 0, 1)),
               ("HANG", itf.residual_address(case.params, slot.residual_base, 1, 4))]
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=-5.0), interference=interference(case),
                        faults=[f"{kind} c {address:x}" for kind, address in failing], fallback={1, 4},
                        check=no_burst(name))
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng, regs={"RD_TIMEOUT": 0x800})
    for _, address in failing:
        case.hits("c", address, 1)


def scenario_irc_estimate_error(case, rng):
    # A read error on the estimate record of PRB 2 erases it with MMSE-IRC on, and an erased
    # PRB is not counted as fallen back even though its residual also fails.
    gen = _gen()
    slot = irc_slot(0x1180, [
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 1, 4, [2], lay.MOD_QPSK, gen.DATA13)], 2, GAMMA_ONE)
    gen.place_slot(slot, 0)
    estimate = lay.estimate_address(case.params, slot.estimate_base, 0, 2) + 64
    residual = itf.residual_address(case.params, slot.residual_base, 0, 2)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=10.0), interference=interference(case, rank=1),
                        faults=[f"SLVERR c {estimate:x}", f"SLVERR c {residual:x}"], erased={2}, fallback={2})
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)
    case.hits("c", estimate, 1)


# TRANSFORM PRECODING, ABORT, SETTINGS PER SLOT
def scenario_irc_dfts(case, rng):
    gen = _gen()
    slot = irc_slot(0x1190, [
        gen.alloc_at(0, 0, 0, 6, [0], lay.MOD_QAM16, gen.DATA13, tp=True),
        gen.alloc_at(0, 1, 0, 2, [1], lay.MOD_PI2BPSK, gen.DATA13, tp=True),
        gen.alloc_at(0, 2, 2, 4, [1, 2], lay.MOD_QPSK, gen.DATA13)], 12, GAMMA_ONE, nupd=2, s0=2, s1=11)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=10.0), interference=interference(case, rank=2, power_db=15.0))
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


def scenario_irc_abort(case, rng):
    # The first slot's deadline falls while residual reads are in flight (WREADY slows the
    # writer and the residual of PRB 4 hangs). Its LLR bytes are written or zero, so only
    # ranges and counts are checked there, and the second slot must be exact.
    gen = _gen()
    first = irc_slot(0x11A0, [
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [2], lay.MOD_QPSK, gen.DATA13)], 12, GAMMA_ONE, deadline=2500)
    second = irc_slot(0x11A1, [
        gen.alloc_at(1, 0, 0, 6, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(1, 1, 0, 6, [2], lay.MOD_QPSK, gen.DATA13)], 12, GAMMA_ONE)
    gen.place_slot(first, 0)
    hang = itf.residual_address(case.params, first.residual_base, 0, 4)
    case.config("WREADY 50")
    case.config("MAXCYCLES 400000")
    plans = [gen.SlotPlan(first, 0, chan.SlotConfig(snr_db=10.0), interference=interference(case, rank=1),
                          faults=[f"HANG c {hang:x}"], check_llr=False, check_report=False, check_cqe=False),
             gen.SlotPlan(second, 1, chan.SlotConfig(snr_db=10.0), interference=interference(case, rank=1),
                          check_cqe=False)]
    for alloc in first.allocs:
        extra.aborted_flags(case, alloc, reason_known=False)
    gen.build(case, plans, rng, regs={"RD_TIMEOUT": 0x4000}, aborted=1)
    case.hits("c", hang, 1)


def scenario_irc_back_to_back(case, rng):
    # Four slots back to back with their own settings: on, off, on with K_max 12 and the
    # largest gamma, K_max set with gamma zero
    gen = _gen()
    settings = [(2, GAMMA_ONE), (0, 0), (12, GAMMA_MAX), (4, 0)]
    plans = []
    for number, (k_max, gamma) in enumerate(settings):
        slot = irc_slot(0x11B0 + number, [
            gen.alloc_at(number, 0, 0, 6, [number % 4], lay.MOD_QAM16, gen.DATA13),
            gen.alloc_at(number, 1, 1, 4, [(number + 1) % 4, (number + 2) % 4], lay.MOD_QPSK, gen.DATA13)],
            k_max, gamma, nupd=1 + number % 2, s0=2, s1=11)
        plans.append(gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=12.0),
                                  interference=interference(case, rank=1, power_db=15.0)))
    case.config("MAXCYCLES 1000000")
    gen.build(case, plans, rng)


def scenario_irc_bad_header(case, rng):
    # With MMSE-IRC on, K_max = 13 or a residual_base off 64 bytes rejects the slot (reason 22)
    gen = _gen()
    plans = []
    for number, (k_max, base) in enumerate(((13, 0), (4, gen.slot_area(1) + gen.RESIDUAL_OFFSET + 0x20))):
        slot = irc_slot(0x11C0 + number, [gen.alloc_at(number, 0, 0, 6, [0], lay.MOD_QPSK, gen.DATA13)],
                        k_max, GAMMA_ONE, residual_base=base)
        _require(lay.header_fault(slot), f"irc_bad_header: slot {slot.slot_id:#x} is not a header fault")
        plans.append(gen.SlotPlan(slot, number))
    case.config("MAXCYCLES 400000")
    gen.build(case, plans, rng, serialize=True)


# LOW SNR WITH INTERFERENCE ON THE DMRS AND THE DATA
def scenario_irc_low_snr(case, rng):
    gen = _gen()
    name = "irc_low_snr"
    slot = irc_slot(0x11D0, [
        gen.alloc_at(0, 0, 0, 6, [0], lay.MOD_PI2BPSK, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [1], lay.MOD_QPSK, gen.DATA13)], 12, GAMMA_ONE, nupd=2, s0=2, s1=11)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=-5.0),
                        interference=interference(case, rank=2, power_db=10.0),
                        check=no_burst(name))
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


# OTHER BUILDS
def scenario_irc_two_layers(case, rng):
    gen = _gen()
    _require(case.params.layers == 2, "irc_two_layers: written for LAYERS = 2")
    slot = irc_slot(0x11E0, [
        gen.alloc_at(0, 0, 0, 3, [1, 0], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 1, 3, 3, [0], lay.MOD_QAM16, gen.DATA13)], 12, GAMMA_ONE, nupd=2, s0=2, s1=11)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=8.0), interference=interference(case, rank=1))
    case.config("MAXCYCLES 200000")
    gen.build(case, [plan], rng)


def scenario_irc_full_load_prod(case, rng):
    # 16 layers on every PRB, so K_p = 0 everywhere and no residual is read
    gen = _gen()
    name = "irc_full_load_prod"
    mods = [lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QPSK, lay.MOD_QAM256]
    allocs = [gen.alloc_at(0, i, 0, 273, [4 * i + k for k in range(4)], mods[i], gen.DATA13) for i in range(4)]
    slot = irc_slot(0x11F0, allocs, 12, GAMMA_ONE)
    case.config("MAXCYCLES 600000")
    case.expect.append(f"E CYCLES {SLOT_TARGET}")
    gen.build(case, [gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=10.0), interference=interference(case),
                                  check=same_as_irc_off(name))], rng)


def scenario_irc_twelve_layers_prod(case, rng):
    # 12 layers on every PRB with K_max = 4 and two updates: K_p = 4 on every PRB and update
    gen = _gen()
    mods = [lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256]
    allocs = [gen.alloc_at(0, i, 0, 273, [4 * i + k for k in range(4)], mods[i], gen.DATA13) for i in range(3)]
    slot = irc_slot(0x1200, allocs, 4, GAMMA_ONE, nupd=2, s0=2, s1=11)
    case.config("MAXCYCLES 600000")
    case.expect.append(f"E CYCLES {SLOT_TARGET}")
    gen.build(case, [gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=15.0),
                                  interference=interference(case, rank=2, power_db=15.0))], rng)


SCENARIOS = {
    "irc_zero_residual": (scenario_irc_zero_residual, lay.SMALL),
    "irc_gamma_zero": (scenario_irc_gamma_zero, lay.SMALL),
    "irc_full_layers": (scenario_irc_full_layers, lay.SMALL),
    "irc_small_room": (scenario_irc_small_room, lay.SMALL),
    "irc_mixed_residuals": (scenario_irc_mixed_residuals, lay.SMALL),
    "irc_residual_equals_layer": (scenario_irc_residual_equals_layer, lay.PRODUCTION),
    "irc_guard_rerun_prod": (scenario_irc_guard_rerun_prod, lay.PRODUCTION),
    "irc_full_scale": (scenario_irc_full_scale, lay.SMALL),
    "irc_masked_antennas": (scenario_irc_masked_antennas, lay.SMALL),
    "irc_residual_error": (scenario_irc_residual_error, lay.SMALL),
    "irc_estimate_error": (scenario_irc_estimate_error, lay.SMALL),
    "irc_dfts": (scenario_irc_dfts, lay.SMALL),
    "irc_abort": (scenario_irc_abort, lay.SMALL),
    "irc_back_to_back": (scenario_irc_back_to_back, lay.SMALL),
    "irc_bad_header": (scenario_irc_bad_header, lay.SMALL),
    "irc_low_snr": (scenario_irc_low_snr, lay.SMALL),
    "irc_two_layers": (scenario_irc_two_layers, lay.TWO_LAYERS),
    "irc_full_load_prod": (scenario_irc_full_load_prod, lay.PRODUCTION),
    "irc_twelve_layers_prod": (scenario_irc_twelve_layers_prod, lay.PRODUCTION),
}
