import math

import numpy as np

import cm_channel as chan
import cm_interference as itf
import cm_layout as lay
from cm_scenarios_extra import GenerationError

SYMBOLS_4_5 = (1 << 4) | (1 << 5)
HOT_ANTENNA = 3
BURST_SYMBOL = 5
BURST_OVER_EXPECTED_DB = 20.0


def _gen():
    # imported on use, because gen_case imports this module to fill its scenario table
    import gen_case
    return gen_case


def _require(condition, message):
    if not condition:
        raise GenerationError(message)


# CHANNELS AND CHECKS
def orthogonal_columns(rng, antennas, layers):
    """DFT columns of unit-modulus entries, each antenna turned by its own random phase."""
    index = np.arange(antennas)
    phase = np.exp(2j * np.pi * rng.random(antennas))
    return phase[:, None] * np.exp(2j * np.pi * np.outer(index, np.arange(layers)) / antennas)


def power_counts(name, expected):
    """Generation check that the model's power-check count of allocation i is expected[i]."""

    def check(inputs, result, llrs, stats, builder):
        for index, st in stats.items():
            _require(st.power == expected[index],
                     f"{name}: allocation {index} counts {st.power} power bursts in the model, "
                     f"the rule gives {expected[index]}")

    return check


def expect_power_fields(case, alloc, count):
    """Report word 0x10 and flag 10 of word 0x04, checked at the port apart from the model's bytes."""
    flags = lay.RF_POWER_BURST if count else 0
    data = lay.pack_words((flags, 0, 0, count))
    mask = lay.pack_words((lay.RF_POWER_BURST, 0, 0, 0xFFFFFFFF))
    case.masked(alloc.report_addr + 0x04, data, mask)


def _single_layer_slots(params, number, prbs):
    """Single-layer QPSK allocations, one PRB each, on data symbols 4 and 5, ALLOCS to a slot."""
    gen = _gen()
    cells = [(prb, layer) for prb in prbs for layer in range(min(params.layers, 2))]
    if params.layers > 2:
        cells = [(prb, prb % params.layers) for prb in prbs]
    slots = []
    for start in range(0, len(cells), params.allocs):
        allocs = [gen.alloc_at(number + len(slots), index, prb, 1, [layer], lay.MOD_QPSK, SYMBOLS_4_5)
                  for index, (prb, layer) in enumerate(cells[start:start + params.allocs])]
        slots.append(lay.Slot(slot_id=0xE00 + 0x10 * number + len(slots), nupd=1, s0=2, allocs=allocs))
    return slots


# SATURATED ANTENNA
def scenario_power_hot_antenna(case, rng, prbs, channel_power):
    """No noise, one channel on every PRB, and antenna 3 with noise code i + 1 on PRB i.

    The channel is 20 dB over the normal antennas' noise, so antenna 3's whitened power is
    the channel power over i + 1. Received over expected power stays below 1 on every
    PRB-symbol, so none may be flagged.
    """
    gen = _gen()
    params = case.params
    name = f"power_hot_antenna ({params.layers} by {params.antennas})"
    columns = orthogonal_columns(rng, params.antennas, params.layers)
    quiet_noise = channel_power / 100  # an exact noise code
    overrides = {(0, prb, HOT_ANTENNA): prb + 1 for prb in range(prbs)}
    cfg = chan.SlotConfig(snr_db=20.0, channel="fixed", fixed=columns, noise_var=quiet_noise, noise_spread=1.0,
                          sample_noise=False, noise_code_override=overrides)
    hot = [channel_power / (prb + 1) for prb in range(prbs)]
    case.comment(f"antenna {HOT_ANTENNA} whitened channel power {min(hot):.3g} to {max(hot):.3g} noise units, "
                 f"the other antennas {channel_power / quiet_noise:.0f}")
    plans = []
    for number, slot in enumerate(_single_layer_slots(params, 0, range(prbs))):
        plans.append(gen.SlotPlan(slot, number, cfg, check=power_counts(name, [0] * len(slot.allocs))))
    for plan in plans:
        result = lay.validate(plan.slot, params)
        _require(all(r.cls == lay.ACTIVE for r in result.results), f"{name}: an allocation was not admitted")
        for alloc in plan.slot.allocs:
            expect_power_fields(case, alloc, 0)
    case.config(f"MAXCYCLES {200000 * len(plans)}")
    gen.build(case, plans, rng, regs={"noise_floor": 0})


def scenario_power_hot_antenna_two(case, rng):
    # 3e5 over i + 1 on PRBs 0 to 5 spans 5e4 to 3e5, across 6.5e4, where a saturating
    # expected power would flag a burst
    scenario_power_hot_antenna(case, rng, 6, 3e5)


def scenario_power_hot_antenna_prod(case, rng):
    scenario_power_hot_antenna(case, rng, 20, 1e6)


# TOP OF THE WHITENED RANGE
def scenario_power_full_range(case, rng):
    """Estimates and samples near full scale at exponent 15 with noise code 1 on every antenna.

    One QPSK layer per PRB keeps the samples in range, and every whitened part is near
    2^30 noise standard deviations, so the expected power sits near the top of its range.
    No PRB-symbol may be flagged.
    """
    gen = _gen()
    params = case.params
    name = "power_full_range"
    columns = orthogonal_columns(rng, params.antennas, params.layers)
    power = (31_000.0 * 2 ** 15) ** 2
    overrides = {(0, prb, a): 1 for prb in range(params.prbs) for a in range(params.antennas)}
    cfg = chan.SlotConfig(snr_db=10 * math.log10(power), channel="fixed", fixed=columns, noise_var=1.0,
                          noise_spread=1.0, sample_noise=False, noise_code_override=overrides)
    allocs = [gen.alloc_at(0, prb, prb, 1, [prb % params.layers], lay.MOD_QPSK, gen.DATA13)
              for prb in range(params.prbs)]
    slot = lay.Slot(slot_id=0xE60, nupd=1, s0=2, allocs=allocs)
    plan = gen.SlotPlan(slot, 0, cfg, check=power_counts(name, [0] * len(allocs)))
    for alloc in allocs:
        expect_power_fields(case, alloc, 0)
    case.config("MAXCYCLES 200000")
    gen.build(case, [plan], rng)


# SIXTEEN LAYERS AT HIGH SNR
def high_snr_slot(number=0):
    gen = _gen()
    allocs = [gen.alloc_at(number, i, 0, 2, [4 * i + k for k in range(4)], lay.MOD_QPSK, gen.DATA13)
              for i in range(4)]
    return lay.Slot(slot_id=0xE40 + number, nupd=1, s0=2, allocs=allocs)


def scenario_power_high_snr_prod(case, rng, burst=False):
    """Sixteen orthogonal columns of equal magnitude at 46 dB per layer and antenna on PRBs 0 and 1.

    With burst set, symbol 5 of PRB 0 gets noise 20 dB over the expected power, which must be
    flagged on that PRB-symbol alone.
    """
    gen = _gen()
    params = case.params
    name = "power_burst_46db_prod" if burst else "power_high_snr_prod"
    snr_db = 46.0
    columns = orthogonal_columns(rng, params.antennas, params.layers)
    burst_cfg = None
    expected = [0] * 4
    if burst:
        level_db = 10 * math.log10(params.layers * 10 ** (snr_db / 10) + 1) + BURST_OVER_EXPECTED_DB
        burst_cfg = (BURST_SYMBOL, lambda prb: prb == 0, level_db)
        expected = [1] * 4
        case.comment(f"burst on symbol {BURST_SYMBOL} of PRB 0 at {level_db:.1f} dB over the noise")
    cfg = chan.SlotConfig(snr_db=snr_db, channel="fixed", fixed=columns, burst=burst_cfg)
    slot = high_snr_slot()
    plan = gen.SlotPlan(slot, 0, cfg, check=power_counts(name, expected))
    for alloc, count in zip(slot.allocs, expected):
        expect_power_fields(case, alloc, count)
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


def scenario_power_burst_46db_prod(case, rng):
    scenario_power_high_snr_prod(case, rng, burst=True)


# MMSE-IRC WITH A LARGE RESIDUAL
def scenario_power_irc_residual(case, rng):
    """Two layers at 20 dB beside one interferer 50 dB over the noise on the DMRS and the data.

    The residual power then outweighs 256 per live antenna in the expected power, and its
    whitened parts pass 128 noise standard deviations. No PRB-symbol may be flagged.
    """
    gen = _gen()
    name = "power_irc_residual"
    slot = lay.Slot(slot_id=0xE50, nupd=2, s0=2, s1=11, k_max=2, gamma=4096, allocs=[
        gen.alloc_at(0, 0, 0, 6, [0], lay.MOD_QPSK, gen.DATA13),
        gen.alloc_at(0, 1, 0, 6, [1], lay.MOD_QAM16, gen.DATA13)])
    interference = itf.SlotInterference(case.params, itf.InterferenceConfig(rank=1, power_db=50.0))
    plan = gen.SlotPlan(slot, 0, chan.SlotConfig(snr_db=20.0), interference=interference,
                        check=power_counts(name, [0, 0]))
    for alloc in slot.allocs:
        expect_power_fields(case, alloc, 0)
    case.config("MAXCYCLES 400000")
    gen.build(case, [plan], rng)


SCENARIOS = {
    "power_hot_antenna_two": (scenario_power_hot_antenna_two, lay.TWO_LAYERS),
    "power_hot_antenna_prod": (scenario_power_hot_antenna_prod, lay.PRODUCTION),
    "power_high_snr_prod": (scenario_power_high_snr_prod, lay.PRODUCTION),
    "power_burst_46db_prod": (scenario_power_burst_46db_prod, lay.PRODUCTION),
    "power_irc_residual": (scenario_power_irc_residual, lay.SMALL),
    "power_full_range": (scenario_power_full_range, lay.SMALL),
}
