import cm_channel as chan
import cm_layout as lay
import cm_scenarios_extra as extra

FULL_PRBS = 273
LONG_PRBS = 270  # largest 2^a 3^b 5^c length in 273 PRBs
TRAFFIC = ("LAT 150 400", "ARREADY 100", "AWREADY 100", "WREADY 90", "BLAT 1 40", "MAXCYCLES 600000")
GROUPS = ([1, 2, 3, 4], [5, 6, 7, 8], [9, 10, 11, 12], [13, 14, 15])
MOD_WORDS = {lay.MOD_PI2BPSK: "pi2bpsk", lay.MOD_QPSK: "qpsk", lay.MOD_QAM16: "16qam",
             lay.MOD_QAM64: "64qam", lay.MOD_QAM256: "256qam"}


def _gen():
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise extra.GenerationError(message)


# SLOT LAYOUTS
def band_split(parts):
    """PRB ranges (p0, N) that cut the band into nearly equal parts, the longer ones first."""
    base, extra_prbs = divmod(FULL_PRBS, parts)
    ranges, p0 = [], 0
    for part in range(parts):
        count = base + (1 if part < extra_prbs else 0)
        ranges.append((p0, count))
        p0 += count
    return ranges


def tail_slot(long_mod=lay.MOD_QAM256, long_p0=3, short_tp=False, bitmap=None, nupd=1, s0=2, s1=11,
              group_parts=1, slot_id=0xD80):
    """Full-load slot with layer 0 carrying a 270-PRB transform-precoded allocation.

    Layer 0 carries its other three PRBs as three 1-PRB transform-precoded allocations with
    short_tp, else as one CP-OFDM allocation. Layers 1 to 15 are 256QAM CP-OFDM in groups of at most
    four, each group cut into group_parts PRB ranges. Every allocation has the same bitmap,
    so each PRB carries 16 layers on 13 data symbols.
    """
    gen = _gen()
    bitmap = gen.DATA13 if bitmap is None else bitmap
    rest = [p for p in range(FULL_PRBS) if not long_p0 <= p < long_p0 + LONG_PRBS]
    allocs = [gen.alloc_at(0, 0, long_p0, LONG_PRBS, [0], long_mod, bitmap, tp=True)]
    if short_tp:
        for p in rest:
            allocs.append(gen.alloc_at(0, len(allocs), p, 1, [0], lay.MOD_QAM256, bitmap, tp=True))
    else:
        allocs.append(gen.alloc_at(0, len(allocs), rest[0], len(rest), [0], lay.MOD_QAM256, bitmap))
    for layers in GROUPS:
        for p0, count in band_split(group_parts):
            allocs.append(gen.alloc_at(0, len(allocs), p0, count, layers, lay.MOD_QAM256, bitmap))
    return lay.Slot(slot_id=slot_id, nupd=nupd, s0=s0, s1=s1, allocs=allocs)


def layers_per_prb(slot):
    counts = [0] * FULL_PRBS
    for alloc in slot.allocs:
        for p in range(alloc.p0, alloc.p0 + alloc.nprb):
            counts[p] += alloc.nu
    return counts


# CASE BUILDER
def build_tail(case, rng, name, slot, ring_size=16, cq_size=16):
    """Every allocation admitted and 16 layers on every PRB, held to the slot target at the
    write-port duty of the requirements, with every LLR, report and completion byte checked."""
    gen = _gen()
    result = lay.validate(slot, case.params)
    _require(all(r.cls == lay.ACTIVE for r in result.results), f"{name}: an allocation was not admitted")
    _require(set(layers_per_prb(slot)) == {case.params.layers}, f"{name}: a PRB does not carry every layer")
    _require(all(lay.popcount(alloc.bitmap) == 13 for alloc in slot.allocs), f"{name}: not 13 data symbols")
    for text in TRAFFIC:
        case.config(text)
    case.expect.append(f"E CYCLES {extra.SLOT_TARGET}")
    cfg = chan.SlotConfig(snr_db=5.0, layer_gain_db=lambda k: 20.0 * k / 15)
    gen.build(case, [gen.SlotPlan(slot, 0, cfg)], rng, ring_size=ring_size, cq_size=cq_size)


def _modulation_case(mod):
    def scenario(case, rng):
        build_tail(case, rng, f"tail_{MOD_WORDS[mod]}_prod", tail_slot(long_mod=mod))
    return scenario


def scenario_tail_short_tp_prod(case, rng):
    # three 1-PRB transforms on PRBs 0 to 2, combined first
    build_tail(case, rng, "tail_short_tp_prod", tail_slot(short_tp=True))


def scenario_tail_short_tp_last_prod(case, rng):
    # the long allocation on PRBs 0 to 269, so its transform meets the 1-PRB ones at the end
    build_tail(case, rng, "tail_short_tp_last_prod", tail_slot(long_p0=0, short_tp=True))


def scenario_tail_dmrs0_prod(case, rng):
    build_tail(case, rng, "tail_dmrs0_prod", tail_slot(bitmap=_gen().bitmap_of(range(1, 14)), s0=0))


def scenario_tail_dmrs13_prod(case, rng):
    build_tail(case, rng, "tail_dmrs13_prod", tail_slot(bitmap=_gen().bitmap_of(range(13)), s0=13))


def scenario_tail_two_updates_prod(case, rng):
    # symbols 0 to 6 take update 0 and symbols 7 to 13 update 1
    build_tail(case, rng, "tail_two_updates_prod", tail_slot(nupd=2, s0=2, s1=11))


def scenario_tail_reports_prod(case, rng):
    # 24 allocations, so 24 reports wait for the slot's writes, with the ring and the
    # completion queue at 256 entries
    slot = tail_slot(short_tp=True, group_parts=5)
    _require(len(slot.allocs) == case.params.allocs, "tail_reports_prod: not one allocation per table entry")
    build_tail(case, rng, "tail_reports_prod", slot, ring_size=256, cq_size=256)


def scenario_tail_combined_prod(case, rng):
    # the slowest settings of the cases above in one slot
    slot = tail_slot(short_tp=True, group_parts=5, bitmap=_gen().bitmap_of(range(13)), nupd=2, s0=2, s1=11)
    build_tail(case, rng, "tail_combined_prod", slot, ring_size=256, cq_size=256)


SCENARIOS = {f"tail_{MOD_WORDS[mod]}_prod": (_modulation_case(mod), lay.PRODUCTION)
             for mod in (lay.MOD_PI2BPSK, lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64)}
SCENARIOS.update({
    "tail_short_tp_prod": (scenario_tail_short_tp_prod, lay.PRODUCTION),
    "tail_short_tp_last_prod": (scenario_tail_short_tp_last_prod, lay.PRODUCTION),
    "tail_dmrs0_prod": (scenario_tail_dmrs0_prod, lay.PRODUCTION),
    "tail_dmrs13_prod": (scenario_tail_dmrs13_prod, lay.PRODUCTION),
    "tail_two_updates_prod": (scenario_tail_two_updates_prod, lay.PRODUCTION),
    "tail_reports_prod": (scenario_tail_reports_prod, lay.PRODUCTION),
    "tail_combined_prod": (scenario_tail_combined_prod, lay.PRODUCTION),
})
