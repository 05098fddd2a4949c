import copy

import numpy as np

import cm_accuracy as acc
import cm_channel as chan
import cm_float as flt
import cm_int as ci
import cm_layout as lay
import cm_scenarios_extra as extra

FAULT_DEAD = (6, 23, 40, 57)
FAULT_CLIP = (12, 45)
FAULT_CLIP_FRACTION = 0.3
FAULT_BURST_SYMBOL = 5
FAULT_BURST_DB = 20.0
FAULT_MODS = (lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256)
MEASURE_NAMES = {lay.MOD_PI2BPSK: "pi2bpsk", lay.MOD_QPSK: "qpsk", lay.MOD_QAM16: "16qam",
                 lay.MOD_QAM64: "64qam", lay.MOD_QAM256: "256qam"}


def _gen():
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise extra.GenerationError(message)


def _measure(name, text):
    print(f"MEASURE {name} {text}", flush=True)


# ACCURACY SLOT
def _sinr_gaps(sets):
    """Largest |gap| in dB of every non-dropped layer to double MMSE on the set's own
    whitened channel and applied loading, and the number of dropped layers."""
    worst, dropped = 0.0, 0
    for _, _, hset, wset in sets:
        if wset.erased:
            continue
        active = [k for k in range(len(hset.dexp)) if (hset.layer_mask >> k) & 1]
        load = np.array([wset.load[k] * 2.0 ** (2 * hset.dexp[k] - 22) for k in active])
        _, _, sinr, _ = flt.mmse(ci.whitened_value(hset)[:, active], load)
        for column, k in enumerate(active):
            if (wset.drop >> k) & 1:
                dropped += 1
                continue
            gap = acc.sinr_db(wset.sinr[k]) - 10 * np.log10(max(sinr[column], 1e-30))
            worst = max(worst, abs(gap))
    return worst, dropped


def _pooled(slot, errors):
    """ErrorCount per modulation."""
    counts = {}
    for index, (errors_int, errors_double) in errors.items():
        alloc = slot.allocs[index]
        counts.setdefault(alloc.mod, acc.ErrorCount()).add(errors_int, errors_double, acc.prb_groups(alloc))
    return counts


def scenario_accuracy_prod(case, rng, prbs=273, base_db=0.0):
    """One slot of the BER sweep at full size: every modulation near a BER of 1e-2."""
    gen = _gen()
    params = case.params
    slot, cfg = acc.ber_slot(params, prbs, base_db)
    plan = gen.SlotPlan(slot, 0, cfg)
    gen.place_slot(slot, 0)
    sets = []
    errors, _ = acc.slot_errors(params, slot, cfg, copy.deepcopy(rng), keep=sets)
    worst, dropped = _sinr_gaps(sets)
    _require(worst < acc.SINR_LIMIT_DB, f"accuracy_prod: integer SINR {worst:.3f} dB from double MMSE")
    _require(dropped == 0, f"accuracy_prod: {dropped} layers dropped")
    counts = _pooled(slot, errors)
    misses = acc.ber_misses({base_db: counts})
    for base_line in _ber_lines(base_db, counts):
        case.comment(base_line)
    _measure("accuracy_sinr_gap_db", f"{worst:.4f} over {len(sets)} W sets")
    for mod, count in sorted(counts.items()):
        _measure(f"ber_{MEASURE_NAMES[mod]}",
                 f"{count.ber_int:.4e} against {count.ber_double:.4e}, {100 * count.relative():+.3f}% "
                 f"+-{100 * count.spread():.3f}%, {count.bits} bits")
    _require(not misses, "accuracy_prod: " + "; ".join(misses))
    case.config("MAXCYCLES 600000")
    gen.build(case, [plan], rng)


def _ber_lines(base_db, counts):
    for mod, count in sorted(counts.items()):
        yield (f"base {base_db:+.1f} dB, {acc.MOD_NAMES[mod]}: BER {count.ber_int:.4e} integer, "
               f"{count.ber_double:.4e} double, {100 * count.relative():+.3f}% +-{100 * count.spread():.3f}%, "
               f"{count.bits} bits")


# FAULT SLOT
def fault_slot(params, prbs, base_db):
    gen = _gen()
    offsets = {mod: offset for mod, _, offset in acc.BER_GROUPS}
    allocs = [gen.alloc_at(0, i, 0, prbs, [4 * i + k for k in range(4)], mod, gen.DATA13)
              for i, mod in enumerate(FAULT_MODS)]
    slot = lay.Slot(slot_id=0xD40, nupd=1, s0=2, allocs=allocs)
    cfg = chan.SlotConfig(snr_db=float(base_db), layer_gain_db=lambda k: offsets[FAULT_MODS[k // 4]],
                          dead_antennas=FAULT_DEAD, clip_antennas=FAULT_CLIP, clip_fraction=FAULT_CLIP_FRACTION,
                          burst=(FAULT_BURST_SYMBOL, lambda p: p % 4 == 0, FAULT_BURST_DB))
    return slot, cfg


def _burst_positions(alloc, keys):
    """LLR positions of an allocation on the burst PRB-symbols."""
    symbols = lay.data_symbols(alloc.bitmap)
    size = lay.chunk_bytes(alloc)
    positions = []
    for symbol, prb in sorted(keys):
        if symbol in symbols and alloc.p0 <= prb < alloc.p0 + alloc.nprb:
            start = lay.chunk_address(alloc, symbols.index(symbol), prb) - alloc.llr_base
            positions.extend(range(start, start + size))
    return np.array(positions, np.int64)


def scenario_fault_prod(case, rng, prbs=273, base_db=0.0):
    """The robustness scenario of the specification at 16 layers by 64 antennas."""
    gen = _gen()
    params = case.params
    slot, cfg = fault_slot(params, prbs, base_db)
    plan = gen.SlotPlan(slot, 0, cfg)
    gen.place_slot(slot, 0)
    regs = extra.slot_regs()
    na = params.antennas
    faulty = set(FAULT_DEAD) | set(FAULT_CLIP)
    known = {p: np.array([a in faulty for a in range(na)]) for p in range(params.prbs)}
    burst_factor = 1 + 10 ** (FAULT_BURST_DB / 10)
    errors, run = acc.slot_errors(params, slot, cfg, copy.deepcopy(rng), known_mask=known,
                                  noise_override=lambda signal: {key: burst_factor for key in signal.burst_keys})
    name = f"fault_prod ({prbs} PRBs)"

    # every fault in the model's report fields
    clip_bits = sum(1 << a for a in FAULT_CLIP)
    dead_bits = sum(1 << a for a in FAULT_DEAD)
    wrong = sorted(p for p, (clip, dead, _) in run["prb_flags"].items() if clip != clip_bits or dead != dead_bits)
    _require(not wrong, f"{name}: PRBs {wrong[:8]} do not flag exactly the clipping and dead antennas")
    bursts = run["signal"].burst_keys
    _require(len(bursts) == (prbs + 3) // 4, f"{name}: {len(bursts)} bursts placed")
    flags = extra.symbol_flags(run["inputs"], run["result"], regs)
    missed = sorted(key for key in bursts if not flags[key].flagged)
    _require(not missed, f"{name}: bursts not flagged at (symbol, PRB) {missed[:8]}")
    false = sorted(key for key, flag in flags.items() if key not in bursts and flag.flagged)
    _require(not false, f"{name}: clean PRB-symbols flagged {false[:8]}")
    partial = sorted(key for key in bursts if flags[key].deweighted != set(flags[key].layers))
    _require(not partial, f"{name}: burst PRB-symbols with layers left at full weight {partial[:8]}")
    for index, alloc in enumerate(slot.allocs):
        st = run["stats"][index]
        inside = [key for key in bursts if alloc.p0 <= key[1] < alloc.p0 + alloc.nprb]
        power = sum(1 for key in inside if flags[key].power)
        _require(st.power == power and st.power + st.distance >= len(inside),
                 f"{name}: allocation {index} counts {st.power} power and {st.distance} distance flags "
                 f"for {len(inside)} bursts")

    # BER of every allocation and of the burst PRB-symbols, against the double model with
    # the faulty antennas and the burst power known
    misses = []
    burst_count = acc.ErrorCount()
    for index, (errors_int, errors_double) in sorted(errors.items()):
        groups = acc.prb_groups(slot.allocs[index])
        count = acc.ErrorCount()
        count.add(errors_int, errors_double, groups)
        positions = _burst_positions(slot.allocs[index], bursts)
        burst_count.add(errors_int[positions], errors_double[positions], groups[positions])
        label = f"allocation {index} ({acc.MOD_NAMES[slot.allocs[index].mod]})"
        _measure(f"fault_ber_alloc{index}", f"{count.ber_int:.4e} against {count.ber_double:.4e}, "
                 f"{100 * count.relative():+.3f}% +-{100 * count.spread():.3f}%, {count.bits} bits")
        case.comment(f"{label}: BER {count.ber_int:.4e} integer, {count.ber_double:.4e} double")
        if not count.judged or count.verdict(acc.FAULT_BER_LIMIT) != "pass":
            misses.append(f"{label}: {count.ber_int:.4e} against {count.ber_double:.4e}, "
                          f"{100 * count.relative():+.2f}% +-{100 * count.spread():.2f}%")
    _measure("fault_ber_bursts", f"{burst_count.ber_int:.4e} against {burst_count.ber_double:.4e}, "
             f"{100 * burst_count.relative():+.3f}% +-{100 * burst_count.spread():.3f}%, {burst_count.bits} bits")
    if burst_count.verdict(acc.FAULT_BER_LIMIT) != "pass":
        misses.append(f"burst PRB-symbols: {burst_count.ber_int:.4e} against {burst_count.ber_double:.4e}, "
                      f"{100 * burst_count.relative():+.2f}% +-{100 * burst_count.spread():.2f}%")
    _measure("fault_bursts", f"{len(bursts)} placed, "
             f"{sum(flags[key].power for key in bursts)} caught by the power check")
    _require(not misses, f"{name}: BER beyond {100 * acc.FAULT_BER_LIMIT:.0f}% of the double model: "
             + "; ".join(misses))
    case.config("MAXCYCLES 600000")
    gen.build(case, [plan], rng)


def scenario_fault_prod_short(case, rng):
    scenario_fault_prod(case, rng, prbs=32, base_db=-3.0)


# FULL-LOAD DFT-S-OFDM SLOT AT 256QAM
def dfts_full_256_slot(tp_p0):
    """Sixteen 256QAM layers on every PRB, layer 0 transform-precoded on 270 PRBs from tp_p0."""
    gen = _gen()
    rest = (0, 3) if tp_p0 == 3 else (270, 3)
    allocs = [gen.alloc_at(0, 0, tp_p0, 270, [0], lay.MOD_QAM256, gen.DATA13, tp=True),
              gen.alloc_at(0, 1, rest[0], rest[1], [0], lay.MOD_QAM256, gen.DATA13)]
    groups = ([1, 2, 3, 4], [5, 6, 7, 8], [9, 10, 11, 12], [13, 14, 15])
    allocs += [gen.alloc_at(0, 2 + i, 0, 273, layers, lay.MOD_QAM256, gen.DATA13) for i, layers in enumerate(groups)]
    return lay.Slot(slot_id=0xD60, nupd=1, s0=2, allocs=allocs)


def scenario_dfts_full_256_prod(case, rng, tp_p0=3):
    """Full-load slot with its 270-PRB DFT-s-OFDM allocation at 256QAM, held to the slot target.

    Reads come 150 to 400 cycles after their AR with arready high, and the write port has
    awready high, wready 90% and B 1 to 40 cycles after the burst.
    """
    gen = _gen()
    slot = dfts_full_256_slot(tp_p0)
    cfg = chan.SlotConfig(snr_db=5.0, layer_gain_db=lambda k: 20.0 * k / 15)
    result = lay.validate(slot, case.params)
    _require(all(r.cls == lay.ACTIVE for r in result.results), "dfts_full_256_prod: an allocation was not admitted")
    for text in ("LAT 150 400", "ARREADY 100", "AWREADY 100", "WREADY 90", "BLAT 1 40", "MAXCYCLES 600000"):
        case.config(text)
    case.expect.append(f"E CYCLES {extra.SLOT_TARGET}")
    gen.build(case, [gen.SlotPlan(slot, 0, cfg)], rng)


def scenario_dfts_full_256_low_prod(case, rng):
    scenario_dfts_full_256_prod(case, rng, tp_p0=0)


SCENARIOS = {
    "dfts_full_256_prod": (scenario_dfts_full_256_prod, lay.PRODUCTION),
    "dfts_full_256_low_prod": (scenario_dfts_full_256_low_prod, lay.PRODUCTION),
    "accuracy_prod": (scenario_accuracy_prod, lay.PRODUCTION),
    "fault_prod": (scenario_fault_prod, lay.PRODUCTION),
    "fault_prod_short": (scenario_fault_prod_short, lay.PRODUCTION),
}
