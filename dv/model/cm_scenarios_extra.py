import copy
import math

import numpy as np

import cm_channel as chan
import cm_float as flt
import cm_int as ci
import cm_layout as lay

SLOT_PERIOD = 200_000
SLOT_TARGET = 190_000
DEADLINE_MARGIN = 1_000  # covers reset, register set-up and the doorbell
SINR_LIMIT_DB = 0.3
ERASE_LLR = 4  # double-model LLR byte at or below one natural-log unit counts as an erasure
CONFIDENT_LLR = 32  # eight natural-log units
RECORD_MAX = 256


class GenerationError(RuntimeError):
    pass


def _gen():
    # imported on use, because gen_case imports this module to fill its scenario table
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise GenerationError(message)


# SLOT PREVIEW
def slot_regs(overrides=None):
    regs = dict(_gen().DEFAULT_REGS)
    regs.update(overrides or {})
    return regs


def preview(case, plan, rng, regs):
    """Inputs of a slot exactly as write_slot will synthesize them from the same generator state.

    write_slot draws the slot from rng before anything else, so a copy of rng taken now
    reproduces its memory image.
    """
    gen = _gen()
    gen.place_slot(plan.slot, plan.number)
    result = lay.validate(plan.slot, case.params)
    front, estimates, signal = chan.synthesize(case.params, plan.slot, result, plan.cfg, copy.deepcopy(rng))
    inputs = flt.SlotInputs(case.params, plan.slot, front, estimates, plan.health, regs, plan.erased)
    return inputs, result, signal


# PER PRB-SYMBOL FLAGS
class SymbolFlags:
    def __init__(self, power, fired, deweighted, live, layers):
        self.power = power
        self.fired = fired
        self.deweighted = deweighted
        self.live = live
        self.layers = layers

    @property
    def flagged(self):
        return self.power or bool(self.fired)


def symbol_flags(inputs, result, regs):
    """Burst decisions of every PRB-symbol, taken with the integer model's own steps."""
    params, slot = inputs.params, inputs.slot
    na, nl = params.antennas, params.layers
    health = np.array([(inputs.health >> a) & 1 for a in range(na)], bool)
    flags = {}
    for cmd in lay.prb_schedule(slot, result):
        erased = cmd.prb in inputs.erased
        clip = ci.clip_mask(inputs.front, cmd.prb, cmd.sym_map, regs["clip_thresh"], na)
        mods = [slot.allocs[cmd.owner[k]].mod if k in cmd.owner else None for k in range(nl)]
        tp_layers = sum(1 << k for k, owner in cmd.owner.items() if slot.allocs[owner].tp)
        sets = {}
        for update in range(2):
            if (cmd.upd_mask >> update) & 1:
                est = inputs.estimates[update][cmd.prb]
                hset, _, _, wset = ci.w_path(est, cmd.layer_mask, health | clip, mods, regs["dead_thresh"],
                                             regs["noise_floor"], erased)
                sets[update] = (hset, wset)
        for symbol in lay.data_symbols(cmd.sym_map):
            hset, wset = sets[lay.update_of_symbol(slot, symbol)]
            s, sexp = ci.cond_samples(inputs.front.re[symbol, cmd.prb], inputs.front.im[symbol, cmd.prb],
                                      inputs.front.exp[symbol, cmd.prb], hset)
            with_data = [k for k, owner in cmd.owner.items() if (slot.allocs[owner].bitmap >> symbol) & 1]
            x = ci.combine(wset, s, sexp, tp_layers)
            sym_erased = erased or wset.erased
            power = not sym_erased and ci.power_burst(s, sexp, ci.expected_power(hset, with_data),
                                                      regs["burst_thresh"])
            fired, live_layers = set(), []
            for layer in with_data:
                alloc = slot.allocs[cmd.owner[layer]]
                if alloc.tp or sym_erased or (wset.drop >> layer) & 1:
                    continue
                live_layers.append(layer)
                if ci.distance_burst(x[:, layer], alloc.mod, np.arange(12), wset.llr_mult[layer],
                                     wset.llr_shift[layer], regs["evm_thresh"]):
                    fired.add(layer)
            deweighted = set(live_layers) if power else set(fired)
            flags[(symbol, cmd.prb)] = SymbolFlags(power, fired, deweighted, int(hset.live.sum()), live_layers)
    return flags


# SINR AGAINST THE DOUBLE MODEL
def sinr_gaps(sets):
    """(prb, update, layer, dropped, gap in dB) of every active layer of every integer W set.

    The double model gets the integer set's whitened channel and the loading that the
    pivot guard actually applied, as the solve numerics define the comparison.
    """
    gaps = []
    for prb, update, hset, wset in sets:
        if wset.erased:
            continue
        active = [k for k in range(len(hset.dexp)) if (hset.layer_mask >> k) & 1]
        load = np.array([wset.load[k] * 2.0 ** (2 * hset.dexp[k] - 22) for k in active])
        hw = ci.whitened_value(hset)[:, active]
        _, _, sinr, _ = flt.mmse(hw, load)
        for column, k in enumerate(active):
            got = ci.sinr_value(max(wset.sinr[k], 1))
            gaps.append((prb, update, k, bool((wset.drop >> k) & 1), 10 * math.log10(got / max(sinr[column], 1e-12))))
    return gaps


def confident_where_erased(int_llrs, double_llrs):
    """Positions where the integer model is confident and the double model erases."""
    bad = {}
    for index, values in int_llrs.items():
        erase = np.abs(double_llrs[index]) <= ERASE_LLR
        hits = np.flatnonzero(erase & (np.abs(values) > CONFIDENT_LLR))
        if hits.size:
            bad[index] = hits
    return bad


# SCENARIOS
def scenario_burst_high_snr(case, rng, prbs=8):
    gen = _gen()
    allocs = [gen.alloc_at(0, i, 0, prbs, [4 * i + k for k in range(4)], lay.MOD_QAM256, gen.DATA13)
              for i in range(4)]
    slot = lay.Slot(slot_id=0xA00, nupd=1, s0=2, allocs=allocs)
    cfg = chan.SlotConfig(snr_db=30.0, burst=(5, lambda p: p % 4 == 0, 20.0))
    plan = gen.SlotPlan(slot, 0, cfg)
    regs = slot_regs()
    inputs, result, signal = preview(case, plan, rng, regs)
    flags = symbol_flags(inputs, result, regs)
    bursts = signal.burst_keys
    _require(bursts, "burst_high_snr: no burst was placed")
    missed = sorted(key for key in bursts if not flags[key].flagged)
    _require(not missed, f"burst_high_snr: bursts not flagged by the integer model at (symbol, prb) {missed}")
    partial = sorted(key for key in bursts if flags[key].deweighted != set(flags[key].layers))
    _require(not partial, f"burst_high_snr: burst PRB-symbols with layers left at full weight {partial}")
    false = sorted(key for key, flag in flags.items() if key not in bursts and flag.flagged)
    _require(not false, f"burst_high_snr: clean PRB-symbols flagged {false}")
    power = sum(flags[key].power for key in bursts)
    case.comment(f"{len(bursts)} bursts, {power} caught by the power check, "
                 f"{len(bursts) - power} by the distance check alone")
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


def scenario_identical_columns(case, rng):
    gen = _gen()
    slot = lay.Slot(slot_id=0xA10, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 2, 0, 6, [2, 3], lay.MOD_QPSK, gen.DATA13),
    ])
    # Every pivot of G + diag(load) is at least its loading, so identical columns alone
    # need not trip the pivot guard. The drop flags and loading come from the model either way.
    cfg = chan.SlotConfig(snr_db=30.0, channel="identical", pairs=((0, 1),))
    plan = gen.SlotPlan(slot, 0, cfg)
    regs = slot_regs()
    inputs, result, _ = preview(case, plan, rng, regs)
    sets = []
    int_llrs, _, _, _ = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"], keep=sets)
    gaps = sinr_gaps(sets)
    worst = max((abs(g[4]) for g in gaps if not g[3]), default=0.0)
    _require(worst < SINR_LIMIT_DB, f"identical_columns: integer SINR is {worst:.3f} dB from the double model")
    double_llrs, _, _ = flt.run_slot(inputs, result)
    bad = confident_where_erased(int_llrs, double_llrs)
    _require(not bad, "identical_columns: confident integer LLRs where the double model erases, "
             + ", ".join(f"allocation {i}: {len(v)}" for i, v in bad.items()))
    dropped = sorted({g[2] for g in gaps if g[3]})
    case.comment(f"guard passes {sorted({w.passes for *_, w in sets})}, dropped layers {dropped}, "
                 f"largest SINR gap {worst:.3f} dB")
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


def scenario_few_antennas(case, rng):
    # antennas 0 to 2 in the health mask and 3 and 4 dead leave three live antennas for four
    # layers on every PRB, and the zero estimate of PRB 4 leaves none there
    gen = _gen()
    slot = lay.Slot(slot_id=0xA20, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 0, 3, [2, 3], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 2, 3, 3, [3, 2], lay.MOD_QAM64, gen.DATA13),
    ])
    cfg = chan.SlotConfig(snr_db=20.0, dead_antennas=(3, 4), degenerate={(0, 4): "zero"})
    plan = gen.SlotPlan(slot, 0, cfg, health=0b111)
    regs = slot_regs()
    inputs, result, _ = preview(case, plan, rng, regs)
    flags = symbol_flags(inputs, result, regs)
    live = {prb: flag.live for (_, prb), flag in flags.items()}
    _require(all(count < case.params.layers for count in live.values()),
             f"few_antennas: live antennas per PRB {live} not below the layer count")
    _require(live[4] == 0, "few_antennas: PRB 4 kept live antennas")
    _, _, _, prb_flags = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"])
    _require(all(prb_flags[p][1] & 0b11000 == 0b11000 for p in prb_flags),
             "few_antennas: dead antennas 3 and 4 not flagged on every PRB")
    case.comment(f"live antennas per PRB {live}")
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


def scenario_back_to_back_prod(case, rng, slots=10, prbs=273):
    """Back-to-back production slots rung at once, each with its deadline one slot period
    after the previous one. The period and the cycle target scale with the PRBs per slot."""
    gen = _gen()
    period = math.ceil(SLOT_PERIOD * prbs / 273)
    mods = [lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QPSK, lay.MOD_QAM256]
    plans = []
    for number in range(slots):
        allocs = [gen.alloc_at(number, i, 0, prbs, [4 * i + k for k in range(4)], mods[(i + number) % 4],
                               gen.DATA13) for i in range(4)]
        slot = lay.Slot(slot_id=0xB00 + number, nupd=1 + number % 2, s0=2, s1=11,
                        deadline=DEADLINE_MARGIN + (number + 1) * period, allocs=allocs)
        plans.append(gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=float(rng.uniform(5, 25)))))
    case.comment(f"{slots} slots of {prbs} PRBs, slot period {period} cycles")
    case.config(f"MAXCYCLES {slots * period + 100_000}")
    case.expect.append(f"E CYCLES {math.ceil(slots * SLOT_TARGET * prbs / 273)}")
    gen.build(case, plans, rng)


def scenario_back_to_back_prod_short(case, rng):
    scenario_back_to_back_prod(case, rng, slots=3, prbs=64)


def _program(case, ring_size=16, cq_size=16):
    gen = _gen()
    case.reg_write("RING_BASE_LO", gen.RING_BASE & 0xFFFFFFFF)
    case.reg_write("RING_BASE_HI", gen.RING_BASE >> 32)
    case.reg_write("RING_SIZE", ring_size)
    case.reg_write("CQ_BASE_LO", gen.CQ_BASE & 0xFFFFFFFF)
    case.reg_write("CQ_BASE_HI", gen.CQ_BASE >> 32)
    case.reg_write("CQ_SIZE", cq_size)
    case.reg_write("IRQ_ENABLE", 1)
    case.reg_write("CTRL", 1)


def scenario_exact_resets(case, rng):
    # A soft reset and then a hard reset while the slot is writing, each followed by the
    # doorbell again. The expectations are those of one clean run, so a stale beat that
    # lands after either reset shows as a wrong byte or a double write.
    gen = _gen()
    slot = lay.Slot(slot_id=0xA30, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1, 2, 3], lay.MOD_QAM256, gen.DATA13)])
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=25.0))
    case.config("LAT 300 400")
    case.config("WREADY 30")
    case.config("MAXCYCLES 600000")
    gen.write_slot(case, plan, rng, 0, 0, 0, slot_regs())
    case.reg_read("ID", lay.ID_VALUE)
    _program(case)
    case.reg_write("RING_HEAD", 1)
    case.host.append("H DELAY 4000")
    case.host.append("H SOFT_RESET")
    case.reg_write("RING_HEAD", 1)
    case.host.append("H DELAY 4000")
    case.host.append("H HARD_RESET")
    _program(case)
    case.reg_write("RING_HEAD", 1)
    gen.host_finish(case, 1)


def scenario_abort_exact(case, rng):
    # Three slots rung at once. The deadline of the second has passed before it starts, so
    # it is aborted before any PRB is issued and every LLR byte of it is zero. The third
    # slot reuses the first slot's table bank with other layers and addresses.
    gen = _gen()
    first = lay.Slot(slot_id=0xA40, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [2], lay.MOD_QPSK, gen.DATA13)])
    aborted = lay.Slot(slot_id=0xA41, nupd=1, s0=2, deadline=1, allocs=[
        gen.alloc_at(1, 0, 0, 4, [0, 1], lay.MOD_QAM64, gen.DATA13),
        gen.alloc_at(1, 1, 2, 4, [2, 3], lay.MOD_QPSK, gen.DATA13)])
    third = lay.Slot(slot_id=0xA42, nupd=2, s0=2, s1=11, allocs=[
        gen.alloc_at(2, 0, 1, 5, [3], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(2, 1, 0, 3, [1, 0], lay.MOD_QAM16, gen.bitmap_of(range(7, 14)))])
    regs = slot_regs()
    case.config("WREADY 50")
    case.config("MAXCYCLES 400000")
    wseq = gen.write_slot(case, gen.SlotPlan(first, 0, chan.SlotConfig(snr_db=12.0), check_cqe=False), rng, 0, 0, 0,
                          regs)
    write_aborted_slot(case, aborted, 1, 1)
    # completion entries are posted in completion order, which the early abort makes free
    gen.write_slot(case, gen.SlotPlan(third, 2, chan.SlotConfig(snr_db=18.0), check_cqe=False), rng, 2, 2,
                   wseq, regs)
    case.reg_read("ID", lay.ID_VALUE)
    _program(case)
    case.reg_write("RING_HEAD", 3)
    gen.host_finish(case, 3, aborted=1)


def write_aborted_slot(case, slot, number, ring_index):
    """A slot aborted before its first PRB: zero LLRs, reports with reason 32 and the aborted flag alone."""
    gen = _gen()
    params = case.params
    gen.place_slot(slot, number)
    result = lay.validate(slot, params)
    _require(all(r.cls == lay.ACTIVE for r in result.results), "abort_exact: aborted slot must be all admitted")
    case.mem(lay.ring_entry_address(gen.RING_BASE, ring_index, 16, lay.DESC_BYTES),
             lay.encode_descriptor(slot, params))
    health = 0
    case.mem(slot.health_address, health.to_bytes(8, "little"))
    for index, (alloc, res) in enumerate(zip(slot.allocs, result.results)):
        case.written(alloc.llr_base, res.count)
        case.zero(alloc.llr_base, res.count)
        case.written(alloc.report_addr, lay.REPORT_BYTES)
        words = lay.report_header_words(slot.slot_id, index, lay.RS_ABORTED, lay.RF_ABORTED, res.count, res.count)
        case.exact(alloc.report_addr, lay.pack_words(words + (0, 0, 0, 0) + (0,) * 12))
        per_layer = [res.count // alloc.nu if position < alloc.nu else 0 for position in range(4)]
        case.exact(alloc.report_addr + 0x50, lay.pack_words(per_layer))
        case.exact(alloc.report_addr + 0x60, bytes(32))
    cq_addr = lay.ring_entry_address(gen.CQ_BASE, ring_index, 16, lay.CQE_BYTES)
    case.written(cq_addr, lay.CQE_BYTES)


def aborted_flags(case, alloc, reason_known=True):
    """Flags of an admitted allocation's report in an aborted slot: never zero-filled.

    With reason 32 known, the aborted flag is set. A report written before the deadline
    keeps reason 0 and its aborted flag clear, so without the reason only the zero-filled
    flag is checked. The other flags follow whatever PRBs reached the writer.
    """
    if reason_known:
        case.masked(alloc.report_addr + 0x04, [lay.RF_ABORTED], [lay.RF_ABORTED | lay.RF_ZFILL])
    else:
        case.masked(alloc.report_addr + 0x04, [0], [lay.RF_ZFILL])


def either_value_or_zero(case, addr, values):
    """E T records that accept each byte between zero and its model value.

    The case format has no record for "this value or zero", so each byte is checked against
    the midpoint with half its magnitude as tolerance. An odd value lets one LSB past zero
    through as well.
    """
    values = [int(v) for v in values]
    start = 0
    while start < len(values):
        tol = (abs(values[start]) + 1) // 2
        end = start + 1
        while end < len(values) and end - start < RECORD_MAX and (abs(values[end]) + 1) // 2 == tol:
            end += 1
        middle = bytes(int(math.copysign(abs(v) // 2, v)) & 0xFF for v in values[start:end])
        case.expect.append(f"E T {addr + start:x} {tol} {middle.hex()}")
        start = end


def scenario_abort_partial(case, rng):
    # The deadline falls while the first slot's PRBs are in flight. Each of its LLR bytes is
    # then either the model's value or zero, and its reports carry reason 32.
    gen = _gen()
    # 256QAM on four layers keeps the write port busy from about cycle 4,000 to well past
    # the deadline, so part of each range is written before it
    first = lay.Slot(slot_id=0xA50, nupd=1, s0=2, deadline=6000, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM256, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [2, 3], lay.MOD_QAM256, gen.DATA13)])
    second = lay.Slot(slot_id=0xA51, nupd=1, s0=2, allocs=[
        gen.alloc_at(1, 0, 0, 6, [2, 3], lay.MOD_QAM64, gen.DATA13),
        gen.alloc_at(1, 1, 0, 6, [0, 1], lay.MOD_QPSK, gen.DATA13)])
    regs = slot_regs()
    plan = gen.SlotPlan(first, 0, chan.SlotConfig(snr_db=15.0), check_llr=False, check_report=False,
                        check_cqe=False)
    inputs, result, _ = preview(case, plan, rng, regs)
    int_llrs, _, _, _ = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"])
    case.config("WREADY 50")
    case.config("MAXCYCLES 400000")
    wseq = gen.write_slot(case, plan, rng, 0, 0, 0, regs)
    for index, alloc in enumerate(first.allocs):
        either_value_or_zero(case, alloc.llr_base, int_llrs[index])
        count = result.results[index].count
        case.exact(alloc.report_addr, lay.pack_words((first.slot_id | (index << 16) | (lay.RS_ABORTED << 24),)))
        aborted_flags(case, alloc)
        case.exact(alloc.report_addr + 0x08, lay.pack_words((count,)))
    gen.write_slot(case, gen.SlotPlan(second, 1, chan.SlotConfig(snr_db=15.0), check_cqe=False), rng, 1, 1,
                   wseq, regs)
    case.reg_read("ID", lay.ID_VALUE)
    _program(case)
    case.reg_write("RING_HEAD", 2)
    gen.host_finish(case, 2, aborted=1)


# DFT-S-OFDM
def chunk_sinr_gaps(alloc, sets, out):
    """(j, integer SINR, double SINR, gap in dB) of every chunk of one transform-precoded allocation.

    The double model gets each PRB's integer whitened channel and applied loading, forms
    v = mu^2 / SINR per PRB and enters an erased PRB as mu = v = 0.
    """
    by_key = {(prb, update): (hset, wset) for prb, update, hset, wset in sets}
    layer = alloc.layers[0]
    gaps = []
    for chunk in out.chunks:
        mu, var = [], []
        for prb in range(alloc.p0, alloc.p0 + alloc.nprb):
            hset, wset = by_key[(prb, chunk.update)]
            if wset.erased:
                mu.append(0.0)
                var.append(0.0)
                continue
            active = [k for k in range(len(hset.dexp)) if (hset.layer_mask >> k) & 1]
            load = np.array([wset.load[k] * 2.0 ** (2 * hset.dexp[k] - 22) for k in active])
            _, mu_double, sinr_double, _ = flt.mmse(ci.whitened_value(hset)[:, active], load)
            column = active.index(layer)
            mu.append(mu_double[column])
            var.append(mu_double[column] ** 2 / max(sinr_double[column], 1e-300))
        double = flt.chunk_sinr(mu, var)
        got = ci.sinr_value(max(chunk.scalars.sinr, 1))
        gaps.append((chunk.j, got, double, 10 * math.log10(got / max(double, 1e-12))))
    return gaps


def gain_only_sinr(chunk):
    """SINR from mu_avg alone, the value that ignores noise and leakage beyond the gain."""
    mu = chunk.scalars.mu_avg / 65536
    return mu / (1 - mu) if mu < 1 else math.inf


def tp_preview(case, plan, rng, regs):
    inputs, result, signal = preview(case, plan, rng, regs)
    sets, chunks = [], {}
    int_llrs, stats, _, _ = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"], keep=sets,
                                        tp_keep=chunks)
    return inputs, result, signal, sets, chunks, int_llrs, stats


def _require_chunk_sinr(name, alloc, sets, out):
    gaps = chunk_sinr_gaps(alloc, sets, out)
    worst = max(abs(gap[3]) for gap in gaps)
    _require(worst < SINR_LIMIT_DB, f"{name}: chunk SINR {worst:.3f} dB from the double model")
    return gaps, worst


def scenario_tp_read_error(case, rng):
    # SLVERR on a sample read of PRB 3 erases it inside the 2-PRB 16QAM allocation 0, and a
    # burst on symbol 5 of PRB 2 must de-weight that whole chunk
    gen = _gen()
    params = case.params
    slot = lay.Slot(slot_id=0xC00, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 2, 2, [0], lay.MOD_QAM16, gen.DATA13, tp=True),
        gen.alloc_at(0, 1, 0, 2, [0, 3], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 2, 0, 6, [1, 2], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 3, 4, 2, [0, 3], lay.MOD_QAM64, gen.DATA13)])
    gen.place_slot(slot, 0)
    sample = lay.sample_address(params, slot.sample_base, 7, 3, 4, 0)
    faults = [f"SLVERR {manager} {sample:x}" for manager in "ab"]
    cfg = chan.SlotConfig(snr_db=12.0, burst=(5, lambda p: p == 2, 30.0))
    plan = gen.SlotPlan(slot, 0, cfg, erased={3}, faults=faults)
    regs = slot_regs()
    _, _, _, sets, chunks, _, _ = tp_preview(case, plan, rng, regs)
    out = chunks[0]
    _require(not any(c.erased for c in out.chunks), "tp_read_error: a chunk is all erased")
    burst_j = lay.data_symbols(slot.allocs[0].bitmap).index(5)
    flagged = [c.j for c in out.chunks if c.burst]
    _require(flagged == [burst_j], f"tp_read_error: chunks {flagged} de-weighted, want [{burst_j}]")
    gaps, worst = _require_chunk_sinr("tp_read_error", slot.allocs[0], sets, out)
    case.comment(f"PRB 3 erased: mu_avg {out.chunks[0].scalars.mu_avg}, "
                 f"chunk SINR {10 * math.log10(gaps[0][1]):.2f} dB, "
                 f"double model {10 * math.log10(gaps[0][2]):.2f} dB, gain-only "
                 f"{10 * math.log10(gain_only_sinr(out.chunks[0])):.2f} dB, largest gap {worst:.3f} dB; "
                 f"burst chunk {burst_j}")
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


def scenario_tp_two_allocs(case, rng):
    # Two transform-precoded allocations on layer 0, one after the other, beside CP-OFDM
    # layers that span both
    gen = _gen()
    slot = lay.Slot(slot_id=0xC40, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 2, 2, [0], lay.MOD_QAM16, gen.DATA13, tp=True),
        gen.alloc_at(0, 1, 4, 2, [0], lay.MOD_QPSK, gen.DATA13, tp=True),
        gen.alloc_at(0, 2, 0, 6, [1, 2], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 3, 2, 4, [3], lay.MOD_QAM64, gen.DATA13)])
    case.config("MAXCYCLES 200000")
    gen.build(case, [gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=12.0))], rng)


def scenario_dfts_colocated(case, rng, prbs=4, attempts=20, leakage_db=2.0):
    # Identical equal-gain columns in pairs at 40 dB leave the pivot of a pair's second layer
    # within the reciprocal error of its loading on 64 antennas, so the guard fires on some
    # PRBs. At the small size the pivots keep above half the loading and it never fires.
    gen = _gen()
    mods = [lay.MOD_QAM16, lay.MOD_QPSK, lay.MOD_QAM64]
    slot = lay.Slot(slot_id=0xC10, nupd=1, s0=2, allocs=[
        gen.alloc_at(0, 0, 0, prbs, [0], lay.MOD_QPSK, gen.DATA13, tp=True),
        gen.alloc_at(0, 1, 0, prbs, [1], lay.MOD_QPSK, gen.DATA13)] + [
        gen.alloc_at(0, 2 + i, 0, prbs, [2 + 4 * i + k for k in range(4) if 2 + 4 * i + k < 16], mods[i % 3],
                     gen.DATA13) for i in range(4)])
    cfg = chan.SlotConfig(snr_db=40.0, channel="equal_gain", pairs=tuple((k, k + 1) for k in range(0, 16, 2)))
    plan = gen.SlotPlan(slot, 0, cfg)
    regs = slot_regs()

    # draws until the guard raises the co-located layer alone and the leakage matters
    found = None
    for attempt in range(attempts):
        trial = np.random.default_rng((case.seed, attempt))
        _, _, _, sets, chunks, _, _ = tp_preview(case, plan, trial, regs)
        raised = []
        for prb, _, hset, wset in sets:
            load0 = ci.gram(hset)[2]
            if wset.load[1] > load0[1] and wset.load[0] == load0[0] and not wset.guard_drop & 3:
                raised.append((prb, wset.passes))
        out = chunks[0]
        gaps = chunk_sinr_gaps(slot.allocs[0], sets, out)
        worst = max(abs(gap[3]) for gap in gaps)
        excess = 10 * math.log10(gain_only_sinr(out.chunks[0]) / gaps[0][1])
        if raised and worst < SINR_LIMIT_DB and excess >= leakage_db:
            found = attempt
            break
    _require(found is not None, f"dfts_colocated: no draw of {attempts} raised the co-located layer's loading "
             f"with the chunk SINR within {SINR_LIMIT_DB} dB of the double model")
    case.comment(f"draw {found}: loading of layer 1 raised on (PRB, passes) {raised}; chunk SINR "
                 f"{10 * math.log10(gaps[0][1]):.2f} dB, double model {10 * math.log10(gaps[0][2]):.2f} dB, "
                 f"{excess:.2f} dB below the gain-only value, largest gap {worst:.3f} dB")
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], trial)


def scenario_dfts_sizes_prod(case, rng, short_tp=True):
    # A 1-PRB and a 270-PRB transform-precoded allocation on layer 0 beside 15 CP-OFDM
    # layers, so every PRB carries 16 layers. The long allocation holds the slot's last
    # PRB, so its store write ends the combiner's work.
    gen = _gen()
    allocs = [
        gen.alloc_at(0, 0, 0, 1, [0], lay.MOD_PI2BPSK, gen.DATA13, tp=short_tp),
        gen.alloc_at(0, 1, 3, 270, [0], lay.MOD_QAM16, gen.DATA13, tp=True),
        gen.alloc_at(0, 2, 1, 2, [0], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 3, 0, 273, [1, 2, 3, 4], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 4, 0, 273, [5, 6, 7, 8], lay.MOD_QAM16, gen.DATA13),
        gen.alloc_at(0, 5, 0, 273, [9, 10, 11, 12], lay.MOD_QAM64, gen.DATA13),
        gen.alloc_at(0, 6, 0, 273, [13, 14, 15], lay.MOD_QAM256, gen.DATA13)]
    slot = lay.Slot(slot_id=0xC20, nupd=1, s0=2, allocs=allocs)
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=-5.0))
    regs = slot_regs()
    _, result, _, sets, chunks, _, _ = tp_preview(case, plan, rng, regs)
    _require(all(r.cls == lay.ACTIVE for r in result.results), "dfts_sizes_prod: an allocation was not admitted")
    for index in sorted(chunks):
        gaps, worst = _require_chunk_sinr("dfts_sizes_prod", allocs[index], sets, chunks[index])
        case.comment(f"allocation {index}: {allocs[index].nprb} PRBs, chunk SINR {10 * math.log10(gaps[0][1]):.2f} dB, "
                     f"largest gap to the double model {worst:.3f} dB")
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


def scenario_dfts_long_prod(case, rng):
    # the same slot with PRB 0 on CP-OFDM, so the 270-PRB allocation is the only transform,
    # held to the full-load slot target
    case.expect.append(f"E CYCLES {SLOT_TARGET}")
    scenario_dfts_sizes_prod(case, rng, short_tp=False)


SCENARIOS = {
    "tp_read_error": (scenario_tp_read_error, lay.SMALL),
    "tp_two_allocs": (scenario_tp_two_allocs, lay.SMALL),
    "dfts_colocated": (scenario_dfts_colocated, lay.PRODUCTION),
    "dfts_sizes_prod": (scenario_dfts_sizes_prod, lay.PRODUCTION),
    "dfts_long_prod": (scenario_dfts_long_prod, lay.PRODUCTION),
    "burst_high_snr": (scenario_burst_high_snr, lay.PRODUCTION),
    "identical_columns": (scenario_identical_columns, lay.SMALL),
    "few_antennas": (scenario_few_antennas, lay.SMALL),
    "back_to_back_prod_short": (scenario_back_to_back_prod_short, lay.PRODUCTION),
    "back_to_back_prod": (scenario_back_to_back_prod, lay.PRODUCTION),
    "exact_resets": (scenario_exact_resets, lay.SMALL),
    "abort_exact": (scenario_abort_exact, lay.SMALL),
    "abort_partial": (scenario_abort_partial, lay.SMALL),
}
