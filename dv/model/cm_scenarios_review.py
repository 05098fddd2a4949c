import cm_channel as chan
import cm_int as ci
import cm_layout as lay
import cm_scenarios_extra as extra


def _gen():
    # imported on use, because gen_case imports this module to fill its scenario table
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise extra.GenerationError(message)


def _host_serial(case, slots, aborted=0):
    # one doorbell per slot, so every completion entry has a known queue position
    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case)
    for count in range(1, slots + 1):
        case.reg_write("RING_HEAD", count)
        case.host.append(f"H WAIT_CQ {count}")
    _gen().host_finish(case, slots, aborted)


# REPORT AFTER THE SLOT'S WRITE RESPONSES
def report_wait_slot(case, number, first_prbs, mod):
    # Allocation 0 ends on PRB first_prbs - 1, and the two single-PRB allocations after it
    # start their LLR writes while its report becomes due.
    gen = _gen()
    params = case.params
    _require(1 <= first_prbs <= params.prbs // 3, "report_wait: first allocation of 1 to PRBS/3 PRBs")
    bitmap = 0x0010
    layer = 1 % params.layers
    slot = lay.Slot(slot_id=0xE10 + number, nupd=1, s0=2, allocs=[
        gen.alloc_at(number, 0, 0, first_prbs, [0], mod, bitmap),
        gen.alloc_at(number, 1, first_prbs, 1, [layer], mod, bitmap),
        gen.alloc_at(number, 2, first_prbs + 1, 1, [layer], mod, bitmap)])
    result = lay.validate(slot, params)
    _require(all(r.cls == lay.ACTIVE for r in result.results), "report_wait: every allocation admitted")
    return slot


def scenario_report_wait(case, rng, shapes, traffic_seed=None):
    # One slot per (first_prbs, modulation), one doorbell each. Write responses come 1 to
    # 120 cycles after the last beat, so the report of allocation 0 must often wait for
    # the B responses of the later allocations' writes.
    gen = _gen()
    plans = [gen.SlotPlan(report_wait_slot(case, number, first_prbs, mod), number, chan.SlotConfig(snr_db=15.0))
             for number, (first_prbs, mod) in enumerate(shapes)]
    case.config("AWREADY 100")
    case.config("WREADY 90")
    case.config("BLAT 1 120")
    if traffic_seed is not None:
        case.config(f"SEED {traffic_seed}")
    case.config("MAXCYCLES 800000")
    gen.build(case, plans, rng, serialize=True)


MODS = [lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256]
SMALL_SHAPES = [(first_prbs, mod) for mod in MODS for first_prbs in (1, 2)]
PROD_SHAPES = [(1, lay.MOD_QPSK), (91, lay.MOD_QAM256), (45, lay.MOD_QAM64), (30, lay.MOD_QAM16),
               (1, lay.MOD_QAM256), (91, lay.MOD_QPSK)]


# REPORT ADDRESS NOT 64-BYTE ALIGNED
def scenario_report_unaligned(case, rng, offsets):
    # Each slot has two legal allocations, except that allocation 0's report address sits
    # offset bytes past a 64-byte boundary. Nothing may be written for allocation 0, and
    # the case declares no range for it, so a write there shows at the write port.
    gen = _gen()
    params = case.params
    plans = []
    for number, offset in enumerate(offsets):
        _require(4 <= offset <= 60 and offset % 4 == 0, "report_unaligned: offsets 4 to 60")
        # away from allocation 1's report, so a stray report overlaps no expected byte
        first = gen.alloc_at(number, 0, 0, 2, [0], lay.MOD_QAM16, gen.DATA13,
                             report_addr=gen.slot_area(number) + gen.REPORT_OFFSET + 0x1000 + offset)
        slot = lay.Slot(slot_id=0xE20 + number, nupd=1, s0=2, allocs=[
            first, gen.alloc_at(number, 1, 2, 2, [1 % params.layers], lay.MOD_QPSK, gen.DATA13)])
        result = lay.validate(slot, params)
        _require([r.reason for r in result.results] == [lay.RS_BAD_ADDR, lay.RS_OK],
                 "report_unaligned: allocation 0 malformed for its address, allocation 1 admitted")
        plans.append(gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=12.0)))
    case.config("MAXCYCLES 400000")
    gen.build(case, plans, rng, serialize=True)


# MALFORMED REPORTS IN AN ABORTED SLOT
def _malformed(number, index, kind):
    gen = _gen()
    alloc = gen.alloc_at(number, index, 3, 1, [2], lay.MOD_QPSK, gen.DATA13)
    if kind == "no_prbs":
        alloc.nprb = 0
    elif kind == "no_layers":
        alloc.nu = 0
    elif kind == "modulation":
        alloc.mod = 6
    elif kind == "empty_bitmap":
        alloc.bitmap = 0
    elif kind == "full_bitmap":
        alloc.bitmap = 0x3FFF
    elif kind == "llr_base":
        alloc.llr_base += 0x20
    return alloc


MALFORMED_KINDS = ["no_prbs", "no_layers", "modulation", "empty_bitmap", "full_bitmap", "llr_base"]
MALFORMED_REASONS = {"no_prbs": lay.RS_BAD_PRB, "no_layers": lay.RS_BAD_LAYERS, "modulation": lay.RS_BAD_MOD,
                     "empty_bitmap": lay.RS_BAD_BITMAP, "full_bitmap": lay.RS_BAD_BITMAP,
                     "llr_base": lay.RS_BAD_ADDR}


def abort_malformed_slot(number, slot_id, kinds, deadline):
    gen = _gen()
    allocs = [gen.alloc_at(number, 0, 0, 2, [0, 1], lay.MOD_QAM16, gen.DATA13)]
    allocs += [_malformed(number, index, kind) for index, kind in enumerate(kinds, 1)]
    return lay.Slot(slot_id=slot_id, nupd=1, s0=2, deadline=deadline, allocs=allocs)


def expect_aborted_mixed(case, slot, result, cq_index, llrs=None):
    """Expectations of an aborted slot whose allocation 0 is admitted and the rest malformed.

    A malformed report has the malformed flag alone, whether it was written before the
    abort or after it. Allocation 0 is aborted before its report: its LLRs are all zero
    when the deadline passed before the start (llrs None), else each is its model value or
    zero.
    """
    alloc, res = slot.allocs[0], result.results[0]
    _require(res.cls == lay.ACTIVE, "abort_malformed: allocation 0 admitted")
    if llrs is None:
        case.zero(alloc.llr_base, res.count)
        words = lay.report_header_words(slot.slot_id, 0, lay.RS_ABORTED, lay.RF_ABORTED, res.count, res.count)
        case.exact(alloc.report_addr, lay.pack_words(words))
    else:
        extra.either_value_or_zero(case, alloc.llr_base, llrs)
        case.exact(alloc.report_addr, lay.pack_words((slot.slot_id | (lay.RS_ABORTED << 24),)))
        extra.aborted_flags(case, alloc)
        case.exact(alloc.report_addr + 0x08, lay.pack_words((res.count,)))
    for index in range(1, len(slot.allocs)):
        res = result.results[index]
        _require(res.cls == lay.MALFORMED, f"abort_malformed: allocation {index} malformed")
        words = lay.report_header_words(slot.slot_id, index, res.reason, lay.RF_MALFORMED, 0, 0)
        case.exact(slot.allocs[index].report_addr, lay.pack_words(words) + bytes(lay.REPORT_BYTES - 16))
    gen = _gen()
    cq_addr = lay.ring_entry_address(gen.CQ_BASE, cq_index, 16, lay.CQE_BYTES)
    case.exact(cq_addr, lay.pack_words((lay.cqe_word0(slot.slot_id, lay.ST_ABORTED, slot.nalloc),)))
    case.masked(cq_addr + 0x08, [lay.CF_ABORTED | lay.CF_MALFORMED], [lay.CF_ABORTED | lay.CF_MALFORMED])


def _orders():
    # the second order moves the first kind to the end, so every kind is at index 2 or later once
    return [MALFORMED_KINDS, MALFORMED_KINDS[1:] + MALFORMED_KINDS[:1]]


def scenario_abort_malformed_early(case, rng):
    # Two slots whose deadline has passed before they start, one doorbell each
    gen = _gen()
    regs = extra.slot_regs()
    case.config("MAXCYCLES 400000")
    for number, kinds in enumerate(_orders()):
        slot = abort_malformed_slot(number, 0xE30 + number, kinds, deadline=1)
        result = lay.validate(slot, case.params)
        _require([r.reason for r in result.results[1:]] == [MALFORMED_REASONS[k] for k in kinds],
                 "abort_malformed: malformed reasons as planned")
        plan = gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=12.0), check_llr=False, check_report=False,
                            check_cqe=False)
        gen.write_slot(case, plan, rng, number, number, 0, regs)
        expect_aborted_mixed(case, slot, result, number)
    _host_serial(case, 2, aborted=2)


def scenario_abort_malformed_mid(case, rng, order, deadline):
    # The deadline passes while the slot runs. Slow reads put validation near block cycle
    # 500 and the malformed reports, which wait for the health mask, from about 1,050 on,
    # so a deadline of 700 passes while the first PRBs are read and before any report, and
    # one of 1,200 passes between the malformed reports.
    gen = _gen()
    regs = extra.slot_regs()
    kinds = _orders()[order]
    slot = abort_malformed_slot(0, 0xE38 + order, kinds, deadline=deadline)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=12.0), check_llr=False, check_report=False,
                        check_cqe=False)
    inputs, result, _ = extra.preview(case, plan, rng, regs)
    llrs, _, _, _ = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"])
    case.config("LAT 300 400")
    case.config("WREADY 50")
    case.config("MAXCYCLES 400000")
    gen.write_slot(case, plan, rng, 0, 0, 0, regs)
    expect_aborted_mixed(case, slot, result, 0, llrs[0])
    _host_serial(case, 1, aborted=1)


SCENARIOS = {
    "report_wait_small": (lambda case, rng: scenario_report_wait(case, rng, SMALL_SHAPES), lay.SMALL),
    "report_wait_small_seed7": (lambda case, rng: scenario_report_wait(case, rng, SMALL_SHAPES, 7), lay.SMALL),
    "report_wait_two": (lambda case, rng: scenario_report_wait(case, rng, SMALL_SHAPES), lay.TWO_LAYERS),
    "report_wait_prod": (lambda case, rng: scenario_report_wait(case, rng, PROD_SHAPES), lay.PRODUCTION),
    "report_unaligned": (lambda case, rng: scenario_report_unaligned(case, rng, (0x24, 0x04, 0x3C)), lay.SMALL),
    "report_unaligned_two": (lambda case, rng: scenario_report_unaligned(case, rng, (0x10,)), lay.TWO_LAYERS),
    "report_unaligned_prod": (lambda case, rng: scenario_report_unaligned(case, rng, (0x24,)), lay.PRODUCTION),
    "abort_malformed_early": (scenario_abort_malformed_early, lay.SMALL),
    "abort_malformed_mid": (lambda case, rng: scenario_abort_malformed_mid(case, rng, 0, 700), lay.SMALL),
    "abort_malformed_mid_rotated": (lambda case, rng: scenario_abort_malformed_mid(case, rng, 1, 700), lay.SMALL),
    "abort_malformed_between": (lambda case, rng: scenario_abort_malformed_mid(case, rng, 0, 1200), lay.SMALL),
}
