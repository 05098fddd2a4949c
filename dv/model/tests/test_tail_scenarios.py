import numpy as np
import pytest

import cm_channel as chan
import cm_layout as lay
import cm_scenarios_tail as tail
import gen_case


@pytest.fixture
def captured(monkeypatch):
    """Slots and host settings that the tail scenarios hand to the case builder."""
    calls = []

    def build(case, plans, rng, **options):
        calls.append((case, plans, options))

    monkeypatch.setattr(gen_case, "build", build)
    return calls


def run(name):
    function, params = gen_case.SCENARIOS[name]
    case = gen_case.Case(params, 1)
    function(case, np.random.default_rng(1))
    return case


@pytest.mark.parametrize("parts", [1, 4, 5])
def test_band_split_covers_the_band(parts):
    ranges = tail.band_split(parts)
    assert ranges[0][0] == 0
    assert all(a + n == b for (a, n), (b, _) in zip(ranges, ranges[1:]))
    assert sum(n for _, n in ranges) == tail.FULL_PRBS
    assert max(n for _, n in ranges) - min(n for _, n in ranges) <= 1


def test_long_length_is_the_largest_legal_one():
    assert lay.is_235_smooth(tail.LONG_PRBS)
    assert not any(lay.is_235_smooth(n) for n in range(tail.LONG_PRBS + 1, tail.FULL_PRBS + 1))


@pytest.mark.parametrize("name", sorted(tail.SCENARIOS))
def test_every_case_is_a_full_load_slot(name, captured):
    case = run(name)
    (built, plans, options), = captured
    assert built is case
    slot = plans[0].slot
    result = lay.validate(slot, lay.PRODUCTION)
    assert all(r.cls == lay.ACTIVE for r in result.results)
    assert tail.layers_per_prb(slot) == [16] * 273
    assert len({alloc.bitmap for alloc in slot.allocs}) == 1
    assert lay.popcount(slot.allocs[0].bitmap) == 13
    long = slot.allocs[0]
    assert long.tp and long.nprb == 270 and long.layers == [0]
    assert sum(alloc.nprb for alloc in slot.allocs if alloc.tp) <= 273
    outputs = sorted((alloc.llr_base, lay.llr_count(alloc)) for alloc in slot.allocs)
    assert all(a + count <= b for (a, count), (b, _) in zip(outputs, outputs[1:]))
    assert len({alloc.report_addr for alloc in slot.allocs}) == len(slot.allocs)
    lines = case.text().splitlines()
    for text in tail.TRAFFIC:
        assert "C " + text in lines
    assert case.expect == ["E CYCLES 190000"]
    assert plans[0].cfg.snr_db == 5.0 and plans[0].cfg.layer_gain_db(15) == 20.0


@pytest.mark.parametrize("mod", [lay.MOD_PI2BPSK, lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64])
def test_modulation_cases_change_only_the_long_allocation(mod, captured):
    run(f"tail_{tail.MOD_WORDS[mod]}_prod")
    slot = captured[0][1][0].slot
    reference = tail.tail_slot()
    assert slot.allocs[0].mod == mod and slot.allocs[0].p0 == 3
    assert [(a.p0, a.nprb, a.layers, a.mod, a.tp) for a in slot.allocs[1:]] == [
        (a.p0, a.nprb, a.layers, a.mod, a.tp) for a in reference.allocs[1:]]


def test_short_allocations_sit_beside_the_long_one(captured):
    run("tail_short_tp_prod")
    run("tail_short_tp_last_prod")
    first, last = (call[1][0].slot for call in captured)
    assert [(a.p0, a.nprb, a.tp) for a in first.allocs[:4]] == [(3, 270, True), (0, 1, True), (1, 1, True),
                                                               (2, 1, True)]
    assert [(a.p0, a.nprb, a.tp) for a in last.allocs[:4]] == [(0, 270, True), (270, 1, True), (271, 1, True),
                                                              (272, 1, True)]


def test_bitmap_and_update_cases(captured):
    run("tail_dmrs0_prod")
    run("tail_dmrs13_prod")
    run("tail_two_updates_prod")
    dmrs0, dmrs13, two = (call[1][0].slot for call in captured)
    assert dmrs0.allocs[0].bitmap == 0x3FFE and dmrs0.s0 == 0
    assert dmrs13.allocs[0].bitmap == 0x1FFF and dmrs13.s0 == 13
    assert (two.nupd, two.s0, two.s1) == (2, 2, 11)
    used = {0 if 2 * symbol <= two.s0 + two.s1 else 1 for symbol in lay.data_symbols(two.allocs[0].bitmap)}
    assert used == {0, 1}


def test_reports_case_fills_the_table_and_the_queues(captured):
    case = run("tail_reports_prod")
    _, plans, options = captured[0]
    assert len(plans[0].slot.allocs) == case.params.allocs == 24
    assert options == {"ring_size": 256, "cq_size": 256}


def test_combined_case_takes_every_setting(captured):
    run("tail_combined_prod")
    _, plans, options = captured[0]
    slot = plans[0].slot
    assert len(slot.allocs) == 24 and [a.tp for a in slot.allocs[:4]] == [True] * 4
    assert slot.allocs[0].bitmap == 0x1FFF and slot.nupd == 2
    assert options == {"ring_size": 256, "cq_size": 256}


def test_build_writes_the_queue_sizes():
    case = gen_case.Case(lay.SMALL, 1)
    slot = lay.Slot(slot_id=0x1, allocs=[gen_case.alloc_at(0, 0, 0, 1, [0], lay.MOD_QPSK, gen_case.DATA13)])
    gen_case.build(case, [gen_case.SlotPlan(slot, 0, chan.SlotConfig(snr_db=10.0))], np.random.default_rng(1),
                   ring_size=256, cq_size=64)
    assert f"H W {lay.REG['RING_SIZE']:03x} 100" in case.host
    assert f"H W {lay.REG['CQ_SIZE']:03x} 40" in case.host
