import numpy as np
import pytest

import cm_channel as chan
import cm_int as ci
import cm_layout as lay
import cm_scenarios_extra as extra
import gen_case
from test_extra_scenarios import check_consistent


def cqe_words(case, index):
    address = lay.ring_entry_address(gen_case.CQ_BASE, index, 16, lay.CQE_BYTES)
    line = next(line for line in case.text().splitlines() if line.startswith(f"E B {address:x} "))
    data = bytes.fromhex(line.split()[3])
    return [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]


def report_words(case, address):
    line = next(line for line in case.text().splitlines() if line.startswith(f"E B {address:x} "))
    data = bytes.fromhex(line.split()[3])
    return [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]


# ALLOCATION COUNT
@pytest.mark.parametrize("allocs", [4, 24])
def test_descriptor_and_validation_follow_allocs(allocs):
    params = lay.Params(4, 8, 6, allocs)
    records = [gen_case.alloc_at(0, i, i % 6, 1, [i % 4], lay.MOD_QPSK, gen_case.DATA13) for i in range(allocs)]
    for count, status in ((allocs, lay.ST_OK), (allocs + 1, lay.ST_TOO_MANY), (allocs + 32, lay.ST_TOO_MANY)):
        slot = lay.Slot(slot_id=7, allocs=records, nalloc=count)
        data = lay.encode_descriptor(slot, params)
        assert len(data) == lay.DESC_HDR_BYTES + allocs * lay.ALLOC_REC_BYTES
        decoded = lay.decode_descriptor(data + bytes(lay.DESC_BYTES - len(data)), params)
        assert decoded.nalloc == count and len(decoded.allocs) == allocs
        result = lay.validate(decoded, params)
        assert result.status == status
        assert result.refused == (status == lay.ST_TOO_MANY)


def test_completion_count_field_keeps_the_low_five_bits():
    assert (lay.cqe_word0(1, lay.ST_TOO_MANY, 36) >> 24) & 0x1F == 4
    assert (lay.cqe_word0(1, lay.ST_TOO_MANY, 5) >> 16) & 0xFF == lay.ST_TOO_MANY


@pytest.mark.parametrize("name", ["allocs_fill", "allocs_exceed"])
def test_allocs_cases_guard_the_descriptor_read(name):
    case = gen_case.generate(name, 1)
    check_consistent(case)
    text = case.text()
    assert text.startswith("P 4 8 6 4\n")
    assert "H R 008 4 ff" in text
    slots = 2 if name == "allocs_fill" else 4
    for number in range(slots):
        entry = lay.ring_entry_address(gen_case.RING_BASE, number, 16, lay.DESC_BYTES)
        assert f"F SLVERR c {entry + 64 + 4 * 32:x}" in text
    assert text.count("H WAIT_CQ") == slots + 1  # one doorbell at a time, then the final wait


def test_allocs_exceed_refuses_exactly_the_even_slots():
    case = gen_case.generate("allocs_exceed", 1)
    statuses = [(cqe_words(case, n)[0] >> 16) & 0xFF for n in range(4)]
    counts = [(cqe_words(case, n)[0] >> 24) & 0x1F for n in range(4)]
    assert statuses == [lay.ST_TOO_MANY, lay.ST_OK, lay.ST_TOO_MANY, lay.ST_OK]
    assert counts == [5, 2, 4, 2]
    ranges, _, _ = check_consistent(case)
    for number in (0, 2):
        area = gen_case.slot_area(number)
        assert not [r for r in ranges if area <= r[0] < area + gen_case.SLOT_STRIDE]


def test_allocs_fill_checks_every_llr_of_every_allocation():
    case = gen_case.generate("allocs_fill", 1)
    ranges, covered, zero = check_consistent(case)
    assert not zero
    area = gen_case.slot_area(0)
    llr = sum(size for addr, size in ranges if area + gen_case.LLR_OFFSET <= addr < area + gen_case.REPORT_OFFSET)
    checked = sum(size for addr, size in covered if area + gen_case.LLR_OFFSET <= addr < area + gen_case.REPORT_OFFSET)
    assert llr == checked > 0
    assert (cqe_words(case, 0)[0] >> 24) & 0x1F == 4


# POWER-CHECK COUNT OF TRANSFORM-PRECODED ALLOCATIONS
def test_power_count_of_a_transform_precoded_allocation_is_per_prb_symbol():
    case = gen_case.Case(lay.SMALL, 4)
    tp = gen_case.alloc_at(0, 0, 0, 6, [0], lay.MOD_QPSK, gen_case.DATA13, tp=True)
    slot = lay.Slot(slot_id=2, nupd=1, s0=2, allocs=[tp, gen_case.alloc_at(0, 1, 0, 6, [1], lay.MOD_QPSK,
                                                                             gen_case.DATA13)])
    cfg = chan.SlotConfig(snr_db=10.0, burst=(7, lambda p: p in (0, 2, 5), 25.0))
    plan = gen_case.SlotPlan(slot, 0, cfg)
    regs = extra.slot_regs()
    _, _, signal, _, chunks, _, stats = extra.tp_preview(case, plan, np.random.default_rng(4), regs)
    assert len(signal.burst_keys) == 3
    assert [c.j for c in chunks[0].chunks if c.burst] == [lay.data_symbols(tp.bitmap).index(7)]
    assert stats[0].power == 3
    assert stats[1].power == 3  # the CP-OFDM allocation on the same PRB-symbols counts the same


def test_tp_power_count_case_expects_three_prb_symbols():
    case = gen_case.generate("tp_power_count", 1)
    check_consistent(case)
    words = report_words(case, gen_case.slot_area(0) + gen_case.REPORT_OFFSET)
    assert words[4] == 3
    assert words[1] & lay.RF_POWER_BURST


# ABORTED TRANSFORM-PRECODED ALLOCATIONS
def test_tp_abort_counts_expects_zero_counts_in_the_aborted_slot():
    case = gen_case.generate("tp_abort_counts", 1)
    _, _, zero = check_consistent(case)
    area = gen_case.slot_area(1)
    zeroed = sum(size for addr, size in zero if area <= addr < area + gen_case.SLOT_STRIDE)
    assert zeroed == 12 * 4 * 4 * 13 + 12 * 2 * 1 * 13 + 12 * 6 * 2 * 2 * 13
    for index in range(2):
        report = area + gen_case.REPORT_OFFSET + index * lay.REPORT_BYTES
        words = report_words(case, report)
        assert words[1] == lay.RF_ABORTED  # the aborted flag alone
        assert words[4:8] == [0, 0, 0, 0]  # power, erased, write errors, distance


# SINR ABOVE 48.2 DB
def test_sinr_limit_case_reports_above_48_db():
    case = gen_case.generate("sinr_limit_prod", 1)
    check_consistent(case)
    assert case.text().startswith("P 16 64 273 24\n")
    report = gen_case.slot_area(0) + gen_case.REPORT_OFFSET
    for index in range(2):
        sinr = report_words(case, report + index * lay.REPORT_BYTES + 0x20)
        assert ci.sinr_value(sinr[0]) > 65536 and sinr[1:4] == [0, 0, 0]
