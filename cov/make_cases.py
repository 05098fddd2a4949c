#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import cm_channel as chan  # noqa: E402
import cm_int as ci  # noqa: E402
import cm_layout as lay  # noqa: E402
import cm_scenarios_extra as extra  # noqa: E402
import gen_case as gen  # noqa: E402

CASE_DIR = os.path.join(ROOT, "dv", "tests", "cases")
TOO_MANY = 25
SPACING = 12000


# HOST PROGRAM AND SPECIAL SLOTS
def program(case):
    case.reg_read("ID", lay.ID_VALUE)
    extra._program(case)


def refused_slot(slot_id, number):
    return lay.Slot(slot_id=slot_id, nupd=1, s0=2, nalloc=TOO_MANY,
                    allocs=[gen.alloc_at(number, 0, 0, 1, [0], lay.MOD_QPSK, gen.DATA13)])


def aborted_slot(case, slot, number, ring_index, cq_index):
    """A slot whose deadline has passed before it starts: all zero, reason 32, status 1."""
    params = case.params
    gen.place_slot(slot, number)
    result = lay.validate(slot, params)
    assert all(r.cls == lay.ACTIVE for r in result.results)
    case.mem(lay.ring_entry_address(gen.RING_BASE, ring_index, 16, lay.DESC_BYTES),
             lay.encode_descriptor(slot, params))
    case.mem(slot.health_address, bytes(8))
    for index, (alloc, res) in enumerate(zip(slot.allocs, result.results)):
        case.written(alloc.llr_base, res.count)
        case.zero(alloc.llr_base, res.count)
        case.written(alloc.report_addr, lay.REPORT_BYTES)
        words = lay.report_header_words(slot.slot_id, index, lay.RS_ABORTED, lay.RF_ABORTED, res.count, res.count)
        case.exact(alloc.report_addr, lay.pack_words(words + (0,) * 16))
        per_layer = [res.count // alloc.nu if position < alloc.nu else 0 for position in range(4)]
        case.exact(alloc.report_addr + 0x50, lay.pack_words(per_layer) + bytes(32))
    cq_addr = lay.ring_entry_address(gen.CQ_BASE, cq_index, 16, lay.CQE_BYTES)
    case.written(cq_addr, lay.CQE_BYTES)
    words = (lay.cqe_word0(slot.slot_id, lay.ST_ABORTED, slot.nalloc), ring_index, lay.CF_ABORTED, 0, 0)
    case.exact(cq_addr, lay.pack_words(words))
    case.exact(cq_addr + 0x1C, bytes(4))


# COMPLETIONS OUT OF SLOT ORDER
def case_completion_order(case, rng):
    # A refused slot posts its entry as soon as its descriptor is read, while the slot
    # before it may still be writing. Ring index 2 therefore completes before ring index
    # 1 (zero-fill of an invalid header), and ring index 4 before ring index 3 (zero-fill
    # after a deadline that passed before the slot started). The zero-fills are kept
    # many times longer than a descriptor read, so the order is fixed.
    regs = extra.slot_regs()
    quad = [0, 1, 2, 3]
    bad_header = lay.Slot(slot_id=0xD01, nupd=3, s0=2, allocs=[
        gen.alloc_at(1, index, 0, 6, quad, lay.MOD_QAM256, gen.DATA13) for index in range(4)])
    aborted = lay.Slot(slot_id=0xD03, nupd=1, s0=2, deadline=1, allocs=[
        gen.alloc_at(3, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(3, 1, 0, 6, [2, 3], lay.MOD_QAM256, gen.DATA13)])
    case.config("WREADY 50")
    case.config("MAXCYCLES 200000")
    gen.write_slot(case, gen.SlotPlan(refused_slot(0xD00, 0), 0), rng, 0, 0, 0, regs)
    gen.write_slot(case, gen.SlotPlan(bad_header, 1), rng, 1, 2, 0, regs)
    gen.write_slot(case, gen.SlotPlan(refused_slot(0xD02, 2), 2), rng, 2, 1, 0, regs)
    aborted_slot(case, aborted, 3, 3, 4)
    gen.write_slot(case, gen.SlotPlan(refused_slot(0xD04, 4), 4), rng, 4, 3, 0, regs)
    program(case)
    case.reg_write("RING_HEAD", 3)
    case.host.append("H WAIT_CQ 3")
    case.reg_write("RING_HEAD", 5)
    gen.host_finish(case, 5, aborted=1)


# ZERO-FILL BEHIND OTHER WRITE BURSTS
def case_zf_wait(case, rng, ready=100):
    # Two slots whose deadlines have passed before they start zero-fill while the slot in
    # front of each writes its chunks and reports, so zero-fill bursts wait behind them at
    # the arbiter. The zero-fill checks assume a port that is ready at least one cycle in
    # four and answers within four, and are disarmed through any wait in which it is not.
    # At 100% every wait stays armed. At 90% nearly every wait does, and the W FIFO fills,
    # so the push check is armed as well.
    regs = extra.slot_regs()
    quad = [0, 1, 2, 3]
    running = lay.Slot(slot_id=0xD70, nupd=2, s0=2, s1=11, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [2, 3], lay.MOD_QAM64, gen.DATA13)])
    first_aborted = lay.Slot(slot_id=0xD71, nupd=1, s0=2, deadline=1, allocs=[
        gen.alloc_at(1, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(1, 1, 0, 6, [2, 3], lay.MOD_QAM256, gen.DATA13)])
    many = lay.Slot(slot_id=0xD72, nupd=1, s0=2, allocs=[
        gen.alloc_at(2, index, index % 6, 1, [quad[index // 6]], lay.MOD_QAM16, gen.DATA13)
        for index in range(24)])
    second_aborted = lay.Slot(slot_id=0xD73, nupd=1, s0=2, deadline=1, allocs=[
        gen.alloc_at(3, 0, 0, 6, quad, lay.MOD_QAM256, gen.DATA13)])
    case.config(f"WREADY {ready}")
    case.config(f"AWREADY {ready}")
    case.config("BLAT 0 1")
    case.config("MAXCYCLES 400000")
    wseq = 0
    for number, slot in enumerate((running, first_aborted, many, second_aborted)):
        if slot.deadline:
            extra.write_aborted_slot(case, slot, number, number)
            continue
        # completion entries are posted in completion order, which the aborts make free
        plan = gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=16.0), check_cqe=False)
        wseq = gen.write_slot(case, plan, rng, number, number, wseq, regs)
    program(case)
    case.reg_write("RING_HEAD", 4)
    gen.host_finish(case, 4, aborted=2)


def case_zf_wait_gaps(case, rng):
    case_zf_wait(case, rng, ready=90)


# FLAGS OF ALLOCATIONS NOT ADMITTED IN AN ABORTED SLOT
def not_admitted_report(case, slot, index, alloc, res):
    # Reason, zero-filled, malformed and aborted flags and counts as the interface gives
    # them for a slot aborted before it starts, so every report is written after the abort.
    case.written(alloc.report_addr, lay.REPORT_BYTES)
    malformed = res.cls == lay.MALFORMED
    flags = lay.RF_MALFORMED if malformed else lay.RF_ZFILL | lay.RF_ABORTED
    count = 0 if malformed else res.count
    case.exact(alloc.report_addr, lay.pack_words((slot.slot_id | (index << 16) | (res.reason << 24),)))
    case.exact(alloc.report_addr + 0x04, lay.pack_words((flags,)))
    case.exact(alloc.report_addr + 0x08, lay.pack_words((count, count)))
    if malformed:
        return
    case.written(alloc.llr_base, res.count)
    case.zero(alloc.llr_base, res.count)
    per_layer = [res.count // alloc.nu if position < alloc.nu else 0 for position in range(4)]
    case.exact(alloc.report_addr + 0x10, bytes(0x40) + lay.pack_words(per_layer) + bytes(0x20))


def aborted_at_start(case, slot, number):
    params = case.params
    gen.place_slot(slot, number)
    result = lay.validate(slot, params)
    case.comment(f"slot {slot.slot_id}: status {result.status}, classes "
                 + " ".join(f"{r.cls}:{r.reason}" for r in result.results))
    case.mem(lay.ring_entry_address(gen.RING_BASE, number, 16, lay.DESC_BYTES), lay.encode_descriptor(slot, params))
    case.mem(slot.health_address, bytes(8))
    for index, (alloc, res) in enumerate(zip(slot.allocs, result.results)):
        if res.cls != lay.ACTIVE:
            not_admitted_report(case, slot, index, alloc, res)
            continue
        case.written(alloc.llr_base, res.count)
        case.zero(alloc.llr_base, res.count)
        case.written(alloc.report_addr, lay.REPORT_BYTES)
        words = lay.report_header_words(slot.slot_id, index, lay.RS_ABORTED, lay.RF_ABORTED, res.count, res.count)
        per_layer = [res.count // alloc.nu if position < alloc.nu else 0 for position in range(4)]
        case.exact(alloc.report_addr, lay.pack_words(words) + bytes(0x40) + lay.pack_words(per_layer) + bytes(0x20))
    case.written(lay.ring_entry_address(gen.CQ_BASE, number, 16, lay.CQE_BYTES), lay.CQE_BYTES)


def case_abort_flags(case, rng):
    # A slot whose deadline falls with PRBs in flight, then rejected and malformed
    # allocations beside an admitted one in a slot whose deadline has passed when it starts,
    # and the same in a slot whose header is also invalid. In the first slot the first
    # rejected allocation is small and is zero-filled at once, the second waits behind the
    # chunks.
    regs = extra.slot_regs()
    mixed = lambda number, slot_id, nupd, deadline: lay.Slot(
        slot_id=slot_id, nupd=nupd, s0=2, s1=11, deadline=deadline, allocs=[
            gen.alloc_at(number, 0, 0, 6, [0, 1], lay.MOD_QPSK, gen.DATA13),
            gen.alloc_at(number, 1, 0, 3, [2, 2], lay.MOD_QAM16, gen.DATA13),
            gen.alloc_at(number, 2, 2, 4, [1], lay.MOD_QAM64, gen.DATA13),
            gen.alloc_at(number, 3, 3, 3, [2, 3], lay.MOD_PI2BPSK, gen.DATA13),
            gen.alloc_at(number, 4, 0, 2, [3, 2], lay.MOD_QPSK, gen.DATA13, tp=True),
            gen.alloc_at(number, 5, 0, 6, [3], 5, gen.DATA13)])
    in_flight = lay.Slot(slot_id=0xDB0, nupd=1, s0=2, deadline=7000, allocs=[
        gen.alloc_at(0, 0, 0, 1, [1, 1], lay.MOD_QPSK, gen.bitmap_of([0])),
        gen.alloc_at(0, 1, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(0, 2, 0, 6, [2, 3], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(0, 3, 1, 4, [3, 3], lay.MOD_QAM64, gen.DATA13),
        gen.alloc_at(0, 4, 0, 6, [1], 7, gen.DATA13)])
    case.config("WREADY 50")
    case.config("MAXCYCLES 400000")
    plan = gen.SlotPlan(in_flight, 0, chan.SlotConfig(snr_db=16.0), check_llr=False, check_report=False,
                        check_cqe=False)
    gen.write_slot(case, plan, rng, 0, 0, 0, regs)
    aborted_at_start(case, mixed(1, 0xDB1, 1, 1), 1)
    aborted_at_start(case, mixed(2, 0xDB2, 3, 1), 2)
    result = lay.validate(in_flight, case.params)
    for index, (alloc, res) in enumerate(zip(in_flight.allocs, result.results)):
        if res.cls != lay.ACTIVE:
            case.expect[:] = [line for line in case.expect if not line.startswith(f"E B {alloc.report_addr:x} ")]
            # A report written before the deadline has no aborted flag, so bit 0 is free here.
            flags = lay.RF_MALFORMED if res.cls == lay.MALFORMED else lay.RF_ZFILL
            case.exact(alloc.report_addr, lay.pack_words((in_flight.slot_id | (index << 16) | (res.reason << 24),)))
            case.masked(alloc.report_addr + 0x04, lay.pack_words((flags,)), lay.pack_words((0xFFFFFFFF ^ lay.RF_ABORTED,)))
            continue
        case.exact(alloc.report_addr, lay.pack_words((in_flight.slot_id | (index << 16),))[:3])
        case.expect.append(f"E T {alloc.report_addr + 3:x} {lay.RS_ABORTED // 2} {lay.RS_ABORTED // 2:02x}")
        extra.aborted_flags(case, alloc, reason_known=False)
    # Every slot is aborted and has rejected and malformed allocations, so each entry has
    # status 1 and the aborted, zero-filled and malformed flags, in whatever order they come.
    for position in range(3):
        entry = lay.ring_entry_address(gen.CQ_BASE, position, 16, lay.CQE_BYTES)
        case.masked(entry, [0, 0, lay.ST_ABORTED, 0, 0, 0, 0, 0, lay.CF_ABORTED | lay.CF_ZFILL | lay.CF_MALFORMED],
                    [0, 0, 0xFF, 0, 0, 0, 0, 0, 0xFF])
    program(case)
    case.reg_write("RING_HEAD", 3)
    gen.host_finish(case, 3, aborted=3)


# DEPRECODER
def tp(number, index, p0, nprb, layer, mod, bitmap=gen.DATA13):
    return gen.alloc_at(number, index, p0, nprb, [layer], mod, bitmap, tp=True)


def lengths_slots():
    # every length of the coverage size, 12 to 72 points, with radix 5 at 60 points
    first = lay.Slot(slot_id=0xD10, nupd=1, s0=2, allocs=[
        tp(0, 0, 0, 6, 0, lay.MOD_QPSK),
        tp(0, 1, 0, 5, 1, lay.MOD_QAM16),
        tp(0, 2, 1, 4, 2, lay.MOD_QAM64, gen.bitmap_of(range(7, 14))),
        tp(0, 3, 2, 3, 3, lay.MOD_QAM256)])
    second = lay.Slot(slot_id=0xD11, nupd=2, s0=2, s1=11, allocs=[
        tp(1, 0, 0, 1, 0, lay.MOD_PI2BPSK),
        tp(1, 1, 1, 2, 0, lay.MOD_QPSK, gen.bitmap_of(s for s in range(14) if s not in (2, 11))),
        tp(1, 2, 3, 3, 0, lay.MOD_QAM16, gen.bitmap_of(range(7))),
        tp(1, 3, 0, 6, 1, lay.MOD_QAM256),
        tp(1, 4, 1, 5, 2, lay.MOD_QPSK, gen.bitmap_of(range(0, 14, 2)))])
    return first, second


def case_tpd_lengths(case, rng):
    first, second = lengths_slots()
    case.config("MAXCYCLES 400000")
    plans = [gen.SlotPlan(first, 0, chan.SlotConfig(snr_db=20.0)),
             gen.SlotPlan(second, 1, chan.SlotConfig(snr_db=14.0))]
    gen.build(case, plans, rng)


def case_tpd_faults(case, rng):
    # A sample read error erases PRB 3, part of allocation 0 and all of allocation 1. A
    # burst on symbol 5 of PRB 5 hits allocations 2 and 4. The write port is ready on a
    # quarter of the cycles, so the deprecoder output backs up.
    params = case.params
    first = lay.Slot(slot_id=0xD20, nupd=1, s0=2, allocs=[
        tp(0, 0, 2, 2, 0, lay.MOD_QAM16),
        tp(0, 1, 3, 1, 1, lay.MOD_QPSK),
        tp(0, 2, 4, 2, 2, lay.MOD_QPSK),
        gen.alloc_at(0, 3, 0, 6, [3], lay.MOD_QAM64, gen.DATA13),
        tp(0, 4, 4, 2, 0, lay.MOD_PI2BPSK),
        tp(0, 5, 0, 3, 1, lay.MOD_QPSK)])
    gen.place_slot(first, 0)
    sample = lay.sample_address(params, first.sample_base, 9, 3, 5, 0)
    faults = [f"SLVERR {manager} {sample:x}" for manager in "ab"]
    cfg = chan.SlotConfig(snr_db=12.0, burst=(5, lambda p: p == 5, 20.0))
    second = lay.Slot(slot_id=0xD21, nupd=2, s0=2, s1=11, allocs=[
        tp(1, 0, 0, 2, 0, lay.MOD_QAM64),
        tp(1, 1, 2, 4, 0, lay.MOD_QAM16),
        gen.alloc_at(1, 2, 0, 6, [1, 2], lay.MOD_QPSK, gen.DATA13)])
    gen.place_slot(second, 1)
    estimate = lay.estimate_address(params, second.estimate_base, 0, 1) + 64
    case.config("WREADY 25")
    case.config("MAXCYCLES 600000")
    plans = [gen.SlotPlan(first, 0, cfg, erased={3}, faults=faults),
             gen.SlotPlan(second, 1, chan.SlotConfig(snr_db=18.0), erased={1}, faults=[f"SLVERR c {estimate:x}"])]
    gen.build(case, plans, rng)


def case_tpd_mixed_updates(case, rng):
    # Two transform-precoded allocations and a CP-OFDM one on PRB 0 with two updates. The
    # report of allocation 1 is never written, although all its LLRs are.
    slot = lay.Slot(slot_id=0xD40, nupd=2, s0=2, s1=11, allocs=[
        tp(0, 0, 0, 1, 0, lay.MOD_PI2BPSK),
        tp(0, 1, 0, 6, 1, lay.MOD_QAM256),
        gen.alloc_at(0, 2, 0, 6, [3], lay.MOD_QAM16, gen.DATA13)])
    case.config("MAXCYCLES 60000")
    gen.build(case, [gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=14.0))], rng)


# TRANSFORM-PRECODING SIZE AND CAPACITY
# At 6 PRBs every PRB count is of the form 2^a 3^b 5^c, and the admitted transform-precoded
# PRBs of a slot stay below LAYERS x PRBS = 24, so both rejections need a wider build. At 69
# PRBs four layers hold 276 PRBs, just past the store's 273.
WIDE = lay.Params(4, 8, 69, 24)


def case_tp_limits(case, rng):
    # A 7-PRB allocation is rejected for its size (reason 20) and does not count against the
    # store, then four 64-PRB and three 5-PRB allocations fill it to 271 PRBs, and a last
    # 5-PRB allocation passes 273 and is rejected for capacity (reason 21). One data symbol
    # each keeps the transforms short. Every LLR and report byte is checked.
    symbol = gen.bitmap_of([3])
    allocs = [tp(0, 0, 0, 7, 0, lay.MOD_QPSK, symbol)]
    allocs += [tp(0, 1 + layer, 0, 64, layer, lay.MOD_QPSK, symbol) for layer in range(4)]
    allocs += [tp(0, 5 + layer, 64, 5, layer, lay.MOD_QAM16, symbol) for layer in range(4)]
    slot = lay.Slot(slot_id=0xDA0, nupd=1, s0=2, allocs=allocs)
    reasons = [r.reason for r in lay.validate(slot, case.params).results]
    assert reasons == [lay.RS_TP_SIZE] + [lay.RS_OK] * 7 + [lay.RS_TP_CAPACITY], reasons
    case.config("MAXCYCLES 400000")
    gen.build(case, [gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=16.0))], rng)


def busy_slot(number, slot_id, deadline=0):
    # four transforms that end on PRBs 4 and 5, so passes and readout overlap the input
    return lay.Slot(slot_id=slot_id, nupd=1, s0=2, deadline=deadline, allocs=[
        tp(number, 0, 0, 6, 0, lay.MOD_QPSK),
        tp(number, 1, 0, 5, 1, lay.MOD_QAM16),
        tp(number, 2, 1, 4, 2, lay.MOD_QAM64),
        tp(number, 3, 2, 3, 3, lay.MOD_QAM256)])


def ring_apart(case, slots, spacing):
    # Doorbells at fixed distances, so that each slot starts at a known cycle whatever
    # the read latencies of the slots before it were.
    program(case)
    for count in range(1, slots + 1):
        if count > 1:
            case.host.append(f"H DELAY {spacing}")
        case.reg_write("RING_HEAD", count)


def case_tpd_timing(case, rng):
    regs = extra.slot_regs()
    case.config("LAT 200 200")
    case.config("MAXCYCLES 200000")
    wseq = 0
    for number in range(4):
        plan = gen.SlotPlan(busy_slot(number, 0xD30 + number), number, chan.SlotConfig(snr_db=16.0))
        wseq = gen.write_slot(case, plan, rng, number, number, wseq, regs)
    ring_apart(case, 4, SPACING)
    gen.host_finish(case, 4)


# Deadlines in cycles of the block counter, placed with the monitor of cov/tpd_timing.sv
# (make tpd-timing). Everything the deprecoder does follows the start of a slot's input by
# a fixed number of cycles, which tpd_timing gives. The start itself, counted from the
# slot's doorbell, moves by up to 160 cycles with the reads of the slots before, so it is
# taken from a run of tpd_abort itself and placed again until every deadline stays put.
# The doorbells are SPACING + 2 cycles apart and the first is at counter 33.
FIRST_DOORBELL = 33
DOORBELL_PERIOD = SPACING + 2
INPUT_START = (2360, 2337, 2248, 2362, 2421, 2339, 2388, 2271, 2393, 2336)
FIRST_PASS = 3500  # no transform starts before this many cycles into the input
ABORT_STATES = (
    (2139, "input, early PRBs stored"),
    (3400, "input, last PRBs stored"),
    (3550, "first pass of the first transform"),
    (3592, "drain between passes"),
    (3618, "after the last pass, before the readout"),
    (3900, "readout of the first transform"),
    (4102, "next transform picked, before its first pass"),
    (4148, "second pass of the second transform"),
    (5000, "readout of the third transform"),
    (5323, "chunk head waiting in the last readout"),
)
ABORT_IN_SLOT = tuple(offset for offset, _ in ABORT_STATES)
ABORT_AT = tuple(FIRST_DOORBELL + number * DOORBELL_PERIOD + start + offset
                 for number, (start, offset) in enumerate(zip(INPUT_START, ABORT_IN_SLOT)))
RESET_DELAY = 7120  # doorbell to soft reset, inside the second transform's passes


def abort_expectations(case, slot, number, rng, regs):
    plan = gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=16.0), check_llr=False, check_report=False,
                        check_cqe=False)
    inputs, result, _ = extra.preview(case, plan, rng, regs)
    int_llrs, _, _, _ = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"])
    return plan, result, int_llrs


def aborted_busy_slot(case, slot, number, rng, regs, wseq, started, full_check):
    # Each LLR byte of a slot aborted during a transform is its model value or zero. The
    # value-or-zero records are large, so only slots with full_check carry them, and the
    # others are checked for count and single writes.
    plan, result, int_llrs = abort_expectations(case, slot, number, rng, regs)
    wseq = gen.write_slot(case, plan, rng, number, number, wseq, regs)
    for index, alloc in enumerate(slot.allocs):
        count = result.results[index].count
        if not started:
            # no transform has started, so nothing but zero-fill reaches memory
            case.zero(alloc.llr_base, count)
            case.exact(alloc.report_addr, lay.pack_words((slot.slot_id | (index << 16) | (lay.RS_ABORTED << 24),)))
            extra.aborted_flags(case, alloc)
            case.exact(alloc.report_addr + 0x08, lay.pack_words((count, count)))
            continue
        if full_check:
            extra.either_value_or_zero(case, alloc.llr_base, int_llrs[index])
        # A report written before the deadline keeps reason 0, so the reason byte may be 0 or 32.
        case.exact(alloc.report_addr, lay.pack_words((slot.slot_id | (index << 16),))[:3])
        case.expect.append(f"E T {alloc.report_addr + 3:x} {lay.RS_ABORTED // 2} {lay.RS_ABORTED // 2:02x}")
        extra.aborted_flags(case, alloc, reason_known=False)
        case.exact(alloc.report_addr + 0x08, lay.pack_words((count,)))
    return wseq


def clean_busy_slot(case, slot, number, rng, regs, wseq):
    plan = gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=16.0), check_cqe=False)
    return gen.write_slot(case, plan, rng, number, number, wseq, regs)


def case_tpd_abort(case, rng):
    # Deadlines at several points of the deprecoder's work, then one clean slot.
    regs = extra.slot_regs()
    case.config("LAT 200 200")
    case.config("MAXCYCLES 300000")
    wseq = 0
    slots = len(ABORT_AT) + 1
    for number in range(slots):
        if number == len(ABORT_AT):
            wseq = clean_busy_slot(case, busy_slot(number, 0xD50 + number), number, rng, regs, wseq)
            continue
        slot = busy_slot(number, 0xD50 + number, ABORT_AT[number])
        wseq = aborted_busy_slot(case, slot, number, rng, regs, wseq, ABORT_IN_SLOT[number] >= FIRST_PASS,
                                 number in (5, 9))
    ring_apart(case, slots, SPACING)
    gen.host_finish(case, slots, aborted=len(ABORT_AT))


# A write port ready one cycle in ten keeps each chunk head of the readout waiting for
# about as long as its chunk takes to leave. The deadline falls in the middle of a wait
# of 115 cycles in the readout of the first transform (make tpd-timing).
HEAD_ABORT_AT = FIRST_DOORBELL + 7192


def case_tpd_head_abort(case, rng):
    regs = extra.slot_regs()
    case.config("LAT 200 200")
    case.config("WREADY 10")
    case.config("MAXCYCLES 400000")
    wseq = aborted_busy_slot(case, busy_slot(0, 0xD90, HEAD_ABORT_AT), 0, rng, regs, 0, True, True)
    clean_busy_slot(case, busy_slot(1, 0xD91), 1, rng, regs, wseq)
    ring_apart(case, 2, SPACING)
    gen.host_finish(case, 2, aborted=1)


def case_tpd_resets(case, rng):
    # A soft and then a hard reset while the deprecoder runs its passes, each followed by
    # the doorbell again. The expectations are those of one clean run.
    regs = extra.slot_regs()
    case.config("LAT 200 200")
    case.config("MAXCYCLES 200000")
    gen.write_slot(case, gen.SlotPlan(busy_slot(0, 0xD60), 0, chan.SlotConfig(snr_db=16.0)), rng, 0, 0, 0, regs)
    program(case)
    case.reg_write("RING_HEAD", 1)
    case.host.append(f"H DELAY {RESET_DELAY}")
    case.host.append("H SOFT_RESET")
    case.reg_write("RING_HEAD", 1)
    case.host.append(f"H DELAY {RESET_DELAY + 100}")
    case.host.append("H HARD_RESET")
    extra._program(case)
    case.reg_write("RING_HEAD", 1)
    gen.host_finish(case, 1)


CASES = {
    "completion_order": case_completion_order,
    "zf_wait": case_zf_wait,
    "zf_wait_gaps": case_zf_wait_gaps,
    "abort_flags": case_abort_flags,
    "tpd_lengths": case_tpd_lengths,
    "tpd_faults": case_tpd_faults,
    "tpd_mixed_updates": case_tpd_mixed_updates,
    "tpd_abort": case_tpd_abort,
    "tpd_head_abort": case_tpd_head_abort,
    "tp_limits": case_tp_limits,
    "tpd_resets": case_tpd_resets,
}

SIZES = {"tp_limits": WIDE}

# The slots of tpd_abort without deadlines, to place ABORT_AT and RESET_DELAY again when the
# deprecoder's timing changes
CALIBRATION = {
    "tpd_timing": case_tpd_timing,
}


# DEPRECODER STATES FROM A MONITORED RUN
STATE_NAMES = {"I": "store write", "P": "pass", "R": "readout", "H": "head waits", "D": "item waits"}


def read_timing(path):
    offset, doorbells, events = 0, [], []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words[:1] == ["TPD_OFFSET"]:
                offset = int(words[1])
            elif words[:1] == ["DOORBELL"]:
                doorbells.append(int(words[1]))
            elif words[:1] == ["TPD"]:
                events.append((int(words[1]), words[2]))
    return [cycle - offset for cycle in doorbells], events


def state_at(events, cycle):
    flags = "------"
    for start, value in events:
        if start > cycle:
            break
        flags = value
    return flags


def describe(flags):
    named = [name for letter, name in STATE_NAMES.items() if letter in flags]
    if named:
        return ", ".join(named)
    return "between steps" if "B" in flags else "idle"


def timing_report(path, deadlines):
    # Per slot: input start after the doorbell, then each transform's passes, readout and
    # longest head wait, counted from the input start.
    doorbells, events = read_timing(path)
    for number, doorbell in enumerate(doorbells):
        end = doorbells[number + 1] if number + 1 < len(doorbells) else events[-1][0] + 1
        own = [(cycle - doorbell, flags) for cycle, flags in events if doorbell <= cycle < end]
        busy = [cycle for cycle, flags in own if "B" in flags]
        if not busy:
            continue
        start = busy[0]
        spans, current = [], None
        for (cycle, flags), (following, _) in zip(own, own[1:] + [(end - doorbell, "")]):
            kind = "pass" if "P" in flags else ("readout" if set("RDH") & set(flags) else None)
            if kind is None:
                continue
            if current and current[0] == kind and cycle - current[2] < 40:
                current[2] = following
                if "H" in flags:
                    current[3] = max(current[3], following - cycle)
            else:
                current = [kind, cycle, following, following - cycle if "H" in flags else 0]
                spans.append(current)
        text = " ".join(f"{kind} {first - start}-{last - start}" + (f" (head wait up to {wait})" if wait else "")
                        for kind, first, last, wait in spans)
        print(f"slot {number}: doorbell at {doorbell}, input from {start}: {text}")
    for number, deadline in enumerate(deadlines):
        if deadline:
            print(f"slot {number}: deadline {deadline}, {describe(state_at(events, deadline))} "
                  f"(then {describe(state_at(events, deadline + 3))} three cycles later)")


def generated_header(name):
    return f"# generated by cov/make_cases.py {name}\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="cases to write, all by default")
    parser.add_argument("--out", default=CASE_DIR)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timing", metavar="LOG", help="print the deprecoder states of a run with cov/tpd_timing.sv")
    args = parser.parse_args()
    if args.timing:
        deadlines = {"tpd_abort": ABORT_AT, "tpd_head_abort": (HEAD_ABORT_AT,)}
        timing_report(args.timing, deadlines.get(args.names[0], ()) if args.names else ())
        return 0
    for name in args.names or sorted(CASES):
        case = gen.Case(SIZES.get(name, lay.SMALL), args.seed)
        {**CASES, **CALIBRATION}[name](case, np.random.default_rng(args.seed))
        path = os.path.join(args.out, f"cov_{name}.txt")
        with open(path, "w") as handle:
            handle.write(generated_header(name) + case.text())
        print(f"{path}: {len(case.lines) + len(case.host) + len(case.expect)} records")
    return 0


if __name__ == "__main__":
    sys.exit(main())
