import numpy as np

import cm_channel as chan
import cm_layout as lay

PAGE_BYTES = 4096
LLR_ALIGN = 64
PAGE_STRIDE = 2 * PAGE_BYTES  # one page boundary per allocation, none shared
UPDATE_SYMBOL = 2
DATA_CANDIDATES = [s for s in range(lay.SYMBOLS) if s != UPDATE_SYMBOL]
MIX_LAYOUTS = [[[6], [5, 1], [1, 5]],  # PRB counts of the long layer, then of the medium one
               [[3, 3], [2, 1, 3], [3, 1, 2]]]


class GenerationError(RuntimeError):
    pass


def _gen():
    # imported on use, because gen_case imports this module to fill its scenario table
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise GenerationError(message)


# PAGE SPLITS
def burst_parts(start, size, beat):
    """Beats of a byte range on each page it touches, as the writer splits it at 4 KB."""
    parts = []
    address, end = start, start + size
    while address < end:
        stop = min(end, (address // PAGE_BYTES + 1) * PAGE_BYTES)
        parts.append((stop + beat - 1) // beat - address // beat)
        address = stop
    return parts


def tp_crossings(alloc, beat):
    """(j, parts) of every chunk of a transform-precoded allocation that crosses a page."""
    crossings = []
    for j in range(lay.popcount(alloc.bitmap)):
        parts = burst_parts(lay.chunk_address(alloc, j), lay.chunk_bytes(alloc), beat)
        if len(parts) > 1:
            crossings.append((j, parts))
    return crossings


def crossing_offsets(chunk, symbols, beat):
    """Crossings that an LLR base placed an offset below a page boundary gives.

    Maps each 64-byte offset at which one chunk crosses the page to the burst parts of
    that chunk and whether the chunk ends inside a beat.
    """
    found = {}
    for offset in range(LLR_ALIGN, chunk * symbols, LLR_ALIGN):
        start = PAGE_BYTES - offset
        for j in range(symbols):
            parts = burst_parts(start + j * chunk, chunk, beat)
            if len(parts) > 1:
                found[offset] = (parts, (start + (j + 1) * chunk) % beat != 0)
                break
    return found


def pick_offset(rng, found):
    """An offset whose crossing has one-beat parts, most often two that end inside a beat.

    A chunk that ends inside a beat packs its last beat only when the demapper's side item
    flushes the window, so its second burst is offered before that beat exists.
    """
    tiers = [[o for o, (parts, partial) in found.items() if parts == [1, 1] and partial],
             [o for o, (parts, _) in found.items() if parts == [1, 1]],
             [o for o, (parts, partial) in found.items() if 1 in parts and partial],
             [o for o, (parts, _) in found.items() if 1 in parts]]
    weights = (0.6, 0.2, 0.15, 0.05)
    usable = [(tier, weight) for tier, weight in zip(tiers, weights) if tier]
    if not usable:
        return None
    draw = rng.random() * sum(weight for _, weight in usable)
    for tier, weight in usable:
        if draw < weight:
            return int(rng.choice(tier))
        draw -= weight
    return int(rng.choice(usable[-1][0]))


# SLOT LAYOUT
def tp_grid(rng, params, mix):
    """(layer, p0, N, modulation) of transform-precoded allocations that tile the PRB grid.

    Without mix every allocation is pi/2-BPSK on one PRB, which gives 12-byte chunks. With
    mix one layer carries a long allocation and another a medium one, so their symbols are
    stored in the deprecoder while the one-PRB allocations of the other layers are read out.
    """
    layers = [int(layer) for layer in rng.permutation(params.layers)]
    pieces = []
    for rank, layer in enumerate(layers):
        sizes = [1] * params.prbs
        if mix and rank < len(MIX_LAYOUTS):
            choices = MIX_LAYOUTS[rank]
            sizes = choices[int(rng.integers(0, len(choices)))]
        prb = 0
        for size in sizes:
            # QPSK chunks of an even PRB count are multiples of 16 bytes, which no 64-byte
            # aligned base can split into a one-beat part
            mod = lay.MOD_QPSK if size > 1 and size % 2 and rng.random() < 0.5 else lay.MOD_PI2BPSK
            pieces.append((layer, prb, size, mod))
            prb += size
    return pieces


def random_bitmap(rng, symbols):
    chosen = rng.choice(DATA_CANDIDATES, size=symbols, replace=False)
    return sum(1 << int(s) for s in chosen)


def page_slot(case, rng, number, slot_id, mix, load=None):
    """One slot of transform-precoded allocations whose LLR bases each put one chunk across a page.

    load adds other write traffic: "cp" gives one layer to a CP-OFDM 256QAM allocation over
    every PRB, and "zfill" adds two allocations that repeat a layer in their own list, so
    they are zero-filled for their full count while the chunks are written.
    """
    gen = _gen()
    params = case.params
    beat = params.antennas
    cp_layer = int(rng.integers(0, params.layers)) if load == "cp" else None
    spare = {None: 0, "cp": 1, "zfill": 2}[load]
    pieces = [p for p in tp_grid(rng, params, mix) if p[0] != cp_layer]
    order = rng.permutation(len(pieces))
    pieces = [pieces[i] for i in order][:params.allocs - spare]
    area = gen.slot_area(number) + gen.LLR_OFFSET
    allocs = []
    for index, (layer, p0, nprb, mod) in enumerate(pieces):
        chunk = 12 * nprb * lay.QM[mod]
        symbols = int(rng.integers(6, 14)) if rng.random() < 0.3 else int(rng.integers(11, 14))
        offset = pick_offset(rng, crossing_offsets(chunk, symbols, beat))
        if offset is None:
            symbols = len(DATA_CANDIDATES)
            offset = pick_offset(rng, crossing_offsets(chunk, symbols, beat))
        _require(offset is not None, f"page_slot: no crossing for a {chunk}-byte chunk")
        boundary = area + (index + 1) * PAGE_STRIDE
        allocs.append(gen.alloc_at(number, index, p0, nprb, [layer], mod, random_bitmap(rng, symbols), tp=True,
                                   llr_base=boundary - offset))

    # other write traffic
    base = area + (len(allocs) + 1) * PAGE_STRIDE
    if load == "cp":
        allocs.append(gen.alloc_at(number, len(allocs), 0, params.prbs, [cp_layer], lay.MOD_QAM256, gen.DATA13,
                                   llr_base=base))
    elif load == "zfill":
        for layer in rng.choice(params.layers, size=2, replace=False):
            alloc = gen.alloc_at(number, len(allocs), 0, params.prbs, [int(layer)] * 2, lay.MOD_QAM256, gen.DATA13,
                                 llr_base=base)
            allocs.append(alloc)
            base += (lay.llr_count(alloc) // PAGE_BYTES + 2) * PAGE_BYTES

    slot = lay.Slot(slot_id=slot_id, nupd=1, s0=UPDATE_SYMBOL, allocs=allocs)
    result = lay.validate(slot, params)
    _require(not result.refused, f"page_slot {slot_id:#x}: slot refused")
    for alloc, res in zip(allocs, result.results):
        wanted = lay.ZFILL if load == "zfill" and not alloc.tp else lay.ACTIVE
        _require(res.cls == wanted, f"page_slot {slot_id:#x}: allocation class {res.cls}, want {wanted}")
    return slot


def count_crossings(slots, beat):
    """Crossing chunks, those with two one-beat bursts, and those of them that end inside a beat."""
    crossings = single = partial = 0
    for slot in slots:
        for alloc in slot.allocs:
            if not alloc.tp:
                continue
            for j, parts in tp_crossings(alloc, beat):
                crossings += 1
                if parts == [1, 1]:
                    single += 1
                    partial += lay.chunk_address(alloc, j + 1) % beat != 0
    return crossings, single, partial


# SCENARIO
def scenario_tp_page_cross(case, rng, case_seed, wready, awready, slots=9, loads=(None, "cp", "zfill")):
    # Each version fixes its own case seed, because the ready and latency draws of the
    # testbench follow the case seed and gen= always generates with seed 1.
    gen = _gen()
    _require(case.params.antennas == 8, "tp_page_cross: written for 8-byte beats")
    case.seed = case_seed
    case.lines[1] = f"C SEED {case_seed}"
    rng = np.random.default_rng(case_seed)

    plans = []
    for number in range(slots):
        load = loads[number % len(loads)]
        slot = page_slot(case, rng, number, 0xA00 + number, number % 2 == 1, load)
        plans.append(gen.SlotPlan(slot, number, chan.SlotConfig(snr_db=float(rng.uniform(5.0, 25.0)))))
    crossings, single, partial = count_crossings([plan.slot for plan in plans], case.params.antennas)
    case.comment(f"{crossings} transform-precoded chunks cross a 4 KB page, {single} of them in two one-beat "
                 f"bursts, {partial} of those ending inside a beat")

    case.config(f"WREADY {wready}")
    case.config(f"AWREADY {awready}")
    case.config(f"MAXCYCLES {slots * 60000 * 100 // min(wready, awready)}")
    gen.build(case, plans, rng)


def _version(case_seed, wready, awready):
    return lambda case, rng: scenario_tp_page_cross(case, rng, case_seed, wready, awready)


VERSIONS = {
    "tp_page_cross": (1, 100, 100),  # (case seed, WREADY %, AWREADY %)
    "tp_page_cross_slow": (2, 30, 60),
    "tp_page_cross_seed31": (31, 100, 100),
}

SCENARIOS = {name: (_version(*setting), lay.SMALL) for name, setting in VERSIONS.items()}
