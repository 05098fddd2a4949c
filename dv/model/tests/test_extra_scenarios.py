import numpy as np
import pytest

import cm_channel as chan
import cm_int as ci
import cm_layout as lay
import cm_scenarios_extra as extra
import gen_case


def records(case):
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
            covered.append((int(fields[2], 16), len(fields[-1]) // 2))
        elif fields[1] == "M":
            covered.append((int(fields[2], 16), len(fields[3]) // 2))
    return ranges, covered, zero


def inside(ranges, addr, length):
    return any(start <= addr and addr + length <= start + size for start, size in ranges)


def check_consistent(case):
    ranges, covered, zero = records(case)
    ordered = sorted(ranges)
    for (a, la), (b, _) in zip(ordered, ordered[1:]):
        assert a + la <= b, "write ranges overlap"
    for addr, length in covered + zero:
        assert inside(ranges, addr, length), hex(addr)
    return ranges, covered, zero


@pytest.mark.parametrize("name", ["identical_columns", "few_antennas", "exact_resets", "abort_exact",
                                  "burst_high_snr", "tp_read_error", "tp_two_allocs", "dfts_colocated"])
def test_extra_case_expectations_are_consistent(name):
    case = gen_case.generate(name, 1)
    check_consistent(case)
    params = gen_case.SCENARIOS[name][1]
    assert case.text().startswith(f"P {params.layers} {params.antennas} {params.prbs} {params.allocs}\n")


def test_burst_high_snr_flags_exactly_the_bursts():
    case = gen_case.generate("burst_high_snr", 1)
    assert "# 2 bursts" in case.text()
    # the report carries a nonzero distance count on every allocation
    report_lines = [line for line in case.text().splitlines()
                    if line.startswith("E B ") and int(line.split()[2], 16) >= gen_case.DATA_BASE + gen_case.REPORT_OFFSET
                    and int(line.split()[2], 16) % lay.REPORT_BYTES == 0]
    assert len(report_lines) == 4
    for line in report_lines:
        words = bytes.fromhex(line.split()[3])
        flags = int.from_bytes(words[4:8], "little")
        distance = int.from_bytes(words[28:32], "little")
        assert flags & lay.RF_DIST_BURST and distance == 2


def small_slot(cfg, health=0):
    slot = lay.Slot(slot_id=1, nupd=2, s0=2, s1=11, allocs=[
        gen_case.alloc_at(0, 0, 0, 6, [0, 1], lay.MOD_QAM16, gen_case.DATA13),
        gen_case.alloc_at(0, 1, 0, 6, [2, 3], lay.MOD_QAM64, gen_case.bitmap_of(range(4, 14)))])
    return gen_case.SlotPlan(slot, 0, cfg, health=health)


def test_symbol_flags_match_the_slot_model_counts():
    case = gen_case.Case(lay.SMALL, 3)
    cfg = chan.SlotConfig(snr_db=12.0, burst=(5, lambda p: p % 2 == 0, 20.0), clip_antennas=(6,),
                          clip_fraction=0.3)
    plan = small_slot(cfg, health=0b1)
    regs = extra.slot_regs()
    inputs, result, signal = extra.preview(case, plan, np.random.default_rng(3), regs)
    flags = extra.symbol_flags(inputs, result, regs)
    _, stats, _, _ = ci.run_slot(inputs, result, regs["burst_thresh"], regs["evm_thresh"])
    for index, alloc in enumerate(plan.slot.allocs):
        keys = [(s, p) for s in lay.data_symbols(alloc.bitmap) for p in range(alloc.p0, alloc.p0 + alloc.nprb)]
        assert stats[index].power == sum(flags[key].power for key in keys)
        assert stats[index].distance == sum(bool(flags[key].fired) for key in keys)
    assert all(flags[key].flagged for key in signal.burst_keys)


def test_preview_reproduces_the_written_image():
    case = gen_case.Case(lay.SMALL, 5)
    plan = small_slot(chan.SlotConfig(snr_db=20.0))
    regs = extra.slot_regs()
    rng = np.random.default_rng(5)
    inputs, _, _ = extra.preview(case, plan, rng, regs)
    gen_case.write_slot(case, plan, rng, 0, 0, 0, regs)
    params, slot = case.params, plan.slot
    address = lay.sample_address(params, slot.sample_base, 3, 2, 0, 0)
    line = next(line for line in case.lines if line.startswith(f"M {address:x} "))
    assert bytes.fromhex(line.split()[2]) == inputs.front.sample_bytes(3, 2)[:gen_case.RECORD_MAX]


def test_confident_where_erased_finds_a_planted_llr():
    double = {0: np.array([0, 3, -4, 60, 2])}
    assert not extra.confident_where_erased({0: np.array([5, -30, 32, 127, 0])}, double)
    found = extra.confident_where_erased({0: np.array([5, -33, 0, 127, 0])}, double)
    assert list(found[0]) == [1]


def test_sinr_gaps_are_small_for_a_clean_set():
    params = lay.SMALL
    rng = np.random.default_rng(11)
    noise = np.full(params.antennas, 65536.0)
    h = np.sqrt(noise * 10)[:, None] * chan.rayleigh(rng, params.antennas, 4)
    est = chan.Estimate(params, h, noise)
    hset, _, _, wset = ci.w_path(est, 0b1111, np.zeros(params.antennas, bool), [lay.MOD_QPSK] * 4)
    gaps = extra.sinr_gaps([(0, 0, hset, wset)])
    assert len(gaps) == 4
    assert max(abs(gap[4]) for gap in gaps) < extra.SINR_LIMIT_DB


def test_back_to_back_deadlines_scale_with_the_load():
    case = gen_case.Case(lay.PRODUCTION, 1)
    extra.scenario_back_to_back_prod(case, np.random.default_rng(1), slots=2, prbs=2)
    period = -(-extra.SLOT_PERIOD * 2 // 273)
    text = case.text()
    assert f"E CYCLES {-(-2 * extra.SLOT_TARGET * 2 // 273)}" in text
    for number in range(2):
        address = lay.ring_entry_address(gen_case.RING_BASE, number, 16, lay.DESC_BYTES)
        line = next(line for line in case.lines if line.startswith(f"M {address:x} "))
        deadline = int.from_bytes(bytes.fromhex(line.split()[2])[8:16], "little")
        assert deadline == extra.DEADLINE_MARGIN + (number + 1) * period
    assert "H R 084 0 ffffffff" in text  # no slot aborted


def test_abort_exact_zeroes_the_aborted_slot():
    case = gen_case.generate("abort_exact", 1)
    _, covered, zero = check_consistent(case)
    area = gen_case.slot_area(1)
    zeroed = sum(size for addr, size in zero if area <= addr < area + gen_case.SLOT_STRIDE)
    assert zeroed == 12 * 4 * 2 * 6 * 13 + 12 * 4 * 2 * 2 * 13
    report = area + gen_case.REPORT_OFFSET
    line = next(line for line in case.text().splitlines() if line.startswith(f"E B {report:x} "))
    data = bytes.fromhex(line.split()[3])
    assert int.from_bytes(data[0:4], "little") >> 24 == lay.RS_ABORTED
    assert int.from_bytes(data[4:8], "little") == lay.RF_ABORTED  # the aborted flag alone
    assert "H R 084 1 ffffffff" in case.text()


def test_exact_resets_rings_after_each_reset():
    host = [line for line in gen_case.generate("exact_resets", 1).text().splitlines() if line.startswith("H ")]
    doorbells = [i for i, line in enumerate(host) if line.startswith("H W 02c ")]
    soft = host.index("H SOFT_RESET")
    hard = host.index("H HARD_RESET")
    assert doorbells[0] < soft < doorbells[1] < hard < doorbells[2]
    assert host[-1] == "H END" or "H WAIT_CQ 1" in host


def accepted(record, offset):
    fields = record.split()
    want = int.from_bytes(bytes.fromhex(fields[4])[offset:offset + 1], "little", signed=True)
    tol = int(fields[3])
    return set(range(want - tol, want + tol + 1))


@pytest.mark.parametrize("value", [0, 1, 2, 5, 6, 127, -1, -6, -7, -127])
def test_either_value_or_zero_accepts_zero_and_the_value(value):
    case = gen_case.Case(lay.SMALL, 1)
    extra.either_value_or_zero(case, 0x1000, [value])
    allowed = accepted(case.expect[0], 0)
    assert {0, value} <= allowed
    low, high = min(0, value), max(0, value)
    assert allowed <= set(range(low - 1, high + 2))
    assert len(allowed) <= abs(value) + 2


def test_abort_partial_checks_every_byte_of_the_aborted_slot():
    case = gen_case.generate("abort_partial", 1)
    ranges, covered, _ = check_consistent(case)
    area = gen_case.slot_area(0)
    llr = [(addr, size) for addr, size in ranges if area + gen_case.LLR_OFFSET <= addr < area + gen_case.REPORT_OFFSET]
    checked = sum(size for addr, size in covered if area + gen_case.LLR_OFFSET <= addr < area + gen_case.REPORT_OFFSET)
    assert checked == sum(size for _, size in llr) == 12 * 6 * 13 * 4 * 8
    assert "H R 084 1 ffffffff" in case.text()


def test_either_value_or_zero_keeps_records_short():
    case = gen_case.Case(lay.SMALL, 1)
    extra.either_value_or_zero(case, 0x1000, [127] * 600)
    assert [len(line.split()[4]) // 2 for line in case.expect] == [256, 256, 88]
