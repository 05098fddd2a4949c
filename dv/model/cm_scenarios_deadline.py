import cm_channel as chan
import cm_int as ci
import cm_layout as lay
import cm_scenarios_extra as extra

REPORT_ABORT_CYCLES = 3  # interface, Report: built after the abort beyond this
SWEEP = range(-2, REPORT_ABORT_CYCLES + 5)  # deadline before the report's first burst, in cycles
TARGETS = (0, 2)  # the first report of the slot, while other allocations still run, and the last


def _gen():
    # imported on use, because gen_case imports this module to fill its scenario table
    import gen_case
    return gen_case


def deadline_slot(number=0):
    gen = _gen()
    return lay.Slot(slot_id=0xA60 + number, nupd=1, s0=2, allocs=[
        gen.alloc_at(number, 0, 0, 2, [0, 1], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(number, 1, 2, 4, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(number, 2, 0, 6, [2, 3], lay.MOD_QAM64, gen.DATA13)])


def _run(case, slots, target=None, lag=None):
    gen = _gen()
    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case)
    if target is not None:
        # every slot gets the same deadline, placed from the target report
        for ring_index in range(slots):
            entry = lay.ring_entry_address(gen.RING_BASE, ring_index, 16, lay.DESC_BYTES)
            case.host.append(f"H SET_DEADLINE {entry + 8:x} 0 {target} {lag}")
    case.host.append("H CYCLE")
    case.reg_write("RING_HEAD", slots)


def scenario_report_deadline_sweep(case, rng, target, slots=1):
    # The slots run once without a deadline, which gives the block counter at the first
    # burst of the target allocation's report in the first slot. They then run again
    # after a hard reset for each point of the sweep, with the deadline that many cycles
    # before that counter. The memory models and the host restart their random streams at
    # each hard reset, so every run repeats the first up to its deadline. The slot checker
    # takes the lag of each report from the ports and checks its aborted flag. Every LLR
    # byte of the last run is the model's value or zero.
    gen = _gen()
    regs = extra.slot_regs()
    case.config("RESEED 1")
    case.config(f"MAXCYCLES {30_000 * slots * (len(SWEEP) + 1)}")
    wseq = 0
    for number in range(slots):
        slot = deadline_slot(number)
        plan = gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=18.0), check_llr=False, check_report=False,
                            check_cqe=False)
        inputs, result, _ = extra.preview(case, plan, rng, regs)
        int_llrs, _, _, _ = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"])
        wseq = gen.write_slot(case, plan, rng, number, number, wseq, regs)
        for index, alloc in enumerate(slot.allocs):
            extra.either_value_or_zero(case, alloc.llr_base, int_llrs[index])
            extra.aborted_flags(case, alloc, reason_known=False)
            case.exact(alloc.report_addr + 0x08, lay.pack_words((result.results[index].count,)))
    _run(case, slots)
    gen.host_finish(case, slots)
    for lag in SWEEP:
        case.host.append("H HARD_RESET")
        _run(case, slots, target, lag)
        gen.host_finish(case, slots, aborted=slots)
    # each sweep point up to the rule's edge leaves the target report where the first run
    # issued it, so every lag of that range is seen
    case.expect.append(f"E DEADLINE_LAGS {SWEEP[0]} {REPORT_ABORT_CYCLES}")
    case.expect.append(f"E DEADLINE_REPORTS {len(deadline_slot().allocs) * len(SWEEP)}")


def sweep_name(target):
    return f"report_deadline_sweep_{target}"


def _sweep_entry(target):
    def scenario(case, rng):
        scenario_report_deadline_sweep(case, rng, target)
    return scenario


def scenario_report_deadline_two_slots(case, rng):
    # Both slots of a pair get the deadline of the sweep over the first slot's last report.
    # The second slot is compared by then, so both are due in the same cycle.
    scenario_report_deadline_sweep(case, rng, TARGETS[-1], slots=2)


SCENARIOS = {sweep_name(target): (_sweep_entry(target), lay.SMALL) for target in TARGETS}
SCENARIOS["report_deadline_two_slots"] = (scenario_report_deadline_two_slots, lay.SMALL)
