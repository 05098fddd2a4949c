import pytest

import cm_layout as lay
import cm_scenarios_review as review
import gen_case


def records(case, kind):
    out = []
    for line in case.text().splitlines():
        fields = line.split()
        if len(fields) > 2 and fields[0] == "E" and fields[1] == kind:
            out.append(fields[2:])
    return out


def write_ranges(case):
    return [(int(address, 16), int(length)) for address, length in records(case, "W")]


@pytest.mark.parametrize("name", ["report_wait_small", "report_wait_two", "report_unaligned", "report_unaligned_two",
                                  "abort_malformed_early", "abort_malformed_mid", "abort_malformed_between"])
def test_expectations_inside_write_ranges(name):
    case = gen_case.generate(name, 1)
    ranges = sorted(write_ranges(case))
    for (a, la), (b, _) in zip(ranges, ranges[1:]):
        assert a + la <= b, "write ranges overlap"
    for kind in ("B", "M", "T"):
        for fields in records(case, kind):
            address = int(fields[0], 16)
            length = len(fields[-1]) // 2
            assert any(start <= address and address + length <= start + size for start, size in ranges), hex(address)


def test_report_wait_traffic():
    text = gen_case.generate("report_wait_small", 1).text()
    for line in ("C AWREADY 100", "C WREADY 90", "C BLAT 1 120"):
        assert line in text.splitlines()
    assert "C SEED 7" in gen_case.generate("report_wait_small_seed7", 1).text().splitlines()


@pytest.mark.parametrize("name", ["report_unaligned", "report_unaligned_two"])
def test_unaligned_report_has_no_range(name):
    case = gen_case.generate(name, 1)
    ranges = write_ranges(case)
    assert all(address % 64 == 0 for address, _ in ranges if address >= gen_case.DATA_BASE)
    slots = len([line for line in case.text().splitlines() if line.startswith("H WAIT_CQ")]) - 1
    area = gen_case.slot_area
    for number in range(slots):
        low = area(number) + gen_case.REPORT_OFFSET + 0x1000
        assert not any(start < low + 192 and low < start + size for start, size in ranges)
        # allocation 1 keeps its LLR range and report
        assert (area(number) + gen_case.REPORT_OFFSET + lay.REPORT_BYTES, lay.REPORT_BYTES) in ranges


def test_abort_malformed_reports():
    case = gen_case.generate("abort_malformed_early", 1)
    reports = {}
    for address, data in records(case, "B"):
        reports[int(address, 16)] = bytes.fromhex(data)
    for number, kinds in enumerate(review._orders()):
        base = gen_case.slot_area(number) + gen_case.REPORT_OFFSET
        for index, kind in enumerate(kinds, 1):
            report = reports[base + index * lay.REPORT_BYTES]
            assert len(report) == lay.REPORT_BYTES
            assert report[3] == review.MALFORMED_REASONS[kind]
            assert int.from_bytes(report[4:8], "little") == lay.RF_MALFORMED
