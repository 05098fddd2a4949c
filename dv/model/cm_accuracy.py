#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cm_channel as chan  # noqa: E402
import cm_float as flt  # noqa: E402
import cm_int as ci  # noqa: E402
import cm_layout as lay  # noqa: E402

SINR_FRAC = ci.SINR_FRAC  # fraction bits of the SINR that cm_solve writes
SINR_MAX = (1 << 32) - 1  # saturated SINR code
SINR_LIMIT_DB = 0.3
COND_LIMIT_DB = 30.0
COND_NEAR_DB = 27.0  # a sweep point must reach conditions between this and the limit
BER_FLOOR = 1e-3
BER_LIMIT = 0.05
FAULT_BER_LIMIT = 0.10
MIN_ERRORS = 400
SIGMAS = 2.0  # confidence of the paired difference, in standard deviations

SNRS = (-5, 0, 5, 10, 15, 20, 25, 30)
KINDS = ("rayleigh", "correlated", "colocated")

# Layer groups of the BER slots: modulation, layer count and receive power offset in dB.
# The offsets put every modulation near a BER of 1e-2 at base SNR 0 dB with 16 layers on
# 64 antennas, so one slot measures all five on the same part of their curves.
BER_GROUPS = ((lay.MOD_PI2BPSK, 6, -12.0), (lay.MOD_QPSK, 4, -9.0), (lay.MOD_QAM16, 2, -2.5),
              (lay.MOD_QAM64, 2, 3.5), (lay.MOD_QAM256, 2, 9.0))
# Correlated arrays need about 4 dB more than i.i.d. Rayleigh for the same BER, so their
# sweep is raised by 6 dB to reach a BER of 1e-3 on the same grid.
CHANNEL_SHIFT_DB = {"rayleigh": 0.0, "correlated": 6.0}
MOD_NAMES = {lay.MOD_PI2BPSK: "pi/2-BPSK", lay.MOD_QPSK: "QPSK", lay.MOD_QAM16: "16QAM",
             lay.MOD_QAM64: "64QAM", lay.MOD_QAM256: "256QAM"}


class AccuracyError(RuntimeError):
    pass


def sinr_db(code):
    """Reported linear SINR code in dB, a zero code taken as one LSB."""
    return 10 * math.log10(max(int(code), 1) / 2 ** SINR_FRAC)


# SINR AGAINST DOUBLE MMSE
def draw_channel(rng, kind, antennas, layers):
    """Channel of one PRB. Correlation and closeness are drawn per channel so that the Gram
    condition numbers spread up to and past the 30 dB of the specification."""
    if kind == "correlated":
        return chan.correlated(rng, antennas, layers, rho_rx=rng.uniform(0.5, 0.95), rho_tx=rng.uniform(0.3, 0.95))
    if kind == "colocated":
        return chan.colocated(rng, antennas, layers, ((0, 1),), closeness=10 ** rng.uniform(-1.6, 0.0))
    return chan.rayleigh(rng, antennas, layers)


def sinr_trial(params, rng, snr_db, kind):
    """Integer W path of one channel against double MMSE.

    Returns the Gram condition number in dB, the guard passes, and per layer the integer
    SINR in dB, the gap to double MMSE on the integer set's own whitened channel and
    applied loading (the comparison of the solve numerics), the gap to double MMSE on the
    estimate as written to memory with unit loading, and the drop flag.
    """
    na, nl = params.antennas, params.layers
    noise = 65536.0 * np.exp(rng.uniform(-0.7, 0.7, na))
    h = np.sqrt(noise * 10 ** (snr_db / 10))[:, None] * draw_channel(rng, kind, na, nl)
    est = chan.Estimate(params, h, noise)
    hset, _, factor, wset = ci.w_path(est, (1 << nl) - 1, np.zeros(na, bool), [lay.MOD_QAM16] * nl)
    hw = ci.whitened_value(hset)
    eig = np.linalg.eigvalsh(hw.conj().T @ hw)
    cond = 10 * math.log10(eig[-1] / max(eig[0], 1e-300))
    _, _, same, _ = flt.mmse(hw, ci.applied_loading(hset, factor))
    hw_memory = est.h_value() / np.sqrt(est.noise_values())[:, None]
    _, _, memory, _ = flt.mmse(hw_memory)
    layers = []
    for k in range(nl):
        got = sinr_db(wset.sinr[k])
        layers.append((got, got - 10 * math.log10(max(same[k], 1e-30)),
                       got - 10 * math.log10(max(memory[k], 1e-30)), bool((wset.drop >> k) & 1),
                       wset.sinr[k] >= SINR_MAX))
    return cond, wset.passes, layers


def _sinr_job(job):
    params, seed, snr_db, kind, trials = job
    rng = np.random.default_rng(seed)
    return snr_db, kind, [sinr_trial(params, rng, snr_db, kind) for _ in range(trials)]


class SinrPoint:
    def __init__(self, snr_db, kind):
        self.snr_db = snr_db
        self.kind = kind
        self.channels = 0
        self.beyond = 0  # channels past the condition limit, reported only
        self.near = 0
        self.cond = 0.0
        self.dropped = 0
        self.raised = 0
        self.worst_same = (0.0, None)
        self.worst_memory = (0.0, None)
        self.worst_beyond = 0.0
        self.peak_sinr = -math.inf
        self.saturated = 0
        self.worst_unsaturated = 0.0

    def add(self, cond, passes, layers):
        if cond > COND_LIMIT_DB:
            self.beyond += 1
            self.worst_beyond = max([self.worst_beyond] + [abs(layer[1]) for layer in layers if not layer[3]])
            return
        self.channels += 1
        self.cond = max(self.cond, cond)
        self.near += cond >= COND_NEAR_DB
        self.raised += passes > 1
        for got, same, memory, dropped, saturated in layers:
            if dropped:
                self.dropped += 1
                continue
            self.peak_sinr = max(self.peak_sinr, got)
            self.saturated += saturated
            if not saturated:
                self.worst_unsaturated = max(self.worst_unsaturated, abs(same))
            if abs(same) > abs(self.worst_same[0]):
                self.worst_same = (same, cond)
            if abs(memory) > abs(self.worst_memory[0]):
                self.worst_memory = (memory, cond)


def sinr_sweep(params, trials, seed=1, workers=1, snrs=SNRS, kinds=KINDS, chunk=10):
    jobs = []
    for snr_db in snrs:
        for number, kind in enumerate(kinds):
            for start in range(0, trials, chunk):
                jobs.append((params, (seed, snr_db + 100, number, start), snr_db, kind, min(chunk, trials - start)))
    points = {(snr_db, kind): SinrPoint(snr_db, kind) for snr_db in snrs for kind in kinds}
    for snr_db, kind, results in _map(_sinr_job, jobs, workers):
        for cond, passes, layers in results:
            points[(snr_db, kind)].add(cond, passes, layers)
    return points


def sinr_misses(points, near_per_snr=1):
    """Every miss of the SINR bound, and every SNR point that did not reach conditions near 30 dB."""
    misses = []
    for point in points.values():
        if point.channels == 0:
            misses.append(f"SNR {point.snr_db} dB, {point.kind}: no channel within the condition limit")
        if abs(point.worst_same[0]) >= SINR_LIMIT_DB:
            misses.append(f"SNR {point.snr_db} dB, {point.kind}: {point.worst_same[0]:+.3f} dB from double MMSE "
                          f"on the same channel, condition {point.worst_same[1]:.1f} dB")
        if abs(point.worst_memory[0]) >= SINR_LIMIT_DB:
            misses.append(f"SNR {point.snr_db} dB, {point.kind}: {point.worst_memory[0]:+.3f} dB from double MMSE "
                          f"on the estimate, condition {point.worst_memory[1]:.1f} dB")
        if point.saturated:
            misses.append(f"SNR {point.snr_db} dB, {point.kind}: {point.saturated} layers at the SINR ceiling of "
                          f"{sinr_db(SINR_MAX):.2f} dB")
        if point.dropped:
            misses.append(f"SNR {point.snr_db} dB, {point.kind}: {point.dropped} layers dropped within the "
                          f"condition limit")
    for snr_db in sorted({p.snr_db for p in points.values()}):
        near = sum(p.near for p in points.values() if p.snr_db == snr_db)
        if near < near_per_snr:
            misses.append(f"SNR {snr_db} dB: {near} channels with condition {COND_NEAR_DB:.0f} to "
                          f"{COND_LIMIT_DB:.0f} dB, want {near_per_snr}")
    return misses


def print_sinr(points, out=print):
    out("snr_db kind        channels near30 cond_db  gap_same_db gap_memory_db peak_sinr_db saturated "
        "gap_unsat_db raised dropped beyond30 gap_beyond_db")
    for point in sorted(points.values(), key=lambda p: (p.snr_db, KINDS.index(p.kind))):
        out(f"{point.snr_db:6d} {point.kind:11s} {point.channels:8d} {point.near:6d} {point.cond:7.2f} "
            f"{point.worst_same[0]:+11.4f} {point.worst_memory[0]:+13.4f} {point.peak_sinr:12.2f} "
            f"{point.saturated:9d} {point.worst_unsaturated:12.4f} {point.raised:6d} {point.dropped:7d} {point.beyond:8d} {point.worst_beyond:13.4f}")
    worst = max(points.values(), key=lambda p: abs(p.worst_same[0]))
    worst_memory = max(points.values(), key=lambda p: abs(p.worst_memory[0]))
    out(f"MEASURE sinr_gap_db {abs(worst.worst_same[0]):.4f} at SNR {worst.snr_db} dB, {worst.kind}, "
        f"condition {worst.worst_same[1]:.1f} dB")
    out(f"MEASURE sinr_gap_memory_db {abs(worst_memory.worst_memory[0]):.4f} at SNR {worst_memory.snr_db} dB, "
        f"{worst_memory.kind}, condition {worst_memory.worst_memory[1]:.1f} dB")
    out(f"MEASURE sinr_gap_unsaturated_db {max(p.worst_unsaturated for p in points.values()):.4f}")
    out(f"MEASURE sinr_saturated_layers {sum(p.saturated for p in points.values())}")
    out(f"MEASURE sinr_channels {sum(p.channels for p in points.values())}")
    out(f"MEASURE sinr_max_condition_db {max(p.cond for p in points.values()):.2f}")


# BIT ERRORS
def bit_errors(llr, bits):
    """Per-bit errors from LLR signs, a zero LLR counting as half an error (as flt.ber)."""
    llr = np.asarray(llr)
    bits = np.asarray(bits)
    return np.where(llr == 0, 0.5, ((llr < 0).astype(int) != bits).astype(float))


class ErrorCount:
    """Paired error counts of the integer and the double model over the same bits."""

    def __init__(self):
        self.bits = 0
        self.integer = 0.0
        self.double = 0.0
        self.square = 0.0

    def add(self, errors_int, errors_double, groups=None):
        """Per-bit errors of both models. groups labels each bit with the PRB it came from,
        because the bits of one PRB share a W and their differences can be correlated."""
        self.bits += len(errors_int)
        self.integer += float(np.sum(errors_int))
        self.double += float(np.sum(errors_double))
        difference = np.asarray(errors_int, float) - np.asarray(errors_double, float)
        if groups is not None:
            difference = np.bincount(np.asarray(groups), weights=difference)
        self.square += float(np.sum(difference ** 2))

    def merge(self, other):
        self.bits += other.bits
        self.integer += other.integer
        self.double += other.double
        self.square += other.square

    @property
    def ber_double(self):
        return self.double / max(self.bits, 1)

    @property
    def ber_int(self):
        return self.integer / max(self.bits, 1)

    @property
    def judged(self):
        return self.ber_double > BER_FLOOR

    def relative(self):
        return (self.integer - self.double) / max(self.double, 1e-30)

    def spread(self):
        """SIGMAS standard deviations of the relative difference.

        Both models see the same bits and noise, so the difference of the error counts is a
        sum of per-PRB differences. PRBs are taken as independent, so its variance is at
        most the sum of their squares. The second term is the Poisson spread of the double
        model's count in the denominator.
        """
        double = max(self.double, 1e-30)
        return SIGMAS * math.sqrt(self.square / double ** 2 + self.relative() ** 2 / double)

    def verdict(self, limit):
        """'pass', 'fail' or 'open' (not yet resolved) for a judged point."""
        if self.double < MIN_ERRORS:
            return "open"
        if abs(self.relative()) + self.spread() <= limit:
            return "pass"
        if abs(self.relative()) - self.spread() > limit:
            return "fail"
        return "open"


def prb_groups(alloc):
    """PRB offset of every LLR position of a CP-OFDM allocation."""
    return (np.arange(lay.llr_count(alloc)) // lay.chunk_bytes(alloc)) % alloc.nprb


# BER SLOTS
def ber_slot(params, prbs, base_db, channel="rayleigh", groups=BER_GROUPS, number=0):
    """Slot of single-modulation allocations over prbs PRBs and the channel configuration
    that offsets each layer group's receive power."""
    import gen_case
    allocs, offsets, layer = [], {}, 0
    for mod, count, offset in groups:
        members = list(range(layer, layer + count))
        sizes = [1] * count if mod == lay.MOD_PI2BPSK else [min(4, count - i) for i in range(0, count, 4)]
        start = 0
        for size in sizes:
            allocs.append(gen_case.alloc_at(number, len(allocs), 0, prbs, members[start:start + size], mod,
                                            gen_case.DATA13))
            start += size
        for k in members:
            offsets[k] = offset
        layer += count
    if layer != params.layers:
        raise AccuracyError(f"BER groups cover {layer} layers, the build has {params.layers}")
    slot = lay.Slot(slot_id=0xD00 + number, nupd=1, s0=2, allocs=allocs)
    cfg = chan.SlotConfig(snr_db=float(base_db), channel=channel, layer_gain_db=lambda k: offsets[k])
    return slot, cfg


def slot_errors(params, slot, cfg, rng, health=0, known_mask=None, noise_override=None, keep=None):
    """Integer and double-model bit errors of every allocation of one slot.

    The double model is given known_mask and noise_override (perfect fault knowledge) when
    they are set. Returns the per-bit errors of each allocation and the integer results.
    """
    import gen_case
    gen_case.place_slot(slot, 0)
    result = lay.validate(slot, params)
    if not all(r.cls == lay.ACTIVE for r in result.results):
        raise AccuracyError("an allocation of the accuracy slot was not admitted")
    front, estimates, signal = chan.synthesize(params, slot, result, cfg, rng)
    inputs = flt.SlotInputs(params, slot, front, estimates, health)
    if callable(noise_override):
        noise_override = noise_override(signal)
    int_llrs, stats, _, prb_flags = ci.run_slot(inputs, result, keep=keep)
    _, soft, _ = flt.run_slot(inputs, result, noise_override=noise_override, known_mask=known_mask)
    errors = {}
    for index in int_llrs:
        bits = signal.bits[index]
        errors[index] = (bit_errors(int_llrs[index], bits), bit_errors(soft[index], bits))
    return errors, dict(inputs=inputs, result=result, signal=signal, stats=stats, prb_flags=prb_flags,
                        int_llrs=int_llrs)


def _ber_job(job):
    params, prbs, base_db, channel, seed = job
    slot, cfg = ber_slot(params, prbs, base_db, channel)
    errors, _ = slot_errors(params, slot, cfg, np.random.default_rng(seed))
    counts = {}
    for index, (errors_int, errors_double) in errors.items():
        alloc = slot.allocs[index]
        counts.setdefault(alloc.mod, ErrorCount()).add(errors_int, errors_double, prb_groups(alloc))
    return base_db, counts


def ber_sweep(params, prbs, bases, max_slots, seed=1, workers=1, channel="rayleigh", log=print):
    """Slots at each base SNR until every judged modulation is resolved or max_slots is reached.
    The bases are shifted by the channel's entry in CHANNEL_SHIFT_DB."""
    bases = [base + CHANNEL_SHIFT_DB[channel] for base in bases]
    counts = {base: {} for base in bases}
    slots = {base: 0 for base in bases}
    pending = list(bases)
    while pending:
        jobs = [(params, prbs, base, channel, (seed, int(round(base * 10)) + 1000, slots[base])) for base in pending]
        for base, result in _map(_ber_job, jobs, workers):
            slots[base] += 1
            for mod, count in result.items():
                counts[base].setdefault(mod, ErrorCount()).merge(count)
        pending = [base for base in pending if slots[base] < max_slots and any(
            c.judged and c.verdict(BER_LIMIT) == "open" for c in counts[base].values())]
        log(f"BER slots run: {sum(slots.values())}, open base SNRs: {pending}")
    return counts, slots


def ber_misses(counts, limit=BER_LIMIT):
    misses = []
    judged = {}
    for base, by_mod in counts.items():
        for mod, count in by_mod.items():
            if not count.judged:
                continue
            judged[mod] = judged.get(mod, 0) + 1
            verdict = count.verdict(limit)
            if verdict != "pass":
                misses.append(f"base {base:+.1f} dB, {MOD_NAMES[mod]}: BER {count.ber_int:.3e} against "
                              f"{count.ber_double:.3e}, {100 * count.relative():+.2f}% +- {100 * count.spread():.2f}%, "
                              f"{count.double:.0f} double-model errors ({'missed' if verdict == 'fail' else 'not resolved'})")
    for mod in MOD_NAMES:
        if mod in {m for by_mod in counts.values() for m in by_mod} and not judged.get(mod):
            misses.append(f"{MOD_NAMES[mod]}: no point with a BER above {BER_FLOOR:g}")
    return misses


def print_ber(counts, slots=None, out=print, label="ber"):
    out("base_db modulation  slots      bits  ber_int    ber_double rel_diff_pct  spread_pct errors_double judged")
    worst = None
    for base in sorted(counts):
        for mod in sorted(counts[base]):
            count = counts[base][mod]
            out(f"{base:+7.1f} {MOD_NAMES[mod]:10s} {slots[base] if slots else 1:6d} {count.bits:9d} "
                f"{count.ber_int:.3e}  {count.ber_double:.3e} {100 * count.relative():+12.3f} "
                f"{100 * count.spread():11.3f} {count.double:13.0f} {'yes' if count.judged else 'no'}")
            if count.judged and (worst is None or abs(count.relative()) > abs(worst[2].relative())):
                worst = (base, mod, count)
    if worst is None:
        out(f"MEASURE {label}_worst_rel_diff none judged")
        return
    base, mod, count = worst
    out(f"MEASURE {label}_worst_rel_diff_pct {100 * abs(count.relative()):.3f} at base {base:+.1f} dB, "
        f"{MOD_NAMES[mod]}, BER {count.ber_double:.3e}, +-{100 * count.spread():.3f}%")
    out(f"MEASURE {label}_bits {sum(c.bits for by_mod in counts.values() for c in by_mod.values())}")


# RUNNER
def _map(function, jobs, workers):
    if workers <= 1:
        return [function(job) for job in jobs]
    with multiprocessing.get_context("fork").Pool(workers) as pool:
        return pool.map(function, jobs, chunksize=1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("part", choices=("sinr", "ber"))
    parser.add_argument("--trials", type=int, default=100, help="channels per SNR and channel kind")
    parser.add_argument("--near", type=int, default=5, help="channels near the condition limit per SNR")
    parser.add_argument("--prbs", type=int, default=273)
    parser.add_argument("--bases", type=float, nargs="+", default=(-10.0, -5.0, -2.0, 0.0, 2.0, 4.0))
    parser.add_argument("--max-slots", type=int, default=4)
    parser.add_argument("--channel", choices=("rayleigh", "correlated"), default="rayleigh")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    params = lay.PRODUCTION
    print(f"{params.layers} layers, {params.antennas} antennas", flush=True)
    if args.part == "sinr":
        points = sinr_sweep(params, args.trials, args.seed, args.workers)
        print_sinr(points)
        misses = sinr_misses(points, args.near)
    else:
        print(f"{args.channel} channel", flush=True)
        counts, slots = ber_sweep(params, args.prbs, args.bases, args.max_slots, args.seed, args.workers,
                                  args.channel, log=lambda text: print(text, flush=True))
        print_ber(counts, slots)
        misses = ber_misses(counts)
    for miss in misses:
        print("MISS " + miss)
    print(f"{args.part}: {'FAILED, ' + str(len(misses)) + ' misses' if misses else 'PASSED'}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
