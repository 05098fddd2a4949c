import re

import numpy as np
import pytest

import cm_layout as lay
import cm_scenarios_page as page
import gen_case
from test_extra_scenarios import check_consistent


def decoded_slots(case):
    memory = {}
    for line in case.lines:
        if line.startswith("M "):
            _, address, data = line.split()
            memory[int(address, 16)] = bytes.fromhex(data)
    slots = []
    for number in range(16):
        address = lay.ring_entry_address(gen_case.RING_BASE, number, 16, lay.DESC_BYTES)
        if address not in memory:
            break
        data = b"".join(memory[address + offset] for offset in range(0, lay.DESC_BYTES, gen_case.RECORD_MAX)
                        if address + offset in memory)
        slots.append(lay.decode_descriptor(data, case.params))
    return slots


def test_burst_parts_split_at_the_page():
    # 12 bytes from 4 before a page: one partial beat, then one full beat
    assert page.burst_parts(0x1000 - 4, 12, 8) == [1, 1]
    assert page.burst_parts(0x1000 - 8, 12, 8) == [1, 1]
    assert page.burst_parts(0x1000 - 12, 12, 8) == [2]
    assert page.burst_parts(0x1000 - 8, 24, 8) == [1, 2]
    assert page.burst_parts(0x2000 - 4, 36, 8) == [1, 4]


def test_crossing_offsets_of_twelve_byte_chunks():
    # chunk 5 crosses from 64 below the page, chunk 10 from 128 below it and ends inside a beat
    assert page.crossing_offsets(12, 13, 8) == {64: ([1, 1], False), 128: ([1, 1], True)}
    assert page.crossing_offsets(12, 6, 8) == {64: ([1, 1], False)}
    rng = np.random.default_rng(1)
    assert {page.pick_offset(rng, page.crossing_offsets(12, 13, 8)) for _ in range(50)} == {64, 128}
    assert page.pick_offset(rng, {192: ([2, 2], True)}) is None


@pytest.mark.parametrize("name", sorted(page.VERSIONS))
def test_page_cases_cross_a_page_in_every_allocation(name):
    case = gen_case.generate(name, 1)
    check_consistent(case)
    text = case.text()
    seed, wready, awready = page.VERSIONS[name]
    assert text.startswith("P 4 8 6 24\n")
    assert f"C SEED {seed}\n" in text and f"C WREADY {wready}\n" in text and f"C AWREADY {awready}\n" in text

    slots = decoded_slots(case)
    assert len(slots) == 9
    exact = {int(line.split()[2], 16): len(line.split()[3]) // 2 for line in case.expect if line.startswith("E B ")}
    written = {int(line.split()[2], 16): int(line.split()[3]) for line in case.expect if line.startswith("E W ")}
    total = single = partial = 0
    for slot in slots:
        assert lay.validate(slot, case.params).status == lay.ST_OK
        tp = [alloc for alloc in slot.allocs if alloc.tp]
        assert len(tp) >= len(slot.allocs) - 2
        for alloc in slot.allocs:
            assert written[alloc.llr_base] == lay.llr_count(alloc)
            assert written[alloc.report_addr] == lay.REPORT_BYTES
        for alloc in tp:
            crossings = page.tp_crossings(alloc, 8)
            assert len(crossings) == 1
            j, parts = crossings[0]
            assert 1 in parts
            assert exact[lay.chunk_address(alloc, j)] == lay.chunk_bytes(alloc)
            total += 1
            if parts == [1, 1]:
                single += 1
                partial += lay.chunk_address(alloc, j + 1) % 8 != 0
    counted = re.search(r"# (\d+) transform-precoded chunks cross a 4 KB page, (\d+) of them in two one-beat "
                        r"bursts, (\d+) of those ending inside a beat", text)
    assert tuple(int(group) for group in counted.groups()) == (total, single, partial)
    assert total >= 120 and single >= total // 2 and partial >= total // 3
