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


def deadline_slot():
    gen = _gen()
    return lay.Slot(slot_id=0xA60, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 2, [0, 1], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 1, 2, 4, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 2, 0, 6, [2, 3], lay.MOD_QAM64, gen.DATA13)])


def _run(case, ring_entry, target=None, lag=None):
    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case)
    if target is not None:
        case.host.append(f"H SET_DEADLINE {ring_entry + 8:x} {target} {lag}")
    case.host.append("H CYCLE")
    case.reg_write("RING_HEAD", 1)


def scenario_report_deadline_sweep(case, rng, target):
    # The slot runs once without a deadline, which gives the block counter at the first
    # burst of the target allocation's report. It then runs again after a hard reset for
    # each point of the sweep, with its deadline that many cycles before that counter.
    # The memory models and the host restart their random streams at each hard reset, so
    # every run repeats the first up to its deadline. The slot checker takes the lag of
    # each report from the ports and checks its aborted flag. Every LLR byte of the last
    # run is the model's value or zero.
    gen = _gen()
    slot = deadline_slot()
    regs = extra.slot_regs()
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=18.0), check_llr=False, check_report=False,
                        check_cqe=False)
    inputs, result, _ = extra.preview(case, plan, rng, regs)
    int_llrs, _, _, _ = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"])
    case.config("RESEED 1")
    case.config(f"MAXCYCLES {30_000 * (len(SWEEP) + 1)}")
    gen.write_slot(case, plan, rng, 0, 0, 0, regs)
    for index, alloc in enumerate(slot.allocs):
        extra.either_value_or_zero(case, alloc.llr_base, int_llrs[index])
        extra.aborted_flags(case, alloc, reason_known=False)
        case.exact(alloc.report_addr + 0x08, lay.pack_words((result.results[index].count,)))
    ring_entry = lay.ring_entry_address(gen.RING_BASE, 0, 16, lay.DESC_BYTES)
    _run(case, ring_entry)
    gen.host_finish(case, 1)
    for lag in SWEEP:
        case.host.append("H HARD_RESET")
        _run(case, ring_entry, target, lag)
        gen.host_finish(case, 1, aborted=1)
    # each sweep point up to the rule's edge leaves the target report where the first run
    # issued it, so every lag of that range is seen
    case.expect.append(f"E DEADLINE_LAGS {SWEEP[0]} {REPORT_ABORT_CYCLES}")
    case.expect.append(f"E DEADLINE_REPORTS {len(slot.allocs) * len(SWEEP)}")


def sweep_name(target):
    return f"report_deadline_sweep_{target}"


def _sweep_entry(target):
    def scenario(case, rng):
        scenario_report_deadline_sweep(case, rng, target)
    return scenario


SCENARIOS = {sweep_name(target): (_sweep_entry(target), lay.SMALL) for target in TARGETS}
