import pytest

import gen_case


def parse(case):
    ranges, covered, zero = [], [], []
    for line in case.text().splitlines():
        fields = line.split()
        if not fields or fields[0] != "E":
            continue
        if fields[1] == "W":
            ranges.append((int(fields[2], 16), int(fields[3])))
        elif fields[1] == "Z":
            zero.append((int(fields[2], 16), int(fields[3])))
        elif fields[1] in ("B", "T"):
            data = fields[-1]
            covered.append((int(fields[2], 16), len(data) // 2))
    return ranges, covered, zero


def inside(ranges, addr, length):
    return any(start <= addr and addr + length <= start + size for start, size in ranges)


@pytest.mark.parametrize("name", ["qpsk_one", "hdr_fault", "rd_errors", "mu_mix", "exp_spread", "abort", "corners",
                                  "fault_scenario"])
def test_case_expectations_are_consistent(name):
    case = gen_case.generate(name, 1)
    ranges, covered, zero = parse(case)
    ordered = sorted(ranges)
    for (a, la), (b, _) in zip(ordered, ordered[1:]):
        assert a + la <= b, "write ranges overlap"
    for addr, length in covered + zero:
        assert inside(ranges, addr, length), hex(addr)
    text = case.text()
    assert text.startswith("P 4 8 6 24\n")
    assert "H END" in text
    for line in text.splitlines():
        if line.startswith("M "):
            assert len(line.split()[2]) <= 512


def test_qpsk_one_counts():
    case = gen_case.generate("qpsk_one", 1)
    ranges, covered, _ = parse(case)
    assert sorted(size for _, size in ranges) == [32, 128, 624]
    llr_bytes = sum(size for addr, size in covered if addr >= gen_case.DATA_BASE + gen_case.LLR_OFFSET
                    and addr < gen_case.DATA_BASE + gen_case.REPORT_OFFSET)
    assert llr_bytes == 624


def test_rd_errors_zero_chunks():
    case = gen_case.generate("rd_errors", 1)
    _, _, zero = parse(case)
    # PRBs 1 to 4 erased: allocation 0 (2 layers 16QAM, 13 symbols) has 4 x 13 chunks of 96 bytes,
    # allocation 1 (PRBs 0 to 2) 2 x 13 of 24 and allocation 2 (PRBs 3 to 5, 11 symbols) 2 x 11 of 72
    assert sum(size for _, size in zero) == 4 * 13 * 96 + 2 * 13 * 24 + 2 * 11 * 72
