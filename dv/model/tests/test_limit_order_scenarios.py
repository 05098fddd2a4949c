import pytest

import cm_layout as lay
import gen_case
from test_gen_case import inside, parse


def records(case, kind):
    return [line.split() for line in case.text().splitlines() if line.startswith(kind + " ")]


@pytest.mark.parametrize("name", ["power_thresh_limits", "power_thresh_zero", "c_timeouts", "order_refused_reports"])
def test_expectations_lie_in_written_ranges(name):
    case = gen_case.generate(name, 1)
    ranges, covered, zero = parse(case)
    ordered = sorted(ranges)
    for (a, la), (b, _) in zip(ordered, ordered[1:]):
        assert a + la <= b, "write ranges overlap"
    for addr, length in covered + zero:
        assert inside(ranges, addr, length), hex(addr)


def report_word(case, addr):
    for fields in records(case, "E"):
        if fields[1] == "B" and int(fields[2], 16) == addr:
            return int.from_bytes(bytes.fromhex(fields[3])[4:8], "little"), \
                int.from_bytes(bytes.fromhex(fields[3])[16:20], "little")
    raise AssertionError(f"no report at {addr:#x}")


def test_threshold_cases_expect_power_bursts():
    report = gen_case.slot_area(0) + gen_case.REPORT_OFFSET
    limits = gen_case.generate("power_thresh_limits", 1)
    flags, power = report_word(limits, report)
    assert flags & lay.RF_POWER_BURST and 13 <= power < 78  # at least every symbol of PRB 5
    zero = gen_case.generate("power_thresh_zero", 1)
    flags, power = report_word(zero, report)
    assert flags & lay.RF_POWER_BURST and power == 78  # every PRB-symbol of the allocation


def test_c_timeouts_hang_each_kind_of_read():
    case = gen_case.generate("c_timeouts", 1)
    hangs = [int(fields[3], 16) for fields in records(case, "F") if fields[1] == "HANG" and fields[2] == "c"]
    assert len(hangs) == 3
    assert lay.ring_entry_address(gen_case.RING_BASE, 1, 16, lay.DESC_BYTES) in hangs
    assert gen_case.HEALTH_BASE + 16 in hangs
    status = [fields for fields in records(case, "E") if fields[1] == "B" and fields[2] == f"{gen_case.CQ_BASE + 0x22:x}"]
    assert status and status[0][3] == f"{lay.ST_DESC_ERR:02x}"


def test_refused_reports_case_mixes_both_refusals():
    case = gen_case.generate("order_refused_reports", 1)
    text = case.text()
    assert text.count("status 2,") == 6 and text.count("status 3,") == 6
    assert "C WREADY 30" in text


def test_completion_cycle_holds_a_two_entry_queue():
    case = gen_case.generate("order_completion_cycle", 1)
    host = records(case, "H")
    waits = [int(fields[2]) for fields in host if fields[1] == "WAIT_TAIL"]
    heads = [int(fields[3], 16) for fields in host if fields[1] == "W" and int(fields[2], 16) == lay.REG["CQ_HEAD"]]
    assert waits == list(range(2, 11)) and heads == list(range(1, 10))
    assert ["H", "W", f"{lay.REG['CQ_SIZE']:03x}", "2"] in host
