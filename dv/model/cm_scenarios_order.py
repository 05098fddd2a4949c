import cm_channel as chan
import cm_layout as lay
import cm_scenarios_extra as extra


def _gen():
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise extra.GenerationError(message)


def report_queue_slot(case, number, slot_id):
    """ALLOCS single-layer allocations, one per PRB and layer, of two data symbols each.

    Four reports become ready together on every PRB, far faster than a slow write port takes
    them, so the report source always has work while the slot runs.
    """
    gen = _gen()
    params = case.params
    mods = [lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256, lay.MOD_PI2BPSK]
    allocs = [gen.alloc_at(number, i, i // params.layers, 1, [i % params.layers], mods[i % len(mods)],
                           gen.bitmap_of((4, 9))) for i in range(min(params.allocs, params.prbs * params.layers))]
    return lay.Slot(slot_id=slot_id, nupd=1, s0=2, allocs=allocs)


def aborted_slot(number, slot_id):
    gen = _gen()
    return lay.Slot(slot_id=slot_id, nupd=1, s0=2, deadline=1, allocs=[
        gen.alloc_at(number, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(number, 1, 0, 6, [2, 3], lay.MOD_QAM64, gen.DATA13)])


def short_slot(number, slot_id, layer):
    gen = _gen()
    return lay.Slot(slot_id=slot_id, nupd=1, s0=2, allocs=[
        gen.alloc_at(number, 0, number % 6, 1, [layer], lay.MOD_QPSK, gen.bitmap_of((3, 7)))])


# REFUSED SLOTS BESIDE A LONG REPORT QUEUE
def scenario_order_refused_reports(case, rng):
    # An aborted slot zero-fills while the next one queues ALLOCS reports, and twelve
    # refused slots behind them add a completion entry each, half for a failed descriptor
    # read and half for an allocation count above ALLOCS. The write port is ready on 30% of
    # cycles, so entries, reports and zero-fill all wait for it.
    gen = _gen()
    params = case.params
    _require(params.allocs >= params.prbs * params.layers, "order_refused_reports: written for ALLOCS of 24")
    regs = extra.slot_regs()
    case.config("WREADY 30")
    case.config("MAXCYCLES 800000")
    plans = []
    zero_fill = aborted_slot(0, 0xF30)
    plans.append((gen.SlotPlan(report_queue_slot(case, 1, 0xF31), 1, chan.SlotConfig(snr_db=16.0),
                               check_cqe=False), 1))
    refused = 12
    for number in range(2, 2 + refused):
        slot = short_slot(number, 0xF30 + number, number % params.layers)
        if number % 2:
            slot.nalloc = params.allocs + 1
            plan = gen.SlotPlan(slot, number, check_cqe=False)
        else:
            entry = lay.ring_entry_address(gen.RING_BASE, number, 16, lay.DESC_BYTES)
            plan = gen.SlotPlan(slot, number, desc_error=True, check_cqe=False,
                                faults=[f"SLVERR c {entry + lay.DESC_HDR_BYTES:x}"])
        plans.append((plan, number))
    last = 2 + refused
    plans.append((gen.SlotPlan(report_queue_slot(case, last, 0xF30 + last), last, chan.SlotConfig(snr_db=12.0),
                               check_cqe=False), last))

    # Completions leave in completion order, so the queue positions of the entries are
    # checked only as written once each, and their fields by the slot checker.
    extra.write_aborted_slot(case, zero_fill, 0, 0)
    wseq = 0
    for plan, number in plans:
        wseq = gen.write_slot(case, plan, rng, number, number, wseq, regs)
    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case)
    case.reg_write("RING_HEAD", last + 1)
    gen.host_finish(case, last + 1, aborted=1)


# SLOTS CYCLING PAST A COMPLETE ONE
def scenario_order_completion_cycle(case, rng, slots=11, hold=6000):
    # The third slot is aborted at its start and zero-fills behind a write port ready on
    # 30% of cycles while short slots start and finish in the other writer contexts. The
    # completion queue has two entries, and the host frees one position at a time only
    # after the queue has filled and a further hold, so several complete slots wait for
    # each position and the order in which they are taken shows.
    gen = _gen()
    params = case.params
    regs = extra.slot_regs()
    case.config("WREADY 30")
    case.config("MAXCYCLES 1500000")
    wseq = 0
    for number in range(slots):
        if number == 2:
            extra.write_aborted_slot(case, aborted_slot(number, 0xF40 + number), number, number, number % 2)
            continue
        plan = gen.SlotPlan(short_slot(number, 0xF40 + number, number % params.layers), number,
                            chan.SlotConfig(snr_db=14.0), check_cqe=False)
        wseq = gen.write_slot(case, plan, rng, number, number % 2, wseq, regs)
    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case, cq_size=2)
    case.reg_write("RING_HEAD", slots)
    for freed in range(1, slots - 1):
        case.host.append(f"H WAIT_TAIL {freed + 1}")
        case.host.append(f"H DELAY {hold}")
        case.reg_write("CQ_HEAD", freed)
    gen.host_finish(case, slots, aborted=1)


SCENARIOS = {
    "order_refused_reports": (scenario_order_refused_reports, lay.SMALL),
    "order_completion_cycle": (scenario_order_completion_cycle, lay.SMALL),
}
