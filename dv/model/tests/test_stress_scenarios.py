import re

import cm_layout as lay
import cm_scenarios_stress as stress
import gen_case
from test_extra_scenarios import check_consistent


def test_abort_random_deadlines_fall_before_completion():
    case = gen_case.generate("abort_random", 1)
    check_consistent(case)
    text = case.text()
    draws = re.findall(r"# slot (\d+): (\d+) LLR beats, deadline (\d+) drawn from 1 to (\d+)", text)
    assert [int(d[0]) for d in draws] == [1, 2, 4]
    for _, beats, deadline, latest in draws:
        # half the cycles the beats need at 20% ready
        assert int(latest) == int(beats) * 100 // 20 // 2
        assert 1 <= int(deadline) <= int(latest)
    assert "C WREADY 20" in text
    assert f"H R {lay.REG['SLOTS_ABORTED']:03x} 3 ffffffff" in text


def test_allocs_limit_fills_every_record():
    case = gen_case.generate("allocs_limit", 1)
    check_consistent(case)
    params = case.params
    descriptors = [line for line in case.text().splitlines()
                   if line.startswith(f"M {gen_case.RING_BASE:x} ")
                   or line.startswith(f"M {gen_case.RING_BASE + lay.DESC_BYTES:x} ")]
    assert len(descriptors) == 2
    for text in ("C WREADY 100", "C AWREADY 100", "C BLAT 0 1"):
        assert text in case.text()
    report_ranges = [line for line in case.text().splitlines() if line.startswith("E W ")
                     and line.endswith(f" {lay.REPORT_BYTES}")]
    assert len(report_ranges) == 2 * params.allocs


def test_regs_during_slot_old_ring_points_elsewhere():
    case = gen_case.generate("regs_during_slot", 1)
    ranges, _, _ = check_consistent(case)
    memory = {}
    for line in case.text().splitlines():
        fields = line.split()
        if fields and fields[0] == "M":
            memory[int(fields[1], 16)] = bytes.fromhex(fields[2])
    for index in (1, 2):
        old = lay.decode_descriptor(memory[lay.ring_entry_address(gen_case.RING_BASE, index, 4, lay.DESC_BYTES)],
                                    case.params)
        moved = lay.decode_descriptor(
            memory[lay.ring_entry_address(stress.RING_BASE_MOVED, index, 4, lay.DESC_BYTES)], case.params)
        assert old.slot_id == 0xE2F and moved.slot_id == 0xE20 + index
        for alloc in old.allocs:
            assert not any(start <= alloc.llr_base < start + size for start, size in ranges)
