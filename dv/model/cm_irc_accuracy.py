#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cm_accuracy as acc  # noqa: E402
import cm_channel as chan  # noqa: E402
import cm_float as flt  # noqa: E402
import cm_int as ci  # noqa: E402
import cm_interference as itf  # noqa: E402
import cm_irc as irc  # noqa: E402
import cm_layout as lay  # noqa: E402

SINR_LIMIT_DB = acc.SINR_LIMIT_DB
LAYER_COND_LIMIT_DB = acc.COND_LIMIT_DB  # Gram of the layers alone, as in the base range
BER_LIMIT = acc.BER_LIMIT

SNRS = acc.SNRS
CHANNELS = ("rayleigh", "correlated")
RANKS = (1, 2, 3, 4)
POWERS_DB = (0, 10, 20, 30)
K_MAXES = tuple(range(1, 13))
GAMMA_CODES = (1024, 4096, 16384)
GAMMA_ONE = 4096


class AccuracyError(RuntimeError):
    pass


# SINR AGAINST THE DOUBLE IRC MODEL
def draw_case(rng, params, channel):
    """Layer count, interference and estimator settings of one trial, within the free room."""
    layers = int(rng.integers(1, params.layers))
    return dict(layers=layers, rank=int(rng.choice(RANKS)), power_db=int(rng.choice(POWERS_DB)),
                k_max=int(rng.choice(K_MAXES)), gamma=int(rng.choice(GAMMA_CODES)), channel=channel)


def records(rng, params, case, snr_db):
    """Estimate and residual records of one PRB with the case's layers in the first columns."""
    antennas, layers = params.antennas, case["layers"]
    noise = 65536.0 * np.exp(rng.uniform(-0.7, 0.7, antennas))
    h = np.sqrt(noise * 10 ** (snr_db / 10))[:, None] * acc.draw_channel(rng, case["channel"], antennas, layers)
    icfg = itf.InterferenceConfig(rank=case["rank"], power_db=case["power_db"], channel=case["channel"])
    g = itf.interferer_channel(rng, icfg, noise)
    pilots = itf.dmrs_pilots(rng, layers)
    h_hat, residual = itf.ls_estimate(itf.dmrs_observation(rng, h, pilots, noise, g, icfg), pilots)
    full = np.zeros((antennas, params.layers), complex)
    full[:, :layers] = h_hat
    return chan.Estimate(params, full, noise), itf.Residual(params, residual)


def condition_db(matrix):
    eig = np.linalg.eigvalsh(matrix)
    return 10 * math.log10(eig[-1] / max(eig[0], 1e-300))


def sinr_trial(params, rng, snr_db, channel):
    """Integer W path of one PRB against the double IRC model.

    Per layer it gives the integer SINR in dB, the gap to the double model on the records
    as written with unit loading, the gap to the double model with the integer set's applied
    loading (the comparison of the solve numerics), the drop flag and the saturation flag.
    """
    case = draw_case(rng, params, channel)
    layers = case["layers"]
    kp = irc.virtual_columns(case["k_max"], case["gamma"], params.layers, layers)
    gm, gexp = irc.gamma_scale(case["gamma"])
    est, res = records(rng, params, case, snr_db)
    out = irc.w_path(est, res, (1 << layers) - 1, np.zeros(params.antennas, bool), [None] * params.layers,
                     kp, gm, gexp)
    gamma = irc.gamma_value(case["gamma"])
    layer_list = list(range(layers))
    unit = irc.double_reference(est, res, layer_list, gamma, kp, live=out.hset.live)
    applied = unit
    if out.kv:
        applied = irc.double_reference(est, res, layer_list, gamma, kp, load=irc.applied_loading(out),
                                       live=out.hset.live)
    sigma = np.sqrt(est.noise_values())
    hw = est.h_value()[:, layer_list] / sigma[:, None]
    hw[~out.hset.live] = 0
    result = dict(case, snr_db=snr_db, kp=kp, kv=out.kv, layer_cond=condition_db(hw.conj().T @ hw),
                  augmented_cond=condition_db(unit["a_inv"]), passes=out.wset.passes,
                  virtual_dropped=out.dropped_virtual, layers_out=[])
    for k in range(layers):
        got = acc.sinr_db(out.wset.sinr[k])
        result["layers_out"].append((got, got - 10 * math.log10(max(unit["sinr"][k], 1e-30)),
                                     got - 10 * math.log10(max(applied["sinr"][k], 1e-30)),
                                     bool((out.wset.drop >> k) & 1), out.wset.sinr[k] >= acc.SINR_MAX))
    return result


class SinrPoint:
    """Worst figures of a group of trials; trials outside the range are counted apart."""

    def __init__(self, key):
        self.key = key
        self.trials = 0
        self.judged = 0
        self.beyond = 0
        self.layer_cond = 0.0
        self.augmented_cond = 0.0
        self.virtual = 0
        self.raised = 0
        self.dropped = 0
        self.virtual_dropped = 0
        self.saturated = 0
        self.worst_unit = (0.0, None)
        self.worst_applied = (0.0, None)
        self.worst_beyond = 0.0

    def add(self, trial):
        self.trials += 1
        gaps = [abs(layer[1]) for layer in trial["layers_out"] if not layer[3] and not layer[4]]
        if trial["layer_cond"] > LAYER_COND_LIMIT_DB:
            self.beyond += 1
            self.worst_beyond = max([self.worst_beyond] + gaps)
            return
        self.judged += 1
        self.layer_cond = max(self.layer_cond, trial["layer_cond"])
        self.augmented_cond = max(self.augmented_cond, trial["augmented_cond"])
        self.virtual += trial["kv"]
        self.raised += trial["passes"] > 1
        self.virtual_dropped += trial["virtual_dropped"]
        where = {name: trial[name] for name in ("layers", "rank", "power_db", "k_max", "gamma")}
        where["augmented_cond"] = round(trial["augmented_cond"], 1)
        for _, unit, applied, dropped, saturated in trial["layers_out"]:
            if dropped:
                self.dropped += 1
                continue
            if saturated:
                self.saturated += 1
                continue
            if abs(unit) > abs(self.worst_unit[0]):
                self.worst_unit = (unit, where)
            if abs(applied) > abs(self.worst_applied[0]):
                self.worst_applied = (applied, where)


def _sinr_job(job):
    params, seed, snr_db, channel, trials = job
    rng = np.random.default_rng(seed)
    return [sinr_trial(params, rng, snr_db, channel) for _ in range(trials)]


def sinr_sweep(params, trials, seed=1, workers=1, snrs=SNRS, channels=CHANNELS, chunk=25):
    """Trials per SNR and channel, with layers, interference, K_max and gamma drawn per trial."""
    jobs = []
    for snr_db in snrs:
        for number, channel in enumerate(channels):
            for start in range(0, trials, chunk):
                jobs.append((params, (seed, snr_db + 100, number, start, 7), snr_db, channel,
                             min(chunk, trials - start)))
    results = []
    for batch in acc._map(_sinr_job, jobs, workers):
        results.extend(batch)
    return results


def _group(results, key):
    points = {}
    for trial in results:
        name = key(trial)
        points.setdefault(name, SinrPoint(name)).add(trial)
    return points


def sinr_points(results):
    return _group(results, lambda trial: (trial["snr_db"], trial["channel"]))


def sinr_misses(results, min_judged=1):
    misses = []
    for name, point in sorted(sinr_points(results).items()):
        label = f"SNR {name[0]} dB, {name[1]}"
        if point.judged < min_judged:
            misses.append(f"{label}: {point.judged} trials within the range")
        if abs(point.worst_unit[0]) >= SINR_LIMIT_DB:
            misses.append(f"{label}: {point.worst_unit[0]:+.3f} dB from the double IRC model at {point.worst_unit[1]}")
        if abs(point.worst_applied[0]) >= SINR_LIMIT_DB:
            misses.append(f"{label}: {point.worst_applied[0]:+.3f} dB from the double IRC model with the applied "
                          f"loading at {point.worst_applied[1]}")
        if point.dropped:
            misses.append(f"{label}: {point.dropped} layers dropped within the range")
        if point.saturated:
            misses.append(f"{label}: {point.saturated} layers at the SINR ceiling")
    for name, point in sorted(_group(results, lambda trial: (trial["rank"], trial["power_db"])).items()):
        if point.judged < min_judged:
            misses.append(f"rank {name[0]} at {name[1]} dB: {point.judged} trials within the range")
    for k_max, point in sorted(_group(results, lambda trial: trial["k_max"]).items()):
        if point.judged < min_judged:
            misses.append(f"K_max {k_max}: {point.judged} trials within the range")
    return misses


def _row(name, point):
    return (f"{name} {point.trials:6d} {point.judged:6d} {point.layer_cond:8.1f} {point.augmented_cond:8.1f} "
            f"{abs(point.worst_unit[0]):9.4f} {abs(point.worst_applied[0]):11.4f} {point.raised:6d} "
            f"{point.dropped:7d} {point.virtual_dropped:8d} {point.saturated:9d} {point.beyond:6d} "
            f"{point.worst_beyond:11.4f}")


def print_sinr(results, out=print):
    header = (" trials judged layer_db augm_db gap_db gap_applied raised dropped vdropped saturated beyond "
              "gap_beyond")
    out("snr_db channel    " + header)
    points = sinr_points(results)
    for name in sorted(points, key=lambda n: (n[0], CHANNELS.index(n[1]))):
        out(_row(f"{name[0]:6d} {name[1]:10s}", points[name]))
    out("")
    out("rank power_db      " + header)
    for name, point in sorted(_group(results, lambda trial: (trial["rank"], trial["power_db"])).items()):
        out(_row(f"{name[0]:4d} {name[1]:8d}    ", point))
    out("")
    out("k_max              " + header)
    for name, point in sorted(_group(results, lambda trial: trial["k_max"]).items()):
        out(_row(f"{name:5d}             ", point))
    worst = max(points.values(), key=lambda p: abs(p.worst_unit[0]))
    applied = max(points.values(), key=lambda p: abs(p.worst_applied[0]))
    judged = sum(p.judged for p in points.values())
    out(f"MEASURE irc_sinr_gap_db {abs(worst.worst_unit[0]):.4f} at SNR {worst.key[0]} dB, {worst.key[1]}, "
        f"{worst.worst_unit[1]}")
    out(f"MEASURE irc_sinr_gap_applied_db {abs(applied.worst_applied[0]):.4f} at SNR {applied.key[0]} dB, "
        f"{applied.key[1]}, {applied.worst_applied[1]}")
    out(f"MEASURE irc_sinr_trials {judged} within the range of {len(results)}")
    out(f"MEASURE irc_sinr_max_augmented_condition_db {max(p.augmented_cond for p in points.values()):.1f}")
    out(f"MEASURE irc_sinr_guard {sum(p.raised for p in points.values())} reruns, "
        f"{sum(p.dropped for p in points.values())} layers and "
        f"{sum(p.virtual_dropped for p in points.values())} virtual columns dropped")


# DOUBLE IRC SLOT MODEL
def double_irc_slot(inputs, result, residuals, k_max, gamma_code):
    """Double-precision max-log LLRs of every CP-OFDM allocation through the IRC filter, and
    the filters by PRB and update with the PRB's layers.

    The masks and whitening are those of the double MMSE slot model, and the filter is the
    augmented form with unit loading and the descriptor's gamma taken exactly.
    """
    params, slot = inputs.params, inputs.slot
    gamma = irc.gamma_value(gamma_code)
    soft, kept = {}, {}
    for index, alloc in lay.active_allocs(slot, result):
        if alloc.tp:
            raise AccuracyError(f"allocation {index} is transform precoded")
        soft[index] = np.zeros(lay.llr_count(alloc))
    for cmd in lay.prb_schedule(slot, result):
        layer_list = sorted(cmd.owner)
        groups = irc.virtual_columns(k_max, gamma_code, params.layers, len(layer_list))
        filters = {}
        for update in range(2):
            if not (cmd.upd_mask >> update) & 1:
                continue
            base = flt.detect_prb(inputs, cmd, update, layer_list)
            sigma, live = base["sigma"], base["live"]
            hw = inputs.estimates[update][cmd.prb].h_value()[:, layer_list] / sigma[:, None]
            ew = residuals[update][cmd.prb].value() / sigma[None, :]
            hw[~live] = 0
            ew[:, ~live] = 0
            filters[update] = dict(irc.irc_augmented(hw, ew, gamma, groups), sigma=sigma, live=live)
            kept[(cmd.prb, update)] = (layer_list, filters[update])
        for symbol in lay.data_symbols(cmd.sym_map):
            filt = filters[lay.update_of_symbol(slot, symbol)]
            y = inputs.front.value(symbol, cmd.prb) / filt["sigma"][None, :] * filt["live"][None, :]
            z = y @ filt["w"].T
            for index in sorted(set(cmd.owner.values())):
                alloc = slot.allocs[index]
                if not (alloc.bitmap >> symbol) & 1 or cmd.prb in inputs.erased:
                    continue
                j = lay.data_symbols(alloc.bitmap).index(symbol)
                columns = [layer_list.index(layer) for layer in alloc.layers[:alloc.nu]]
                mu = filt["mu"][columns]
                x = z[:, columns] / np.where(mu > 0, mu, np.inf)[None, :]
                first = (j * alloc.nprb + cmd.prb - alloc.p0) * 12
                llr = np.stack([flt.maxlog(x[:, c], filt["sinr"][columns[c]], alloc.mod, first + np.arange(12))
                                for c in range(alloc.nu)], axis=1)
                start = lay.chunk_address(alloc, j, cmd.prb) - alloc.llr_base
                soft[index][start:start + llr.size] = llr.reshape(-1)
    return soft, kept


# BER SLOTS
# Receive power offsets of the base BER slots, which put every modulation near a BER of 1e-2
OFFSETS_DB = {mod: offset for mod, _, offset in acc.BER_GROUPS}

# Layer plans: PRB ranges (as fractions of the slot) with their allocations as (modulation,
# layers). pi/2-BPSK allocations have one layer each. Every plan uses each layer index for
# one modulation only, so that the layer's power offset is that of its modulation.
PLANS = {
    4: [(0.0, 0.5, [(lay.MOD_PI2BPSK, [0]), (lay.MOD_QPSK, [1]), (lay.MOD_QAM16, [2]), (lay.MOD_QAM64, [3])]),
        (0.5, 1.0, [(lay.MOD_PI2BPSK, [4]), (lay.MOD_QPSK, [5]), (lay.MOD_QAM16, [6]), (lay.MOD_QAM256, [7])])],
    8: [(0.0, 1.0, [(lay.MOD_PI2BPSK, [0]), (lay.MOD_PI2BPSK, [1]), (lay.MOD_QPSK, [2, 3]),
                    (lay.MOD_QAM16, [4, 5]), (lay.MOD_QAM64, [6]), (lay.MOD_QAM256, [7])])],
    12: [(0.0, 1.0, [(lay.MOD_PI2BPSK, [0]), (lay.MOD_PI2BPSK, [1]), (lay.MOD_PI2BPSK, [2]),
                     (lay.MOD_QPSK, [3, 4, 5]), (lay.MOD_QAM16, [6, 7, 8]), (lay.MOD_QAM64, [9, 10]),
                     (lay.MOD_QAM256, [11])])],
}

# Interference cases of the BER sweep: layers per PRB, K_max, rank and power over noise in dB
SLOT_CASES = ((4, 12, 4, 30), (4, 3, 1, 0), (8, 8, 2, 20), (8, 2, 3, 10), (12, 4, 4, 20), (12, 1, 1, 30))


def ber_slot(params, prbs, base_db, plan, k_max, channel, gamma_code=GAMMA_ONE, number=0):
    """Slot of single-modulation allocations with the plan's layers on every PRB."""
    import gen_case
    allocs, offsets = [], {}
    for low, high, members in PLANS[plan]:
        p0, p1 = int(round(low * prbs)), int(round(high * prbs))
        for mod, layers in members:
            allocs.append(gen_case.alloc_at(number, len(allocs), p0, p1 - p0, layers, mod, gen_case.DATA13))
            offsets.update((k, OFFSETS_DB[mod]) for k in layers)
    slot = lay.Slot(slot_id=0xE00 + number, nupd=1, s0=2, allocs=allocs, k_max=k_max, gamma=gamma_code)
    cfg = chan.SlotConfig(snr_db=float(base_db), channel=channel, layer_gain_db=lambda k: offsets.get(k, 0.0))
    return slot, cfg


def slot_errors(params, slot, cfg, icfg, rng, mmse=False):
    """Paired error counts per modulation of the integer IRC model against the double IRC
    model, and with mmse set also of the double MMSE model against the double IRC model.
    Returns the counts, the number of power bursts that the integer model flagged, and the
    largest SINR gap of a layer that is not dropped to the double IRC model."""
    result = lay.validate(slot, params)
    if not all(r.cls == lay.ACTIVE for r in result.results):
        raise AccuracyError("an allocation of the accuracy slot was not admitted")
    interference = itf.SlotInterference(params, icfg)
    front, estimates, signal = chan.synthesize(params, slot, result, cfg, rng, interference)
    inputs = flt.SlotInputs(params, slot, front, estimates)
    builder = irc.set_builder(interference.residuals, slot.k_max, slot.gamma)
    sets = []
    int_llrs, stats, _, _ = ci.run_slot(inputs, result, builder=builder, keep=sets)
    double, filters = double_irc_slot(inputs, result, interference.residuals, slot.k_max, slot.gamma)
    plain = flt.run_slot(inputs, result)[1] if mmse else None
    counts, versus = {}, {}
    for index, alloc in enumerate(slot.allocs):
        bits = signal.bits[index]
        groups = acc.prb_groups(alloc)
        reference = acc.bit_errors(double[index], bits)
        counts.setdefault(alloc.mod, acc.ErrorCount()).add(acc.bit_errors(int_llrs[index], bits), reference, groups)
        if mmse:
            versus.setdefault(alloc.mod, acc.ErrorCount()).add(acc.bit_errors(plain[index], bits), reference, groups)
    bursts = sum(st.power for st in stats.values())
    return counts, versus, bursts, sinr_gap(sets, filters)


def sinr_gap(sets, filters):
    worst = 0.0
    for prb, update, _, wset in sets:
        layer_list, filt = filters[(prb, update)]
        for column, layer in enumerate(layer_list):
            if (wset.drop >> layer) & 1:
                continue
            gap = acc.sinr_db(wset.sinr[layer]) - 10 * math.log10(max(filt["sinr"][column], 1e-30))
            worst = max(worst, abs(gap))
    return worst


def _ber_job(job):
    params, prbs, key, base_db, seed, mmse = job
    import gen_case
    plan, k_max, rank, power_db, channel = key
    slot, cfg = ber_slot(params, prbs, base_db, plan, k_max, channel)
    gen_case.place_slot(slot, 0)
    icfg = itf.InterferenceConfig(rank=rank, power_db=power_db, channel=channel)
    counts, versus, bursts, gap = slot_errors(params, slot, cfg, icfg, np.random.default_rng(seed), mmse)
    return key, base_db, counts, versus, bursts, gap


class BerPoint:
    def __init__(self):
        self.slots = 0
        self.bursts = 0
        self.sinr_gap = 0.0
        self.counts = {}
        self.versus = {}

    def merge(self, counts, versus, bursts, gap):
        self.slots += 1
        self.bursts += bursts
        self.sinr_gap = max(self.sinr_gap, gap)
        for target, source in ((self.counts, counts), (self.versus, versus)):
            for mod, count in source.items():
                target.setdefault(mod, acc.ErrorCount()).merge(count)

    def open(self):
        return any(c.judged and c.verdict(BER_LIMIT) == "open" for c in self.counts.values())


def ber_sweep(params, prbs, cases, channels, bases, max_slots, seed=1, workers=1, log=print):
    """Slots per case, channel and base SNR until every judged modulation is resolved or
    max_slots is reached. Bases are shifted by the channel's entry in the base sweep's table."""
    points = {}
    for plan, k_max, rank, power_db in cases:
        for channel in channels:
            for base in bases:
                points[((plan, k_max, rank, power_db, channel), base + acc.CHANNEL_SHIFT_DB[channel])] = BerPoint()
    pending = list(points)
    while pending:
        jobs = [(params, prbs, key, base, (seed, int(round(base * 10)) + 1000, key[0], key[1], key[2], key[3],
                                           CHANNELS.index(key[4]), points[(key, base)].slots), False)
                for key, base in pending]
        for key, base, counts, _, bursts, gap in acc._map(_ber_job, jobs, workers):
            points[(key, base)].merge(counts, {}, bursts, gap)
        pending = [name for name in pending if points[name].slots < max_slots and points[name].open()]
        log(f"BER slots run: {sum(p.slots for p in points.values())}, open points: {len(pending)}")
    return points


def _case_label(key):
    plan, k_max, rank, power_db, channel = key
    return f"{plan} layers, K_max {k_max}, rank {rank} at {power_db} dB, {channel}"


def ber_misses(points):
    misses = []
    judged = {}
    for (key, base), point in sorted(points.items()):
        if point.bursts:
            misses.append(f"{_case_label(key)}, base {base:+.1f} dB: {point.bursts} power bursts flagged")
        if point.sinr_gap >= SINR_LIMIT_DB:
            misses.append(f"{_case_label(key)}, base {base:+.1f} dB: SINR {point.sinr_gap:.3f} dB from the double "
                          f"IRC model")
        for mod, count in sorted(point.counts.items()):
            if not count.judged:
                continue
            judged[mod] = judged.get(mod, 0) + 1
            verdict = count.verdict(BER_LIMIT)
            if verdict != "pass":
                misses.append(f"{_case_label(key)}, base {base:+.1f} dB, {acc.MOD_NAMES[mod]}: BER "
                              f"{count.ber_int:.3e} against {count.ber_double:.3e}, {100 * count.relative():+.2f}% "
                              f"+- {100 * count.spread():.2f}%, {count.double:.0f} double-model errors "
                              f"({'missed' if verdict == 'fail' else 'not resolved'})")
    for mod in acc.MOD_NAMES:
        if not judged.get(mod):
            misses.append(f"{acc.MOD_NAMES[mod]}: no point with a BER above {acc.BER_FLOOR:g}")
    return misses


def print_ber(points, out=print):
    out("layers k_max rank power_db channel    base_db modulation slots     bits  ber_int   ber_double "
        "rel_diff_pct spread_pct errors_double bursts sinr_gap_db judged")
    worst = None
    for (key, base), point in sorted(points.items()):
        plan, k_max, rank, power_db, channel = key
        for mod, count in sorted(point.counts.items()):
            out(f"{plan:6d} {k_max:5d} {rank:4d} {power_db:8d} {channel:10s} {base:+7.1f} {acc.MOD_NAMES[mod]:10s} "
                f"{point.slots:5d} {count.bits:8d} {count.ber_int:.3e} {count.ber_double:.3e} "
                f"{100 * count.relative():+12.3f} {100 * count.spread():10.3f} {count.double:13.0f} "
                f"{point.bursts:6d} {point.sinr_gap:11.4f} {'yes' if count.judged else 'no'}")
            if count.judged and (worst is None or abs(count.relative()) > abs(worst[3].relative())):
                worst = (key, base, mod, count)
    bits = sum(c.bits for p in points.values() for c in p.counts.values())
    if worst is None:
        out("MEASURE irc_ber_worst_rel_diff none judged")
    else:
        key, base, mod, count = worst
        out(f"MEASURE irc_ber_worst_rel_diff_pct {100 * abs(count.relative()):.3f} +-{100 * count.spread():.3f}% "
            f"at {_case_label(key)}, base {base:+.1f} dB, {acc.MOD_NAMES[mod]}, BER {count.ber_double:.3e}")
    out(f"MEASURE irc_ber_bits {bits}")
    out(f"MEASURE irc_ber_bursts {sum(p.bursts for p in points.values())}")
    out(f"MEASURE irc_ber_sinr_gap_db {max(p.sinr_gap for p in points.values()):.4f} over every W set of the slots")


# BENEFIT
BENEFIT_CASE = (8, 8, 2, 20)  # 8 layers, K_max 8, two interfering layers 20 dB over noise


def benefit(params, prbs, channels, bases, slots, seed=1, workers=1):
    """Double MMSE, double IRC and integer IRC error counts of the benefit case."""
    plan, k_max, rank, power_db = BENEFIT_CASE
    points = {}
    jobs = []
    for channel in channels:
        for base in bases:
            shifted = base + acc.CHANNEL_SHIFT_DB[channel]
            points[(channel, shifted)] = BerPoint()
            jobs.extend((params, prbs, (plan, k_max, rank, power_db, channel), shifted,
                         (seed, int(round(shifted * 10)) + 2000, CHANNELS.index(channel), number), True)
                        for number in range(slots))
    for key, base, counts, versus, bursts, gap in acc._map(_ber_job, jobs, workers):
        points[(key[4], base)].merge(counts, versus, bursts, gap)
    return points


def benefit_misses(points):
    """IRC below MMSE in the double model beyond the spread of their paired difference, and
    the integer IRC within the BER limit of the double IRC model."""
    misses = []
    for (channel, base), point in sorted(points.items()):
        if point.bursts:
            misses.append(f"{channel}, base {base:+.1f} dB: {point.bursts} power bursts flagged")
        if point.sinr_gap >= SINR_LIMIT_DB:
            misses.append(f"{channel}, base {base:+.1f} dB: SINR {point.sinr_gap:.3f} dB from the double IRC model")
        for mod, count in sorted(point.counts.items()):
            label = f"{channel}, base {base:+.1f} dB, {acc.MOD_NAMES[mod]}"
            plain = point.versus[mod]
            if plain.ber_int <= acc.BER_FLOOR:
                continue
            if plain.relative() - plain.spread() <= 0:
                misses.append(f"{label}: double MMSE BER {plain.ber_int:.3e} not above double IRC "
                              f"{plain.ber_double:.3e}")
            if count.judged and count.verdict(BER_LIMIT) != "pass":
                misses.append(f"{label}: integer IRC BER {count.ber_int:.3e} against {count.ber_double:.3e}, "
                              f"{100 * count.relative():+.2f}% +- {100 * count.spread():.2f}%")
    if not any(c.judged for p in points.values() for c in p.counts.values()):
        misses.append("no benefit point with a double IRC BER above 1e-3")
    return misses


def print_benefit(points, out=print):
    plan, k_max, rank, power_db = BENEFIT_CASE
    out(f"{plan} layers, K_max {k_max}, rank {rank} at {power_db} dB over noise")
    out("channel    base_db modulation     bits  ber_mmse   ber_irc    ber_irc_int rel_diff_pct spread_pct")
    for (channel, base), point in sorted(points.items()):
        for mod, count in sorted(point.counts.items()):
            plain = point.versus[mod]
            out(f"{channel:10s} {base:+7.1f} {acc.MOD_NAMES[mod]:10s} {count.bits:8d} {plain.ber_int:.3e} "
                f"{count.ber_double:.3e} {count.ber_int:.3e}  {100 * count.relative():+12.3f} "
                f"{100 * count.spread():10.3f}")
            out(f"MEASURE irc_benefit_{channel}_{base:+.0f}db_{acc.MOD_NAMES[mod]} MMSE {plain.ber_int:.3e}, "
                f"IRC {count.ber_double:.3e}, integer IRC {count.ber_int:.3e} ({100 * count.relative():+.2f}% "
                f"+-{100 * count.spread():.2f}%)")


# ACCURACY SLOT THROUGH THE RTL
def scenario_irc_accuracy_prod(case, rng, prbs=273, base_db=4.0):
    """The benefit case on 273 PRBs, with its BER and SINR figures against the double IRC model."""
    import copy

    import gen_case
    plan, k_max, rank, power_db = BENEFIT_CASE
    params = case.params
    slot, cfg = ber_slot(params, prbs, base_db, plan, k_max, "rayleigh")
    gen_case.place_slot(slot, 0)
    icfg = itf.InterferenceConfig(rank=rank, power_db=power_db)

    # The build below draws the same samples and records from its own copy of the generator.
    counts, versus, bursts, gap = slot_errors(params, slot, cfg, icfg, copy.deepcopy(rng), mmse=True)
    point = BerPoint()
    point.merge(counts, versus, bursts, gap)
    misses = benefit_misses({("rayleigh", base_db): point})
    print(f"MEASURE irc_accuracy_sinr_gap_db {gap:.4f}", flush=True)
    print(f"MEASURE irc_accuracy_bursts {bursts}", flush=True)
    for mod, count in sorted(counts.items()):
        plain = versus[mod]
        print(f"MEASURE irc_accuracy_ber_{MEASURE_NAMES[mod]} {count.ber_int:.4e} against {count.ber_double:.4e}, "
              f"{100 * count.relative():+.3f}% +-{100 * count.spread():.3f}%, MMSE {plain.ber_int:.4e}, "
              f"{count.bits} bits", flush=True)
    if misses:
        raise AccuracyError("irc_accuracy_prod: " + "; ".join(misses))
    case.config("MAXCYCLES 600000")
    gen_case.build(case, [gen_case.SlotPlan(slot, 0, cfg, interference=itf.SlotInterference(params, icfg))], rng)


MEASURE_NAMES = {lay.MOD_PI2BPSK: "pi2bpsk", lay.MOD_QPSK: "qpsk", lay.MOD_QAM16: "16qam",
                 lay.MOD_QAM64: "64qam", lay.MOD_QAM256: "256qam"}
SCENARIOS = {"irc_accuracy_prod": (scenario_irc_accuracy_prod, lay.PRODUCTION)}


# RUNNER
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("part", choices=("sinr", "ber", "benefit"))
    parser.add_argument("--trials", type=int, default=200, help="trials per SNR and channel")
    parser.add_argument("--prbs", type=int, default=273)
    parser.add_argument("--bases", type=float, nargs="+", default=(0.0, 4.0, 8.0, 12.0))
    parser.add_argument("--max-slots", type=int, default=4)
    parser.add_argument("--channels", nargs="+", choices=CHANNELS, default=CHANNELS)
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    params = lay.PRODUCTION
    print(f"{params.layers} layers, {params.antennas} antennas", flush=True)
    if args.part == "sinr":
        results = sinr_sweep(params, args.trials, args.seed, args.workers)
        print_sinr(results)
        misses = sinr_misses(results)
    elif args.part == "ber":
        points = ber_sweep(params, args.prbs, SLOT_CASES, args.channels, args.bases, args.max_slots, args.seed,
                           args.workers, log=lambda text: print(text, flush=True))
        print_ber(points)
        misses = ber_misses(points)
    else:
        points = benefit(params, args.prbs, args.channels, args.bases, args.max_slots, args.seed, args.workers)
        print_benefit(points)
        misses = benefit_misses(points)
    for miss in misses:
        print("MISS " + miss)
    print(f"{args.part}: {'FAILED, ' + str(len(misses)) + ' misses' if misses else 'PASSED'}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
