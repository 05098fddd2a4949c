import pytest

import cm_layout as lay
import gen_case
from test_extra_scenarios import check_consistent


@pytest.mark.parametrize("name", ["two_layers_qpsk", "two_layers_mixed"])
def test_two_layer_cases_are_consistent(name):
    case = gen_case.generate(name, 1)
    check_consistent(case)
    text = case.text()
    assert text.startswith("P 2 8 6 4\n")
    # PARAM0 and PARAM1 of the two-layer build
    assert f"H R 004 {2 | (8 << 8) | (6 << 16):x} ffffffff" in text
    assert "H R 008 4 ff" in text


def test_two_layer_mixed_case_uses_one_and_two_layers_and_every_modulation():
    case = gen_case.generate("two_layers_mixed", 1)
    slots = [line for line in case.lines if line.startswith("# slot ")]
    assert len(slots) == 2 and all("status 0" in line for line in slots)
    mods, counts = set(), set()
    for number, scenario_slot in enumerate((0xF10, 0xF11)):
        address = lay.ring_entry_address(gen_case.RING_BASE, number, 16, lay.DESC_BYTES)
        data = b"".join(bytes.fromhex(line.split()[2]) for line in case.lines
                        if line.startswith("M ") and address <= int(line.split()[1], 16) < address + lay.DESC_BYTES)
        slot = lay.decode_descriptor(data, lay.TWO_LAYERS)
        assert slot.slot_id == scenario_slot
        mods |= {alloc.mod for alloc in slot.allocs}
        counts |= {alloc.nu for alloc in slot.allocs}
    assert mods == set(lay.QM) and counts == {1, 2}
