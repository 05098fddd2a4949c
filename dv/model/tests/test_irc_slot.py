import numpy as np
import pytest

import cm_channel as chan
import cm_float as flt
import cm_int as ci
import cm_interference as itf
import cm_irc as irc
import cm_layout as lay
import cm_scenarios_irc as scen
import gen_case
from test_extra_scenarios import check_consistent

SMALL_SCENARIOS = [name for name, (_, params) in scen.SCENARIOS.items() if not name.endswith("_prod")]


def image(case):
    memory = {}
    for line in case.text().splitlines():
        fields = line.split()
        if fields[:2] == ["E", "B"]:
            start = int(fields[2], 16)
            memory.update((start + i, b) for i, b in enumerate(bytes.fromhex(fields[3])))
    return memory


def word(memory, address):
    return int.from_bytes(bytes(memory[address + i] for i in range(4)), "little")


def report(memory, number, index):
    base = gen_case.slot_area(number) + gen_case.REPORT_OFFSET + index * lay.REPORT_BYTES
    flags = word(memory, base + 4)
    upper = [word(memory, base + offset) >> 16 for offset in (0x30, 0x34, 0x38, 0x3C)]
    return flags, upper


def cqe_flags(memory, index=0):
    return word(memory, lay.ring_entry_address(gen_case.CQ_BASE, index, 16, lay.CQE_BYTES) + 8)


def faults(case):
    return [line.split() for line in case.text().splitlines() if line.startswith("F ")]


# DESCRIPTOR
def test_descriptor_words_12_to_14():
    params = lay.SMALL
    slot = lay.Slot(slot_id=5, allocs=[], residual_base=0x12_3456_7840, k_max=12, gamma=0xFFFF)
    desc = lay.encode_descriptor(slot, params)
    assert irc.decode_header(desc) == (0x12_3456_7840, 12, 0xFFFF)
    back = lay.decode_descriptor(desc, params)
    assert (back.residual_base, back.k_max, back.gamma) == (0x12_3456_7840, 12, 0xFFFF)
    assert desc[48:60] == irc.header_bytes(0x12_3456_7840, 12, 0xFFFF)


@pytest.mark.parametrize("k_max, gamma, base, fault", [
    (13, 4096, 0x1000, True), (4, 4096, 0x1020, True), (12, 4096, 0x1000, False),
    (13, 0, 0x1021, False), (0, 4096, 0x1021, False), (15, 0, 0, False)])
def test_irc_header_validation(k_max, gamma, base, fault):
    params = lay.SMALL
    slot = lay.Slot(slot_id=1, allocs=[gen_case.alloc_at(0, 0, 0, 2, [0], lay.MOD_QPSK, gen_case.DATA13)],
                    residual_base=base, k_max=k_max, gamma=gamma)
    result = lay.validate(slot, params)
    assert lay.header_fault(slot) == fault == irc.header_fault(base, k_max, gamma)
    assert result.status == (lay.ST_BAD_HEADER if fault else lay.ST_OK)
    assert result.results[0].reason == (lay.RS_SLOT_HEADER if fault else lay.RS_OK)


# SLOT HOOKS
def _slot_inputs(k_max, gamma, icfg, seed=3, hook=None):
    params = lay.SMALL
    slot = lay.Slot(slot_id=7, nupd=2, s0=2, s1=11, k_max=k_max, gamma=gamma, allocs=[
        gen_case.alloc_at(0, 0, 0, 6, [0], lay.MOD_QPSK, gen_case.DATA13),
        gen_case.alloc_at(0, 1, 2, 4, [1, 2], lay.MOD_QAM16, gen_case.DATA13)])
    result = lay.validate(slot, params)
    interference = itf.SlotInterference(params, icfg, hook)
    front, estimates, _ = chan.synthesize(params, slot, result, chan.SlotConfig(snr_db=10.0),
                                          np.random.default_rng(seed), interference)
    return flt.SlotInputs(params, slot, front, estimates), result, interference


def test_interference_reaches_the_samples_and_the_residuals():
    icfg = itf.InterferenceConfig(rank=2, power_db=20.0)
    inputs, result, interference = _slot_inputs(4, 4096, icfg)
    quiet, _, quiet_interference = _slot_inputs(4, 4096, itf.InterferenceConfig(rank=0))
    for cmd in lay.prb_schedule(inputs.slot, result):
        for update in range(2):
            record = interference.residuals[update][cmd.prb]
            assert record is not None and np.mean(np.abs(record.value()) ** 2) > 30 * 65536
            assert np.mean(np.abs(quiet_interference.residuals[update][cmd.prb].value()) ** 2) < 4 * 65536
    loud, plain = ([np.mean(np.abs(source.front.value(symbol, cmd.prb)) ** 2)
                    for cmd in lay.prb_schedule(inputs.slot, result) for symbol in (0, 3, 13)]
                   for source in (inputs, quiet))
    assert np.mean(loud) > 2 * np.mean(plain)


def test_expected_power_takes_the_residual_power():
    icfg = itf.InterferenceConfig(rank=2, power_db=20.0)
    inputs, result, interference = _slot_inputs(4, 4096, icfg)
    build = irc.set_builder(interference.residuals, 4, 4096)
    _, on_stats, _, _ = ci.run_slot(inputs, result, builder=build)
    _, off_stats, _, _ = ci.run_slot(inputs, result)
    assert all(st.power == 0 for st in on_stats.values())
    assert all(st.power > 0 for st in off_stats.values())
    hc = np.zeros(lay.SMALL.antennas, bool)
    cmd = lay.prb_schedule(inputs.slot, result)[0]
    path = build(inputs, cmd, 0, hc, [lay.MOD_QPSK] * 4, False)
    assert path.p_res > 256 * int(path.hset.live.sum())
    assert ci.expected_power(path.hset, [0], path.p_res) == path.hset.nq[0] + path.p_res
    assert ci.expected_power(path.hset, [0], 0) == ci.expected_power(path.hset, [0])


def test_report_fields_follow_the_sets():
    icfg = itf.InterferenceConfig(rank=1, power_db=15.0)
    inputs, result, interference = _slot_inputs(12, 4096, icfg)
    inputs.erased = {5}
    build = irc.set_builder(interference.residuals, 12, 4096, fallback={1, 5})
    _, stats, _, _ = ci.run_slot(inputs, result, builder=build)
    hc = np.zeros(lay.SMALL.antennas, bool)
    mods = [lay.MOD_QPSK] * 4
    for index, (p0, nprb, fell_back) in enumerate(((0, 6, 1), (2, 4, 0))):
        st = stats[index]
        expected_pa = []
        for cmd in lay.prb_schedule(inputs.slot, result):
            if not p0 <= cmd.prb < p0 + nprb or cmd.prb == 5:
                continue
            for update in range(2):
                path = build(inputs, cmd, update, hc, mods, False)
                if path.read:
                    expected_pa.append(path.pa)
        flags, upper = st.irc_fields()
        mean = sum(expected_pa) // len(expected_pa)
        assert upper == [mean & 0xFFFF, mean >> 16, fell_back, st.virtual_dropped]
        assert bool(flags & lay.RF_FALLBACK) == bool(fell_back) and (flags >> lay.RF_KP_LO) & 0xF == st.kp_min
    assert stats[0].kp_min == 1 and stats[1].kp_min == 1  # PRBs 2 to 4 carry three layers


# GENERATED SCENARIOS
@pytest.mark.parametrize("name", SMALL_SCENARIOS)
def test_irc_scenarios_are_consistent(name):
    case = gen_case.generate(name, 1)
    check_consistent(case)


def test_zero_residuals_report_no_power_and_no_fallback():
    memory = image(gen_case.generate("irc_zero_residual", 1))
    for index, kp_min in ((0, 1), (1, 1), (2, 2)):
        flags, upper = report(memory, 0, index)
        assert (flags >> lay.RF_KP_LO) & 0xF == kp_min
        assert not flags & (lay.RF_FALLBACK | lay.RF_POWER_BURST) and upper == [0, 0, 0, 0]


def test_gamma_zero_reads_no_residual_and_reports_nothing():
    case = gen_case.generate("irc_gamma_zero", 1)
    memory = image(case)
    assert len(faults(case)) == 6 + 6
    assert all(int(fault[3], 16) < gen_case.RING_BASE for fault in faults(case))
    for number, count in ((0, 2), (1, 1)):
        for index in range(count):
            flags, upper = report(memory, number, index)
            assert flags >> 12 == 0 and upper == [0, 0, 0, 0]


def test_full_layers_read_only_where_room_is_left():
    case = gen_case.generate("irc_full_layers", 1)
    memory = image(case)
    assert [(report(memory, 0, index)[0] >> lay.RF_KP_LO) & 0xF for index in range(3)] == [0, 0, 3]
    assert len(faults(case)) == 3


def test_residual_errors_fall_back_and_flag_the_slot():
    memory = image(gen_case.generate("irc_residual_error", 1))
    for index, prbs in ((0, 2), (1, 1)):
        flags, upper = report(memory, 0, index)
        assert flags & lay.RF_FALLBACK and not flags & lay.RF_ERASED and upper[2] == prbs
    assert cqe_flags(memory) & lay.CF_FALLBACK


def test_estimate_error_erases_without_fallback():
    memory = image(gen_case.generate("irc_estimate_error", 1))
    for index in range(2):
        flags, upper = report(memory, 0, index)
        assert flags & lay.RF_ERASED and not flags & lay.RF_FALLBACK and upper[2] == 0
    assert not cqe_flags(memory) & lay.CF_FALLBACK


def test_bad_header_rejects_both_slots():
    case = gen_case.generate("irc_bad_header", 1)
    text = case.text()
    assert text.count("status 4, classes zfill:22") == 2


def test_guard_reruns_through_virtual_columns():
    text = gen_case.generate("irc_guard_rerun_prod", 1).text()
    assert "irc_guard_rerun_prod: guard passes [2" in text


def test_residual_records_sit_at_their_addresses():
    case = gen_case.generate("irc_full_layers", 1)
    params = case.params
    base = gen_case.slot_area(0) + gen_case.RESIDUAL_OFFSET
    chunks = sorted((int(fields[1], 16), len(fields[2]) // 2) for fields in map(str.split, case.lines)
                    if fields[0] == "M" and base <= int(fields[1], 16) < base + 0x0100_0000)
    runs = []
    for start, size in chunks:
        if runs and runs[-1][0] + runs[-1][1] == start:
            runs[-1][1] += size
        else:
            runs.append([start, size])
    record = 49 * params.antennas
    assert runs == [[base + 3 * record, 3 * record]]  # PRBs 3 to 5, update 0
    assert sorted(int(f[3], 16) for f in faults(case)) == [base + p * 49 * params.antennas for p in (0, 1, 2)]


def hit_counts(case):
    return [(int(fields[3], 16), int(fields[4])) for fields in map(str.split, case.text().splitlines())
            if fields[:2] == ["E", "HITS"]]


@pytest.mark.parametrize("name, count, hits", [
    ("irc_gamma_zero", 12, 0), ("irc_full_layers", 3, 0), ("irc_residual_error", 2, 1), ("irc_abort", 1, 1),
    ("irc_estimate_error", 1, 1)])
def test_read_faults_carry_their_hit_counts(name, count, hits):
    case = gen_case.generate(name, 1)
    expected = hit_counts(case)
    assert len(expected) == count and all(value == hits for _, value in expected)
    addresses = {int(fault[-1], 16) for fault in faults(case)}
    assert all(address in addresses for address, _ in expected)
