#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cm_channel as chan  # noqa: E402
import cm_float as flt  # noqa: E402
import cm_int as ci  # noqa: E402
import cm_interference as itf  # noqa: E402
import cm_irc as irc  # noqa: E402
import cm_irc_accuracy  # noqa: E402
import cm_layout as lay  # noqa: E402
import cm_scenarios_extra  # noqa: E402
import cm_scenarios_report  # noqa: E402
import cm_scenarios_review  # noqa: E402
import cm_scenarios_deadline  # noqa: E402
import cm_scenarios_prod  # noqa: E402
import cm_scenarios_reset  # noqa: E402
import cm_scenarios_guard  # noqa: E402
import cm_scenarios_irc  # noqa: E402
import cm_scenarios_limits  # noqa: E402
import cm_scenarios_order  # noqa: E402
import cm_scenarios_page  # noqa: E402
import cm_scenarios_power  # noqa: E402
import cm_scenarios_stress  # noqa: E402
import cm_scenarios_tail  # noqa: E402
import cm_scenarios_two_layers  # noqa: E402
import wpath_vectors  # noqa: E402

RING_BASE = 0x0010_0000
CQ_BASE = 0x0018_0000
HEALTH_BASE = 0x001C_0000
SLOT_STRIDE = 0x1000_0000  # each slot of a case gets its own input and output area
SAMPLE_OFFSET = 0x0000_0000
EXPONENT_OFFSET = 0x0800_0000
ESTIMATE_OFFSET = 0x0A00_0000
RESIDUAL_OFFSET = 0x0B00_0000
LLR_OFFSET = 0x0C00_0000
REPORT_OFFSET = 0x0F80_0000
ALLOC_LLR_STRIDE = 0x0020_0000
DATA_BASE = 0x1_0000_0000
RECORD_MAX = 256


class Case:
    def __init__(self, params, seed):
        self.params = params
        self.seed = seed
        self.lines = [f"P {params.layers} {params.antennas} {params.prbs} {params.allocs}",
                      f"C SEED {seed}"]
        self.writes = []
        self.host = []
        self.expect = []

    def comment(self, text):
        self.lines.append("# " + text)

    def config(self, text):
        self.lines.append("C " + text)

    def mem(self, addr, data):
        for start in range(0, len(data), RECORD_MAX):
            self.lines.append(f"M {addr + start:x} {bytes(data[start:start + RECORD_MAX]).hex()}")

    def fault(self, text):
        self.lines.append("F " + text)

    def reg_write(self, name, value):
        self.host.append(f"H W {lay.REG[name]:03x} {value & 0xFFFFFFFF:x}")

    def reg_read(self, name, value, mask=0xFFFFFFFF):
        self.host.append(f"H R {lay.REG[name]:03x} {value & mask:x} {mask:x}")

    def exact(self, addr, data):
        for start in range(0, len(data), RECORD_MAX):
            self.expect.append(f"E B {addr + start:x} {bytes(data[start:start + RECORD_MAX]).hex()}")

    def masked(self, addr, data, mask):
        self.expect.append(f"E M {addr:x} {bytes(data).hex()} {bytes(mask).hex()}")

    def written(self, addr, length):
        if length:
            self.expect.append(f"E W {addr:x} {length}")

    def hits(self, port, addr, count):
        """Read bursts that must hit the read fault at addr."""
        self.expect.append(f"E HITS {port} {addr:x} {count}")

    def zero(self, addr, length):
        if length:
            self.expect.append(f"E Z {addr:x} {length}")

    def text(self):
        return "\n".join(self.lines + self.host + ["H END"] + self.expect) + "\n"


# SLOT PLACEMENT
def slot_area(number):
    return DATA_BASE + number * SLOT_STRIDE


def place_slot(slot, number):
    area = slot_area(number)
    slot.sample_base = area + SAMPLE_OFFSET
    slot.exponent_base = area + EXPONENT_OFFSET
    slot.estimate_base = area + ESTIMATE_OFFSET
    slot.health_address = HEALTH_BASE + 8 * number
    if slot.irc and not slot.residual_base:
        slot.residual_base = area + RESIDUAL_OFFSET


def alloc_at(number, index, p0, nprb, layers, mod, bitmap, tp=False, **fields):
    area = slot_area(number)
    alloc = lay.Alloc(p0=p0, nprb=nprb, layers=list(layers), mod=mod, bitmap=bitmap, tp=tp,
                      llr_base=area + LLR_OFFSET + index * ALLOC_LLR_STRIDE,
                      report_addr=area + REPORT_OFFSET + index * lay.REPORT_BYTES)
    for key, value in fields.items():
        setattr(alloc, key, value)
    return alloc


def bitmap_of(symbols):
    value = 0
    for symbol in symbols:
        value |= 1 << symbol
    return value


DATA13 = bitmap_of(s for s in range(14) if s != 2)


# SLOT WRITER
class SlotPlan:
    def __init__(self, slot, number, cfg=None, health=0, erased=(), faults=(), check_llr=True,
                 check_report=True, check_cqe=True, desc_error=False, health_error=False, interference=None,
                 fallback=(), check=None):
        self.slot = slot
        self.number = number
        self.cfg = cfg or chan.SlotConfig()
        self.health = health
        self.erased = set(erased)
        self.faults = list(faults)
        self.check_llr = check_llr
        self.check_report = check_report
        self.check_cqe = check_cqe
        self.desc_error = desc_error
        self.health_error = health_error  # the mask in memory is never delivered
        self.interference = interference  # cm_interference.SlotInterference of an IRC slot
        self.fallback = set(fallback)  # PRBs whose residual read fails
        self.check = check  # check(inputs, result, llrs, stats, builder) raises when the draw misses the scenario


def write_slot(case, plan, rng, ring_index, cq_index, wseq_base, cfg_regs):
    params, slot = case.params, plan.slot
    place_slot(slot, plan.number)
    result = lay.validate(slot, params, plan.desc_error)
    case.comment(f"slot {slot.slot_id}: status {result.status}, classes "
                 + " ".join(f"{r.cls}:{r.reason}" for r in result.results))
    case.mem(lay.ring_entry_address(RING_BASE, ring_index, 16, lay.DESC_BYTES), lay.encode_descriptor(slot, params))
    case.mem(slot.health_address, plan.health.to_bytes(8, "little"))
    health = 0 if plan.health_error else plan.health
    for text in plan.faults:
        case.fault(text)

    commands = lay.prb_schedule(slot, result, wseq_base) if not result.refused else []
    front = estimates = inputs = None
    prb_flags = {}
    floored_prbs = set()
    interference = plan.interference
    if slot.irc and interference is None:
        interference = itf.SlotInterference(params, itf.InterferenceConfig(rank=0))
    if commands and not result.header_fault:
        front, estimates, signal = chan.synthesize(params, slot, result, plan.cfg, rng, interference)
        for cmd in commands:
            for symbol in lay.data_symbols(cmd.sym_map):
                case.mem(lay.sample_address(params, slot.sample_base, symbol, cmd.prb, 0, 0),
                         front.sample_bytes(symbol, cmd.prb))
                case.mem(lay.exponent_address(params, slot.exponent_base, symbol, cmd.prb),
                         front.exponent_bytes(symbol, cmd.prb))
            for update in range(2):
                if (cmd.upd_mask >> update) & 1:
                    est = estimates[update][cmd.prb]
                    case.mem(lay.estimate_address(params, slot.estimate_base, update, cmd.prb), est.record())
                    if np.any(est.floored(cfg_regs["noise_floor"])):
                        floored_prbs.add((update, cmd.prb))
        write_residuals(case, plan, commands, interference)
        inputs = flt.SlotInputs(params, slot, front, estimates, health, cfg_regs, plan.erased)
        builder = None
        if interference is not None:
            builder = irc.set_builder(interference.residuals, slot.k_max, slot.gamma, plan.fallback)
        int_llrs, stats, _, prb_flags = ci.run_slot(inputs, result, cfg_regs["burst_thresh"],
                                                    cfg_regs["evm_thresh"], builder=builder)
        if plan.check is not None:
            plan.check(inputs, result, int_llrs, stats, builder)

    # expected LLRs and zero ranges
    erased_total = 0
    any_zfill = any(r.cls == lay.ZFILL for r in result.results)
    any_malformed = any(r.cls == lay.MALFORMED for r in result.results)
    any_dropped = any_fallback = False
    for index, (alloc, res) in enumerate(zip(slot.allocs, result.results)):
        if result.refused:
            break
        if alloc.report_addr % 64:
            # no report at an unaligned address, and no LLR either, as the allocation is malformed
            continue
        case.written(alloc.report_addr, lay.REPORT_BYTES)
        if res.cls == lay.MALFORMED:
            if plan.check_report:
                case.exact(alloc.report_addr, lay.pack_words(lay.report_header_words(
                    slot.slot_id, index, res.reason, lay.RF_MALFORMED, 0, 0)))
            continue
        case.written(alloc.llr_base, res.count)
        if res.cls == lay.ZFILL:
            case.zero(alloc.llr_base, res.count)
            if plan.check_report:
                case.exact(alloc.report_addr, lay.pack_words(lay.report_header_words(
                    slot.slot_id, index, res.reason, lay.RF_ZFILL, res.count, res.count)))
            continue
        qm = lay.QM[alloc.mod]
        symbols = lay.data_symbols(alloc.bitmap)
        prbs = range(alloc.p0, alloc.p0 + alloc.nprb)
        erased_here = [p for p in prbs if p in plan.erased]
        st = stats[index]
        any_dropped |= st.drop != 0
        for j, symbol in enumerate(symbols):
            if alloc.tp:
                start = lay.chunk_address(alloc, j)
                size = lay.chunk_bytes(alloc)
                if plan.check_llr:
                    case.exact(start, [int(v) & 0xFF for v in
                                       int_llrs[index][start - alloc.llr_base:start - alloc.llr_base + size]])
                continue
            for p in prbs:
                start = lay.chunk_address(alloc, j, p)
                size = lay.chunk_bytes(alloc)
                if p in plan.erased:
                    case.zero(start, size)
                elif plan.check_llr:
                    case.exact(start, [int(v) & 0xFF for v in
                                       int_llrs[index][start - alloc.llr_base:start - alloc.llr_base + size]])
        if plan.check_report:
            clip = dead = nfloor = 0
            for p in prbs:
                if p in prb_flags:
                    clip |= prb_flags[p][0]
                    dead |= prb_flags[p][1]
                    nfloor |= prb_flags[p][2]
            irc_flags, irc_upper = st.irc_fields()
            flags = (lay.RF_ERASED if erased_here else 0) | (st.drop << lay.RF_DROP_LO) | (
                lay.RF_NFLOOR if nfloor else 0) | (lay.RF_POWER_BURST if st.power else 0) | (
                lay.RF_DIST_BURST if st.distance else 0) | irc_flags
            any_fallback |= st.fallback != 0
            forced = sum(st.zero)
            words = lay.report_header_words(slot.slot_id, index, res.reason, flags, res.count, forced)
            words += (st.power, len(erased_here), 0, st.distance)
            case.exact(alloc.report_addr, lay.pack_words(words))
            sinr, mu = st.report_fields()
            mu = [value | (upper << 16) for value, upper in zip(mu, irc_upper)]
            case.exact(alloc.report_addr + 0x20, lay.pack_words(sinr + mu + st.sat + st.zero))
            case.exact(alloc.report_addr + 0x60, lay.pack_words((health, health >> 32, clip, clip >> 32,
                                                                 dead, dead >> 32, nfloor, nfloor >> 32)))
    erased_total = len({cmd.prb for cmd in commands} & plan.erased)

    # completion entry
    cq_addr = lay.ring_entry_address(CQ_BASE, cq_index, 16, lay.CQE_BYTES)
    case.written(cq_addr, lay.CQE_BYTES)
    if plan.check_cqe:
        flags = (lay.CF_ERASED if erased_total or plan.health_error else 0) | (lay.CF_ZFILL if any_zfill else 0) | (
            lay.CF_MALFORMED if any_malformed else 0) | (lay.CF_DROPPED if any_dropped else 0) | (
            lay.CF_FALLBACK if any_fallback else 0)
        nalloc = slot.nalloc
        if result.refused:
            flags = 0
        words = (lay.cqe_word0(slot.slot_id, result.status, nalloc), ring_index & 0xFFFF, flags, 0, erased_total)
        if result.status == lay.ST_DESC_ERR:
            # the slot id and allocation count of an unreadable descriptor hold no meaning
            case.exact(cq_addr + 2, lay.pack_words(words)[2:3])
            case.exact(cq_addr + 4, lay.pack_words(words)[4:])
        else:
            case.exact(cq_addr, lay.pack_words(words))
        case.exact(cq_addr + 0x1C, bytes(4))
    used_sets = sum(lay.popcount(cmd.upd_mask) for cmd in commands)
    return (wseq_base + used_sets) & 0xFFFF


def write_residuals(case, plan, commands, interference):
    """Residual records of the PRBs with K_p > 0, and a read fault where a record must not be read.

    A PRB with K_p = 0 of a slot with K_max or gamma set gets SLVERR at its record address, so
    a stray read shows as a fallback or an erased PRB. With residual_base zero this is done
    only below the ring, where the address holds nothing else.
    """
    params, slot = case.params, plan.slot
    if not (slot.k_max or slot.gamma):
        return
    record_bytes = 49 * params.antennas
    for cmd in commands:
        kp = irc.virtual_columns(slot.k_max, slot.gamma, params.layers, lay.popcount(cmd.layer_mask))
        for update in range(2):
            if not (cmd.upd_mask >> update) & 1:
                continue
            address = itf.residual_address(params, slot.residual_base, update, cmd.prb)
            if kp:
                case.mem(address, interference.residuals[update][cmd.prb].record())
            elif slot.residual_base or address + record_bytes <= RING_BASE:
                case.fault(f"SLVERR c {address:x}")
                case.hits("c", address, 0)


def mask_bits(mask):
    return sum(1 << a for a, bit in enumerate(mask) if bit)


DEFAULT_REGS = dict(clip_thresh=0x10, dead_thresh=0x100, noise_floor=1, burst_thresh=0x2000, evm_thresh=0x4000)


def host_start(case, slots, ring_size=16, cq_size=16, regs=None, serialize=False):
    case.reg_read("ID", lay.ID_VALUE)
    case.reg_write("RING_BASE_LO", RING_BASE & 0xFFFFFFFF)
    case.reg_write("RING_BASE_HI", RING_BASE >> 32)
    case.reg_write("RING_SIZE", ring_size)
    case.reg_write("CQ_BASE_LO", CQ_BASE & 0xFFFFFFFF)
    case.reg_write("CQ_BASE_HI", CQ_BASE >> 32)
    case.reg_write("CQ_SIZE", cq_size)
    for name, value in (regs or {}).items():
        case.reg_write(name, value)
    case.reg_write("IRQ_ENABLE", 1)
    case.reg_write("CTRL", 1)
    if not serialize:
        case.reg_write("RING_HEAD", slots)
        return
    # one doorbell per slot, so completion entries land in ring order
    for count in range(1, slots + 1):
        case.reg_write("RING_HEAD", count)
        case.host.append(f"H WAIT_CQ {count}")


def host_finish(case, slots, aborted=0):
    case.host.append(f"H WAIT_CQ {slots}")
    case.reg_read("CQ_TAIL", slots, 0xFFFF)
    case.reg_read("RING_TAIL", slots, 0xFFFF)
    case.reg_read("SLOTS_DONE", slots)
    case.reg_read("SLOTS_ABORTED", aborted)
    case.reg_read("IRQ_STATUS", 1, 1)
    case.reg_write("IRQ_STATUS", 1)
    case.reg_read("IRQ_STATUS", 0, 1)


def build(case, plans, rng, regs=None, aborted=0, serialize=False, ring_size=16, cq_size=16):
    cfg_regs = dict(DEFAULT_REGS)
    register_names = {"clip_thresh": "CLIP_THRESH", "dead_thresh": "DEAD_THRESH", "noise_floor": "NOISE_FLOOR",
                      "burst_thresh": "BURST_THRESH", "evm_thresh": "EVM_THRESH"}
    host_regs = {}
    for key, value in (regs or {}).items():
        if key in cfg_regs:
            cfg_regs[key] = value
            host_regs[register_names[key]] = value
        else:
            host_regs[key] = value
    wseq = 0
    for number, plan in enumerate(plans):
        wseq = write_slot(case, plan, rng, number, number, wseq, cfg_regs)
    host_start(case, len(plans), ring_size=ring_size, cq_size=cq_size, regs=host_regs, serialize=serialize)
    host_finish(case, len(plans), aborted)


# SCENARIOS
def scenario_qpsk_one(case, rng):
    slot = lay.Slot(slot_id=0x51, nupd=1, s0=2, allocs=[alloc_at(0, 0, 1, 2, [0], lay.MOD_QPSK, DATA13)])
    cfg = chan.SlotConfig(snr_db=-3.0)
    case.config("MAXCYCLES 200000")
    build(case, [SlotPlan(slot, 0, cfg)], rng)


def scenario_hdr_fault(case, rng):
    # ALLOCS well-formed allocations with equal update symbols
    allocs = [alloc_at(0, i, i % 6, 1, [i // 6], lay.MOD_QPSK, DATA13) for i in range(case.params.allocs)]
    equal = lay.Slot(slot_id=0x100, nupd=2, s0=7, s1=7, allocs=allocs)
    # update symbols out of order, with one malformed allocation among well-formed ones
    reversed_slot = lay.Slot(slot_id=0x101, nupd=2, s0=11, s1=2, allocs=[
        alloc_at(1, 0, 0, 6, [0, 1], lay.MOD_QAM16, DATA13),
        alloc_at(1, 1, 0, 3, [2], lay.MOD_QAM64, bitmap_of(range(7))),
        alloc_at(1, 2, 5, 3, [3], lay.MOD_QPSK, DATA13),
        alloc_at(1, 3, 3, 3, [2], lay.MOD_PI2BPSK, bitmap_of(range(7, 14)), tp=True),
        alloc_at(1, 4, 2, 1, [3], 7, DATA13),
    ])
    # update count out of range
    bad_count = lay.Slot(slot_id=0x102, nupd=3, s0=2, allocs=[alloc_at(2, 0, 0, 6, [3], lay.MOD_QAM256, DATA13)])
    # allocation count above ALLOCS refuses the whole slot
    too_many = lay.Slot(slot_id=0x103, nupd=1, s0=2, allocs=[alloc_at(3, 0, 0, 1, [0], lay.MOD_QPSK, DATA13)],
                        nalloc=case.params.allocs + 1)
    # every validation class in one valid slot
    classes = lay.Slot(slot_id=0x104, nupd=1, s0=2, allocs=[
        alloc_at(4, 0, 0, 3, [0, 1], lay.MOD_QPSK, DATA13),  # admitted
        alloc_at(4, 1, 4, 3, [0], lay.MOD_QPSK, DATA13),  # malformed: PRB range
        alloc_at(4, 2, 0, 1, [0], lay.MOD_QPSK, DATA13, nu=0),  # malformed: layer count
        alloc_at(4, 3, 0, 1, [4], lay.MOD_QPSK, DATA13),  # malformed: layer index
        alloc_at(4, 4, 0, 1, [2], 5, DATA13),  # malformed: modulation
        alloc_at(4, 5, 0, 1, [2], lay.MOD_QPSK, 0),  # malformed: empty bitmap
        alloc_at(4, 6, 0, 1, [2], lay.MOD_QPSK, 0x3FFF),  # malformed: 14 symbols
        alloc_at(4, 7, 0, 1, [2], lay.MOD_QPSK, DATA13, llr_base=slot_area(4) + LLR_OFFSET + 0x20),  # address
        alloc_at(4, 8, 2, 2, [1], lay.MOD_QPSK, DATA13),  # rejected: layer 1 taken on PRB 2
        alloc_at(4, 9, 3, 1, [2, 2], lay.MOD_QPSK, DATA13),  # rejected: repeated layer
        alloc_at(4, 10, 3, 1, [2, 3], lay.MOD_PI2BPSK, DATA13),  # rejected: pi/2-BPSK with two layers
        alloc_at(4, 11, 4, 1, [2, 3], lay.MOD_QPSK, DATA13, tp=True),  # rejected: TP with two layers
        alloc_at(4, 12, 0, 1, [3], lay.MOD_QPSK, DATA13, tp=True),  # admitted TP, 1 PRB
        alloc_at(4, 13, 3, 1, [3], lay.MOD_QAM16, DATA13),  # admitted
        alloc_at(4, 14, 5, 1, [1], lay.MOD_QAM64, DATA13),  # admitted
    ])
    case.config("MAXCYCLES 400000")
    plans = [SlotPlan(equal, 0), SlotPlan(reversed_slot, 1), SlotPlan(bad_count, 2), SlotPlan(too_many, 3),
             SlotPlan(classes, 4, chan.SlotConfig(snr_db=0.0))]
    # A zero-filled slot can complete after its successor, so the doorbells go one at a time.
    build(case, plans, rng, serialize=True)


def scenario_rd_errors(case, rng):
    params = case.params
    slot = lay.Slot(slot_id=0x200, nupd=1, s0=2, allocs=[
        alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM16, DATA13),
        alloc_at(0, 1, 0, 3, [2], lay.MOD_QPSK, DATA13),
        alloc_at(0, 2, 3, 3, [3], lay.MOD_QAM64, bitmap_of(range(3, 14))),
    ])
    place_slot(slot, 0)
    sample = lambda symbol, prb: lay.sample_address(params, slot.sample_base, symbol, prb, 6, 0)
    exponent = lay.exponent_address(params, slot.exponent_base, 7, 2)
    estimate = lay.estimate_address(params, slot.estimate_base, 0, 3) + 64
    faults = []
    # the even and odd PRB-symbol managers both carry the fault, so the split between them is free
    for manager in "ab":
        faults.append(f"SLVERR {manager} {sample(5, 1):x}")
        faults.append(f"SLVERR {manager} {exponent:x}")
        faults.append(f"HANG {manager} {sample(9, 4):x}")
    faults.append(f"SLVERR c {estimate:x}")
    case.config("MAXCYCLES 400000")
    plan = SlotPlan(slot, 0, chan.SlotConfig(snr_db=8.0), erased={1, 2, 3, 4}, faults=faults)
    build(case, [plan], rng, regs={"RD_TIMEOUT": 0x800})


def mixed_allocs(number):
    return [
        alloc_at(number, 0, 0, 2, [1, 0, 3], lay.MOD_QAM16, bitmap_of(range(3, 14))),
        alloc_at(number, 1, 0, 2, [2], lay.MOD_QAM256, bitmap_of((0, 1))),
        alloc_at(number, 2, 2, 2, [3, 2, 1, 0], lay.MOD_QPSK, bitmap_of(s for s in range(14) if s not in (1, 2))),
        alloc_at(number, 3, 4, 1, [0], lay.MOD_PI2BPSK, bitmap_of(s for s in range(14) if s not in (1, 2))),
        alloc_at(number, 4, 4, 2, [1, 2], lay.MOD_QAM64, bitmap_of(range(1, 14, 2))),
        alloc_at(number, 5, 5, 1, [3], lay.MOD_PI2BPSK, bitmap_of(range(0, 14, 2)), tp=True),
        alloc_at(number, 6, 5, 1, [0], lay.MOD_QAM16, bitmap_of((0, 3, 4, 5))),
    ]


def scenario_mu_mix(case, rng):
    first = lay.Slot(slot_id=0x300, nupd=2, s0=1, s1=2, allocs=mixed_allocs(0))
    second = lay.Slot(slot_id=0x301, nupd=2, s0=2, s1=11, allocs=mixed_allocs(1))
    cfg = chan.SlotConfig(snr_db=22.0)
    case.config("MAXCYCLES 400000")
    build(case, [SlotPlan(first, 0, cfg), SlotPlan(second, 1, cfg)], rng)


def scenario_exp_spread(case, rng):
    slot = lay.Slot(slot_id=0x400, nupd=1, s0=2, allocs=[
        alloc_at(0, 0, 0, 3, [0, 1], lay.MOD_QAM16, DATA13),
        alloc_at(0, 1, 3, 3, [0], lay.MOD_QAM64, DATA13),
        alloc_at(0, 2, 0, 6, [2], lay.MOD_QAM256, DATA13),
        alloc_at(0, 3, 3, 2, [3], lay.MOD_QAM16, DATA13, tp=True),
    ])
    gains = [0.0, 36.0, 12.0, 18.0, 30.0, 6.0]  # dB, about 2, 6 and 1 exponent steps apart
    cfg = chan.SlotConfig(snr_db=26.0, prb_gain_db=lambda p: gains[p])
    case.config("MAXCYCLES 200000")
    build(case, [SlotPlan(slot, 0, cfg)], rng)


def scenario_abort(case, rng):
    first = lay.Slot(slot_id=0x500, nupd=1, s0=2, deadline=2500, allocs=[
        alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM16, DATA13),
        alloc_at(0, 1, 0, 6, [2, 3], lay.MOD_QPSK, DATA13),
    ])
    second = lay.Slot(slot_id=0x501, nupd=1, s0=2, allocs=[
        alloc_at(1, 0, 0, 6, [0, 1], lay.MOD_QAM16, DATA13),
        alloc_at(1, 1, 0, 6, [2, 3], lay.MOD_QPSK, DATA13),
    ])
    place_slot(first, 0)
    estimate = lay.estimate_address(case.params, first.estimate_base, 0, 4) + 64
    case.config("WREADY 50")
    case.config("MAXCYCLES 400000")
    # The abort leaves each LLR byte of the first slot either written or zero, and its
    # completion may follow the second slot's, so only ranges and counts are checked there.
    plans = [SlotPlan(first, 0, chan.SlotConfig(snr_db=10.0), faults=[f"SLVERR c {estimate:x}"],
                      check_llr=False, check_report=False, check_cqe=False),
             SlotPlan(second, 1, chan.SlotConfig(snr_db=10.0), check_cqe=False)]
    for alloc in first.allocs:
        cm_scenarios_extra.aborted_flags(case, alloc, reason_known=False)
    build(case, plans, rng, aborted=1)


def scenario_back_to_back(case, rng):
    plans = []
    mods = [lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256]
    for number in range(10):
        allocs = []
        prb = 0
        index = 0
        while prb < case.params.prbs:
            nprb = int(rng.integers(1, case.params.prbs - prb + 1))
            nu = int(rng.integers(1, 5))
            layers = list(rng.permutation(case.params.layers)[:nu])
            allocs.append(alloc_at(number, index, prb, nprb, layers, mods[int(rng.integers(0, 4))], DATA13))
            prb += nprb
            index += 1
        slot = lay.Slot(slot_id=0x600 + number, nupd=1 + number % 2, s0=2, s1=11, allocs=allocs)
        plans.append(SlotPlan(slot, number, chan.SlotConfig(snr_db=float(rng.uniform(5, 25)))))
    case.config("MAXCYCLES 1000000")
    build(case, plans, rng)


def scenario_fault_scenario(case, rng):
    slot = lay.Slot(slot_id=0x700, nupd=1, s0=2, allocs=[
        alloc_at(0, 0, 0, 6, [0], lay.MOD_QPSK, DATA13),
        alloc_at(0, 1, 0, 6, [1], lay.MOD_QAM16, DATA13),
    ])
    health = (1 << 0) | (1 << 1)
    cfg = chan.SlotConfig(snr_db=12.0, dead_antennas=(2, 3), junk_antennas=(0, 1), clip_antennas=(4, 5), clip_fraction=0.3,
                          burst=(5, lambda p: p % 4 == 0, 20.0))
    plan = SlotPlan(slot, 0, cfg, health=health)
    case.config("MAXCYCLES 200000")
    build(case, [plan], rng)


def scenario_full_load_prod(case, rng):
    mods = [lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QPSK, lay.MOD_QAM256]
    allocs = [alloc_at(0, i, 0, 273, [4 * i + k for k in range(4)], mods[i], DATA13) for i in range(4)]
    slot = lay.Slot(slot_id=0x800, nupd=1, s0=2, allocs=allocs)
    case.config("MAXCYCLES 600000")
    case.expect.append("E CYCLES 190000")
    build(case, [SlotPlan(slot, 0, chan.SlotConfig(snr_db=10.0))], rng)


def scenario_corners(case, rng):
    # identical columns, a zero and a full-scale noise code, then only two live antennas for four layers
    first = lay.Slot(slot_id=0x900, nupd=1, s0=2, allocs=[
        alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM16, DATA13),
        alloc_at(0, 1, 0, 6, [2, 3], lay.MOD_QPSK, DATA13),
    ])
    overrides = {(0, 2, a): 0 for a in range(4)}
    overrides.update({(0, 4, a): 0xFFFF for a in range(8)})
    cfg = chan.SlotConfig(snr_db=25.0, channel="identical", pairs=((0, 1),), noise_code_override=overrides)
    second = lay.Slot(slot_id=0x901, nupd=1, s0=2, allocs=[
        alloc_at(1, 0, 0, 3, [0, 1, 2, 3], lay.MOD_QPSK, DATA13),
        alloc_at(1, 1, 3, 3, [3, 1], lay.MOD_QAM64, DATA13),
    ])
    case.config("MAXCYCLES 400000")
    plans = [SlotPlan(first, 0, cfg), SlotPlan(second, 1, chan.SlotConfig(snr_db=15.0), health=0b11111100)]
    build(case, plans, rng)


SCENARIOS = {
    "corners": (scenario_corners, lay.SMALL),
    "qpsk_one": (scenario_qpsk_one, lay.SMALL),
    "hdr_fault": (scenario_hdr_fault, lay.SMALL),
    "rd_errors": (scenario_rd_errors, lay.SMALL),
    "mu_mix": (scenario_mu_mix, lay.SMALL),
    "exp_spread": (scenario_exp_spread, lay.SMALL),
    "abort": (scenario_abort, lay.SMALL),
    "back_to_back": (scenario_back_to_back, lay.SMALL),
    "fault_scenario": (scenario_fault_scenario, lay.SMALL),
    "full_load_prod": (scenario_full_load_prod, lay.PRODUCTION),
}
SCENARIOS.update(cm_scenarios_extra.SCENARIOS)
SCENARIOS.update(cm_scenarios_report.SCENARIOS)
SCENARIOS.update(cm_scenarios_review.SCENARIOS)
SCENARIOS.update(cm_scenarios_deadline.SCENARIOS)
SCENARIOS.update(cm_scenarios_prod.SCENARIOS)
SCENARIOS.update(cm_scenarios_reset.SCENARIOS)
SCENARIOS.update(cm_scenarios_guard.SCENARIOS)
SCENARIOS.update(cm_scenarios_irc.SCENARIOS)
SCENARIOS.update(cm_irc_accuracy.SCENARIOS)
SCENARIOS.update(cm_scenarios_limits.SCENARIOS)
SCENARIOS.update(cm_scenarios_order.SCENARIOS)
SCENARIOS.update(cm_scenarios_page.SCENARIOS)
SCENARIOS.update(cm_scenarios_power.SCENARIOS)
SCENARIOS.update(cm_scenarios_stress.SCENARIOS)
SCENARIOS.update(cm_scenarios_tail.SCENARIOS)
SCENARIOS.update(cm_scenarios_two_layers.SCENARIOS)

# W path unit bench vectors instead of a top-level case
WPATH = {"wpath_small": lay.SMALL, "wpath_prod": lay.PRODUCTION}


def generate(name, seed=1):
    function, params = SCENARIOS[name]
    case = Case(params, seed)
    function(case, np.random.default_rng(seed))
    return case


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS) + sorted(WPATH))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.scenario in WPATH:
        sets = wpath_vectors.write_vectors(WPATH[args.scenario], np.random.default_rng(args.seed), args.out)
        print(f"{args.scenario}: {len(sets)} W sets written to {args.out}")
        return 0
    case = generate(args.scenario, args.seed)
    with open(args.out, "w") as handle:
        handle.write(case.text())
    print(f"{args.scenario}: {len(case.lines) + len(case.host) + len(case.expect)} records written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
