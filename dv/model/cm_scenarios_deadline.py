import cm_channel as chan
import cm_int as ci
import cm_layout as lay
import cm_scenarios_extra as extra

# Block counter at the first burst of each report of the slot below, from a run whose
# deadline is never reached. The deadlines of the sweep are placed from these values, and
# the check takes the cycles from the ports of each run, so a shifted schedule moves the
# points of the sweep but leaves every check exact.
REPORT_ISSUE = {0: 4591, 2: 6633}
REPORT_ABORT_CYCLES = 3  # interface, Report: built after the abort beyond this
SWEEP = range(-2, REPORT_ABORT_CYCLES + 5)  # deadline before the report's first burst, in cycles
FAR_DEADLINE = 1 << 40


def _gen():
    # imported on use, because gen_case imports this module to fill its scenario table
    import gen_case
    return gen_case


def deadline_slot(deadline):
    gen = _gen()
    return lay.Slot(slot_id=0xA60, nupd=1, s0=2, deadline=deadline, allocs=[
        gen.alloc_at(0, 0, 0, 2, [0, 1], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 1, 2, 4, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 2, 0, 6, [2, 3], lay.MOD_QAM64, gen.DATA13)])


def sweep_deadline(report, lag):
    return REPORT_ISSUE[report] - lag


def scenario_report_deadline(case, rng, deadline):
    # One slot whose deadline falls near a report's first burst. Every LLR byte is the
    # model's value or zero, and the aborted flag of each report is checked against the
    # cycles from the deadline to its first burst by the slot checker.
    gen = _gen()
    slot = deadline_slot(deadline)
    regs = extra.slot_regs()
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=18.0), check_llr=False, check_report=False,
                        check_cqe=False)
    inputs, result, _ = extra.preview(case, plan, rng, regs)
    int_llrs, _, _, _ = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"])
    case.config("MAXCYCLES 200000")
    gen.write_slot(case, plan, rng, 0, 0, 0, regs)
    for index, alloc in enumerate(slot.allocs):
        extra.either_value_or_zero(case, alloc.llr_base, int_llrs[index])
        extra.aborted_flags(case, alloc, reason_known=False)
        case.exact(alloc.report_addr + 0x08, lay.pack_words((result.results[index].count,)))
    case.expect.append(f"E DEADLINE_REPORTS {len(slot.allocs)}")
    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case)
    case.host.append("H CYCLE")
    case.reg_write("RING_HEAD", 1)
    gen.host_finish(case, 1, aborted=0 if deadline == FAR_DEADLINE else 1)


def _sweep_entry(report, lag):
    def scenario(case, rng):
        scenario_report_deadline(case, rng, sweep_deadline(report, lag))
    return scenario


def sweep_name(report, lag):
    return f"report_deadline_{report}_{'m' if lag < 0 else ''}{abs(lag)}"


SCENARIOS = {"report_deadline_far": (lambda case, rng: scenario_report_deadline(case, rng, FAR_DEADLINE), lay.SMALL)}
SCENARIOS.update({sweep_name(report, lag): (_sweep_entry(report, lag), lay.SMALL)
                  for report in REPORT_ISSUE for lag in SWEEP})
