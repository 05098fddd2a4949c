import cm_channel as chan
import cm_int as ci
import cm_layout as lay
import cm_scenarios_extra as extra

RING_BASE_MOVED = 0x0014_0000  # second descriptor ring, taken after RING_BASE is rewritten


class GenerationError(RuntimeError):
    pass


def _gen():
    # imported on use, because gen_case imports this module to fill its scenario table
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise GenerationError(message)


def _beats(case, length):
    return (length + case.params.beat - 1) // case.params.beat


# ABORTS AT RANDOM CYCLES ACROSS BACK-TO-BACK SLOTS
def scenario_abort_random(case, rng, hang=False):
    # Five slots rung at once behind a write port that is ready one cycle in five. Three of
    # them get deadlines drawn at random from the start of the run to a cycle well before
    # they could have written all their bytes, so each is aborted for certain, before it
    # starts or with PRBs in flight. Two aborted slots are adjacent, so the second abort
    # comes while the first may still be zero-filling, and one of them fills the table
    # with ALLOCS single-PRB allocations. The other two slots are checked byte for byte.
    gen = _gen()
    params = case.params
    wready = 20
    full = lay.Slot(slot_id=0xE00, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 0, 4, [2], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 2, 4, 2, [3], lay.MOD_QAM64, gen.bitmap_of(range(3, 14)))])
    big = lambda number, slot_id: lay.Slot(slot_id=slot_id, nupd=2, s0=2, s1=11, allocs=[
        gen.alloc_at(number, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(number, 1, 0, 6, [2, 3], lay.MOD_QAM256, gen.DATA13)])
    mods = [lay.MOD_PI2BPSK, lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256]
    table = lay.Slot(slot_id=0xE02, nupd=1, s0=2, allocs=[
        gen.alloc_at(2, i, i % params.prbs, 1, [i // params.prbs], mods[int(rng.integers(0, 5))], gen.DATA13)
        for i in range(params.allocs)])
    mixed = lay.Slot(slot_id=0xE03, nupd=2, s0=2, s1=11, allocs=gen.mixed_allocs(3))
    slots = [full, big(1, 0xE01), table, mixed, big(4, 0xE04)]
    aborted = {1, 2, 4}

    # A slot completes only after every byte of it is written, aborted or not, and a write
    # beat needs a cycle with wready high. Up to half the cycles that its beats need at this
    # ready rate, the port has offered fewer ready cycles than the slot has beats by many
    # standard deviations, so the deadline falls before the slot could complete.
    for number in sorted(aborted):
        slot = slots[number]
        result = lay.validate(slot, params)
        _require(all(r.cls == lay.ACTIVE for r in result.results), "abort_random: aborted slot must be all admitted")
        beats = sum(_beats(case, r.count) for r in result.results)
        latest = beats * 100 // wready // 2
        slot.deadline = int(rng.integers(1, latest + 1))
        case.comment(f"slot {number}: {beats} LLR beats, deadline {slot.deadline} drawn from 1 to {latest}")

    # With hang set, a sample burst of the first aborted slot and one of the last exact slot
    # never return, so an abort meets a read that only RD_TIMEOUT ends, and PRB 4 of the
    # exact slot is erased.
    faults = {number: [] for number in range(len(slots))}
    erased = {number: set() for number in range(len(slots))}
    if hang:
        for number, symbol, prb in ((1, 0, 0), (3, 5, 4)):
            gen.place_slot(slots[number], number)
            address = lay.sample_address(params, slots[number].sample_base, symbol, prb, 6, 0)
            faults[number] += [f"HANG {manager} {address:x}" for manager in "ab"]
        erased[3].add(4)
    regs = extra.slot_regs()
    case.config(f"WREADY {wready}")
    case.config("MAXCYCLES 1500000")
    wseq = 0
    for number, slot in enumerate(slots):
        cfg = chan.SlotConfig(snr_db=float(rng.uniform(8, 20)))
        if number not in aborted:
            plan = gen.SlotPlan(slot, number, cfg, check_cqe=False, faults=faults[number], erased=erased[number])
            wseq = gen.write_slot(case, plan, rng, number, number, wseq, regs)
            continue
        plan = gen.SlotPlan(slot, number, cfg, check_llr=False, check_report=False, check_cqe=False,
                            faults=faults[number])
        inputs, result, _ = extra.preview(case, plan, rng, regs)
        int_llrs, _, _, _ = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"])
        wseq = gen.write_slot(case, plan, rng, number, number, wseq, regs)
        for index, alloc in enumerate(slot.allocs):
            extra.either_value_or_zero(case, alloc.llr_base, int_llrs[index])
            case.exact(alloc.report_addr, lay.pack_words((slot.slot_id | (index << 16),))[:3])
            case.expect.append(f"E T {alloc.report_addr + 3:x} 16 10")
            extra.aborted_flags(case, alloc, reason_known=False)
            case.exact(alloc.report_addr + 0x08, lay.pack_words((result.results[index].count,)))
    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case)
    if hang:
        case.reg_write("RD_TIMEOUT", 0x800)
    case.reg_write("RING_HEAD", len(slots))
    gen.host_finish(case, len(slots), aborted=len(aborted))


def scenario_abort_random_hang(case, rng):
    scenario_abort_random(case, rng, hang=True)


# EVERY ALLOCATION RECORD USED, WITH FAST WRITE RESPONSES
def scenario_allocs_limit(case, rng):
    # Two slots of ALLOCS allocations, one layer on one PRB each, so every PRB carries four
    # allocations and every writer record updates four report sums. The write port is always
    # ready and answers after at most one cycle, so the B response of an allocation's last
    # chunk comes as early as the port allows. In the first slot each allocation has one or
    # two data symbols and the updates are at symbols 1 and 2, so the combiner waits on each
    # W set and the chunk follows its commit closely. Reports are checked byte for byte.
    gen = _gen()
    params = case.params
    _require(params.allocs == params.prbs * params.layers, "allocs_limit: ALLOCS must equal PRBS x LAYERS")
    mods = [lay.MOD_PI2BPSK, lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256]
    slots = []
    for number, nupd in enumerate((2, 1)):
        allocs = []
        for index in range(params.allocs):
            prb, layer = index % params.prbs, index // params.prbs
            mod = mods[int(rng.integers(0, 5))]
            if number == 0:
                symbols = sorted({int(s) for s in rng.choice([0, 1, 2, 3, 12, 13], size=int(rng.integers(1, 3)))})
                bitmap = gen.bitmap_of(symbols)
            else:
                bitmap = gen.DATA13
            tp = index % 5 == 4
            allocs.append(gen.alloc_at(number, index, prb, 1, [layer], mod, bitmap, tp=tp))
        slots.append(lay.Slot(slot_id=0xE10 + number, nupd=nupd, s0=1, s1=2, allocs=allocs))
    case.config("WREADY 100")
    case.config("AWREADY 100")
    case.config("BLAT 0 1")
    case.config("MAXCYCLES 400000")
    plans = [gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=float(rng.uniform(10, 25))))
             for number, slot in enumerate(slots)]
    for plan in plans:
        result = lay.validate(plan.slot, params)
        _require(all(r.cls == lay.ACTIVE for r in result.results), "allocs_limit: every allocation must be admitted")
    gen.build(case, plans, rng)


# REGISTER WRITES WHILE A SLOT RUNS
def scenario_regs_during_slot(case, rng):
    # While the first slot runs, the host writes every read-only register, rings past the
    # ring size, rewrites thresholds with their own values, clears ENABLE, rings two more
    # descriptors and moves RING_BASE. No descriptor may be taken while ENABLE is clear, and
    # the two later slots must be read from the moved ring. The old ring holds descriptors
    # whose outputs lie outside every expected range, so a read from it shows as a stray
    # write. All three slots are checked byte for byte.
    gen = _gen()
    params = case.params
    first = lay.Slot(slot_id=0xE20, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM64, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [2], lay.MOD_QPSK, gen.DATA13)])
    second = lay.Slot(slot_id=0xE21, nupd=2, s0=2, s1=11, allocs=[
        gen.alloc_at(1, 0, 0, 3, [3, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(1, 1, 3, 3, [0], lay.MOD_QAM256, gen.DATA13, tp=True)])
    third = lay.Slot(slot_id=0xE22, nupd=1, s0=2, allocs=[
        gen.alloc_at(2, 0, 1, 5, [2, 3], lay.MOD_QPSK, gen.DATA13)])
    stray = lay.Slot(slot_id=0xE2F, nupd=1, s0=2, allocs=[
        gen.alloc_at(7, 0, 0, 6, [0], lay.MOD_QPSK, gen.DATA13)])
    ring_size = 4
    regs = extra.slot_regs()
    case.config("WREADY 60")
    case.config("MAXCYCLES 400000")
    wseq = 0
    for number, slot in enumerate((first, second, third)):
        plan = gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=float(rng.uniform(10, 20))))
        wseq = gen.write_slot(case, plan, rng, number, number, wseq, regs)
    gen.place_slot(stray, 7)
    for number, slot in ((1, second), (2, third)):
        case.mem(lay.ring_entry_address(RING_BASE_MOVED, number, ring_size, lay.DESC_BYTES),
                 lay.encode_descriptor(slot, params))
        case.mem(lay.ring_entry_address(gen.RING_BASE, number, ring_size, lay.DESC_BYTES),
                 lay.encode_descriptor(stray, params))

    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case, ring_size=ring_size)
    case.reg_write("RING_HEAD", 1)
    case.host.append("H DELAY 1500")

    # read-only registers ignore writes
    for name in ("ID", "PARAM0", "PARAM1", "STATUS", "RING_TAIL", "CQ_TAIL", "CYCLE_LO", "CYCLE_HI",
                 "SLOTS_DONE", "SLOTS_ABORTED", "LAST_DURATION"):
        case.reg_write(name, 0xFFFF_FFFF)
    case.reg_read("ID", lay.ID_VALUE)
    case.reg_read("PARAM0", params.layers | (params.antennas << 8) | (params.prbs << 16))
    case.reg_read("PARAM1", params.allocs, 0xFF)
    case.reg_read("RING_TAIL", 1, 0xFFFF)
    case.reg_read("SLOTS_ABORTED", 0)

    # a doorbell past the ring size is ignored
    case.reg_write("RING_HEAD", 1 + ring_size + 1)
    case.reg_read("RING_HEAD", 1, 0xFFFF)

    # thresholds rewritten with their own values
    for key, name in (("clip_thresh", "CLIP_THRESH"), ("dead_thresh", "DEAD_THRESH"),
                      ("burst_thresh", "BURST_THRESH"), ("noise_floor", "NOISE_FLOOR"),
                      ("evm_thresh", "EVM_THRESH")):
        case.reg_write(name, regs[key])
    case.reg_write("RD_TIMEOUT", 0x1000)
    case.reg_write("IRQ_ENABLE", 0)
    case.reg_write("IRQ_ENABLE", 1)

    # no descriptor is taken while ENABLE is clear
    case.reg_write("CTRL", 0)
    case.reg_write("RING_HEAD", 3)
    case.reg_write("RING_BASE_LO", RING_BASE_MOVED & 0xFFFFFFFF)
    case.host.append("H DELAY 3000")
    case.reg_read("RING_TAIL", 1, 0xFFFF)
    case.reg_read("RING_HEAD", 3, 0xFFFF)
    case.host.append("H WAIT_CQ 1")
    case.reg_read("RING_TAIL", 1, 0xFFFF)
    case.reg_write("IRQ_STATUS", 1)
    case.reg_read("IRQ_STATUS", 0, 1)
    case.reg_read("STATUS", 0x1, 0xF)
    case.reg_write("CTRL", 1)
    gen.host_finish(case, 3)


# RESETS WHILE AN ABORTED SLOT ZERO-FILLS
def scenario_reset_zero_fill(case, rng):
    # Twice an aborted slot is zero-filling behind a slow write port while the next slot
    # runs, and the block is reset: first by a soft reset, then by a hard reset. STATUS
    # must show BUSY and ZFILL just before each reset. Each run has its own ring, so the
    # ring indices that restart at zero find the run's own descriptors, and its slots read
    # inputs that were never written, which the block takes as zeros. Their outputs lie
    # inside the ranges of the clean slot that runs after the hard reset, because the
    # scoreboard allows no write outside the ranges of the last run. The clean slot is
    # checked byte for byte, so any beat of an earlier run that lands after a reset shows
    # as a wrong or repeated byte.
    gen = _gen()
    params = case.params
    aborted = lambda slot_id: lay.Slot(slot_id=slot_id, nupd=1, s0=2, deadline=1, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13)])
    running = lambda slot_id: lay.Slot(slot_id=slot_id, nupd=2, s0=2, s1=11, allocs=[
        gen.alloc_at(0, 1, 0, 6, [2, 3], lay.MOD_QPSK, gen.DATA13)])
    rings = (RING_BASE_MOVED, RING_BASE_MOVED + 0x1_0000)
    runs = ((aborted(0xE30), running(0xE31)), (aborted(0xE32), running(0xE33)))
    for position, (ring, slots) in enumerate(zip(rings, runs)):
        for index, slot in enumerate(slots):
            number = 3 + 2 * position + index
            slot.sample_base = gen.slot_area(number) + gen.SAMPLE_OFFSET
            slot.exponent_base = gen.slot_area(number) + gen.EXPONENT_OFFSET
            slot.estimate_base = gen.slot_area(number) + gen.ESTIMATE_OFFSET
            slot.health_address = gen.HEALTH_BASE + 8 * number
            case.mem(lay.ring_entry_address(ring, index, 16, lay.DESC_BYTES), lay.encode_descriptor(slot, params))
            case.mem(slot.health_address, bytes(8))
    clean = lay.Slot(slot_id=0xE34, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [2, 3], lay.MOD_QAM256, gen.DATA13)])
    regs = extra.slot_regs()
    case.config("WREADY 20")
    case.config("MAXCYCLES 600000")
    gen.write_slot(case, gen.SlotPlan(clean, 0, chan.SlotConfig(snr_db=18.0)), rng, 0, 0, 0, regs)

    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case)
    for position, ring in enumerate(rings):
        case.reg_write("RING_BASE_LO", ring & 0xFFFFFFFF)
        case.reg_write("RING_HEAD", 2)
        case.host.append("H DELAY 6000")
        case.reg_read("STATUS", 0x6, 0x6)
        case.host.append("H SOFT_RESET" if position == 0 else "H HARD_RESET")
    extra._program(case)
    case.reg_write("RING_HEAD", 1)
    gen.host_finish(case, 1)


# A FULL COMPLETION QUEUE BEHIND AN ABORTED SLOT
def scenario_abort_cq_full(case, rng):
    # Four slots rung at once into a completion queue of two entries, and the host takes no
    # entry for a long time. The second slot is aborted at its start, and its zero-fill
    # behind a write port ready on 30% of cycles outlasts the two small slots after it, so
    # its completion waits with CQ_WAIT behind theirs. Every entry lands twice on
    # one of the two queue positions; the LLRs of the other slots are exact.
    gen = _gen()
    params = case.params
    slots = [
        lay.Slot(slot_id=0xE40, nupd=1, s0=2, allocs=[
            gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QPSK, gen.DATA13)]),
        lay.Slot(slot_id=0xE41, nupd=1, s0=2, deadline=1, allocs=[
            gen.alloc_at(1, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13),
            gen.alloc_at(1, 1, 0, 6, [2, 3], lay.MOD_QAM64, gen.DATA13)]),
        lay.Slot(slot_id=0xE42, nupd=2, s0=2, s1=11, allocs=[
            gen.alloc_at(2, 0, 0, 3, [3], lay.MOD_QAM16, gen.DATA13),
            gen.alloc_at(2, 1, 3, 3, [2, 0], lay.MOD_QPSK, gen.DATA13)]),
        lay.Slot(slot_id=0xE43, nupd=1, s0=2, allocs=[
            gen.alloc_at(3, 0, 1, 4, [1], lay.MOD_QAM64, gen.DATA13, tp=True)])]
    regs = extra.slot_regs()
    case.config("WREADY 30")
    case.config("MAXCYCLES 600000")
    wseq = 0
    for number, slot in enumerate(slots):
        if slot.deadline:
            # its entry position, ring index 1 in a queue of 16, is also position 1 of 2
            extra.write_aborted_slot(case, slot, number, number)
            continue
        plan = gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=float(rng.uniform(10, 20))), check_cqe=False)
        wseq = gen.write_slot(case, plan, rng, number, number % 2, wseq, regs)
    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case, cq_size=2)
    case.reg_write("RING_HEAD", len(slots))
    case.host.append("H DELAY 60000")
    case.reg_read("CQ_TAIL", 2, 0xFFFF)
    case.reg_read("STATUS", 0x8, 0x8)
    gen.host_finish(case, len(slots), aborted=1)


SCENARIOS = {
    "abort_random": (scenario_abort_random, lay.SMALL),
    "abort_random_hang": (scenario_abort_random_hang, lay.SMALL),
    "allocs_limit": (scenario_allocs_limit, lay.SMALL),
    "regs_during_slot": (scenario_regs_during_slot, lay.SMALL),
    "reset_zero_fill": (scenario_reset_zero_fill, lay.SMALL),
    "abort_cq_full": (scenario_abort_cq_full, lay.SMALL),
}
