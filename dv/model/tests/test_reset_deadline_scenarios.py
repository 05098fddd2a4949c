import pytest

import cm_layout as lay
import cm_scenarios_deadline as deadline
import gen_case
from test_extra_scenarios import check_consistent


def host_lines(name):
    return [line for line in gen_case.generate(name, 1).text().splitlines() if line.startswith("H ")]


@pytest.mark.parametrize("name", ["soft_reset_ring", "soft_reset_hang", "hard_reset_mid_prod", "soft_reset_ring_prod",
                                  "soft_reset_early_prod", "report_deadline_two_slots"] + [deadline.sweep_name(target)
                                                                          for target in deadline.TARGETS])
def test_reset_and_deadline_expectations_are_consistent(name):
    case = gen_case.generate(name, 1)
    check_consistent(case)
    params = gen_case.SCENARIOS[name][1]
    assert case.text().startswith(f"P {params.layers} {params.antennas} {params.prbs} {params.allocs}\n")


def test_soft_reset_ring_resets_in_order_then_runs_clean():
    host = host_lines("soft_reset_ring")
    resets = [line for line in host if line in ("H SOFT_RESET_RING 1", "H HARD_RESET")]
    assert resets == ["H SOFT_RESET_RING 1", "H SOFT_RESET_RING 1", "H HARD_RESET"]
    for index, line in enumerate(host):
        if line in resets:
            assert host[index - 1].startswith("H DELAY ")
    hard = host.index("H HARD_RESET")
    # registers and the doorbell again after the hard reset, nothing rung by hand after a soft one
    assert "H W 02c 1" in host[hard:]
    assert host.index("H WAIT_CQ 1") > hard


@pytest.mark.parametrize("name,reset", [("hard_reset_mid_prod", "H HARD_RESET"),
                                         ("soft_reset_ring_prod", "H SOFT_RESET_RING 1"),
                                         ("soft_reset_early_prod", "H SOFT_RESET_RING 1")])
def test_production_resets_come_after_the_doorbell(name, reset):
    assert gen_case.SCENARIOS[name][1] == lay.PRODUCTION
    host = host_lines(name)
    assert host.index("H W 02c 1") < host.index(reset)
    assert host[host.index(reset) - 1].startswith("H DELAY ")


def test_sweep_steps_one_cycle_across_the_rule():
    lags = list(deadline.SWEEP)
    assert lags == list(range(lags[0], lags[-1] + 1))
    assert lags[0] < 0 and lags[-1] > deadline.REPORT_ABORT_CYCLES + 1


@pytest.mark.parametrize("target", deadline.TARGETS)
def test_sweep_runs_once_free_then_once_per_lag(target):
    case = gen_case.generate(deadline.sweep_name(target), 1)
    text = case.text()
    host = [line for line in text.splitlines() if line.startswith("H ")]
    entry = lay.ring_entry_address(gen_case.RING_BASE, 0, 16, lay.DESC_BYTES)
    sets = [line for line in host if line.startswith("H SET_DEADLINE ")]
    assert sets == [f"H SET_DEADLINE {entry + 8:x} 0 {target} {lag}" for lag in deadline.SWEEP]
    assert host.count("H HARD_RESET") == len(deadline.SWEEP)
    # the descriptor in memory has no deadline, so the first run is not aborted
    desc = next(line for line in text.splitlines() if line.startswith(f"M {entry:x} "))
    assert lay.decode_descriptor(bytes.fromhex(desc.split()[2]), case.params).deadline == 0
    runs = [run.strip().splitlines() for run in "\n".join(host).split("H HARD_RESET")]
    assert "H R 084 0 ffffffff" in runs[0]
    first = runs[0][:runs[0].index("H W 02c 1") + 1]
    for lines in runs[1:]:
        # every run repeats the first one's program up to the doorbell, with the deadline set before it
        program = [line for line in lines if not line.startswith("H SET_DEADLINE")]
        assert program[:len(first)] == first
        assert lines.index(next(line for line in lines if line.startswith("H SET_DEADLINE"))) < lines.index("H W 02c 1")
        assert "H R 084 1 ffffffff" in lines
    assert "C RESEED 1" in text
    assert f"E DEADLINE_LAGS {deadline.SWEEP[0]} {deadline.REPORT_ABORT_CYCLES}" in text
    assert f"E DEADLINE_REPORTS {3 * len(deadline.SWEEP)}" in text


def test_two_slot_sweep_gives_both_slots_the_same_deadline():
    host = host_lines("report_deadline_two_slots")
    entries = [lay.ring_entry_address(gen_case.RING_BASE, ring, 16, lay.DESC_BYTES) for ring in range(2)]
    sets = [line for line in host if line.startswith("H SET_DEADLINE ")]
    target = deadline.TARGETS[-1]
    assert sets == [f"H SET_DEADLINE {entry + 8:x} 0 {target} {lag}" for lag in deadline.SWEEP for entry in entries]
    assert host.count("H W 02c 2") == len(deadline.SWEEP) + 1
    assert host.count("H R 084 2 ffffffff") == len(deadline.SWEEP)


def test_soft_reset_hang_holds_then_hard_resets_with_the_timeout_off():
    text = gen_case.generate("soft_reset_hang", 1).text()
    host = [line for line in text.splitlines() if line.startswith("H ")]
    held = host.index("H SOFT_RESET_HELD 5000")
    assert host.index("H W 070 0") < host.index("H W 02c 1") < held
    assert host[held + 1] == "H HARD_RESET"
    hangs = [line.split() for line in text.splitlines() if line.startswith("F HANG ")]
    assert sorted(fields[2] for fields in hangs) == ["a", "b"]
    for fields in hangs:
        assert f"E HITS {fields[2]} {fields[3]} 1" in text
        # the clean slot's samples lie elsewhere
        assert int(fields[3], 16) >= gen_case.slot_area(3)
