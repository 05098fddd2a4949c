import cm_channel as chan
import cm_layout as lay
import cm_scenarios_report as report


class GenerationError(RuntimeError):
    pass


def _gen():
    # imported on use, because gen_case imports this module to fill its scenario table
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise GenerationError(message)


def _admitted(case, plans):
    for plan in plans:
        result = lay.validate(plan.slot, case.params)
        _require(not result.refused and all(r.cls == lay.ACTIVE for r in result.results),
                 f"slot {plan.slot.slot_id:#x}: every allocation must be admitted")


# QPSK AT TWO LAYERS
def scenario_two_layers_qpsk(case, rng):
    # Both layers on PRBs 0 to 2 in reversed list order, then one layer alone on PRBs 3 to 5
    gen = _gen()
    _require(case.params.layers == 2, "two_layers_qpsk: written for LAYERS = 2")
    slot = lay.Slot(slot_id=0xF00, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 3, [1, 0], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 1, 3, 3, [0], lay.MOD_QPSK, gen.DATA13)])
    plans = [gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=6.0))]
    _admitted(case, plans)
    report.read_params(case)
    case.config("MAXCYCLES 200000")
    gen.build(case, plans, rng)


# MIXED MODULATIONS AT TWO LAYERS
def scenario_two_layers_mixed(case, rng):
    # The first slot fills ALLOCS with one- and two-layer allocations of four modulations,
    # one of them transform-precoded, over two channel updates. The second slot has a
    # CP-OFDM pi/2-BPSK layer beside a QPSK layer on the same PRBs.
    gen = _gen()
    _require(case.params.layers == 2 and case.params.allocs == 4, "two_layers_mixed: written for 2 layers, ALLOCS 4")
    first = lay.Slot(slot_id=0xF10, nupd=2, s0=2, s1=11, allocs=[
        gen.alloc_at(0, 0, 0, 2, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 2, 2, [0], lay.MOD_QAM256, gen.bitmap_of(range(3, 14))),
        gen.alloc_at(0, 2, 2, 3, [1], lay.MOD_QAM64, gen.DATA13),
        gen.alloc_at(0, 3, 4, 2, [0], lay.MOD_PI2BPSK, gen.bitmap_of(range(0, 14, 2)), tp=True)])
    second = lay.Slot(slot_id=0xF11, nupd=1, s0=2, allocs=[
        gen.alloc_at(1, 0, 0, 3, [1, 0], lay.MOD_QAM64, gen.bitmap_of(s for s in range(14) if s not in (1, 2))),
        gen.alloc_at(1, 1, 3, 3, [1], lay.MOD_PI2BPSK, gen.DATA13),
        gen.alloc_at(1, 2, 3, 3, [0], lay.MOD_QPSK, gen.bitmap_of(range(1, 14, 2)))])
    plans = [gen.SlotPlan(first, 0, chan.SlotConfig(snr_db=24.0)),
             gen.SlotPlan(second, 1, chan.SlotConfig(snr_db=20.0))]
    _admitted(case, plans)
    report.read_params(case)
    case.config("MAXCYCLES 400000")
    gen.build(case, plans, rng)


SCENARIOS = {
    "two_layers_qpsk": (scenario_two_layers_qpsk, lay.TWO_LAYERS),
    "two_layers_mixed": (scenario_two_layers_mixed, lay.TWO_LAYERS),
}
