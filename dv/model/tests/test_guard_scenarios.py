import copy

import pytest

import cm_layout as lay
import cm_scenarios_extra as extra
import cm_scenarios_guard as guard
import gen_case


def expected_bytes(case):
    """Address to byte of every E B record."""
    image = {}
    for line in case.text().splitlines():
        fields = line.split()
        if fields[:2] == ["E", "B"]:
            start = int(fields[2], 16)
            for offset, value in enumerate(bytes.fromhex(fields[3])):
                image[start + offset] = value
    return image


def word(image, addr):
    return int.from_bytes(bytes(image[addr + i] for i in range(4)), "little")


@pytest.mark.parametrize("kind", ["raise", "drop"])
def test_report_and_completion_follow_the_guard(kind):
    case = gen_case.generate(f"guard_{kind}_prod", 1)
    image = expected_bytes(case)
    path = guard.GUARD_PATHS[kind]
    for index in range(4):
        report = gen_case.slot_area(0) + gen_case.REPORT_OFFSET + index * lay.REPORT_BYTES
        flags = word(image, report + 4)
        dropped = (flags >> lay.RF_DROP_LO) & 0xF
        expected = sum(1 << k for k in range(4) if (path["drop"] >> (4 * index + k)) & 1)
        assert dropped == expected
        forced = word(image, report + 12)
        per_layer = 12 * lay.QM[guard.GUARD_MODS[index]] * 13 * guard.GUARD_PRBS
        assert forced == per_layer * bin(expected).count("1")
    cqe = word(image, gen_case.CQ_BASE + 8)
    assert bool(cqe & lay.CF_DROPPED) == bool(path["drop"])


def test_generation_fails_off_the_path():
    paths = copy.deepcopy(guard.GUARD_PATHS)
    try:
        guard.GUARD_PATHS["drop"]["mantissa"] = guard.GUARD_PATHS["raise"]["mantissa"]
        with pytest.raises(extra.GenerationError):
            gen_case.generate("guard_drop_prod", 1)
    finally:
        guard.GUARD_PATHS.clear()
        guard.GUARD_PATHS.update(paths)
