import cm_channel as chan
import cm_layout as lay
import cm_scenarios_extra as extra
import cm_scenarios_stress as stress


def _gen():
    # imported on use, because gen_case imports this module to fill its scenario table
    import gen_case
    return gen_case


def _reset_run(case, rng, slot, resets, config):
    """One slot rung, reset at each (delay, command) of resets and rung again, then run clean.

    The expectations are those of one clean run, so a beat of an abandoned run that lands
    after a reset shows as a wrong or repeated byte. A hard reset needs the registers set
    again, and H SOFT_RESET_RING rings the doorbell itself as the reset ends.
    """
    gen = _gen()
    for text in config:
        case.config(text)
    gen.write_slot(case, gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=22.0)), rng, 0, 0, 0, extra.slot_regs())
    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case)
    case.reg_write("RING_HEAD", 1)
    for delay, command in resets:
        case.host.append(f"H DELAY {delay}")
        if command == "hard":
            case.host.append("H HARD_RESET")
            extra._program(case)
            case.reg_write("RING_HEAD", 1)
        else:
            case.host.append("H SOFT_RESET_RING 1")
    gen.host_finish(case, 1)


# SOFT RESET ENDING WITH A DOORBELL
def scenario_soft_reset_ring(case, rng):
    # Soft resets in the first reads and with LLR bursts in flight, each ending with a
    # doorbell polled together with STATUS, then a hard reset with bursts in flight.
    gen = _gen()
    slot = lay.Slot(slot_id=0xA50, nupd=2, s0=2, s1=11, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [2, 3], lay.MOD_QAM16, gen.DATA13)])
    _reset_run(case, rng, slot, ((600, "soft"), (4000, "soft"), (4000, "hard")),
               ("LAT 300 400", "WREADY 30", "MAXCYCLES 600000"))


# SOFT RESET HELD BY A READ THAT NEVER RETURNS
def scenario_soft_reset_hang(case, rng):
    # A slot whose first sample bursts never return, with the read timeout off, is
    # soft-reset while they are open. STATUS must read READY low for 5,000 cycles, and only
    # the hard reset after them ends the soft reset. The hung slot reads its inputs from
    # its own area and its descriptor from a second ring, so the clean slot that runs
    # after the hard reset meets no hang. Its outputs lie in the clean slot's ranges.
    gen = _gen()
    params = case.params
    hung = lay.Slot(slot_id=0xA52, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13)])
    hung.sample_base = gen.slot_area(3) + gen.SAMPLE_OFFSET
    hung.exponent_base = gen.slot_area(3) + gen.EXPONENT_OFFSET
    hung.estimate_base = gen.slot_area(3) + gen.ESTIMATE_OFFSET
    hung.health_address = gen.HEALTH_BASE + 8 * 3
    case.mem(lay.ring_entry_address(stress.RING_BASE_MOVED, 0, 16, lay.DESC_BYTES), lay.encode_descriptor(hung, params))
    case.mem(hung.health_address, bytes(8))
    for manager, symbol in (("a", 0), ("b", 1)):
        address = lay.sample_address(params, hung.sample_base, symbol, 0, 6, 0)
        case.fault(f"HANG {manager} {address:x}")
        case.hits(manager, address, 1)
    clean = lay.Slot(slot_id=0xA53, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13)])
    case.config("MAXCYCLES 400000")
    gen.write_slot(case, gen.SlotPlan(clean, 0, chan.SlotConfig(snr_db=22.0)), rng, 0, 0, 0, extra.slot_regs())

    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case)
    case.reg_write("RD_TIMEOUT", 0)
    case.reg_write("RING_BASE_LO", stress.RING_BASE_MOVED & 0xFFFFFFFF)
    case.reg_write("RING_HEAD", 1)
    case.host.append("H DELAY 2000")
    case.host.append("H SOFT_RESET_HELD 5000")
    case.host.append("H HARD_RESET")
    extra._program(case)
    case.reg_write("RING_HEAD", 1)
    gen.host_finish(case, 1)


# THE SAME AT PRODUCTION SIZE
def prod_slot():
    gen = _gen()
    return lay.Slot(slot_id=0xA51, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 16, [0, 1, 2, 3], lay.MOD_QAM64, gen.DATA13),
        gen.alloc_at(0, 1, 4, 12, [4, 5, 6, 7], lay.MOD_QPSK, gen.DATA13)])


def scenario_hard_reset_mid_prod(case, rng):
    # Hard resets of a 16-PRB production slot in its first reads and with sample reads and
    # LLR bursts in flight.
    _reset_run(case, rng, prod_slot(), ((600, "hard"), (9000, "hard")),
               ("LAT 300 400", "WREADY 30", "MAXCYCLES 800000"))


def scenario_soft_reset_ring_prod(case, rng, delay=9000):
    # The same slot soft-reset with sample reads and LLR bursts in flight, the reset ending
    # with the doorbell.
    _reset_run(case, rng, prod_slot(), ((delay, "soft"),), ("LAT 300 400", "WREADY 30", "MAXCYCLES 800000"))


def scenario_soft_reset_early_prod(case, rng):
    # The soft reset earlier, while PRB commands wait for the datapath
    scenario_soft_reset_ring_prod(case, rng, delay=6000)


SCENARIOS = {
    "soft_reset_hang": (scenario_soft_reset_hang, lay.SMALL),
    "soft_reset_ring": (scenario_soft_reset_ring, lay.SMALL),
    "hard_reset_mid_prod": (scenario_hard_reset_mid_prod, lay.PRODUCTION),
    "soft_reset_ring_prod": (scenario_soft_reset_ring_prod, lay.PRODUCTION),
    "soft_reset_early_prod": (scenario_soft_reset_early_prod, lay.PRODUCTION),
}
