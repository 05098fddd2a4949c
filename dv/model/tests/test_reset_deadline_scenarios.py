import pytest

import cm_layout as lay
import cm_scenarios_deadline as deadline
import gen_case
from test_extra_scenarios import check_consistent


def host_lines(name):
    return [line for line in gen_case.generate(name, 1).text().splitlines() if line.startswith("H ")]


@pytest.mark.parametrize("name", ["soft_reset_ring", "resets_mid_prod", "report_deadline_far",
                                  deadline.sweep_name(0, 0), deadline.sweep_name(2, 5)])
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


def test_resets_mid_prod_is_production_size():
    assert gen_case.SCENARIOS["resets_mid_prod"][1] == lay.PRODUCTION
    host = host_lines("resets_mid_prod")
    assert host.index("H SOFT_RESET_RING 1") < host.index("H HARD_RESET")


def test_sweep_steps_one_cycle_across_the_rule():
    for report in deadline.REPORT_ISSUE:
        lags = sorted(deadline.SWEEP)
        assert lags == list(range(lags[0], lags[-1] + 1))
        assert lags[0] < 0 and lags[-1] > deadline.REPORT_ABORT_CYCLES + 1
        deadlines = [deadline.sweep_deadline(report, lag) for lag in lags]
        assert all(b == a - 1 for a, b in zip(deadlines, deadlines[1:]))


@pytest.mark.parametrize("report,lag", [(0, -2), (0, 3), (2, 4)])
def test_sweep_case_carries_its_deadline_and_counter_read(report, lag):
    case = gen_case.generate(deadline.sweep_name(report, lag), 1)
    text = case.text()
    desc = next(line for line in text.splitlines() if line.startswith(f"M {gen_case.RING_BASE:x} "))
    slot = lay.decode_descriptor(bytes.fromhex(desc.split()[2]), case.params)
    assert slot.deadline == deadline.REPORT_ISSUE[report] - lag
    host = [line for line in text.splitlines() if line.startswith("H ")]
    assert host.index("H CYCLE") < host.index("H W 02c 1")
    assert f"E DEADLINE_REPORTS {len(deadline.deadline_slot(0).allocs)}" in text
    assert "H R 084 1 ffffffff" in text
