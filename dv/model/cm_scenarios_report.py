import copy
import math

import numpy as np

import cm_channel as chan
import cm_int as ci
import cm_layout as lay
import cm_scenarios_extra as extra

UQ16_16_LIMIT = 65536  # linear, where a UQ16.16 field saturates (48.2 dB)


class GenerationError(RuntimeError):
    pass


def _gen():
    # imported on use, because gen_case imports this module to fill its scenario table
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise GenerationError(message)


# DESCRIPTOR READ WINDOW
def guard_descriptor(case, plan):
    """SLVERR on the first byte past the descriptor read, so a longer read refuses the slot.

    The block reads 64 + ALLOCS x 32 bytes of a ring entry. A burst that covers the next byte
    ends in SLVERR, and the completion entry then shows status 2 instead of the expected one.
    """
    gen = _gen()
    entry = lay.ring_entry_address(gen.RING_BASE, plan.number, 16, lay.DESC_BYTES)
    plan.faults.append(f"SLVERR c {entry + lay.DESC_HDR_BYTES + case.params.allocs * lay.ALLOC_REC_BYTES:x}")


def read_params(case):
    params = case.params
    case.reg_read("PARAM0", params.layers | (params.antennas << 8) | (params.prbs << 16))
    case.reg_read("PARAM1", params.allocs, 0xFF)


def normal_slot(number, slot_id):
    gen = _gen()
    return lay.Slot(slot_id=slot_id, nupd=1, s0=2, allocs=[
        gen.alloc_at(number, 0, 0, 6, [1, 2], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(number, 1, 2, 3, [0], lay.MOD_QAM16, gen.DATA13)])


# ALLOCATION COUNT AT A SMALL ALLOCS
def scenario_allocs_fill(case, rng):
    # ALLOCS allocations, one of them transform-precoded, then an ordinary slot
    gen = _gen()
    _require(case.params.allocs == 4, "allocs_fill: written for ALLOCS = 4")
    full = lay.Slot(slot_id=0xD00, nupd=2, s0=2, s1=11, allocs=[
        gen.alloc_at(0, 0, 0, 3, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [2], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 2, 3, 3, [1, 0, 3], lay.MOD_QAM64, gen.bitmap_of(range(3, 14))),
        gen.alloc_at(0, 3, 0, 2, [3], lay.MOD_QPSK, gen.DATA13, tp=True)])
    plans = [gen.SlotPlan(full, 0, chan.SlotConfig(snr_db=14.0)),
             gen.SlotPlan(normal_slot(1, 0xD01), 1, chan.SlotConfig(snr_db=10.0))]
    result = lay.validate(full, case.params)
    _require(not result.refused and all(r.cls == lay.ACTIVE for r in result.results),
             "allocs_fill: every allocation of the full slot must be admitted")
    for plan in plans:
        guard_descriptor(case, plan)
    read_params(case)
    case.config("MAXCYCLES 400000")
    gen.build(case, plans, rng, serialize=True)


def scenario_allocs_exceed(case, rng):
    # A count of ALLOCS + 1 and a count whose low five bits equal ALLOCS are refused with
    # status 3, each before an ordinary slot. Doorbells go one at a time, because a refused
    # slot may complete ahead of the slot before it.
    gen = _gen()
    allocs = case.params.allocs
    _require(allocs == 4, "allocs_exceed: written for ALLOCS = 4")

    def refused(number, slot_id, count):
        records = [gen.alloc_at(number, i, i % 6, 1, [i % 4], lay.MOD_QPSK, gen.DATA13) for i in range(allocs)]
        return lay.Slot(slot_id=slot_id, nupd=1, s0=2, allocs=records, nalloc=count)

    slots = [refused(0, 0xD10, allocs + 1), normal_slot(1, 0xD11), refused(2, 0xD12, allocs + 32),
             normal_slot(3, 0xD13)]
    plans = [gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=10.0)) for number, slot in enumerate(slots)]
    for plan in plans:
        _require(lay.validate(plan.slot, case.params).refused == (plan.number % 2 == 0),
                 "allocs_exceed: the even slots must be refused and the odd ones not")
        guard_descriptor(case, plan)
    read_params(case)
    case.config("MAXCYCLES 400000")
    gen.build(case, plans, rng, serialize=True)


# POWER-CHECK COUNT OF A TRANSFORM-PRECODED ALLOCATION
def scenario_tp_power_count(case, rng):
    # A burst on symbol 5 of three of the four PRBs of a transform-precoded allocation. The
    # power-check count of that allocation is 3 PRB-symbols, from one flagged chunk.
    gen = _gen()
    tp = gen.alloc_at(0, 0, 1, 4, [0], lay.MOD_QAM16, gen.DATA13, tp=True)
    slot = lay.Slot(slot_id=0xD20, nupd=1, s0=2, allocs=[
        tp,
        gen.alloc_at(0, 1, 0, 6, [1, 2], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 2, 0, 1, [0], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 3, 5, 1, [0, 3], lay.MOD_QAM64, gen.DATA13)])
    burst_prbs = (1, 2, 3)
    cfg = chan.SlotConfig(snr_db=12.0, burst=(5, lambda p: p in burst_prbs, 25.0))
    plan = gen.SlotPlan(slot, 0, cfg)
    regs = extra.slot_regs()
    _, _, signal, _, chunks, _, stats = extra.tp_preview(case, plan, rng, regs)
    _require(signal.burst_keys == {(5, p) for p in burst_prbs}, "tp_power_count: bursts not placed as planned")
    flagged_chunks = [chunk.j for chunk in chunks[0].chunks if chunk.burst]
    _require(stats[0].power == len(burst_prbs),
             f"tp_power_count: the model counts {stats[0].power} PRB-symbols, want {len(burst_prbs)}")
    _require(len(flagged_chunks) == 1, f"tp_power_count: chunks {flagged_chunks} flagged, want one")
    case.comment(f"power-check count {stats[0].power} PRB-symbols in chunk {flagged_chunks[0]}")
    case.config("MAXCYCLES 200000")
    gen.build(case, [plan], rng)


# TRANSFORM-PRECODED ALLOCATIONS IN AN ABORTED SLOT
def scenario_tp_abort_counts(case, rng):
    # The second of three slots has a deadline already passed, so it is aborted before any
    # PRB is issued. Its two transform-precoded allocations then report no erased PRB, no
    # flagged PRB-symbol and every LLR forced to zero.
    gen = _gen()
    first = lay.Slot(slot_id=0xD30, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 3, [0], lay.MOD_QPSK, gen.DATA13, tp=True),
        gen.alloc_at(0, 1, 0, 6, [1, 2], lay.MOD_QAM16, gen.DATA13)])
    aborted = lay.Slot(slot_id=0xD31, nupd=1, s0=2, deadline=1, allocs=[
        gen.alloc_at(1, 0, 0, 4, [0], lay.MOD_QAM16, gen.DATA13, tp=True),
        gen.alloc_at(1, 1, 4, 2, [0], lay.MOD_PI2BPSK, gen.DATA13, tp=True),
        gen.alloc_at(1, 2, 0, 6, [2, 3], lay.MOD_QPSK, gen.DATA13)])
    third = lay.Slot(slot_id=0xD32, nupd=1, s0=2, allocs=[
        gen.alloc_at(2, 0, 2, 4, [3], lay.MOD_QAM64, gen.DATA13, tp=True),
        gen.alloc_at(2, 1, 0, 6, [0, 1], lay.MOD_QPSK, gen.DATA13)])
    regs = extra.slot_regs()
    case.config("WREADY 50")
    case.config("MAXCYCLES 400000")
    wseq = gen.write_slot(case, gen.SlotPlan(first, 0, chan.SlotConfig(snr_db=12.0), check_cqe=False), rng, 0, 0,
                          0, regs)
    # the flags word is the aborted flag alone, with no zero-filled, erased, power or distance flag
    extra.write_aborted_slot(case, aborted, 1, 1)
    gen.write_slot(case, gen.SlotPlan(third, 2, chan.SlotConfig(snr_db=12.0), check_cqe=False), rng, 2, 2, wseq,
                   regs)
    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case)
    case.reg_write("RING_HEAD", 3)
    gen.host_finish(case, 3, aborted=1)


# SINR ABOVE 48.2 DB
def scenario_sinr_limit_prod(case, rng, attempts=20):
    # One layer alone on its PRBs at 30 dB over 64 antennas reaches about 48 dB after the
    # combiner. Draws are taken until the mean of the CP-OFDM allocation and the chunk SINR of
    # the transform-precoded one both exceed 48.2 dB, where a UQ16.16 field saturates.
    # Beside them 16 layers share two PRBs.
    gen = _gen()
    mods = [lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QPSK, lay.MOD_QAM256]
    slot = lay.Slot(slot_id=0xD40, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 2, [0], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(0, 1, 2, 2, [5], lay.MOD_QAM256, gen.DATA13, tp=True)] + [
        gen.alloc_at(0, 2 + i, 4, 2, [4 * i + k for k in range(4)], mods[i], gen.DATA13) for i in range(4)])
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=30.0))
    regs = extra.slot_regs()
    found = None
    for attempt in range(attempts):
        trial = np.random.default_rng((case.seed, attempt))
        _, _, _, sets, chunks, _, stats = extra.tp_preview(case, plan, copy.deepcopy(trial), regs)
        mean = ci.sinr_value(stats[0].report_fields()[0][0])
        chunk = min(ci.sinr_value(c.scalars.sinr) for c in chunks[1].chunks)
        if mean > UQ16_16_LIMIT and chunk > UQ16_16_LIMIT:
            found = attempt
            break
    _require(found is not None, f"sinr_limit_prod: no draw of {attempts} put both SINRs above 48.2 dB")
    gaps = [gap for gap in extra.sinr_gaps(sets) if gap[0] < 4 and not gap[3]]
    worst = max(abs(gap[4]) for gap in gaps)
    _require(worst < extra.SINR_LIMIT_DB, f"sinr_limit_prod: a single-layer SINR is {worst:.3f} dB from the double model")
    _, chunk_worst = extra._require_chunk_sinr("sinr_limit_prod", slot.allocs[1], sets, chunks[1])
    case.comment(f"draw {found}: mean SINR of allocation 0 {10 * math.log10(mean):.2f} dB, "
                 f"smallest chunk SINR of allocation 1 {10 * math.log10(chunk):.2f} dB, largest gaps to the "
                 f"double model {worst:.3f} dB per W set and {chunk_worst:.3f} dB per chunk")
    case.config("MAXCYCLES 200000")
    gen.build(case, [plan], trial)


SCENARIOS = {
    "allocs_fill": (scenario_allocs_fill, lay.FEW_ALLOCS),
    "allocs_exceed": (scenario_allocs_exceed, lay.FEW_ALLOCS),
    "tp_power_count": (scenario_tp_power_count, lay.SMALL),
    "tp_abort_counts": (scenario_tp_abort_counts, lay.SMALL),
    "sinr_limit_prod": (scenario_sinr_limit_prod, lay.PRODUCTION),
}
